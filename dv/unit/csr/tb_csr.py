"""Unit tests of the register block: new counters, the multi-GET counters, counter wrap and snapshot, error log,
MSI, error budget, table control, the cache registers and flushes, one-table and no-PUT builds."""

import os

import cocotb
from cocotb.clock import Clock
from cocotb.handle import Deposit
from cocotb.triggers import ReadOnly, RisingEdge

from common import ukv_tables as k

SOURCE = {"rx": 0, "ctx": 1, "val": 2, "lock": 3, "rd": 4, "rxq": 5, "tx": 6, "cache": 7}
# table_cfg_t from its last field: flush_gen, cache_enable, delete_enable, ido_enable, put_enable, enable, req_id,
# geom, base
CFG_FLUSH_GEN = 0
FLUSH_GEN_W = 16
CFG_CACHE = 16
CFG_DELETE = 17
CFG_IDO = 18
CFG_PUT = 19
CFG_ENABLE = 20
CFG_BASE = CFG_ENABLE + 1 + 16 + 5
TABLE_CFG_W = 64 + 5 + 16 + 5 + FLUSH_GEN_W
STAT_LIMIT = 1 << k.STAT_W
# Width of the low part of a counter inside ukv_csr_stats
STAT_LOW_W = 16


class Bench:
    def __init__(self, dut):
        self.dut = dut
        self.msi_seen = []
        self.msi_ready = 1

    async def start(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk, 2604, unit="ps").start())
        dut.rst_n.value = 0
        dut.mmio_req_valid.value = 0
        dut.mmio_req_write.value = 0
        dut.mmio_req_addr.value = 0
        dut.mmio_req_wdata.value = 0
        dut.mmio_req_be.value = 0
        dut.msi_ready.value = 0
        dut.stat_inc.value = 0
        dut.err_valid.value = 0
        dut.err_code.value = 0
        dut.err_addr.value = 0
        dut.err_info.value = 0
        for _ in range(5):
            await RisingEdge(dut.clk)
        dut.rst_n.value = 1
        for _ in range(3):
            await RisingEdge(dut.clk)
        cocotb.start_soon(self.watch_msi())

    async def watch_msi(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            dut.msi_ready.value = self.msi_ready
            await ReadOnly()
            if int(dut.msi_valid.value) and int(dut.msi_ready.value):
                self.msi_seen.append((int(dut.msi_addr.value), int(dut.msi_data.value)))

    async def cycles(self, count):
        for _ in range(count):
            await RisingEdge(self.dut.clk)

    async def access(self, addr, write=False, data=0, be=0xF):
        dut = self.dut
        dut.mmio_req_valid.value = 1
        dut.mmio_req_write.value = int(write)
        dut.mmio_req_addr.value = addr
        dut.mmio_req_wdata.value = data
        dut.mmio_req_be.value = be
        while True:
            await RisingEdge(dut.clk)
            if int(dut.mmio_req_ready.value):
                break
        dut.mmio_req_valid.value = 0
        if write:
            return None
        for _ in range(10):
            await RisingEdge(dut.clk)
            await ReadOnly()
            if int(dut.mmio_rsp_valid.value):
                value = int(dut.mmio_rsp_rdata.value)
                await RisingEdge(dut.clk)
                return value
        raise AssertionError(f"no response to the read of {addr:#06x}")

    async def read_stat(self, index):
        low = await self.access(k.REG_STAT_BASE + k.REG_STAT_STRIDE * index)
        high = await self.access(k.REG_STAT_BASE + k.REG_STAT_STRIDE * index + 4)
        return (high << 32) | low

    async def pulse(self, pulses):
        """Drive one cycle of counter pulses, given as (source, counter) pairs."""
        value = 0
        for source, counter in pulses:
            value |= 1 << (SOURCE[source] * k.NUM_STATS + counter)
        self.dut.stat_inc.value = value
        await RisingEdge(self.dut.clk)
        self.dut.stat_inc.value = 0

    async def report(self, source, code, addr, info):
        """Drive one cycle of an error report from one source."""
        index = SOURCE[source]
        self.dut.err_valid.value = 1 << index
        self.dut.err_code.value = code << (4 * index)
        self.dut.err_addr.value = addr << (64 * index)
        self.dut.err_info.value = info << (32 * index)
        await RisingEdge(self.dut.clk)
        self.dut.err_valid.value = 0


def expect(condition, text):
    assert condition, text


def table_cfg(dut, table):
    return int(dut.cfg_tables.value) >> (TABLE_CFG_W * table) & ((1 << TABLE_CFG_W) - 1)


@cocotb.test()
async def new_counters(dut):
    bench = Bench(dut)
    await bench.start()

    dut._log.info("pulsing CPL_MALFORMED, ERR_RECOVERED, ERR_FAILED, DELETE_REQUESTS and RESP_MISMATCH")
    expected = {k.STAT_CPL_MALFORMED: 0, k.STAT_ERR_RECOVERED: 0, k.STAT_ERR_FAILED: 0,
                k.STAT_DELETE_REQUESTS: 0, k.STAT_RESP_MISMATCH: 0}
    for _ in range(3):
        await bench.pulse([("rd", k.STAT_CPL_MALFORMED)])
        expected[k.STAT_CPL_MALFORMED] += 1
    await bench.pulse([("rd", k.STAT_CPL_MALFORMED), ("rxq", k.STAT_CPL_MALFORMED),
                       ("ctx", k.STAT_ERR_RECOVERED), ("ctx", k.STAT_ERR_FAILED), ("val", k.STAT_ERR_FAILED)])
    expected[k.STAT_CPL_MALFORMED] += 2
    expected[k.STAT_ERR_RECOVERED] += 1
    expected[k.STAT_ERR_FAILED] += 2
    for _ in range(5):
        await bench.pulse([("ctx", k.STAT_ERR_RECOVERED)])
        await bench.cycles(1)
        expected[k.STAT_ERR_RECOVERED] += 1
    for mismatch in (True, False, True):
        pulses = [("rx", k.STAT_DELETE_REQUESTS)]
        if mismatch:
            pulses.append(("ctx", k.STAT_RESP_MISMATCH))
            expected[k.STAT_RESP_MISMATCH] += 1
        await bench.pulse(pulses)
        expected[k.STAT_DELETE_REQUESTS] += 1
    await bench.pulse([("rx", k.STAT_DELETE_REQUESTS), ("ctx", k.STAT_RESP_MISMATCH), ("rx", k.STAT_GET_REQUESTS)])
    expected[k.STAT_DELETE_REQUESTS] += 1
    expected[k.STAT_RESP_MISMATCH] += 1
    expected[k.STAT_GET_REQUESTS] = 1
    await bench.cycles(5)

    dut._log.info("reading all %d counters", k.NUM_STATS)
    for index in range(k.NUM_STATS):
        got = await bench.read_stat(index)
        want = expected.get(index, 0)
        expect(got == want, f"counter {index} reads {got}, expected {want}")
    status = await bench.access(k.REG_ERR_STATUS)
    expect(status == 0, f"reading the counters logged an error, ERR_STATUS {status:#x}")

    dut._log.info("carrying CPL_MALFORMED past 16 bits")
    for _ in range(1 << 16):
        dut.stat_inc.value = 1 << (SOURCE["rd"] * k.NUM_STATS + k.STAT_CPL_MALFORMED)
        await RisingEdge(dut.clk)
    dut.stat_inc.value = 0
    await bench.cycles(5)
    got = await bench.read_stat(k.STAT_CPL_MALFORMED)
    want = expected[k.STAT_CPL_MALFORMED] + (1 << 16)
    expect(got == want, f"CPL_MALFORMED reads {got:#x} after the carry, expected {want:#x}")


# Offsets of the multi-GET counters in the register map
MGET_OFFSETS = {k.STAT_MGET_FRAMES: 0x558, k.STAT_MGET_KEYS: 0x560, k.STAT_BUCKET_SHARED: 0x568}


@cocotb.test()
async def multiget_counters(dut):
    bench = Bench(dut)
    await bench.start()
    for index, offset in MGET_OFFSETS.items():
        expect(k.REG_STAT_BASE + k.REG_STAT_STRIDE * index == offset, f"counter {index} is not at {offset:#x}")

    dut._log.info("pulsing MGET_FRAMES, MGET_KEYS and BUCKET_SHARED")
    expected = dict.fromkeys(MGET_OFFSETS, 0)
    for keys in (1, 8, 3):
        await bench.pulse([("rx", k.STAT_MGET_FRAMES), ("rx", k.STAT_MGET_KEYS)])
        for _ in range(keys - 1):
            await bench.pulse([("rx", k.STAT_MGET_KEYS)])
        expected[k.STAT_MGET_FRAMES] += 1
        expected[k.STAT_MGET_KEYS] += keys
    for _ in range(5):
        await bench.pulse([("val", k.STAT_BUCKET_SHARED)])
        expected[k.STAT_BUCKET_SHARED] += 1
    await bench.pulse([("val", k.STAT_BUCKET_SHARED), ("ctx", k.STAT_BUCKET_SHARED), ("rx", k.STAT_MGET_KEYS)])
    expected[k.STAT_BUCKET_SHARED] += 2
    expected[k.STAT_MGET_KEYS] += 1
    await bench.cycles(5)

    for index, offset in MGET_OFFSETS.items():
        low = await bench.access(offset)
        high = await bench.access(offset + 4)
        got = (high << 32) | low
        expect(got == expected[index], f"counter {index} at {offset:#x} reads {got}, expected {expected[index]}")
        dut._log.info("counter %d at %#x reads %d", index, offset, got)
    for index in (k.STAT_RESP_MISMATCH, k.STAT_GET_REQUESTS, k.STAT_RX_FRAMES):
        got = await bench.read_stat(index)
        expect(got == 0, f"counter {index} reads {got} after multi-GET pulses alone")
    status = await bench.access(k.REG_ERR_STATUS)
    expect(status == 0, f"reading the counters logged an error, ERR_STATUS {status:#x}")

    dut._log.info("keeping one snapshot of bits 47:32 per multi-GET counter")
    starts = {k.STAT_MGET_FRAMES: 0x0001_FFFF_FFFF, k.STAT_MGET_KEYS: 0x00AB_FFFF_FFFE,
              k.STAT_BUCKET_SHARED: 0x7FFF_FFFF_FFFD}
    set_counters(dut, starts)
    await bench.cycles(2)
    for index, offset in MGET_OFFSETS.items():
        low = await bench.access(offset)
        expect(low == starts[index] & 0xFFFF_FFFF, f"+0 of counter {index} reads {low:#x}")
    for _ in range(4):
        await bench.pulse([("rx", k.STAT_MGET_FRAMES), ("rx", k.STAT_MGET_KEYS), ("val", k.STAT_BUCKET_SHARED)])
    await bench.cycles(5)
    for index, offset in MGET_OFFSETS.items():
        high = await bench.access(offset + 4)
        want = starts[index] >> 32
        expect(high == want, f"+4 of counter {index} returns {high:#x} after the carry, expected the snapshot "
                             f"{want:#x}")
    for index in MGET_OFFSETS:
        got = await bench.read_stat(index)
        expect(got == starts[index] + 4, f"counter {index} reads {got:#x}, expected {starts[index] + 4:#x}")

    dut._log.info("reading past the last counter")
    end = k.REG_STAT_BASE + k.REG_STAT_STRIDE * k.NUM_STATS
    expect(end == 0x590, f"the counters end at {end:#x}")
    got = await bench.access(end)
    expect(got == 0, f"{end:#x} reads {got:#x}, expected zero")
    status = await bench.access(k.REG_ERR_STATUS)
    expect(status == 1 << k.ERR_STATUS_VALID, f"the read of {end:#x} left ERR_STATUS {status:#x}")
    code = await bench.access(k.REG_ERR_CODE)
    expect(code == k.ERR_MMIO, f"ERR_CODE {code} after the read of {end:#x}, expected {k.ERR_MMIO}")


def set_counters(dut, values):
    """Deposit counter values, given as {counter: value}, into the low and high parts of the statistics unit.

    Call it only while no pulses are pending, because a pending carry would be added on top. All counters go in
    one call, because a deposit takes effect only later in the time step and a second read-modify-write of the
    same vector would undo the first.
    """
    stats = dut.u_csr.u_stats
    carry = int(stats.carry_q.value)
    high_w = k.STAT_W - STAT_LOW_W
    low = int(stats.low_q.value)
    high = int(stats.high_q.value)
    for index, value in values.items():
        expect(not (carry >> index) & 1, f"counter {index} has a carry pending")
        low &= ~(((1 << STAT_LOW_W) - 1) << (STAT_LOW_W * index))
        low |= (value & ((1 << STAT_LOW_W) - 1)) << (STAT_LOW_W * index)
        high &= ~(((1 << high_w) - 1) << (high_w * index))
        high |= (value >> STAT_LOW_W) << (high_w * index)
    stats.low_q.value = Deposit(low)
    stats.high_q.value = Deposit(high)


class Stream:
    """Pulses one counter from some sources on every cycle and logs the running total."""

    def __init__(self, dut, index, sources):
        self.dut = dut
        self.vector = sum(1 << (SOURCE[source] * k.NUM_STATS + index) for source in sources)
        self.amount = len(sources)
        self.totals = [0]
        self.running = True

    async def run(self):
        while self.running:
            self.dut.stat_inc.value = self.vector
            await RisingEdge(self.dut.clk)
            self.totals.append(self.totals[-1] + self.amount)
        self.dut.stat_inc.value = 0


@cocotb.test()
async def counter_wrap(dut):
    bench = Bench(dut)
    await bench.start()
    sources = list(SOURCE)

    # Counter, start value and the pulses of each cycle
    cases = [(k.STAT_RX_FRAMES, STAT_LIMIT - 1, [1]),
             (k.STAT_CPL_MALFORMED, STAT_LIMIT - 3, [len(sources)]),
             (k.NUM_STATS - 1, STAT_LIMIT - 20, [1] * 30),
             (k.STAT_GET_REQUESTS, STAT_LIMIT - (1 << 16) - 2, [2, 3])]

    dut._log.info("starting %d counters just below 2^48", len(cases))
    await bench.cycles(3)
    set_counters(dut, {index: start for index, start, _ in cases})
    await bench.cycles(2)
    for index, start, _ in cases:
        got = await bench.read_stat(index)
        expect(got == start, f"counter {index} reads {got:#x} after the deposit of {start:#x}")

    dut._log.info("counting each across 2^48")
    for index, _, amounts in cases:
        for amount in amounts:
            await bench.pulse([(source, index) for source in sources[:amount]])
    await bench.cycles(5)
    for index, start, amounts in cases:
        got = await bench.read_stat(index)
        want = (start + sum(amounts)) % STAT_LIMIT
        expect(got == want, f"counter {index} from {start:#x} plus {sum(amounts)} reads {got:#x}, expected {want:#x}")
        dut._log.info("counter %d from %#x plus %d reads %#x", index, start, sum(amounts), got)

    dut._log.info("counting on after the wrap")
    index = cases[0][0]
    await bench.pulse([("rx", index)])
    await bench.cycles(5)
    got = await bench.read_stat(index)
    expect(got == 1, f"counter {index} reads {got:#x} one pulse after wrapping to zero")
    for index in (k.STAT_RX_FRAMES + 1, k.NUM_STATS - 2):
        got = await bench.read_stat(index)
        expect(got == 0, f"untouched counter {index} reads {got:#x}")


@cocotb.test()
async def counter_snapshot(dut):
    bench = Bench(dut)
    await bench.start()
    index = k.STAT_RESP_OK
    base = 0x7FFF << 32

    dut._log.info("holding the snapshot of bits 47:32 while the counter crosses 2^32 boundaries")
    await bench.cycles(3)
    set_counters(dut, {index: base | 0xFFFF_FFF0})
    await bench.cycles(2)
    low = await bench.access(k.REG_STAT_BASE + k.REG_STAT_STRIDE * index)
    expect(low == 0xFFFF_FFF0, f"+0 reads {low:#x}, expected 0xfffffff0")
    for _ in range(0x20):
        await bench.pulse([("tx", index)])
    await bench.cycles(5)
    for attempt in range(2):
        high = await bench.access(k.REG_STAT_BASE + k.REG_STAT_STRIDE * index + 4)
        expect(high == 0x7FFF, f"+4 read {attempt + 1} after the counter passed 0x8000_0000_0000 returns "
                               f"{high:#x}, expected the snapshot 0x7fff")
    got = await bench.read_stat(index)
    expect(got == base + 0x1_0000_0010, f"+0 then +4 reads {got:#x}, expected {base + 0x1_0000_0010:#x}")

    dut._log.info("keeping one snapshot per counter")
    other = k.STAT_RESP_BUSY
    set_counters(dut, {index: 0x1234_0000_0005, other: 0x0042_0000_0007})
    await bench.cycles(2)
    for counter in (index, other):
        await bench.access(k.REG_STAT_BASE + k.REG_STAT_STRIDE * counter)
    for counter, want in ((index, 0x1234), (other, 0x0042)):
        high = await bench.access(k.REG_STAT_BASE + k.REG_STAT_STRIDE * counter + 4)
        expect(high == want, f"+4 of counter {counter} returns {high:#x} after +0 of both, expected {want:#x}")

    # Sweep the +0 read across the carry into bit 32 so that it falls on every cycle of the carry
    for sources in (["rx"], ["rx", "ctx", "val"]):
        dut._log.info("reading +0 then +4 while %d pulses a cycle carry into bit 32", len(sources))
        before_sample = 0
        between = 0
        for distance in range(0, 24 * len(sources), len(sources)):
            start = base | ((1 << 32) - 1 - distance)
            set_counters(dut, {index: start})
            await bench.cycles(1)
            stream = Stream(dut, index, sources)
            task = cocotb.start_soon(stream.run())
            await bench.cycles(8)
            first = len(stream.totals) - 1
            low = await bench.access(k.REG_STAT_BASE + k.REG_STAT_STRIDE * index)
            last = len(stream.totals) - 1
            crossed = (start + stream.totals[max(0, last - 2)]) >> 32 == 0x8000
            high = await bench.access(k.REG_STAT_BASE + k.REG_STAT_STRIDE * index + 4)
            stream.running = False
            await task
            await bench.cycles(4)
            got = (high << 32) | low
            earliest = start + stream.totals[max(0, first - 2)]
            latest = start + stream.totals[last]
            expect(earliest <= got <= latest,
                   f"counter from {start:#x}: +0 then +4 read {got:#x}, which it never held between "
                   f"{earliest:#x} and {latest:#x}")
            final = await bench.read_stat(index)
            expect(final == start + stream.totals[-1],
                   f"counter from {start:#x} reads {final:#x}, expected {start + stream.totals[-1]:#x}")
            before_sample += high == 0x8000
            between += high == 0x7FFF and crossed
        dut._log.info("%d reads sampled after the carry, %d before it with the carry taken before +4",
                      before_sample, between)
        expect(before_sample and between, f"the sweep missed a side of the carry: {before_sample} reads "
                                          f"after it, {between} with the carry between +0 and +4")


@cocotb.test()
async def malformed_error_log_and_msi(dut):
    bench = Bench(dut)
    await bench.start()
    msi_addr = 0x0000_00FE_E000_1000
    await bench.access(k.REG_MSI_ADDR_LO, write=True, data=msi_addr & 0xFFFFFFFF)
    await bench.access(k.REG_MSI_ADDR_HI, write=True, data=msi_addr >> 32)
    await bench.access(k.REG_MSI_DATA, write=True, data=0x4321)
    await bench.access(k.REG_MSI_CTRL, write=True, data=1 << k.MSI_CTRL_ENABLE)

    dut._log.info("reporting a malformed completion from the read engine")
    addr = 0x0000_1234_5678_9AC0
    await bench.report("rd", k.ERR_CPL_MALFORMED, addr, 0x2A5)
    await bench.cycles(10)
    expect(await bench.access(k.REG_ERR_STATUS) == 1 << k.ERR_STATUS_VALID, "ERR_STATUS not VALID alone")
    code = await bench.access(k.REG_ERR_CODE)
    expect(code == k.ERR_CPL_MALFORMED, f"ERR_CODE {code}, expected {k.ERR_CPL_MALFORMED}")
    low = await bench.access(k.REG_ERR_ADDR_LO)
    high = await bench.access(k.REG_ERR_ADDR_HI)
    expect((high << 32) | low == addr, f"ERR_ADDR {(high << 32) | low:#x}, expected {addr:#x}")
    info = await bench.access(k.REG_ERR_INFO)
    expect(info == 0x2A5, f"ERR_INFO {info:#x}, expected the tag 0x2a5")
    count = await bench.access(k.REG_ERR_COUNT)
    expect(count == 1, f"ERR_COUNT {count}, expected 1")
    expect(bench.msi_seen == [(msi_addr, 0x4321)], f"MSIs after one capture: {bench.msi_seen}")

    dut._log.info("capturing twice while the first MSI is still held")
    bench.msi_ready = 0
    await bench.cycles(2)
    for tag in (0x101, 0x102):
        await bench.access(k.REG_ERR_STATUS, write=True, data=1 << k.ERR_STATUS_VALID)
        await bench.report("rd", k.ERR_CPL_MALFORMED, addr + 0x40, tag)
        await bench.cycles(10)
        info = await bench.access(k.REG_ERR_INFO)
        expect(info == tag, f"ERR_INFO {info:#x} after a clear, expected {tag:#x}")
    expect(len(bench.msi_seen) == 1, f"an MSI was taken while ready was low: {bench.msi_seen}")
    bench.msi_ready = 1
    await bench.cycles(20)
    expect(bench.msi_seen == [(msi_addr, 0x4321)] * 3, f"MSIs after three captures: {bench.msi_seen}")

    dut._log.info("reporting with MSI disabled")
    await bench.access(k.REG_MSI_CTRL, write=True, data=0)
    await bench.access(k.REG_ERR_STATUS, write=True, data=1 << k.ERR_STATUS_VALID)
    await bench.report("rd", k.ERR_CPL_MALFORMED, addr, 0x3)
    await bench.cycles(30)
    expect(len(bench.msi_seen) == 3, f"an MSI was sent with MSI_CTRL.ENABLE clear: {bench.msi_seen}")
    count = await bench.access(k.REG_ERR_COUNT)
    expect(count == 4, f"ERR_COUNT {count}, expected 4")


@cocotb.test()
async def error_budget(dut):
    bench = Bench(dut)
    await bench.start()
    got = await bench.access(k.REG_ERROR_BUDGET)
    expect(got == k.ERROR_BUDGET_RESET, f"ERROR_BUDGET resets to {got}, expected {k.ERROR_BUDGET_RESET}")
    expect(int(dut.cfg_error_budget.value) == k.ERROR_BUDGET_RESET, "cfg error_budget differs from the reset")
    for value, want in ((0, 0), (0xFF, 7), (5, 5)):
        dut._log.info("writing ERROR_BUDGET %#x", value)
        await bench.access(k.REG_ERROR_BUDGET, write=True, data=value)
        got = await bench.access(k.REG_ERROR_BUDGET)
        expect(got == want, f"ERROR_BUDGET written {value:#x} reads {got}, expected {want}")
        expect(int(dut.cfg_error_budget.value) == want, f"cfg error_budget {int(dut.cfg_error_budget.value)}")
    expect(await bench.access(k.REG_ERR_STATUS) == 0, "an ERROR_BUDGET access was logged")


@cocotb.test()
async def table_descriptors(dut):
    bench = Bench(dut)
    await bench.start()
    tables = int(os.environ.get("CSR_TABLES", "8"))
    build = await bench.access(k.REG_BUILD)
    expect(build >> k.BUILD_TABLES_LSB == tables, f"BUILD {build:#x} for {tables} tables")
    for table in range(k.NUM_TABLES):
        dut._log.info("writing the descriptor of table %d", table)
        base = k.REG_TABLE_BASE + k.REG_TABLE_STRIDE * table
        await bench.access(base + k.REG_TBL_REQ_ID, write=True, data=0x100 + table)
        await bench.access(base + k.REG_TBL_GEOMETRY, write=True, data=10)
        got = await bench.access(base + k.REG_TBL_REQ_ID)
        want = 0x100 + table if table < tables else 0
        expect(got == want, f"table {table} REQ_ID reads {got:#x}, expected {want:#x}")
        cfg = table_cfg(dut, table)
        expect((cfg != 0) == (table < tables), f"table {table} cfg {cfg:#x} with {tables} tables")
    expect(await bench.access(k.REG_ERR_STATUS) == 0, "a descriptor access was logged")


@cocotb.test()
async def identity_and_table_control(dut):
    bench = Bench(dut)
    await bench.start()
    tables = int(os.environ.get("CSR_TABLES", "8"))
    put_built = int(os.environ.get("CSR_PUT", "1"))
    ident = await bench.access(k.REG_ID)
    expect(ident == k.ID_VALUE, f"ID reads {ident:#010x}, expected {k.ID_VALUE:#010x}")
    expect(ident == 0x554B0103, f"ID reads {ident:#010x}, expected release 1.3")
    build = await bench.access(k.REG_BUILD)
    expect((build >> k.BUILD_PUT) & 1 == put_built, f"BUILD {build:#x}, PUT built expected {put_built}")

    # Every combination of the five bits, with a bit above them that must read zero
    bits = {k.TBL_CTRL_ENABLE: CFG_ENABLE, k.TBL_CTRL_PUT: CFG_PUT, k.TBL_CTRL_IDO: CFG_IDO,
            k.TBL_CTRL_DELETE: CFG_DELETE, k.TBL_CTRL_CACHE: CFG_CACHE}
    for table in range(k.NUM_TABLES):
        dut._log.info("writing TBL_CTRL of table %d", table)
        base = k.REG_TABLE_BASE + k.REG_TABLE_STRIDE * table
        for value in range(32):
            written = value | 0x20
            await bench.access(base + k.REG_TBL_CTRL, write=True, data=written)
            got = await bench.access(base + k.REG_TBL_CTRL)
            want = value if table < tables else 0
            if not put_built:
                want &= ~((1 << k.TBL_CTRL_PUT) | (1 << k.TBL_CTRL_DELETE))
            expect(got == want, f"table {table} TBL_CTRL written {written:#x} reads {got:#x}, expected {want:#x}")
            cfg = table_cfg(dut, table)
            for reg_bit, cfg_bit in bits.items():
                expect((cfg >> cfg_bit) & 1 == (want >> reg_bit) & 1,
                       f"table {table} TBL_CTRL {written:#x}: cfg bit {cfg_bit} is {(cfg >> cfg_bit) & 1}")
        await bench.access(base + k.REG_TBL_CTRL, write=True, data=1 << k.TBL_CTRL_DELETE)
    await bench.cycles(5)
    for table in range(k.NUM_TABLES):
        cfg = table_cfg(dut, table)
        want = int(table < tables and put_built)
        expect((cfg >> CFG_DELETE) & 1 == want, f"table {table} keeps delete_enable {(cfg >> CFG_DELETE) & 1}")
        expect((cfg >> CFG_PUT) & 1 == 0, f"table {table} put_enable set by a DELETE enable write")
    expect(await bench.access(k.REG_ERR_STATUS) == 0, "a TBL_CTRL access was logged")


class ConfigWatch:
    """Records the flush pulses and the table fields of cfg in every cycle."""

    def __init__(self, dut):
        self.dut = dut
        self.samples = []

    async def run(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            self.samples.append((int(dut.cfg_cache_flush.value),
                                 [table_cfg(dut, table) for table in range(k.NUM_TABLES)]))

    def mark(self):
        return len(self.samples)

    def pulses(self, since):
        """(sample index, flush vector) of every cycle with a pulse since the mark."""
        return [(index, flush) for index, (flush, _) in enumerate(self.samples) if index >= since and flush]


def flush_gen(cfg):
    return (cfg >> CFG_FLUSH_GEN) & ((1 << FLUSH_GEN_W) - 1)


@cocotb.test()
async def cache_registers(dut):
    """CACHE_CAP, the cache bit of TBL_CTRL, the flush pulse and generation of each listed write, and the cache
    counters and error source."""
    bench = Bench(dut)
    await bench.start()
    tables = int(os.environ.get("CSR_TABLES", "8"))
    watch = ConfigWatch(dut)
    cocotb.start_soon(watch.run())

    dut._log.info("reading CACHE_CAP")
    cap = await bench.access(k.REG_CACHE_CAP)
    want = (4 << k.CACHE_CAP_LINES_LSB) | (128 << k.CACHE_CAP_ENTRIES_LSB)
    expect(cap == want, f"CACHE_CAP reads {cap:#010x}, expected {want:#010x} (128 entries of 4 lines)")
    await bench.access(k.REG_CACHE_CAP, write=True, data=0xFFFF_FFFF)
    expect(await bench.access(k.REG_CACHE_CAP) == want, "a write changed CACHE_CAP")
    expect(await bench.access(k.REG_ERR_STATUS) == 1 << k.ERR_STATUS_VALID, "the CACHE_CAP write was not logged")
    expect(await bench.access(k.REG_ERR_CODE) == k.ERR_MMIO, "the CACHE_CAP write logged another code")
    await bench.access(k.REG_ERR_STATUS, write=True, data=1 << k.ERR_STATUS_VALID)

    for table in range(k.NUM_TABLES):
        cfg = table_cfg(dut, table)
        expect((cfg >> CFG_CACHE) & 1 == 0 and flush_gen(cfg) == 0,
               f"table {table} leaves reset with cfg {cfg:#x}, expected cache bit and generation zero")

    enable, cache = 1 << k.TBL_CTRL_ENABLE, 1 << k.TBL_CTRL_CACHE
    # Register, value and whether the write flushes the table
    writes = [(k.REG_TBL_CTRL, enable | cache, False), (k.REG_TBL_CTRL, enable | cache | (1 << k.TBL_CTRL_IDO), False),
              (k.REG_TBL_CTRL, enable, True), (k.REG_TBL_CTRL, enable | cache, False), (k.REG_TBL_CTRL, cache, True),
              (k.REG_TBL_CTRL, 0, True), (k.REG_TBL_CTRL, enable | cache, False),
              (k.REG_TBL_BASE_LO, 0x1234_5640, True), (k.REG_TBL_BASE_HI, 0xAB, True),
              (k.REG_TBL_GEOMETRY, 12, True), (k.REG_TBL_REQ_ID, 0x0123, True), (k.REG_TBL_CTRL, enable | cache, False)]
    generations = [0] * k.NUM_TABLES
    for table in range(k.NUM_TABLES):
        present = table < tables
        dut._log.info("writing the descriptor of table %d%s", table, "" if present else ", absent in this build")
        offset = k.REG_TABLE_BASE + k.REG_TABLE_STRIDE * table
        for reg, value, flushes in writes:
            before = [cfg for _, cfg in watch.samples[-1:]][0][table]
            mark = watch.mark()
            await bench.access(offset + reg, write=True, data=value)
            await bench.cycles(4)
            pulses = watch.pulses(mark)
            if flushes and present:
                generations[table] += 1
                expect(len(pulses) == 1 and pulses[0][1] == 1 << table,
                       f"table {table} register {reg:#x} written {value:#x}: pulses {pulses}, expected one for "
                       f"table {table} alone")
                index = pulses[0][0]
                now = watch.samples[index][1][table]
                earlier = watch.samples[index - 1][1][table]
                expect(earlier == before, f"table {table} register {reg:#x}: cfg changed before the pulse")
                if reg == k.REG_TBL_BASE_LO:
                    base_low = (now >> CFG_BASE) & 0xFFFF_FFFF
                    expect(base_low == value, f"table {table}: BASE_LO in cfg reads {base_low:#x} in the pulse "
                                              f"cycle, expected {value:#x}")
                if reg == k.REG_TBL_CTRL:
                    expect((now >> CFG_CACHE) & 1 == bool(value & cache) and
                           (now >> CFG_ENABLE) & 1 == bool(value & enable),
                           f"table {table}: TBL_CTRL {value:#x} not in cfg in the pulse cycle")
            else:
                expect(not pulses, f"table {table} register {reg:#x} written {value:#x}: unexpected pulses {pulses}")
            cfg = table_cfg(dut, table)
            expect(flush_gen(cfg) == generations[table],
                   f"table {table} generation {flush_gen(cfg)} after register {reg:#x} written {value:#x}, "
                   f"expected {generations[table]}")
        got = await bench.access(offset + k.REG_TBL_CTRL)
        want = enable | cache if present else 0
        expect(got == want, f"table {table} TBL_CTRL reads {got:#x}, expected {want:#x}")

    dut._log.info("writing other registers, which flush nothing")
    mark = watch.mark()
    await bench.access(k.REG_LEASE, write=True, data=5000)
    await bench.access(k.REG_CPL_TIMEOUT, write=True, data=300000)
    await bench.access(k.REG_TABLE_BASE + k.REG_TBL_INFLIGHT, write=True, data=3)
    await bench.cycles(4)
    expect(not watch.pulses(mark), f"pulses {watch.pulses(mark)} without a flushing write")
    await bench.access(k.REG_ERR_STATUS, write=True, data=1 << k.ERR_STATUS_VALID)

    dut._log.info("writing LIFETIME, which flushes every table at once")
    mark = watch.mark()
    await bench.access(k.REG_LIFETIME, write=True, data=1 << 20)
    await bench.cycles(4)
    pulses = watch.pulses(mark)
    every = (1 << tables) - 1
    expect(len(pulses) == 1 and pulses[0][1] == every, f"LIFETIME pulses {pulses}, expected one of {every:#x}")
    for table in range(k.NUM_TABLES):
        if table < tables:
            generations[table] += 1
        got = flush_gen(table_cfg(dut, table))
        expect(got == generations[table], f"table {table} generation {got} after LIFETIME, "
                                          f"expected {generations[table]}")
    dut._log.info("generations %s", generations)

    dut._log.info("counting the cache events")
    expected = {k.STAT_CACHE_HITS: 0, k.STAT_CACHE_STALE: 0, k.STAT_CACHE_FILLS: 0, k.STAT_CACHE_FILL_DROPS: 0}
    for _ in range(3):
        await bench.pulse([("ctx", k.STAT_CACHE_HITS), ("cache", k.STAT_CACHE_FILLS)])
        expected[k.STAT_CACHE_HITS] += 1
        expected[k.STAT_CACHE_FILLS] += 1
    for _ in range(2):
        await bench.pulse([("ctx", k.STAT_CACHE_STALE)])
        await bench.pulse([("cache", k.STAT_CACHE_FILL_DROPS), ("rx", k.STAT_GET_REQUESTS)])
        expected[k.STAT_CACHE_STALE] += 1
        expected[k.STAT_CACHE_FILL_DROPS] += 1
    await bench.pulse([("ctx", k.STAT_CACHE_HITS), ("ctx", k.STAT_CACHE_STALE), ("cache", k.STAT_CACHE_FILLS),
                       ("cache", k.STAT_CACHE_FILL_DROPS)])
    for index in expected:
        expected[index] += 1
    await bench.cycles(5)
    for index, want in expected.items():
        got = await bench.read_stat(index)
        offset = k.REG_STAT_BASE + k.REG_STAT_STRIDE * index
        expect(got == want, f"counter {index} at {offset:#x} reads {got}, expected {want}")
        dut._log.info("counter %d at %#x reads %d", index, offset, got)
    got = await bench.read_stat(k.STAT_GET_REQUESTS)
    expect(got == 2, f"GET_REQUESTS reads {got}, expected 2")

    dut._log.info("logging an error from the cache, after tx in priority")
    await bench.report("cache", k.ERR_MMIO, 0x40, 0x77)
    await bench.cycles(10)
    expect(await bench.access(k.REG_ERR_INFO) == 0x77, "the cache's report was not captured")
    await bench.access(k.REG_ERR_STATUS, write=True, data=1 << k.ERR_STATUS_VALID)
    index_tx, index_cache = SOURCE["tx"], SOURCE["cache"]
    dut.err_valid.value = (1 << index_tx) | (1 << index_cache)
    dut.err_code.value = (k.ERR_MMIO << (4 * index_tx)) | (k.ERR_MMIO << (4 * index_cache))
    dut.err_addr.value = 0
    dut.err_info.value = (0x11 << (32 * index_tx)) | (0x22 << (32 * index_cache))
    await RisingEdge(dut.clk)
    dut.err_valid.value = 0
    await bench.cycles(10)
    info = await bench.access(k.REG_ERR_INFO)
    expect(info == 0x11, f"ERR_INFO {info:#x} with tx and cache reporting at once, expected tx's 0x11")
    status = await bench.access(k.REG_ERR_STATUS)
    expect(status == (1 << k.ERR_STATUS_VALID) | (1 << k.ERR_STATUS_OVERFLOW), f"ERR_STATUS {status:#x}")


async def reset_cycle(dut, rst_n, request=None):
    """Drive one cycle of rst_n with a request offered or none, and return what the block presents."""
    await RisingEdge(dut.clk)
    dut.rst_n.value = rst_n
    dut.mmio_req_valid.value = int(request is not None)
    if request is not None:
        dut.mmio_req_write.value, dut.mmio_req_addr.value, dut.mmio_req_wdata.value = request
    await ReadOnly()
    return {name: int(getattr(dut, name).value) for name in ("mmio_req_ready", "mmio_rsp_valid", "msi_valid")}


@cocotb.test()
async def reset_with_read_and_msi_pending(dut):
    bench = Bench(dut)
    await bench.start()
    msi_addr = 0x0000_00FE_E000_2000

    # Reset at each cycle of a read in flight, with an MSI held by its sink and a write offered
    for offset in range(5):
        await bench.access(k.REG_MSI_ADDR_LO, write=True, data=msi_addr & 0xFFFFFFFF)
        await bench.access(k.REG_MSI_DATA, write=True, data=0x77)
        await bench.access(k.REG_MSI_CTRL, write=True, data=1 << k.MSI_CTRL_ENABLE)
        bench.msi_ready = 0
        await bench.report("rd", k.ERR_CPL_MALFORMED, 0x1000, offset)
        for _ in range(20):
            await RisingEdge(dut.clk)
            await ReadOnly()
            if int(dut.msi_valid.value):
                break
        expect(int(dut.msi_valid.value), "no MSI requested after the error report")

        # Offer a read until it is taken, then wait offset cycles
        seen = await reset_cycle(dut, 1, (0, k.REG_ERR_CODE, 0))
        expect(seen["mmio_req_ready"], "the read was not taken")
        for _ in range(offset):
            await reset_cycle(dut, 1)
        held = await reset_cycle(dut, 1)
        dut._log.info("reset in cycle %d after the read was taken, response valid %d, MSI valid %d in the cycle "
                      "before", offset + 2, held["mmio_rsp_valid"], held["msi_valid"])

        # Check every cycle of reset and the first after it, and raise after that cycle, so that the checker
        # reports a fault of reset first
        failures = []
        for index in range(4):
            when = f"cycle {index + 1} of reset" if index < 3 else "the first cycle after reset"
            seen = await reset_cycle(dut, int(index == 3), (1, k.REG_MSI_DATA, 0x55) if index < 3 else None)
            if any(seen.values()):
                failures.append(f"{when}, which began {offset + 2} cycles after a read was taken: {seen}")
        await RisingEdge(dut.clk)
        expect(not failures, "; ".join(failures))
        bench.msi_ready = 1
        await bench.cycles(3)
        expect(int(dut.msi_valid.value) == 0, "an MSI was requested after reset")
        data = await bench.access(k.REG_MSI_DATA)
        expect(data == 0, f"MSI_DATA reads {data:#x} after reset, expected 0")
    dut._log.info("ready and valids low in every cycle of five resets and the cycle after each")
