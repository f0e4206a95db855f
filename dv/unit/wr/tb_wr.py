"""Unit tests of the write engine: PUT images and releases, and images skipped past the deadline."""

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
        for name in ("cmd_valid", "cmd_ctx", "cmd_with_image", "cmd_table", "cmd_line_addr", "cmd_lines",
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
