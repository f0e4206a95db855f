# Top-level tests of the MMIO registers

import struct

import cocotb
import pyuvm
from cocotb.triggers import NullTrigger

from dv.common.tlp import CPL, CPLD, MRD, MWR
from dv.top.env import TestbenchError
from dv.top.tb_base import UkvBase, build_options, check, expect_current, get, populate


@pyuvm.test()
class MmioRegisters(UkvBase):
    """Reset values, field widths, byte enables, unsupported accesses, error log."""

    check_credits = True

    async def scenario(self, tb):
        k = tb.k
        put_built, ido_built, tables = build_options()

        # Record each mismatch and go on, so one run lists every register that differs
        def check(condition, text):
            if not condition:
                tb.problem(tb.now, text)

        resets = {k.REG_ID: k.ID_VALUE, k.REG_CTRL: 0,
                  k.REG_BUILD: (tables << k.BUILD_TABLES_LSB) | (ido_built << k.BUILD_IDO) | (put_built << k.BUILD_PUT),
                  k.REG_UDP_PORT: k.UDP_PORT_RESET, k.REG_CPL_TIMEOUT: k.CPL_TIMEOUT_RESET, k.REG_LEASE: k.LEASE_RESET,
                  k.REG_BACKOFF_BASE: k.BACKOFF_BASE_RESET, k.REG_BACKOFF_MAX: k.BACKOFF_MAX_RESET,
                  k.REG_RETRY_BUDGET: k.RETRY_BUDGET_RESET, k.REG_ERROR_BUDGET: k.ERROR_BUDGET_RESET, k.REG_MAC_LO: 0, k.REG_MAC_HI: 0, k.REG_IP_ADDR: 0,
                  k.REG_ERR_STATUS: 0, k.REG_ERR_COUNT: 0, k.REG_MSI_CTRL: 0, k.REG_LIFETIME: k.LIFETIME_RESET,
                  k.REG_QUARANTINE_MAX: k.QUARANTINE_MAX_RESET,
                  k.REG_CACHE_CAP: k.CACHE_ENTRIES << k.CACHE_CAP_ENTRIES_LSB | k.CACHE_LINES << k.CACHE_CAP_LINES_LSB}
        check(resets[k.REG_CACHE_CAP] == 0x00040080, f"package cache size {resets[k.REG_CACHE_CAP]:#x}, the "
                                                     f"specification gives 0x00040080")
        for table in range(8):
            base = k.REG_TABLE_BASE + k.REG_TABLE_STRIDE * table
            for field in ("BASE_LO", "BASE_HI", "GEOMETRY", "REQ_ID", "CTRL", "INFLIGHT"):
                resets[base + getattr(k, "REG_TBL_" + field)] = 0
        self.logger.info("reading %d reset values", len(resets))
        for offset, value in resets.items():
            got = await tb.read_reg(offset)
            check(got == value, f"register {offset:#06x} resets to {got:#x}, expected {value:#x}")
        for index in range(k.NUM_STATS):
            check(await tb.read_stat(index) == 0, f"statistics counter {index} not zero after reset")

        self.logger.info("checking field widths")
        table1 = k.REG_TABLE_BASE + k.REG_TABLE_STRIDE * 1
        writes = [(k.REG_MAC_LO, 0xDEADBEEF, 0xDEADBEEF), (k.REG_MAC_HI, 0x12345678, 0x5678),
                  (k.REG_IP_ADDR, 0x0A000001, 0x0A000001), (k.REG_UDP_PORT, 0x12345, 0x2345),
                  (k.REG_CPL_TIMEOUT, 0x89ABCDEF, 0x89ABCDEF), (k.REG_LEASE, 0x1234, 0x1234),
                  (k.REG_BACKOFF_BASE, 0xFFFF0040, 0x0040), (k.REG_BACKOFF_MAX, 0xFF, 0xF),
                  (k.REG_RETRY_BUDGET, 0xFF, 0x7), (k.REG_ERROR_BUDGET, 0xFF, 0x7), (k.REG_ERROR_BUDGET, 0, 0),
                  (k.REG_RETRY_BUDGET, 0, 1), (k.REG_LIFETIME, 0xFEDCBA98, 0xFEDCBA98),
                  (k.REG_QUARANTINE_MAX, 0x1FF, 0xFF), (k.REG_QUARANTINE_MAX, 0, 1),
                  (k.REG_MSI_ADDR_LO, 0x11223347, 0x11223344),
                  (k.REG_MSI_ADDR_HI, 0x55667788, 0x55667788), (k.REG_MSI_DATA, 0xCAFEF00D, 0xCAFEF00D),
                  (k.REG_TABLE_BASE + k.REG_TBL_BASE_LO, 0x12345678, 0x12345640),
                  (k.REG_TABLE_BASE + k.REG_TBL_BASE_HI, 0x9ABCDEF0, 0x9ABCDEF0),
                  (k.REG_TABLE_BASE + k.REG_TBL_GEOMETRY, 24, 24),
                  (k.REG_TABLE_BASE + k.REG_TBL_REQ_ID, 0xABCDEF01, 0xEF01),
                  (k.REG_TABLE_BASE + k.REG_TBL_CTRL, 0xFF,
                   (1 << k.TBL_CTRL_ENABLE) | (put_built << k.TBL_CTRL_PUT) | (ido_built << k.TBL_CTRL_IDO)
                   | (put_built << k.TBL_CTRL_DELETE) | (1 << k.TBL_CTRL_CACHE))]
        if tables > 1:
            writes.append((table1 + k.REG_TBL_GEOMETRY, 30, 24))
        else:
            writes.append((table1 + k.REG_TBL_GEOMETRY, 5, 0))
        for offset, value, expected in writes:
            await tb.write_reg(offset, value)
            got = await tb.read_reg(offset)
            check(got == expected, f"register {offset:#06x} written {value:#x} reads {got:#x}, expected {expected:#x}")

        self.logger.info("checking byte enables")
        await tb.write_reg(k.REG_MAC_LO, 0x000000AA, first_be=0x1)
        got = await tb.read_reg(k.REG_MAC_LO)
        check(got == 0xDEADBEAA, f"MAC_LO after a byte write reads {got:#x}, expected 0xdeadbeaa")
        await tb.write_reg(k.REG_MAC_LO, 0x55000000, first_be=0x8)
        got = await tb.read_reg(k.REG_MAC_LO, first_be=0x8)
        check(got & 0xFF000000 == 0x55000000, f"MAC_LO byte 3 reads {got:#x}")

        self.logger.info("checking unsupported accesses and the error log")
        value, status = await tb.mmio_read(0x3000)
        check(status == 0 and value == 0, f"unmapped read returned {value} status {status}")
        await tb.write_reg(k.REG_TABLE_BASE + k.REG_TBL_INFLIGHT, 0x55)
        check(await tb.read_reg(k.REG_TABLE_BASE + k.REG_TBL_INFLIGHT) == 0, "INFLIGHT took a write")
        await tb.write_reg(k.REG_ID, 0x12345678)
        check(await tb.read_reg(k.REG_ID) == k.ID_VALUE, "ID took a write")
        await tb.write_reg(k.REG_CACHE_CAP, 0x12345678)
        check(await tb.read_reg(k.REG_CACHE_CAP) == 0x00040080, "CACHE_CAP took a write")
        value, status = await tb.mmio_read(k.REG_ID, len_dw=2)
        check(status == 1, f"2-DW read returned status {status}, expected UR")
        value, status = await tb.mmio_read(k.REG_ID, bar=2)
        check(status == 1, f"read of BAR 2 returned status {status}, expected UR")
        await tb.write_reg(k.REG_IP_ADDR, 0, len_dw=2, data=bytes(8))
        await tb.write_reg(k.REG_IP_ADDR, 0, bar=2)
        check(await tb.read_reg(k.REG_IP_ADDR) == 0x0A000001, "dropped MMIO write changed IP_ADDR")
        status = await tb.read_reg(k.REG_ERR_STATUS)
        check(status == 0x3, f"ERR_STATUS {status:#x}, expected VALID and OVERFLOW")
        code = await tb.read_reg(k.REG_ERR_CODE)
        check(code == k.ERR_MMIO, f"ERR_CODE {code}, expected ERR_MMIO")
        addr = await tb.read_reg(k.REG_ERR_ADDR_LO)
        check(addr == 0x3000, f"ERR_ADDR_LO {addr:#x}, expected the unmapped offset 0x3000")
        count = await tb.read_reg(k.REG_ERR_COUNT)
        check(count == 8, f"ERR_COUNT {count}, expected 8")
        unsupported = await tb.read_stat(k.STAT_MMIO_UNSUPP)
        check(unsupported == 4, f"MMIO_UNSUPP {unsupported}, expected 4")
        await tb.write_reg(k.REG_ERR_STATUS, 0x3)
        check(await tb.read_reg(k.REG_ERR_STATUS) == 0, "ERR_STATUS not cleared by writing ones")

        self.logger.info("checking completion attributes")
        for ro, ido in ((1, 0), (0, 1), (1, 1)):
            check(await tb.read_reg(k.REG_ID, ro=ro, ido=ido) == k.ID_VALUE, "ID with attributes")


@pyuvm.test()
class HostReadAfterWriteBurst(UkvBase):
    """A host read after a burst of host writes returns the last value."""

    async def scenario(self, tb):
        k = tb.k
        image = tb.add_table(0, self.geom, 256)
        entries = populate(tb, image, 32)
        await tb.configure()
        for entry in entries:
            get(tb, entry.key, expect=expect_current(tb, entry.key))
        for burst in range(6):
            values = [tb.rng.getrandbits(32) for _ in range(12)]
            for value in values:
                await tb.write_reg(k.REG_MSI_DATA, value)
            got = await tb.read_reg(k.REG_MSI_DATA, ido=burst % 2, ro=burst // 2 % 2)
            check(got == values[-1], f"burst {burst}: read {got:#x} after writing {values[-1]:#x} last")
            offsets = [k.REG_MSI_ADDR_HI, k.REG_LEASE, k.REG_CPL_TIMEOUT,
                       k.REG_TABLE_BASE + 7 * k.REG_TABLE_STRIDE + k.REG_TBL_BASE_HI]
            written = {}
            for _ in range(10):
                offset = tb.rng.choice(offsets)
                written.setdefault(offset, []).append(tb.rng.getrandbits(20) + 100000)
                await tb.write_reg(offset, written[offset][-1])
            for offset, values in written.items():
                got = await tb.read_reg(offset)
                if got != values[-1]:
                    which = f"write {values.index(got) + 1} of {len(values)}" if got in values else "no write"
                    raise TestbenchError(f"burst {burst}: register {offset:#x} reads {got:#x} ({which} to it in "
                                         f"this burst of 10), last write {values[-1]:#x}")
            self.logger.info("burst %d read back the last values", burst)
        await tb.drain()


@pyuvm.test()
class HostReadAmongWrites(UkvBase):
    """Host register writes offered on every cycle with a host read among them.

    The read must return the value of the last write received before it, and its completion must leave
    within the bound of the interface specification, whatever number of writes follow it.
    """

    bound = 32

    def config(self):
        cfg = super().config()
        cfg.pcie_rx_gap = 0.0
        cfg.pcie_tx_ready = 1.0
        cfg.fabric.credit_withhold_probability = 0.0
        return cfg

    async def scenario(self, tb):
        k = tb.k
        image = tb.add_table(0, self.geom, 64)
        entries = populate(tb, image, 4)
        await tb.configure()
        arrivals = []
        departures = []
        delivered = tb.fabric.delivered
        on_engine_tlp = tb.checker.on_engine_tlp

        def watch_delivery(tlp, read, now):
            if read is None:
                arrivals.append((now, tlp))
            delivered(tlp, read, now)

        def watch_departure(tlp, now):
            if tlp.ttype in (CPL, CPLD):
                departures.append((now, tlp))
            on_engine_tlp(tlp, now)
        tb.fabric.delivered = watch_delivery
        tb.checker.on_engine_tlp = watch_departure

        for round_, (offset, before, after) in enumerate([(k.REG_MSI_DATA, 40, 120), (k.REG_MSI_ADDR_HI, 5, 200),
                                                          (k.REG_MSI_DATA, 90, 60), (k.REG_LEASE, 1, 150)]):
            arrivals.clear()
            departures.clear()
            for _ in range(before):
                await tb.write_reg(offset, tb.rng.getrandbits(20) + 0x100000)
            read = cocotb.start_soon(tb.mmio_read(offset))
            await NullTrigger()
            for _ in range(after):
                await tb.write_reg(offset, tb.rng.getrandbits(20) + 0x100000)
            value, status = await read
            await tb.wait_for(lambda: len(arrivals) == before + after + 1, 4000, "every host request delivered")
            position = next(i for i, (_, t) in enumerate(arrivals) if t.ttype == MRD)
            read_time = arrivals[position][0]
            writes = [t for _, t in arrivals[:position]]
            expected = struct.unpack("<I", writes[-1].payload[:4])[0] if writes else None
            following = [time for time, t in arrivals[position + 1:] if t.ttype == MWR]
            span = (arrivals[-1][0] - arrivals[0][0] + 1) / len(arrivals)
            check(status == 0 and len(departures) == 1, f"round {round_}: status {status}, "
                                                        f"{len(departures)} completions")
            latency = departures[0][0] - read_time
            self.logger.info("round %d: read after %d writes, %d writes followed it (%d before its completion), "
                             "%.2f cycles per host request, completion %d cycles after the read", round_,
                             len(writes), len(following), sum(1 for t in following if t <= departures[0][0]), span,
                             latency)
            check(value == expected, f"round {round_}: read {value:#x} of register {offset:#x}, expected "
                                     f"{expected:#x} from the last of the {len(writes)} writes before it")
            check(latency <= self.bound, f"round {round_}: completion {latency} cycles after the read, bound "
                                         f"{self.bound}")
            check(any(t <= departures[0][0] for t in following),
                  f"round {round_}: no write reached the engine while the read waited")
        for entry in entries:
            get(tb, entry.key, expect=expect_current(tb, entry.key))
        await tb.drain()


@pyuvm.test()
class HostReadsBackToBack(UkvBase):
    """Eight host reads back to back among host writes offered on every cycle, with pcie_tx_ready random.

    Each read returns the last write to its register before the group, and each completion leaves within the
    bound of the interface specification from the cycle its read was taken, not counting cycles with
    pcie_tx_ready low.
    """

    bound = 32

    def config(self):
        cfg = super().config()
        cfg.pcie_rx_gap = 0.0
        cfg.pcie_tx_ready = 0.6
        cfg.fabric.credit_withhold_probability = 0.0
        return cfg

    async def scenario(self, tb):
        k = tb.k
        image = tb.add_table(0, self.geom, 64)
        entries = populate(tb, image, 4)
        await tb.configure()
        offsets = [k.REG_MSI_DATA, k.REG_MSI_ADDR_HI] + [
            k.REG_TABLE_BASE + table * k.REG_TABLE_STRIDE + k.REG_TBL_BASE_HI for table in range(2, 8)]
        arrivals = []
        departures = {}
        stalled = set()
        delivered = tb.fabric.delivered
        on_engine_tlp = tb.checker.on_engine_tlp

        def watch_delivery(tlp, read, now):
            if read is None:
                arrivals.append((now, tlp))
            delivered(tlp, read, now)

        def watch_departure(tlp, now):
            if tlp.ttype in (CPL, CPLD):
                departures[tlp.tag] = now
            on_engine_tlp(tlp, now)

        def watch_ready(now):
            if not tb.env.pcie.tx_ready.value:
                stalled.add(now)
        tb.fabric.delivered = watch_delivery
        tb.checker.on_engine_tlp = watch_departure
        tb.cycle_hooks.append(watch_ready)

        last = {offset: 0 for offset in offsets}
        for round_, (before, after) in enumerate([(24, 150), (3, 300), (80, 60), (1, 400)]):
            await tb.cycles(100)
            arrivals.clear()
            departures.clear()
            expected_values = dict(last)
            for _ in range(before):
                offset = tb.rng.choice(offsets)
                expected_values[offset] = last[offset] = tb.rng.getrandbits(32)
                await tb.write_reg(offset, last[offset])

            # Queue the eight reads, then keep writes coming behind them
            order = list(offsets)
            tb.rng.shuffle(order)
            reads = []
            for offset in order:
                reads.append(cocotb.start_soon(tb.mmio_read(offset)))
                await NullTrigger()
            for _ in range(after):
                offset = tb.rng.choice(offsets)
                last[offset] = tb.rng.getrandbits(32)
                await tb.write_reg(offset, last[offset])
            values = [await read for read in reads]
            await tb.wait_for(lambda: len(arrivals) == before + after + len(order), 4000,
                              "every host request delivered")

            positions = [i for i, (_, t) in enumerate(arrivals) if t.ttype == MRD]
            times = [arrivals[i][0] for i in positions]
            check(positions == list(range(before, before + len(order))) and times == list(range(times[0],
                                                                                                times[0] + 8)),
                  f"round {round_}: reads taken at {times}, positions {positions}, expected back to back")
            latencies = []
            for index, position in enumerate(positions):
                taken, tlp = arrivals[position]
                left = departures.get(tlp.tag)
                check(left is not None, f"round {round_}: no completion for the read of {order[index]:#x}")
                latencies.append(left - taken - sum(1 for cycle in range(taken + 1, left + 1) if cycle in stalled))
                value, status = values[index]
                expected = expected_values[order[index]]
                check(status == 0 and value == expected,
                      f"round {round_}: read {index} of register {order[index]:#x} returned {value} status "
                      f"{status}, expected {expected:#x} from the last write before it")
            following = sum(1 for time, t in arrivals[before + len(order):] if t.ttype == MWR
                            and time <= max(departures.values()))
            self.logger.info("round %d: %d writes before, %d after (%d before the last completion), latencies in "
                             "ready cycles %s", round_, before, after, following, latencies)
            check(following > 0, f"round {round_}: no write reached the engine while the reads waited")
            late = [(index, latency) for index, latency in enumerate(latencies) if latency > self.bound]
            check(not late, f"round {round_}: reads (index, ready cycles to the completion) {late} exceed the "
                            f"bound of {self.bound}; all {latencies}")
        for entry in entries:
            get(tb, entry.key, expect=expect_current(tb, entry.key))
        await tb.drain()
