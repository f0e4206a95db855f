"""Unit tests of the response unit: the answer fields of every opcode, MULTI_GET answers with their value
and key index, and the lines of clean answers passed to the cache."""

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge

from common import ukv_tables as k
from dv.common.frames import OP_DELETE, OP_GET, OP_MULTI_GET, OP_PUT, Endpoint, mac_to_int, ip_to_int, \
    parse_response

ENGINE = Endpoint("02:00:00:00:0e:01", "10.0.0.1", 7000)
CLIENT = Endpoint("02:00:00:00:0c:02", "10.0.0.2", 40000)
VALUE_OFFSET = 40
LINE_BYTES = 64
MASK32 = (1 << 32) - 1

# fill_t fields from the first: valid, table, hash, line address, slot lines, stamp, flush generation
FILL_FIELDS = (("valid", 1), ("table_id", 3), ("hash", 32), ("line_addr", 44), ("slot_lines", 4), ("stamp", 32),
               ("flush_gen", 16))


def fill_word(**fields):
    word = 0
    for name, width in FILL_FIELDS:
        value = fields.get(name, 0)
        assert value < (1 << width)
        word = (word << width) | value
    return word


def reply_word(opcode, request_id, table, index):
    """reply_t from its first field: mac, ip, port, request ID, opcode, table, index."""
    word = mac_to_int(CLIENT.mac)
    for value, width in ((ip_to_int(CLIENT.ip), 32), (CLIENT.port, 16), (request_id, 32), (opcode, 8),
                         (table, 8), (index, 3)):
        word = (word << width) | value
    return word


def expect(condition, text):
    assert condition, text


class Bench:
    """Writes reply fields and object lines, sends responses and collects the frames."""

    def __init__(self, dut):
        self.dut = dut
        self.frames = []
        self.beats = []
        self.done = []
        self.frame_stats = 0
        self.rng = random.Random(7)
        self.fills = []
        self.value_ready_prob = 1.0

    async def start(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk, 2604, unit="ps").start())
        dut.rst_n.value = 0
        dut.engine_mac.value = mac_to_int(ENGINE.mac)
        dut.engine_ip.value = ip_to_int(ENGINE.ip)
        dut.engine_port.value = ENGINE.port
        for name in ("resp_valid", "resp_ctx", "resp_status", "resp_value_len", "resp_version", "resp_fill",
                     "reply_we", "reply_ctx", "reply_data", "line_we", "line_ctx", "line_index", "line_data"):
            getattr(dut, name).value = 0
        dut.value_ready.value = 1
        dut.mac_tx_tready.value = 1
        for _ in range(5):
            await RisingEdge(dut.clk)
        dut.rst_n.value = 1
        for _ in range(3):
            await RisingEdge(dut.clk)
        cocotb.start_soon(self.collect())

    async def collect(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            # Stall the stream now and then
            dut.mac_tx_tready.value = int(self.rng.random() < 0.8)
            dut.value_ready.value = int(self.rng.random() < self.value_ready_prob)
            await ReadOnly()
            if int(dut.fill_valid.value):
                self.fills.append((int(dut.fill_first.value), int(dut.fill_last.value), int(dut.fill_line.value),
                                   int(dut.fill_data.value).to_bytes(64, "little"), int(dut.fill_fill.value)))
            if int(dut.done_valid.value):
                self.done.append(int(dut.done_ctx.value))
            self.frame_stats += int(dut.stat_tx_frames.value)
            if int(dut.mac_tx_tvalid.value) and int(dut.mac_tx_tready.value):
                keep = int(dut.mac_tx_tkeep.value)
                data = int(dut.mac_tx_tdata.value).to_bytes(64, "little")
                self.beats.append(data[:bin(keep).count("1")])
                if int(dut.mac_tx_tlast.value):
                    self.frames.append(b"".join(self.beats))
                    self.beats = []

    async def cycles(self, count):
        for _ in range(count):
            await RisingEdge(self.dut.clk)

    async def setup(self, ctx, opcode, request_id, table, index, value=b""):
        """Write the context's reply fields and its object image with the value, and return the image."""
        dut = self.dut
        await RisingEdge(dut.clk)
        dut.reply_we.value = 1
        dut.reply_ctx.value = ctx
        dut.reply_data.value = reply_word(opcode, request_id, table, index)
        image = bytearray(VALUE_OFFSET) + value
        image = image.ljust(LINE_BYTES * 8, b"\xa5")
        for line in range(8):
            await RisingEdge(dut.clk)
            dut.reply_we.value = 0
            dut.line_we.value = 1
            dut.line_ctx.value = ctx
            dut.line_index.value = line
            dut.line_data.value = int.from_bytes(image[LINE_BYTES * line:LINE_BYTES * (line + 1)], "little")
        await RisingEdge(dut.clk)
        dut.line_we.value = 0
        return bytes(image)

    async def respond(self, ctx, status, value_len, version, fill=0):
        dut = self.dut
        await RisingEdge(dut.clk)
        dut.resp_valid.value = 1
        dut.resp_ctx.value = ctx
        dut.resp_status.value = status
        dut.resp_value_len.value = value_len
        dut.resp_version.value = version & MASK32
        dut.resp_fill.value = fill
        await RisingEdge(dut.clk)
        dut.resp_valid.value = 0
        dut.resp_fill.value = 0

    async def wait_frames(self, count):
        for _ in range(2000):
            if len(self.frames) >= count:
                await self.cycles(5)
                return
            await RisingEdge(self.dut.clk)
        raise AssertionError(f"{len(self.frames)} frames of {count} left the unit")


def check(response, **fields):
    expect(not response.problems, f"response breaks the format: {response.problems}")
    for name, value in fields.items():
        expect(getattr(response, name) == value, f"{response}: {name} is not {value!r}")


@cocotb.test()
async def answer_fields(dut):
    """Every opcode answers with bit 7 set, byte 11 zero and a value only for a GET answered OK."""
    bench = Bench(dut)
    await bench.start()
    value = bytes(range(1, 101))
    cases = [(OP_GET, k.ST_OK, value, 10), (OP_GET, k.ST_NOT_FOUND, b"", 0), (OP_PUT, k.ST_OK, b"", 12),
             (OP_DELETE, k.ST_MISMATCH, b"", 14), (OP_PUT, k.ST_BUSY, b"", 0), (0x09, k.ST_UNSUPPORTED, b"", 0)]
    for ctx, (opcode, status, data, version) in enumerate(cases):
        # A stray index in the reply fields of another opcode must not reach byte 11
        await bench.setup(ctx, opcode, 0x1000 + ctx, 2, ctx % 8, data)
        await bench.respond(ctx, status, len(data) if status == k.ST_OK else 0, version)
    await bench.wait_frames(len(cases))
    for ctx, ((opcode, status, data, version), frame) in enumerate(zip(cases, bench.frames)):
        response = parse_response(frame, ENGINE)
        check(response, opcode=opcode | 0x80, status=status, request_id=0x1000 + ctx, table=2, index=0,
              version=version, value=data if opcode == OP_GET and status == k.ST_OK else b"")
        dut._log.info("opcode %#04x status %d: answer %#04x, byte 11 zero, %d value bytes", opcode, status,
                      response.opcode, len(response.value))
    expect(sorted(bench.done) == list(range(len(cases))), f"released contexts {bench.done}")
    expect(bench.frame_stats == len(cases), f"TX_FRAMES counted {bench.frame_stats} for {len(cases)} frames")


@cocotb.test()
async def multiget_answers(dut):
    """MULTI_GET answers carry opcode 0x84, the key index in byte 11, and a value when answered OK."""
    bench = Bench(dut)
    await bench.start()
    rng = random.Random(3)
    request_id = 0xCAFE_0042
    cases = []
    for index in range(8):
        status = [k.ST_OK, k.ST_OK, k.ST_NOT_FOUND, k.ST_BAD_TABLE, k.ST_ERROR, k.ST_BUSY, k.ST_OK, k.ST_OK][index]
        length = [1, 472, 0, 0, 0, 0, 64, 25][index]
        data = bytes(rng.getrandbits(8) for _ in range(length))
        cases.append((20 + index, index, status, data, 2 * index + 100 if status == k.ST_OK else 0))

    # Answer in an order other than the index order, as the keys of a batch finish
    order = [3, 0, 7, 1, 5, 2, 6, 4]
    for position in order:
        ctx, index, status, data, version = cases[position]
        await bench.setup(ctx, OP_MULTI_GET, request_id, 5, index, data)
        await bench.respond(ctx, status, len(data), version)
    await bench.wait_frames(len(order))
    for position, frame in zip(order, bench.frames):
        ctx, index, status, data, version = cases[position]
        response = parse_response(frame, ENGINE)
        check(response, opcode=OP_MULTI_GET | 0x80, status=status, request_id=request_id, table=5, index=index,
              version=version, value=data if status == k.ST_OK else b"",
              value_len=len(data) if status == k.ST_OK else 0)
        dut._log.info("key %d: status %d, %d value bytes, %d-byte frame", index, status, len(response.value),
                      len(frame))
    expect(sorted(bench.done) == sorted(case[0] for case in cases), f"released contexts {bench.done}")


@cocotb.test()
async def fill_lines(dut):
    """Clean GET and MULTI_GET answers pass lines 0 to the value's last line, unmasked and in order, to the
    cache; other answers pass none, and the frames are unchanged."""
    bench = Bench(dut)
    await bench.start()
    bench.value_ready_prob = 0.6
    rng = random.Random(5)
    # ctx, opcode, status, value length, fill request sent
    cases = [(40, OP_GET, k.ST_OK, 1, True), (41, OP_GET, k.ST_OK, 24, True), (42, OP_GET, k.ST_OK, 300, False),
             (43, OP_GET, k.ST_OK, 25, True), (44, OP_GET, k.ST_NOT_FOUND, 0, True),
             (45, OP_MULTI_GET, k.ST_OK, 88, True), (46, OP_GET, k.ST_OK, 89, True), (47, OP_GET, k.ST_OK, 152, True),
             (48, OP_GET, k.ST_OK, 64, False), (49, OP_GET, k.ST_OK, 153, True), (50, OP_MULTI_GET, k.ST_OK, 216, True),
             (51, OP_GET, k.ST_OK, 216, True), (52, OP_GET, k.ST_OK, 472, False), (53, OP_GET, k.ST_OK, 7, True)]
    images = {}
    fills = {}
    values = {}
    for number, (ctx, opcode, status, length, fill) in enumerate(cases):
        values[ctx] = bytes(rng.getrandbits(8) for _ in range(length))
        images[ctx] = await bench.setup(ctx, opcode, 0x2000 + ctx, 3, 0, values[ctx])
        fills[ctx] = fill_word(valid=1, table_id=number % 8, hash=rng.getrandbits(32), line_addr=rng.getrandbits(44),
                               slot_lines=rng.randint(1, 4), stamp=rng.getrandbits(32),
                               flush_gen=rng.getrandbits(16)) if fill else 0
    # Send every response back to back, so that the lines of several answers are in flight at once
    for ctx, opcode, status, length, fill in cases:
        await bench.respond(ctx, status, length, 2 * ctx, fills[ctx])
    await bench.wait_frames(len(cases))

    # Expected lines: each clean answer from line 0 to the line that holds its last value byte
    expected = []
    for ctx, opcode, status, length, fill in cases:
        if fill and status == k.ST_OK:
            count = (VALUE_OFFSET + length + LINE_BYTES - 1) // LINE_BYTES
            for line in range(count):
                expected.append((int(line == 0), int(line == count - 1), line,
                                 images[ctx][LINE_BYTES * line:LINE_BYTES * (line + 1)], fills[ctx], ctx))
    expect(len(bench.fills) == len(expected), f"{len(bench.fills)} fill lines, expected {len(expected)}")
    for seen, want in zip(bench.fills, expected):
        first, last, line, data, fill = seen
        ctx = want[5]
        expect((first, last, line) == want[:3], f"ctx {ctx}: line flags {(first, last, line)}, expected {want[:3]}")
        expect(data == want[3], f"ctx {ctx} line {line}: data differs from the region line")
        if first:
            expect(fill == want[4], f"ctx {ctx}: fill request {fill:#x}, expected {want[4]:#x}")
    dut._log.info("%d fill lines of %d clean answers passed in order", len(bench.fills),
                  sum(1 for case in cases if case[4] and case[2] == k.ST_OK))

    # The frames are those of the same answers without fill requests
    by_ctx = {}
    for frame in bench.frames:
        response = parse_response(frame, ENGINE)
        by_ctx[response.request_id - 0x2000] = response
    for ctx, opcode, status, length, fill in cases:
        check(by_ctx[ctx], opcode=opcode | 0x80, status=status, version=2 * ctx if status == k.ST_OK else 0,
              value=values[ctx] if status == k.ST_OK else b"")
    expect(sorted(bench.done) == sorted(case[0] for case in cases), f"released contexts {bench.done}")
