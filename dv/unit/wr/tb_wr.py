"""Unit tests of the write engine: PUT images and releases, DELETE writes, and the writes skipped past
the deadline."""

import os
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge

from common.pkg import parse_package_fallback

NAMES, ENUMS, _ = parse_package_fallback()
LINE_SHIFT = NAMES["LINE_SHIFT"]
TLP_MWR = NAMES["TLP_MWR"]
MASK32 = (1 << 32) - 1
FAR = 1 << 30


def build_options():
    return int(os.environ.get("WR_PUT_EN", "1"))


def line_data(ctx, line):
    """The pattern of one region line, different for every context and line."""
    word = (ctx << 8) | line
    return sum(((word * 0x9E3779B1 + lane) & 0xFF) << (8 * lane) for lane in range(64))


class Bench:
    """Drives commands and the stamp, answers image reads, and records every write and done."""

    def __init__(self, dut, seed=1):
        self.dut = dut
        self.rng = random.Random(seed)
        self.cycle = 0
        self.stamp = 0
        self.commands = []
        self.reads = []
        self.read_count = 0
        self.responses = []
        self.tx_ready_prob = 1.0
        self.rd_ready_prob = 1.0
        self.beats = []
        self.dones = []
        self.req_ids = [0x0300 + table for table in range(8)]

    async def start(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk, 2604, unit="ps").start())
        dut.rst_n.value = 0
        dut.table_req_id.value = sum(req_id << (16 * table) for table, req_id in enumerate(self.req_ids))
        dut.table_ido.value = 0
        dut.completer_id.value = 0x0100
        for name in ("cmd_valid", "cmd_ctx", "cmd_with_image", "cmd_with_delete", "cmd_bucket_line", "cmd_slot",
                     "cmd_table", "cmd_line_addr", "cmd_lines",
                     "cmd_release_version", "cmd_deadline", "stamp", "msi_valid", "msi_addr", "msi_data",
                     "rd_req_ready", "rd_rsp_valid", "rd_rsp_data", "tx_ready"):
            getattr(dut, name).value = 0
        for _ in range(5):
            await RisingEdge(dut.clk)
        dut.rst_n.value = 1
        cocotb.start_soon(self.run())
        await self.wait(3)

    async def run(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            self.cycle += 1
            self.stamp = (self.stamp + 1) & MASK32
            self.drive()
            await ReadOnly()
            self.sample()

    def drive(self):
        dut = self.dut
        dut.stamp.value = self.stamp
        if self.commands:
            command = self.commands.pop(0)
            dut.cmd_valid.value = 1
            dut.cmd_ctx.value = command["ctx"]
            dut.cmd_with_image.value = command["with_image"]
            dut.cmd_with_delete.value = command.get("with_delete", 0)
            dut.cmd_bucket_line.value = command.get("bucket_line", 0)
            dut.cmd_slot.value = command.get("slot", 0)
            dut.cmd_table.value = command["table"]
            dut.cmd_line_addr.value = command["line"]
            dut.cmd_lines.value = command["lines"]
            dut.cmd_release_version.value = command["version"]
            dut.cmd_deadline.value = command["deadline"]
        else:
            dut.cmd_valid.value = 0
        if self.responses and self.responses[0][0] <= self.cycle:
            _, ctx, line = self.responses.pop(0)
            dut.rd_rsp_valid.value = 1
            dut.rd_rsp_data.value = line_data(ctx, line)
        else:
            dut.rd_rsp_valid.value = 0
        dut.rd_req_ready.value = int(self.rng.random() < self.rd_ready_prob)
        dut.tx_ready.value = int(self.rng.random() < self.tx_ready_prob)

    def sample(self):
        dut = self.dut
        if int(dut.rd_req_valid.value) and int(dut.rd_req_ready.value):
            ctx, line = int(dut.rd_req_ctx.value), int(dut.rd_req_line.value)
            self.reads.append((self.cycle, ctx, line))
            self.responses.append((self.cycle + 2, ctx, line))
        if int(dut.tx_valid.value) and int(dut.tx_ready.value):
            self.beats.append({"cycle": self.cycle, "stamp": self.stamp, "sop": int(dut.tx_sop.value),
                               "eop": int(dut.tx_eop.value), "type": int(dut.tx_type.value),
                               "addr": int(dut.tx_addr.value), "len": int(dut.tx_len.value),
                               "first_be": int(dut.tx_first_be.value), "last_be": int(dut.tx_last_be.value),
                               "ido": int(dut.tx_ido.value),
                               "ro": int(dut.tx_ro.value), "req_id": int(dut.tx_req_id.value),
                               "data": int(dut.tx_data.value), "be": int(dut.tx_be.value)})
        if int(dut.done_valid.value):
            self.dones.append({"cycle": self.cycle, "ctx": int(dut.done_ctx.value),
                               "skipped": int(dut.done_skipped.value)})

    async def wait(self, cycles):
        for _ in range(cycles):
            await RisingEdge(self.dut.clk)

    def send(self, ctx, line, lines, version, deadline, table=0):
        self.commands.append({"ctx": ctx, "with_image": int(lines != 0), "table": table, "line": line,
                              "lines": lines, "version": version, "deadline": deadline & MASK32})

    def send_delete(self, ctx, line, bucket_line, slot, version, deadline, table=0):
        self.commands.append({"ctx": ctx, "with_image": 0, "with_delete": 1, "bucket_line": bucket_line,
                              "slot": slot, "table": table, "line": line, "lines": 0, "version": version,
                              "deadline": deadline & MASK32})

    async def done_of(self, ctx, limit=2000):
        for _ in range(limit):
            mine = [done for done in self.dones if done["ctx"] == ctx]
            if mine:
                return mine[0]
            await RisingEdge(self.dut.clk)
        raise AssertionError(f"context {ctx} got no done within {limit} cycles")


def expect(condition, text):
    assert condition, text


def check_object(bench, ctx, line, lines, version, with_image):
    """Check the image beats, if any, and the release that follows them."""
    release = [beat for beat in bench.beats if not beat["ro"] and beat["addr"] >> LINE_SHIFT == line]
    expect(len(release) == 1, f"context {ctx}: release writes {release}")
    release = release[0]
    expect(release["type"] == TLP_MWR and release["addr"] == line << LINE_SHIFT and release["len"] == 1 and release["sop"] and release["eop"]
           and release["data"] & MASK32 == version and release["be"] == 0xF,
           f"context {ctx}: release {release}")
    image = [beat for beat in bench.beats if beat["ro"] and line <= beat["addr"] >> LINE_SHIFT < line + lines]
    if not with_image:
        expect(not image, f"context {ctx}: image beats sent {image}")
        return release
    expect(image and image[-1]["cycle"] < release["cycle"], f"context {ctx}: image after its release")
    sent_bytes = sum(bin(beat["be"]).count("1") for beat in image)
    expect(sent_bytes == 64 * lines - 4, f"context {ctx}: {sent_bytes} image bytes for {lines} lines")
    for index, beat in enumerate(image):
        mask = sum(0xFF << (8 * lane) for lane in range(64) if (beat["be"] >> lane) & 1)
        expect(beat["data"] & mask == line_data(ctx, index) & mask, f"context {ctx}: image line {index} data")
    return release


@cocotb.test()
async def image_then_release(dut):
    bench = Bench(dut)
    await bench.start()
    dut._log.info("sending a PUT image of three lines and its release before the deadline")
    bench.send(3, 0x100, 3, 12, bench.stamp + FAR, table=2)
    done = await bench.done_of(3)
    expect(done["skipped"] == 0, f"done {done}")
    release = check_object(bench, 3, 0x100, 3, 12, True)
    expect(release["req_id"] == bench.req_ids[2], f"requester ID {release['req_id']:#x}")
    expect(len(bench.reads) == 3, f"image reads {bench.reads}")


@cocotb.test()
async def image_skipped_late(dut):
    put_en = build_options()
    bench = Bench(dut, seed=2)
    await bench.start()

    dut._log.info("sending a PUT whose deadline has passed before its image starts")
    bench.send(4, 0x200, 4, 22, bench.stamp - 5)
    done = await bench.done_of(4)
    expect(done["skipped"] == put_en, f"done {done}")
    check_object(bench, 4, 0x200, 4, 22, False)
    expect(not bench.reads, f"a skipped image was read: {bench.reads}")

    dut._log.info("queueing a PUT behind a stalled one until its deadline passes")
    bench.tx_ready_prob = 0.0
    bench.send(5, 0x300, 8, 32, bench.stamp + FAR)
    await bench.wait(2)
    bench.send(6, 0x400, 2, 42, bench.stamp + 30)
    await bench.wait(60)
    expect(not [done for done in bench.dones if done["ctx"] in (5, 6)], "a stalled write reported done")
    bench.tx_ready_prob = 0.5
    first, second = await bench.done_of(5), await bench.done_of(6)
    expect(first["skipped"] == 0 and second["skipped"] == put_en, f"dones {first}, {second}")
    check_object(bench, 5, 0x300, 8, 32, put_en)
    check_object(bench, 6, 0x400, 2, 42, False)

    dut._log.info("letting the deadline pass while an image is being sent")
    bench.tx_ready_prob = 0.2
    start = bench.stamp
    bench.send(7, 0x500, 8, 52, start + 15)
    done = await bench.done_of(7)
    image = [beat for beat in bench.beats if beat["ro"] and 0x500 <= beat["addr"] >> LINE_SHIFT < 0x508]
    expect(done["skipped"] == 0 and (image[-1]["stamp"] > start + 15 if put_en else not image),
           f"done {done}, last image beat at stamp {image[-1]['stamp'] if image else None}")
    check_object(bench, 7, 0x500, 8, 52, put_en)

    dut._log.info("releasing without an image past the deadline")
    bench.tx_ready_prob = 1.0
    bench.send(8, 0x600, 0, 62, bench.stamp - 100)
    done = await bench.done_of(8)
    expect(done["skipped"] == 0, f"a release without an image reported a skip: {done}")
    check_object(bench, 8, 0x600, 0, 62, False)


def bytes_mask(be):
    return sum(0xFF << (8 * lane) for lane in range(64) if (be >> lane) & 1)


def delete_beats(bench, line, bucket_line, slot):
    """The slot clear, flags write and release of one DELETE, in the order sent."""
    clear_addr = (bucket_line << LINE_SHIFT) + 8 * slot
    flags_addr = (line << LINE_SHIFT) + 4
    return [beat for beat in bench.beats if beat["addr"] in (clear_addr, flags_addr) or
            (not beat["ro"] and beat["addr"] == line << LINE_SHIFT)]


def check_delete(bench, ctx, line, bucket_line, slot, version, table, ido):
    """Check the three writes of a DELETE: their order, form, data lanes, requester ID and IDO."""
    beats = delete_beats(bench, line, bucket_line, slot)
    expect(len(beats) == 3, f"context {ctx}: DELETE writes {beats}")
    clear, flags, release = beats
    expect(clear["cycle"] < flags["cycle"] < release["cycle"], f"context {ctx}: DELETE writes out of order")
    offset = (8 * slot) % 64
    expect(clear["type"] == TLP_MWR and clear["addr"] == (bucket_line << LINE_SHIFT) + 8 * slot and
           clear["len"] == 2 and (clear["first_be"], clear["last_be"]) == (0xF, 0xF) and clear["ro"] and
           clear["sop"] and clear["eop"] and clear["be"] == 0xFF << offset and clear["data"] == 0,
           f"context {ctx}: slot clear {clear}")
    expect(flags["type"] == TLP_MWR and flags["addr"] == (line << LINE_SHIFT) + 4 and flags["len"] == 1 and
           (flags["first_be"], flags["last_be"]) == (0b0010, 0) and flags["ro"] and flags["sop"] and
           flags["eop"] and flags["be"] == 1 << 5 and (flags["data"] >> 40) & 0xFF == 0x02 and
           flags["data"] & ~bytes_mask(flags["be"]) == 0, f"context {ctx}: flags write {flags}")
    expect(release["len"] == 1 and release["data"] & MASK32 == version and release["be"] == 0xF and
           not release["ro"], f"context {ctx}: release {release}")
    for beat in beats:
        expect(beat["req_id"] == bench.req_ids[table] and beat["ido"] == ido,
               f"context {ctx}: requester ID {beat['req_id']:#x} or IDO {beat['ido']} of {beat}")
    return beats


@cocotb.test()
async def delete_writes(dut):
    bench = Bench(dut, seed=3)
    await bench.start()
    idos = [table % 2 for table in range(8)]
    dut.table_ido.value = sum(ido << table for table, ido in enumerate(idos))

    dut._log.info("sending a DELETE: slot clear, flags write, then the release")
    bench.send_delete(9, 0x700, 0x5000, 3, 72, bench.stamp + FAR, table=1)
    done = await bench.done_of(9)
    expect(done["skipped"] == 0, f"done {done}")
    check_delete(bench, 9, 0x700, 0x5000, 3, 72, 1, idos[1])
    expect(not bench.reads, f"a DELETE read image lines: {bench.reads}")

    dut._log.info("clearing every slot of a bucket with a stalling transmit queue")
    bench.tx_ready_prob = 0.4
    for slot in range(8):
        bench.send_delete(20 + slot, 0x800 + 4 * slot, 0x6001, slot, 100 + 2 * slot, bench.stamp + FAR, table=slot)
    for slot in range(8):
        done = await bench.done_of(20 + slot)
        expect(done["skipped"] == 0, f"done {done}")
        check_delete(bench, 20 + slot, 0x800 + 4 * slot, 0x6001, slot, 100 + 2 * slot, slot, idos[slot])

    dut._log.info("a DELETE between two PUT images")
    bench.send(40, 0x900, 2, 200, bench.stamp + FAR, table=3)
    bench.send_delete(41, 0x940, 0x7000, 6, 202, bench.stamp + FAR, table=4)
    bench.send(42, 0x980, 3, 204, bench.stamp + FAR, table=5)
    dones = [await bench.done_of(ctx) for ctx in (40, 41, 42)]
    expect([done["skipped"] for done in dones] == [0, 0, 0], f"dones {dones}")
    first = check_object(bench, 40, 0x900, 2, 200, True)
    clear, _, release = check_delete(bench, 41, 0x940, 0x7000, 6, 202, 4, idos[4])
    last = check_object(bench, 42, 0x980, 3, 204, True)
    expect(first["cycle"] < clear["cycle"] and release["cycle"] < last["cycle"], "commands out of order")
    expect(not [beat for beat in bench.beats if beat["ro"] and 0x940 <= beat["addr"] >> LINE_SHIFT < 0x941
                and beat["addr"] != (0x940 << LINE_SHIFT) + 4], "a DELETE sent an image beat")


@cocotb.test()
async def delete_skipped_late(dut):
    bench = Bench(dut, seed=4)
    await bench.start()

    dut._log.info("a DELETE past its deadline sends only its release")
    bench.send_delete(10, 0xA00, 0x8000, 2, 82, bench.stamp - 5)
    done = await bench.done_of(10)
    expect(done["skipped"] == 1, f"done {done}")
    beats = delete_beats(bench, 0xA00, 0x8000, 2)
    expect(len(beats) == 1 and not beats[0]["ro"] and beats[0]["data"] & MASK32 == 82, f"writes {beats}")

    dut._log.info("a DELETE queued behind a stalled PUT until its deadline passes")
    bench.tx_ready_prob = 0.0
    bench.send(11, 0xB00, 8, 92, bench.stamp + FAR)
    await bench.wait(2)
    bench.send_delete(12, 0xC00, 0x9000, 7, 102, bench.stamp + 30)
    await bench.wait(60)
    expect(not [done for done in bench.dones if done["ctx"] in (11, 12)], "a stalled write reported done")
    bench.tx_ready_prob = 0.5
    first, second = await bench.done_of(11), await bench.done_of(12)
    expect(first["skipped"] == 0 and second["skipped"] == 1, f"dones {first}, {second}")
    beats = delete_beats(bench, 0xC00, 0x9000, 7)
    expect(len(beats) == 1 and not beats[0]["ro"], f"writes of the late DELETE {beats}")

    dut._log.info("a DELETE whose deadline passes after its writes started sends them all")
    bench.tx_ready_prob = 0.0
    start = bench.stamp
    bench.send_delete(13, 0xD00, 0xA000, 4, 112, start + 8)
    await bench.wait(40)
    bench.tx_ready_prob = 1.0
    done = await bench.done_of(13)
    expect(done["skipped"] == 0, f"done {done}")
    beats = check_delete(bench, 13, 0xD00, 0xA000, 4, 112, 0, 0)
    expect(beats[0]["stamp"] > start + 8, f"the slot clear left at stamp {beats[0]['stamp']}, before the deadline")


@cocotb.test()
async def delete_ignored_without_put(dut):
    bench = Bench(dut, seed=5)
    await bench.start()

    dut._log.info("without the PUT path a DELETE command is a bare release, early or late")
    bench.send_delete(14, 0xE00, 0xB000, 1, 122, bench.stamp + FAR)
    bench.send_delete(15, 0xE40, 0xB000, 2, 124, bench.stamp - 5)
    for ctx, line, bucket_slot, version in ((14, 0xE00, 1, 122), (15, 0xE40, 2, 124)):
        done = await bench.done_of(ctx)
        expect(done["skipped"] == 0, f"done {done}")
        beats = delete_beats(bench, line, 0xB000, bucket_slot)
        expect(len(beats) == 1 and not beats[0]["ro"] and beats[0]["data"] & MASK32 == version,
               f"context {ctx}: writes {beats}")
    expect(all(not beat["ro"] for beat in bench.beats), f"writes with RO set: {bench.beats}")
