"""Unit tests of the register block: new counters, error log, MSI, error budget, table control, one-table and
no-PUT builds."""

import os

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge

from common import ukv_tables as k

SOURCE = {"rx": 0, "ctx": 1, "val": 2, "lock": 3, "rd": 4, "rxq": 5, "tx": 6}
# table_cfg_t from its last field: delete_enable, ido_enable, put_enable, enable, req_id, geom, base
CFG_DELETE = 0
CFG_IDO = 1
CFG_PUT = 2
CFG_ENABLE = 3
TABLE_CFG_W = 64 + 5 + 16 + 4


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
    expect(ident == 0x554B0101, f"ID reads {ident:#010x}, expected release 1.1")
    build = await bench.access(k.REG_BUILD)
    expect((build >> k.BUILD_PUT) & 1 == put_built, f"BUILD {build:#x}, PUT built expected {put_built}")

    # Every combination of the four bits, with a bit above them that must read zero
    bits = {k.TBL_CTRL_ENABLE: CFG_ENABLE, k.TBL_CTRL_PUT: CFG_PUT, k.TBL_CTRL_IDO: CFG_IDO,
            k.TBL_CTRL_DELETE: CFG_DELETE}
    for table in range(k.NUM_TABLES):
        dut._log.info("writing TBL_CTRL of table %d", table)
        base = k.REG_TABLE_BASE + k.REG_TABLE_STRIDE * table
        for value in range(16):
            written = value | 0x10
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
