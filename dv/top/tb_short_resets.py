# Top-level tests of the shortest reset

import cocotb
import pyuvm
from cocotb.triggers import Timer

from dv.common.tlp import CAS, CPL, CPLD, MRD, MWR
from dv.top.env import TestbenchError
from dv.top.tb_base import check, expect_current, get, multi_get, populate, put, random_bytes, report_model
from dv.top.tb_edges import EdgeProbe, after_drive, host_traffic, offered, quiet_host_read, reset_findings
from dv.top.tb_link import MINIMUM_RESET
from dv.top.tb_resets import CREDIT_NAMES, ResetFirstCycleBase

MASK = 0xFFFFFFFF
# Completion timeout before the resets, so that the host read after them shows the reset value
CPL_TIMEOUT = 20000


class ResetProbe(EdgeProbe):
    """The edge probe with the link core's credit inputs as well."""

    def __init__(self, tb):
        super().__init__(tb)
        self.handles.update({"in_" + name: getattr(tb.dut, "pcie_tx_cred_" + name) for name in CREDIT_NAMES})


def stray_requests(tb, since, buckets):
    """Engine reads, CAS and writes from cycle since that touch no bucket of the given set and no object
    linked from one."""
    image = tb.tables[0]
    end = image.base + (64 << image.geom)
    stray = []
    for tlp in tb.fabric.sent:
        if tlp.time < since or tlp.ttype not in (MRD, CAS, MWR):
            continue
        if image.base <= tlp.addr < end:
            if tlp.addr & ~63 in buckets:
                continue
        else:
            obj = tb.checker._object_at(tlp.addr)
            if obj is not None and obj.bucket_addr in buckets:
                continue
        stray.append(tlp)
    return stray


class ShortResetBase(ResetFirstCycleBase):
    """Traffic on one set of keys, resets of exactly two cycles, then traffic on another set of keys whose
    buckets the first set does not use, so that every engine request after the resets can be told apart."""

    async def setup(self, tb):
        image = tb.add_table(0, self.geom, 512)
        entries = populate(tb, image, 128, value_len=lambda i: (64, 300, 472)[i % 3])
        self.before = entries[:48]
        used = {entry.bucket_addr for entry in self.before}
        self.after = [entry for entry in entries[48:] if entry.bucket_addr not in used]
        await tb.configure(CPL_TIMEOUT=CPL_TIMEOUT)
        self.probe = ResetProbe(tb)
        self.findings = []
        self.release = None

    def start_traffic(self, tb):
        """GETs, PUTs and a MULTI_GET on the first set of keys, one every 40 cycles, and host register writes
        and reads. Engine reads are served up to 1500 cycles late, so that completions stay in flight."""
        rng = tb.rng
        tb.fabric.add_read_hook(lambda tlp, now: {"delay": rng.randrange(0, 1500)} if tlp.ttype == MRD else None)
        keys = list(self.before)
        rng.shuffle(keys)
        for index, entry in enumerate(keys[:32]):
            when = tb.now + 40 * index
            if index % 5 == 2:
                put(tb, entry.key, random_bytes(rng, rng.randint(0, 64 * entry.lines - 40)), not_before=when)
            else:
                get(tb, entry.key, not_before=when)
            if index == 4:
                self.batch = multi_get(tb, [other.key for other in keys[32:40]], not_before=when)
        state = {"stop": False}
        state["task"] = cocotb.start_soon(host_traffic(tb, state))
        return state

    async def mid_traffic(self, tb):
        """Wait until requests are answered and reads are outstanding."""
        await tb.wait_for(lambda: tb.model.responses >= 8 and len(tb.fabric.pending) >= 8, 10000,
                          "8 requests answered and 8 reads outstanding")
        tb.fabric.read_hooks.clear()

    async def completion_offered(self, tb):
        """Return in a cycle in which the link core offers a read completion beat."""
        await offered(tb, self.probe, lambda tlp, read, index: read is not None and tlp.ttype == CPLD, 6000,
                      "read completion")
        answered = sum(record.response is not None for record in self.batch)
        self.logger.info("%d requests answered, %d of the batch, %d reads outstanding", tb.model.responses,
                         answered, len(tb.fabric.pending))

    async def short_reset(self, tb, queue=None, offer_first=False, host_read=False):
        """Hold rst_n low for exactly two cycles from this cycle on, with requests queued while it is low so
        that the first is offered in the first cycle after it. Returns the row of its first cycle, the queued
        requests and the task of a host read of CPL_TIMEOUT."""
        start = self.probe.next_row
        resetting = cocotb.start_soon(tb.reset(cycles=MINIMUM_RESET, drive_at_release=True,
                                               offer_first=offer_first))
        await after_drive(tb)
        records = queue() if queue else []
        read = cocotb.start_soon(tb.mmio_read(tb.k.REG_CPL_TIMEOUT)) if host_read else None
        await resetting
        self.release = tb.now
        return start, records, read

    async def judge(self, tb, start, what):
        """Every ready, valid and credit output in both reset cycles and the first cycle after, and the
        request frame and link credits offered in that first cycle."""
        while self.probe.next_row <= start + MINIMUM_RESET:
            await after_drive(tb)
        rows = self.probe.rows
        levels = [row["rst_n"] for row in rows[start - 1:start + MINIMUM_RESET + 1]]
        check(levels == [1] + [0] * MINIMUM_RESET + [1],
              f"{what}: rst_n {levels} from the cycle before reset, expected exactly {MINIMUM_RESET} cycles low")
        window = rows[start:start + MINIMUM_RESET + 1]
        found = reset_findings(window, what)
        for text in found:
            self.logger.error("%s", text)
        self.findings += found
        first = window[-1]
        credits = {name: first["in_" + name] for name in CREDIT_NAMES}
        check(first["mac_valid"] == 1, f"{what}: no request beat offered in the first cycle after reset")
        check(credits == tb.cfg.fabric.credits,
              f"{what}: link credits {credits} in the first cycle after reset, expected {tb.cfg.fabric.credits}")
        self.logger.info("%s: rst_n low in rows %d and %d, %d outputs high there and in the first cycle after",
                         what, start, start + 1, len(found))
        return window

    def first_host_read(self, start, what):
        """The host read is on the receive stream in the cycle after the engine's first non-posted credit."""
        rows = self.probe.rows
        first = start + MINIMUM_RESET
        announced = next((i for i in range(first, len(rows) - 1) if rows[i]["cred_nph"]), None)
        check(announced is not None, f"{what}: engine released no non-posted header credit")
        row = rows[announced + 1]
        check(row["rx_valid"] and row["rx_sop"] and row["rx_type"] == MRD,
              f"{what}: host read not on the receive stream in the cycle after the first non-posted credit")
        self.logger.info("%s: first non-posted credit %d cycles after reset, host read in the next cycle", what,
                         announced - first + 1)

    async def serve_after(self, tb, start, records, host_read, what):
        """The first requests after reset, then GETs, a PUT and a MULTI_GET, answered as the model says, with
        no engine request for an earlier request and the engine's full receive credits."""
        k = tb.k
        lost = [r for r in tb.model.records.values() if r.fate == "lost" and r.response is None]
        await self.after_reset(tb, records, host_read)
        self.first_host_read(start, what)

        used = {record_entry.key for _, record_entry in records}
        rest = [entry for entry in self.after if entry.key not in used]
        gets = [get(tb, entry.key, expect=expect_current(tb, entry.key)) for entry in rest[:12]]
        target = rest[12]
        value = random_bytes(tb.rng, tb.rng.randint(1, 64 * target.lines - 40))
        version = (tb.tables[0].read_object(target.key)["version"] + 2) & MASK
        written = put(tb, target.key, value, expect={"status": k.ST_OK, "version": version})
        keys = [entry.key for entry in rest[13:19]]
        batch = multi_get(tb, keys, expect=[expect_current(tb, key) for key in keys])
        await tb.drain()
        reread = get(tb, target.key, expect={"status": k.ST_OK, "value": value, "version": version})
        await tb.drain()
        report_model(tb)
        answered = gets + [written, reread] + list(batch)
        statuses = [r.response.status if r.response else None for r in answered]
        check(all(status == k.ST_OK for status in statuses), f"{what}: requests after reset answered {statuses}")

        stray = stray_requests(tb, self.release, {entry.bucket_addr for entry in self.after})
        check(not stray, f"{what}: {len(stray)} engine requests after reset outside the buckets of the requests "
                         f"sent after it, first {stray[:3]}")
        link = tb.env.pcie
        check(link.engine_credit == link.engine_credit_max,
              f"{what}: engine receive credits {link.engine_credit} after reset and drain, expected "
              f"{link.engine_credit_max}")
        self.logger.info("%s: %d requests in flight at reset unanswered, %d requests after it answered OK, %d "
                         "engine TLPs after it, receive credits %s", what, len(lost),
                         len(answered) + len(records), sum(1 for t in tb.fabric.sent if t.time >= self.release),
                         link.engine_credit)

    def finish(self):
        check(not self.findings, f"{len(self.findings)} cycles with outputs high:\n" + "\n".join(self.findings))


@pyuvm.test()
class ShortResetMidTraffic(ShortResetBase):
    """A reset of exactly two cycles under GETs, PUTs, a MULTI_GET and host register traffic, with read
    completions in flight and one offered in its first cycle. A GET offered in the first cycle after reset
    and the traffic after it are served, and nothing from before the reset is answered or continued."""

    seed = 1371

    async def scenario(self, tb):
        await self.setup(tb)
        state = self.start_traffic(tb)
        await self.mid_traffic(tb)
        await self.completion_offered(tb)
        state["stop"] = True
        pending = len(tb.fabric.pending)
        hosts = len(tb.host.mmio_requests)
        target = self.after[0]
        start, records, host_read = await self.short_reset(tb, lambda: [(get(tb, target.key), target)],
                                                           offer_first=True, host_read=True)
        what = "reset mid-traffic"
        self.logger.info("%s: %d reads and %d host reads outstanding", what, pending, hosts)
        window = await self.judge(tb, start, what)
        check(window[0]["rx_valid"] == 1 and window[0]["rx_type"] == CPLD,
              f"{what}: no read completion offered in the first cycle of reset: {window[0]}")
        await self.serve_after(tb, start, records, host_read, what)
        await state["task"]
        self.finish()


class ShortResetsApart(ShortResetBase):
    """Two resets of exactly two cycles, gap cycles apart, under traffic. A GET and a host read started in the
    first are dropped by the second, and a MULTI_GET offered in the first cycle after the second is served."""

    gap = 1

    async def scenario(self, tb):
        k = tb.k
        await self.setup(tb)
        state = self.start_traffic(tb)
        await self.mid_traffic(tb)
        await self.completion_offered(tb)
        state["stop"] = True
        early = self.after[0]
        first, dropped, _ = await self.short_reset(tb, lambda: [get(tb, early.key)])
        early_read = cocotb.start_soon(quiet_host_read(tb, k.REG_ID))
        await tb.cycles(self.gap)
        await Timer(1, "ns")
        chosen = self.after[1:9]
        second, records, host_read = await self.short_reset(
            tb, lambda: list(zip(multi_get(tb, [entry.key for entry in chosen]), chosen)), host_read=True)
        check(second == first + MINIMUM_RESET + self.gap, f"second reset starts in row {second}, expected "
                                                          f"{first + MINIMUM_RESET + self.gap}")
        await self.judge(tb, first, f"first reset, {self.gap} cycles before the second")
        what = f"second reset, {self.gap} cycles after the first"
        await self.judge(tb, second, what)
        await self.serve_after(tb, second, records, host_read, what)
        check(dropped[0].response is None, f"{what}: GET offered after the first reset answered")
        check(await early_read is None, f"{what}: host read issued after the first reset answered")
        await state["task"]
        self.finish()


@pyuvm.test()
class ShortResetsGap1(ShortResetsApart):
    seed = 1372
    gap = 1


@pyuvm.test()
class ShortResetsGap2(ShortResetsApart):
    seed = 1373
    gap = 2


@pyuvm.test()
class ShortResetsGap3(ShortResetsApart):
    seed = 1374
    gap = 3


# Receive stream and TLP types of each kind of beat
BEATS = {"receive beat": ("mac", ()), "completion beat": ("rx", (CPL, CPLD)), "host request": ("rx", (MRD, MWR))}


class ShortResetAfterBeat(ShortResetBase):
    """A reset of exactly two cycles whose first cycle follows a cycle in which the engine took a beat of
    the kind, with the next beat of that stream offered in the first cycle of reset. A PUT offered in the
    first cycle after reset and the traffic after it are served."""

    kind = "receive beat"

    def config(self):
        cfg = super().config()
        cfg.mac_rx_gap = 0.0
        return cfg

    def taking(self, tb):
        """The engine takes a beat of the kind in this cycle."""
        stream, types = BEATS[self.kind]
        if stream == "mac":
            return tb.env.mac_rx.tvalid.value == 1 and int(tb.dut.mac_rx_tready.value) == 1
        link = tb.env.pcie
        if link.rx_current is None or not link.rx["valid"].value or not int(tb.dut.pcie_rx_ready.value):
            return False
        tlp, read = link.rx_current
        return (read is not None) == (self.kind == "completion beat") and tlp.ttype in types

    def offering(self, tb):
        return tb.env.mac_rx.tvalid.value == 1 if BEATS[self.kind][0] == "mac" else tb.env.pcie.rx["valid"].value

    async def after_taken(self, tb, limit=6000):
        """Return in the cycle after one in which the engine took a beat of the kind, once the agents have
        driven it, and only if the stream offers another beat in it."""
        taken = False
        for _ in range(limit):
            await after_drive(tb)
            if taken and self.offering(tb):
                return
            taken = self.taking(tb)
        raise TestbenchError(f"the engine took no {self.kind} followed by another within {limit} cycles")

    async def scenario(self, tb):
        await self.setup(tb)
        state = self.start_traffic(tb)
        await self.mid_traffic(tb)

        # Keep the receive stream busy while the beat is looked for
        for entry in self.before[40:]:
            get(tb, entry.key)
        await self.after_taken(tb)
        state["stop"] = True
        target = self.after[0]
        start, records, host_read = await self.short_reset(
            tb, lambda: [(put(tb, target.key, random_bytes(tb.rng, 64 * target.lines - 40)), target)],
            offer_first=True, host_read=True)
        what = f"reset after a {self.kind}"
        window = await self.judge(tb, start, what)
        before = self.probe.rows[start - 1]
        stream, types = BEATS[self.kind]
        valid, ready = stream + "_valid", stream + "_ready"
        check(before[valid] and before[ready] and (not types or before["rx_type"] in types),
              f"{what}: no {self.kind} taken in the cycle before reset: {before}")
        check(window[0][valid], f"{what}: no beat offered in the first cycle of reset: {window[0]}")
        self.logger.info("%s: beat taken in row %d, the next offered in row %d, the first of reset", what,
                         start - 1, start)
        await self.serve_after(tb, start, records, host_read, what)
        await state["task"]
        self.finish()


@pyuvm.test()
class ShortResetAfterReceiveBeat(ShortResetAfterBeat):
    seed = 1375
    kind = "receive beat"


@pyuvm.test()
class ShortResetAfterCompletionBeat(ShortResetAfterBeat):
    seed = 1376
    kind = "completion beat"


@pyuvm.test()
class ShortResetAfterHostRequest(ShortResetAfterBeat):
    seed = 1377
    kind = "host request"
