"""Unit tests of the response unit: the answer fields of every opcode, and MULTI_GET answers with their value
and key index."""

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

    async def start(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk, 2604, unit="ps").start())
        dut.rst_n.value = 0
        dut.engine_mac.value = mac_to_int(ENGINE.mac)
        dut.engine_ip.value = ip_to_int(ENGINE.ip)
        dut.engine_port.value = ENGINE.port
        for name in ("resp_valid", "resp_ctx", "resp_status", "resp_value_len", "resp_version", "reply_we",
                     "reply_ctx", "reply_data", "line_we", "line_ctx", "line_index", "line_data"):
            getattr(dut, name).value = 0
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
            await ReadOnly()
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
        """Write the context's reply fields and its object image with the value."""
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

    async def respond(self, ctx, status, value_len, version):
        dut = self.dut
        await RisingEdge(dut.clk)
        dut.resp_valid.value = 1
        dut.resp_ctx.value = ctx
        dut.resp_status.value = status
        dut.resp_value_len.value = value_len
        dut.resp_version.value = version & MASK32
        await RisingEdge(dut.clk)
        dut.resp_valid.value = 0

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
