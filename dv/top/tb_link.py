# Top-level tests of the link core freedoms, host errors and minimum reset

import struct

import cocotb
import pyuvm
from cocotbext.pcie.core.tlp import Tlp, TlpType

from dv.common.frames import ip_to_int
from dv.common.tlp import CPL, CPLD, CRS, MRD, MWR
from dv.top.env import BAR0, CLOCK_NS, HOST_ID, TestbenchError
from dv.top.tb_base import (MSI_ADDRESS, UkvBase, build_options, check, distinct_buckets, expect_current,
                            expect_model, get, populate, put, random_bytes, recovery_config, report_model)
from dv.top.tb_errors import TransientReadError
from dv.top.tb_resets import ResetFirstCycleBase, repair_odd_versions, reset_with_first_cycle

OBJECT_DW = 64


def watch_deliveries(tb):
    """Record every TLP the engine takes on the receive stream, by cycle."""
    seen = []
    delivered = tb.fabric.delivered

    def watch(tlp, read, now):
        seen.append((now, tlp, read))
        delivered(tlp, read, now)
    tb.fabric.delivered = watch
    return seen


def watch_completions(tb):
    """Record the engine's completions to host reads as (cycle, tag)."""
    seen = []
    on_engine_tlp = tb.checker.on_engine_tlp

    def watch(tlp, now):
        if tlp.ttype in (CPL, CPLD):
            seen.append((now, tlp.tag))
        on_engine_tlp(tlp, now)
    tb.checker.on_engine_tlp = watch
    return seen


def split_once(tb, entry, action):
    """Give the first object read of an entry the chosen split; later reads are served normally."""
    hits = []

    def hook(tlp, now):
        if hits or tlp.ttype != MRD or tlp.addr != entry.addr or tlp.len_dw != OBJECT_DW:
            return None
        hits.append(tlp)
        return dict(action)
    tb.fabric.add_read_hook(hook)
    return hits


# header fields on later beats

@pyuvm.test()
class HeaderNoiseGetPut(UkvBase):
    """GET and PUT traffic with random header fields on every receive beat after sop."""

    def config(self):
        cfg = super().config()
        cfg.rx_header_noise = True
        cfg.fabric.split_probability = 0.3
        return cfg

    async def scenario(self, tb):
        k = tb.k
        rng = tb.rng
        image = tb.add_table(0, self.geom, 256)
        entries = populate(tb, image, 48, value_len=lambda i: [64, 200, 300, 472][i % 4])
        await tb.configure()

        # Send the mix with a register read now and then
        gets = puts = 0
        for index in range(120):
            entry = rng.choice(entries)
            if index % 4 == 1:
                put(tb, entry.key, random_bytes(tb.rng, rng.randint(0, 64 * entry.lines - 40)),
                    expect={"status": k.ST_OK})
                puts += 1
            else:
                get(tb, entry.key, expect={"status": k.ST_OK})
                gets += 1
            if index % 30 == 29:
                check(await tb.read_reg(k.REG_ID) == k.ID_VALUE, "ID read among the traffic")
            await tb.cycles(rng.randint(0, 20))
        await tb.drain()
        report_model(tb)

        link = tb.env.pcie
        self.logger.info("%d GETs and %d PUTs answered, %d receive beats after sop with random header fields",
                         gets, puts, link.noise_beats)
        check(link.noise_beats >= 100, f"only {link.noise_beats} receive beats after sop carried random headers")
        counted = await tb.read_stats(["STAT_RESP_OK", "STAT_CPL_MALFORMED", "STAT_CPL_STALE", "STAT_CPL_ERROR",
                                       "STAT_MMIO_UNSUPP"])
        check(counted == {"STAT_RESP_OK": gets + puts, "STAT_CPL_MALFORMED": 0, "STAT_CPL_STALE": 0,
                          "STAT_CPL_ERROR": 0, "STAT_MMIO_UNSUPP": 0}, f"statistics {counted}")
        check(await tb.read_reg(k.REG_ERR_COUNT) == 0, "error logged under random header fields after sop")


# completion splits

SPLITS_ALLOWED = ([], [64], [128], [192], [64, 128], [64, 192], [128, 192], [64, 128, 192])


@pyuvm.test()
class SplitCompletionsAllowed(UkvBase):
    """Object reads of 256 bytes answered in every split at 64-byte boundaries: no malformed completion."""

    async def scenario(self, tb):
        k = tb.k
        image = tb.add_table(0, self.geom, 64)
        entries = populate(tb, image, len(SPLITS_ALLOWED), value_len=200)
        check(all(entry.lines == 4 for entry in entries), "objects are not 256 bytes")
        await tb.configure(**recovery_config(tb))
        seen = watch_deliveries(tb)
        hits = [split_once(tb, entry, {"cuts": cuts}) for entry, cuts in zip(entries, SPLITS_ALLOWED)]
        for entry in entries:
            get(tb, entry.key, expect=expect_current(tb, entry.key))
        await tb.drain()
        report_model(tb)

        # Check that each read arrived in the pieces chosen for it
        for entry, cuts, hit in zip(entries, SPLITS_ALLOWED, hits):
            check(len(hit) == 1, f"object read of {entry.addr:#x} not seen")
            pieces = [4 * tlp.len_dw for _, tlp, read in seen if read is not None and read.tlp is hit[0]]
            bounds = [0] + cuts + [256]
            wanted = [stop - start for start, stop in zip(bounds[:-1], bounds[1:])]
            check(pieces == wanted, f"object read of {entry.addr:#x} delivered as {pieces}, expected {wanted}")
        self.logger.info("object reads answered as %s", [[0] + c + [256] for c in SPLITS_ALLOWED])
        expect_model(tb, CPL_ERROR=0, CPL_TIMEOUT=0, CPL_MALFORMED=0, CPL_STALE=0, ERR_RECOVERED=0, ERR_FAILED=0)
        counted = await tb.read_stats(["STAT_RESP_OK", "STAT_CPL_MALFORMED", "STAT_CPL_STALE", "STAT_ATTEMPT_FAIL"])
        check(counted == {"STAT_RESP_OK": len(entries), "STAT_CPL_MALFORMED": 0, "STAT_CPL_STALE": 0,
                          "STAT_ATTEMPT_FAIL": 0}, f"statistics {counted}")
        await tb.check_errors()


# (name, cuts in bytes, delivery order, stale pieces after the malformed one)
SPLITS_FORBIDDEN = (("ends inside a line", [96], None, 1),
                    ("second piece ends inside a line", [64, 160], None, 1),
                    ("halves out of address order", [128], [1, 0], 1))


@pyuvm.test()
class SplitCompletionsForbidden(UkvBase):
    """Splits the specification makes malformed: logged, counted, recovered, later pieces stale."""

    async def scenario(self, tb):
        k = tb.k
        image = tb.add_table(0, self.geom, 64)
        entries = distinct_buckets(populate(tb, image, 12, value_len=200), len(SPLITS_FORBIDDEN) + 1)
        await tb.configure(**recovery_config(tb))
        stale = 0
        for entry, (name, cuts, order, late) in zip(entries, SPLITS_FORBIDDEN):
            hits = split_once(tb, entry, {"cuts": cuts, "order": order})
            record = get(tb, entry.key, expect=expect_current(tb, entry.key))
            await tb.drain()
            report_model(tb)
            check(len(hits) == 1, f"{name}: object read not seen")
            check(record.verdict == "recover", f"{name}: model verdict {record.verdict}, expected recover")
            stale += late
            self.logger.info("%s: GET answered %d after the malformed piece", name, record.response.status)
            problems = await tb.check_errors()
            check(not problems, f"{name}: error state differs from the model: {problems}")
            await tb.write_reg(k.REG_ERR_STATUS, 0x3)
        count = len(SPLITS_FORBIDDEN)
        expect_model(tb, CPL_ERROR=0, CPL_TIMEOUT=0, CPL_MALFORMED=count, CPL_STALE=stale, ERR_RECOVERED=count,
                     ERR_FAILED=0)
        get(tb, entries[-1].key, expect=expect_current(tb, entries[-1].key))
        await tb.drain()
        counted = await tb.read_stats(["STAT_RESP_OK", "STAT_RESP_ERROR", "STAT_CPL_MALFORMED", "STAT_CPL_STALE"])
        check(counted == {"STAT_RESP_OK": count + 1, "STAT_RESP_ERROR": 0, "STAT_CPL_MALFORMED": count,
                          "STAT_CPL_STALE": stale}, f"statistics {counted}")
        check(len(tb.checker.msi) == count, f"{len(tb.checker.msi)} MSI writes, expected {count}")


# completion status CRS

@pyuvm.test()
class CompletionStatusCrs(TransientReadError):
    """An object read answered with status CRS fails like any other status but SC and is recovered."""

    kind = "object"
    value_len = 200
    status = CRS
    piece = 1


# receive ready

@pyuvm.test()
class RxReadyUnderHostWrites(UkvBase):
    """Completions of whole objects arrive while the host writes a register every cycle; pcie_rx_ready
    stays high in every cycle."""

    def config(self):
        cfg = super().config()
        cfg.pcie_rx_gap = 0.0
        cfg.fabric.split_probability = 0.0
        cfg.fabric.credit_withhold_probability = 0.0
        return cfg

    async def scenario(self, tb):
        k = tb.k
        image = tb.add_table(0, self.geom, 128)
        entries = populate(tb, image, 32, value_len=472)
        await tb.configure()
        low = []
        tb.cycle_hooks.append(lambda now: low.append(now) if not int(tb.dut.pcie_rx_ready.value) else None)
        seen = watch_deliveries(tb)
        for entry in entries:
            get(tb, entry.key, expect=expect_current(tb, entry.key))

        # Write a register on every cycle, two on some, while the object reads are answered
        last = 0
        for cycle in range(1200):
            for _ in range(1 + (cycle % 5 == 0)):
                last = tb.rng.getrandbits(32)
                await tb.write_reg(k.REG_MSI_DATA, last)
            await tb.cycles(1)
        check(await tb.read_reg(k.REG_MSI_DATA) == last, "MSI_DATA does not hold the last write")
        await tb.drain()
        report_model(tb)

        writes = [now for now, tlp, read in seen if read is None and tlp.ttype == MWR]
        among = [now for now, tlp, read in seen if read is not None and writes[0] < now < writes[-1]]
        self.logger.info("%d host writes taken in cycles %d to %d, %d completions taken among them, "
                         "pcie_rx_ready low in %d cycles", len(writes), writes[0], writes[-1], len(among), len(low))
        check(len(among) >= 32, f"only {len(among)} completions arrived among the host writes")
        check(not low, f"pcie_rx_ready low outside reset in cycles {low[:10]}")


# host access errors

def mmio_info(write, bar_hit, length):
    return write << 16 | bar_hit << 10 | length


@pyuvm.test()
class MmioErrorLog(UkvBase):
    """Unsupported and ignored host accesses with MSI enabled: completion, error log, counters and MSI."""

    async def scenario(self, tb):
        k = tb.k
        put_built, ido_built, tables = build_options()
        check(k.ERR_MMIO == 5, f"package ERR_MMIO {k.ERR_MMIO}, the specification gives 5")
        msi_data = 0x3C3C0000 | tb.cfg.seed
        tb.msi_address = MSI_ADDRESS
        await tb.configure(MSI_ADDR_LO=MSI_ADDRESS & 0xFFFFFFFF, MSI_ADDR_HI=MSI_ADDRESS >> 32, MSI_DATA=msi_data,
                           MSI_CTRL=1)
        build = tables << 4 | ido_built << 1 | put_built
        msis = tb.checker.msi

        async def error_state():
            return {"ERR_STATUS": await tb.read_reg(k.REG_ERR_STATUS), "ERR_CODE": await tb.read_reg(k.REG_ERR_CODE),
                    "ERR_ADDR": await tb.read_reg(k.REG_ERR_ADDR_LO) | await tb.read_reg(k.REG_ERR_ADDR_HI) << 32,
                    "ERR_INFO": await tb.read_reg(k.REG_ERR_INFO), "ERR_COUNT": await tb.read_reg(k.REG_ERR_COUNT),
                    "MMIO_UNSUPP": await tb.read_stat(k.STAT_MMIO_UNSUPP), "MSI": len(msis)}

        async def expect_state(what, wanted, msi_count):
            if msi_count > len(msis):
                await tb.wait_for(lambda: len(msis) >= msi_count, 2000, f"MSI for the {what}")
            await tb.cycles(200)
            seen = await error_state()
            wanted = dict(wanted, MSI=msi_count)
            # Record each difference and go on, so one run shows every access
            differ = {name: (hex(seen[name]), hex(value)) for name, value in wanted.items() if seen[name] != value}
            if differ:
                tb.problem(tb.now, f"{what}: (seen, expected) {differ}")
            if any(struct.unpack("<I", tlp.payload[:4])[0] != msi_data for _, tlp in msis):
                tb.problem(tb.now, f"{what}: MSI data {[tlp.payload[:4].hex() for _, tlp in msis]}, expected "
                                   f"{msi_data:#x}")
            self.logger.info("%s: %s", what, {name: hex(value) for name, value in seen.items()})

        check(await error_state() == {"ERR_STATUS": 0, "ERR_CODE": 0, "ERR_ADDR": 0, "ERR_INFO": 0, "ERR_COUNT": 0,
                                      "MMIO_UNSUPP": 0, "MSI": 0}, "error state not clear after configuration")

        # Read 2 DW of BAR 2 at an address above 4 GB
        address = 0x40_D000_0010
        tlp = Tlp()
        tlp.fmt_type = TlpType.MEM_READ_64
        tlp.requester_id = HOST_ID
        tlp.address = address
        tlp.length = 2
        tlp.first_be = 0xF
        tlp.last_be = 0xF
        tlp.bar_hit = 1 << 2
        completions = await tb.host.rc.perform_nonposted_operation(tlp, 4000 * CLOCK_NS, "ns")
        check(len(completions) == 1 and int(completions[0].status) == 1 and not completions[0].data,
              f"2-DW read of BAR 2 answered {[(int(c.status), bytes(c.data).hex()) for c in completions]}, "
              f"expected one Cpl with status UR")
        await expect_state("2-DW read of BAR 2", {"ERR_STATUS": 1, "ERR_CODE": 5, "ERR_ADDR": address,
                                                  "ERR_INFO": mmio_info(0, 1 << 2, 2), "ERR_COUNT": 1,
                                                  "MMIO_UNSUPP": 1}, 1)

        # Write an unmapped offset of BAR 0
        await tb.write_reg(k.REG_ERR_STATUS, 0x3)
        await tb.write_reg(0x3004, 0x12345678)
        await expect_state("write to unmapped offset 0x3004", {"ERR_STATUS": 1, "ERR_CODE": 5, "ERR_ADDR": 0x3004,
                                                               "ERR_INFO": mmio_info(1, 1, 1), "ERR_COUNT": 2,
                                                               "MMIO_UNSUPP": 1}, 2)

        # Write the read-only BUILD register
        await tb.write_reg(k.REG_ERR_STATUS, 0x3)
        await tb.write_reg(0x008, 0xFFFFFFFF)
        check(await tb.read_reg(0x008) == build, "BUILD took a write")
        # The log takes the register offset of a BAR 0 access at a read-only offset
        read_only = {"ERR_STATUS": 1, "ERR_CODE": 5, "ERR_ADDR": 0x008, "ERR_INFO": mmio_info(1, 1, 1),
                     "ERR_COUNT": 3, "MMIO_UNSUPP": 1}
        await expect_state("write to read-only BUILD", read_only, 3)

        # Without a clear, a 2-DW write over IP_ADDR and UDP_PORT is dropped, counted and sets OVERFLOW
        await tb.write_reg(k.REG_IP_ADDR, 0, len_dw=2, data=bytes(range(1, 9)))
        await expect_state("2-DW write without a clear", dict(read_only, ERR_STATUS=3, ERR_COUNT=4, MMIO_UNSUPP=2),
                           3)
        kept = (await tb.read_reg(k.REG_IP_ADDR), await tb.read_reg(k.REG_UDP_PORT))
        check(kept == (ip_to_int(tb.cfg.engine.ip), tb.cfg.engine.port),
              f"IP_ADDR and UDP_PORT {kept} changed by a dropped 2-DW write")


# reset of minimum length

# Offset, name and reset value of each global register in the specification's table
GLOBAL_RESETS = ((0x000, "ID", 0x554B0103), (0x004, "CTRL", 0), (0x008, "BUILD", None), (0x00C, "CACHE_CAP", 0x00040080),
                 (0x010, "MAC_LO", 0),
                 (0x014, "MAC_HI", 0), (0x018, "IP_ADDR", 0), (0x01C, "UDP_PORT", 7000),
                 (0x020, "CPL_TIMEOUT", 262144), (0x024, "LEASE", 16384), (0x028, "BACKOFF_BASE", 32),
                 (0x02C, "BACKOFF_MAX", 4), (0x030, "RETRY_BUDGET", 4), (0x034, "ERROR_BUDGET", 2),
                 (0x038, "LIFETIME", 7340032), (0x03C, "QUARANTINE_MAX", 32), (0x040, "MSI_ADDR_LO", 0),
                 (0x044, "MSI_ADDR_HI", 0), (0x048, "MSI_DATA", 0), (0x04C, "MSI_CTRL", 0), (0x050, "ERR_STATUS", 0),
                 (0x054, "ERR_CODE", 0), (0x058, "ERR_ADDR_LO", 0), (0x05C, "ERR_ADDR_HI", 0), (0x060, "ERR_INFO", 0),
                 (0x064, "ERR_COUNT", 0))
DESCRIPTOR_FIELDS = (("BASE_LO", 0x00), ("BASE_HI", 0x04), ("GEOMETRY", 0x08), ("REQ_ID", 0x0C), ("CTRL", 0x10),
                     ("INFLIGHT", 0x14))
COUNTERS = 50
MINIMUM_RESET = 2


@pyuvm.test()
class MinimumResetValues(UkvBase):
    """A reset held for the minimum two cycles under traffic returns every register and counter to the
    value of the specification's register table."""

    async def scenario(self, tb):
        k = tb.k
        put_built, ido_built, tables = build_options()
        build = tables << 4 | ido_built << 1 | put_built

        # The package must agree with the specification's table
        for offset, name, value in GLOBAL_RESETS:
            check(getattr(k, "REG_" + name) == offset, f"package offset of {name} differs from {offset:#x}")
            constant = getattr(k, name + "_RESET", None)
            check(constant is None or constant == value, f"package reset of {name} {constant}, expected {value}")
        check(k.NUM_STATS == COUNTERS, f"package has {k.NUM_STATS} counters, expected {COUNTERS}")

        # Move every register away from its reset value
        image = tb.add_table(0, self.geom, 256)
        entries = populate(tb, image, 64, value_len=lambda i: [64, 300][i % 2])
        await tb.configure(**recovery_config(tb, timeout=20000, lease=9000, backoff=64, RETRY_BUDGET=3,
                                             ERROR_BUDGET=5, LIFETIME=5000000, QUARANTINE_MAX=40))
        for table in range(1, 8):
            base = k.REG_TABLE_BASE + k.REG_TABLE_STRIDE * table
            for field, offset in DESCRIPTOR_FIELDS[:4]:
                await tb.write_reg(base + offset, 0x40 * table + offset + 0x1000)
            await tb.write_reg(base + 0x10, 0x16)
        await tb.write_reg(0x3008, 1)
        await tb.wait_for(lambda: tb.checker.msi, 2000, "MSI of the write to an unmapped offset")
        before = {name: await tb.read_reg(getattr(k, "REG_" + name)) for name in ("ERR_STATUS", "ERR_CODE",
                                                                                   "ERR_COUNT", "MSI_CTRL", "LEASE")}
        check(before == {"ERR_STATUS": 1, "ERR_CODE": 5, "ERR_COUNT": 1, "MSI_CTRL": 1, "LEASE": 9000},
              f"registers before the reset {before}")

        # Reset for the minimum time while reads are outstanding
        for entry in entries[:48]:
            get(tb, entry.key)
        await tb.wait_for(lambda: len(tb.fabric.pending) >= 24, 5000, "24 reads outstanding")
        self.logger.info("reset for %d cycles with %d reads outstanding", MINIMUM_RESET, len(tb.fabric.pending))
        await tb.reset(cycles=MINIMUM_RESET)
        tb.expect_no_response_for_lost()

        differ = []
        for offset, name, value in GLOBAL_RESETS:
            value = build if value is None else value
            seen = await tb.read_reg(offset)
            if seen != value:
                differ.append(f"{name} {seen:#x}, expected {value:#x}")
        for table in range(8):
            base = k.REG_TABLE_BASE + k.REG_TABLE_STRIDE * table
            for field, offset in DESCRIPTOR_FIELDS:
                seen = await tb.read_reg(base + offset)
                if seen:
                    differ.append(f"table {table} {field} {seen:#x}, expected 0")
        for index in range(COUNTERS):
            low = await tb.read_reg(0x400 + 8 * index)
            high = await tb.read_reg(0x400 + 8 * index + 4)
            if low or high:
                differ.append(f"counter {index} {high:#x}:{low:#010x}, expected 0")
        self.logger.info("read %d registers and %d counters after the reset", len(GLOBAL_RESETS) + 48, COUNTERS)
        check(not differ, "values after a reset of two cycles: " + "; ".join(differ))

        # The engine serves again once configured
        await repair_odd_versions(tb)
        await tb.configure()
        for entry in entries[48:56]:
            get(tb, entry.key, expect=expect_current(tb, entry.key))
        await tb.drain()
        check(await tb.read_stat(k.STAT_RESP_OK) == 8, "GETs after the reset not all counted OK")


# reset with a host read outstanding

@pyuvm.test()
class Dr4ResetHostReadFirstCycle(ResetFirstCycleBase):
    """Reset with GET reads pending and a host register read taken by the engine and not yet answered,
    and a GET on the MAC stream in the first cycle after reset."""

    async def scenario(self, tb):
        k = tb.k
        image = tb.add_table(0, self.geom, 256)
        entries = populate(tb, image, 64, value_len=lambda i: [64, 300][i % 2])
        await tb.configure()
        tb.fabric.add_read_hook(lambda tlp, now: {"delay": 3000} if tlp.ttype == MRD else None)
        for entry in entries[:40]:
            get(tb, entry.key)
        await tb.wait_for(lambda: len(tb.fabric.pending) >= 32, 8000, "32 reads outstanding")
        tb.fabric.read_hooks.clear()

        # Reset in the cycle after the engine takes a host read
        seen = watch_deliveries(tb)
        answered = watch_completions(tb)
        start = len(seen)
        waiting = cocotb.start_soon(tb.mmio_read(k.REG_LEASE, timeout=4000))
        await tb.wait_for(lambda: any(read is None and tlp.ttype == MRD for _, tlp, read in seen[start:]), 2000,
                          "host read taken by the engine")
        taken, host_tlp, _ = next(item for item in seen[start:] if item[2] is None and item[1].ttype == MRD)
        pending = len(tb.fabric.pending)
        target = entries[50]
        records, host_read = await reset_with_first_cycle(tb, lambda: [(get(tb, target.key), target)])
        self.logger.info("reset from cycle %d, the host read taken in cycle %d, %d GET reads pending", taken + 1,
                         taken, pending)
        check(pending >= 32, f"{pending} reads pending at the reset")
        check(not [time for time, tag in answered if tag == host_tlp.tag],
              "the host read was answered before the reset, so it was not outstanding")

        await self.after_reset(tb, records, host_read)
        try:
            value = await waiting
        except TestbenchError:
            value = None
        check(value is None, f"host read outstanding at the reset answered {value}")
        counted = await tb.read_stats(["STAT_RESP_OK", "STAT_CPL_STALE", "STAT_CPL_MALFORMED", "STAT_CPL_ERROR"])
        check(counted == {"STAT_RESP_OK": 1, "STAT_CPL_STALE": 0, "STAT_CPL_MALFORMED": 0, "STAT_CPL_ERROR": 0},
              f"statistics after the reset {counted}")
        for entry in entries[:8]:
            get(tb, entry.key, expect=expect_current(tb, entry.key))
        await tb.drain()
