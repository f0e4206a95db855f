# Top-level tests of batch snapshots, reset edges and cache copies

import cocotb
import pyuvm
from cocotb.triggers import RisingEdge, Timer

from dv.common.crc32c import key_hash
from dv.common.frames import FLAG_IF_VERSION, OP_DELETE, OP_PUT
from dv.common.hostmem import LINE
from dv.common.tlp import CAS, CPLD, MRD, MWR
from dv.top.env import TestbenchError
from dv.top.tb_base import (UkvBase, check, expect_current, get, make_key, multi_get, populate, random_bytes,
                            report_model, table_register)
from dv.top.tb_cache import cache_keys
from dv.top.tb_multiget_rx import AdmissionWatch
from dv.top.tb_resets import ResetFirstCycleBase, repair_odd_versions, reset_with_first_cycle

MASK = 0xFFFFFFFF


async def counters(tb, names):
    values = await tb.read_stats(["STAT_" + name for name in names])
    return {name[5:]: value for name, value in values.items()}


async def check_rise(tb, before, wanted, what):
    after = await counters(tb, list(wanted))
    seen = {name: after[name] - before[name] for name in wanted}
    tb.log.info("%s: counters rose by %s", what, seen)
    check(seen == wanted, f"{what}: counters rose by {seen}, expected {wanted}")


def status_names(tb, records):
    names = tb.k.STATUS_NAMES
    return [names.get(r.response.status, r.response.status).replace("ST_", "") if r.response else "none"
            for r in records]


# batch snapshot of GEOMETRY

SNAPSHOT_GEOM = 4
LIVE_GEOM = 6
# Table 1 reads stay at the host this long unless released, far inside the completion timeout
HOLD = 100000


def snapshot_groups(sizes, start):
    """Keys in groups of the given sizes, each group in one bucket of the snapshot geometry with its own
    signatures there, and every key in another bucket under the live geometry."""
    small = (1 << SNAPSHOT_GEOM) - 1
    large = (1 << LIVE_GEOM) - 1
    found = {}
    chosen = [None] * len(sizes)
    used = set()
    index = start
    while None in chosen:
        key = make_key(index)
        index += 1
        value = key_hash(key)
        bucket = value & small
        if value & large == bucket or bucket in used:
            continue
        group = found.setdefault(bucket, [])
        if any(value >> 16 == key_hash(other) >> 16 for other in group):
            continue
        group.append(key)
        for position, size in enumerate(sizes):
            if chosen[position] is None and len(group) == size:
                chosen[position] = list(group)
                used.add(bucket)
                break
    return chosen


@pyuvm.test()
class BatchGeometrySnapshot(UkvBase):
    """124 GETs of table 1 hold their bucket reads at the host, so a MULTI_GET of eight present keys of
    table 6 (GEOMETRY 4) is checked and waits for contexts. GEOMETRY of table 6 is then written to 6 and
    the held reads are released. Every bucket read of the batch goes to a bucket of geometry 4, one per
    group, and every key answers OK."""

    seed = 1361

    def config(self):
        cfg = super().config()
        cfg.mac_rx_gap = 0.0
        cfg.pcie_tx_ready = 1.0
        cfg.fabric.credit_withhold_probability = 0.0
        return cfg

    async def scenario(self, tb):
        k = tb.k
        filler_table = tb.add_table(1, 8, 128, req_id=0x0201)
        fillers = [filler_table.insert(make_key(9000 + i), random_bytes(tb.rng, 64),
                                       version=tb.rng.randrange(0, 1 << 30) * 2).key for i in range(16)]

        # Objects lie above every bucket of the live geometry, so those buckets stay empty
        base = filler_table.base + 0x500000
        image = tb.add_table(6, SNAPSHOT_GEOM, 128, req_id=0x0206, base=base, object_base=base + (LINE << LIVE_GEOM))
        groups = snapshot_groups([3, 2, 1, 1, 1], 20000)
        order = [groups[0][0], groups[1][0], groups[2][0], groups[0][1], groups[3][0], groups[1][1], groups[4][0],
                 groups[0][2]]
        for key in order:
            image.insert(key, random_bytes(tb.rng, 64), version=tb.rng.randrange(0, 1 << 30) * 2)
        await tb.configure()
        tb.batch_checker.exact = True
        snapshot_buckets = [image.bucket_addr(key) for key in order]
        live_buckets = [base + LINE * (key_hash(key) & ((1 << LIVE_GEOM) - 1)) for key in order]
        self.logger.info("batch keys: buckets %s under geometry %d, %s under geometry %d",
                         [hex(a) for a in snapshot_buckets], SNAPSHOT_GEOM, [hex(a) for a in live_buckets], LIVE_GEOM)

        # Hold the bucket reads of table 1 until released
        held = {}

        def hold_table1(tlp, now):
            if tlp.ttype == MRD and filler_table.base <= tlp.addr < filler_table.object_base:
                held[id(tlp)] = now
                return {"serve_at": now + HOLD}
            return None
        tb.fabric.add_read_hook(hold_table1)
        busy = k.NUM_CTX - 4
        filling = [get(tb, fillers[i % 16], table=1, expect=expect_current(tb, fillers[i % 16], 1))
                   for i in range(busy)]
        await tb.wait_for(lambda: len(held) >= busy, 4000, f"{busy} GETs of table 1 holding their reads")
        await tb.cycles(50)
        check(len(held) == busy and not any(r.response for r in filling),
              f"{len(held)} table 1 reads held, {sum(1 for r in filling if r.response)} GETs answered")
        self.logger.info("%d contexts hold GETs of table 1 at cycle %d", busy, tb.now)

        # The batch is checked and waits for contexts
        before = await counters(tb, ("RESP_OK", "RESP_NOT_FOUND", "BUCKET_SHARED", "MGET_KEYS"))
        mark = len(tb.fabric.sent)
        batch = multi_get(tb, order, table=6, expect=[expect_current(tb, key, 6) for key in order])
        await tb.wait_for(lambda: batch[0].sent is not None, 2000, "batch received")
        await tb.cycles(40)

        def table6_reads():
            return [t for t in tb.fabric.sent[mark:] if t.ttype == MRD and base <= t.addr < image.object_base]
        check(not any(r.response for r in batch) and not table6_reads(),
              f"batch answered {status_names(tb, batch)} or read {table6_reads()} with four contexts free")
        waiting = await tb.read_reg(table_register(k, 6, "INFLIGHT"))
        check(waiting == 8, f"INFLIGHT of table 6 is {waiting} while the batch waits, expected 8")

        # Rewrite GEOMETRY while the batch waits, and read it back so the write has been applied
        geometry = table_register(k, 6, "GEOMETRY")
        await tb.write_reg(geometry, LIVE_GEOM)
        seen = await tb.read_reg(geometry)
        written = tb.now
        check(seen == LIVE_GEOM, f"GEOMETRY of table 6 reads {seen} after the write of {LIVE_GEOM}")
        check(not any(r.response for r in batch) and not table6_reads(),
              f"batch went on before the held reads were released: {status_names(tb, batch)}")
        self.logger.info("GEOMETRY of table 6 reads %d at cycle %d with the batch still waiting", seen, written)

        # Release the held reads
        released = tb.fabric.release_held(lambda tlp: id(tlp) in held, tb.now + 1)
        check(len(released) == busy, f"{len(released)} held reads released, expected {busy}")
        await tb.wait_for(lambda: all(r.response for r in batch + filling), 20000, "batch and GETs answered")
        await tb.drain()

        reads = table6_reads()
        self.logger.info("batch answered %s; table 6 bucket reads %s at cycles %s", status_names(tb, batch),
                         [hex(t.addr) for t in reads], [t.time for t in reads])
        wanted = sorted(set(snapshot_buckets))
        check(sorted(t.addr for t in reads) == wanted,
              f"bucket reads of the batch {[hex(t.addr) for t in reads]}, expected one of each bucket of "
              f"geometry {SNAPSHOT_GEOM} {[hex(a) for a in wanted]}")
        check(all(t.time > written for t in reads), "a bucket read of the batch left before the GEOMETRY write")
        check(status_names(tb, batch) == ["OK"] * 8, f"batch answered {status_names(tb, batch)}, expected OK")
        check([r.response.index for r in batch] == list(range(8)), "batch answers carry the wrong indices")
        report_model(tb)
        await check_rise(tb, before, {"RESP_OK": 8 + busy, "RESP_NOT_FOUND": 0, "BUCKET_SHARED": 8 - len(wanted),
                                      "MGET_KEYS": 8}, "batch and GETs of table 1")


# reset edges of the PCIe receive port

CREDITS = ("ph", "pd", "nph", "npd")
# Outputs that reset holds low, besides the receive ready
HELD_LOW = ("rx_ready", "mac_ready", "tx_valid", "mac_tx_valid") + tuple("cred_" + name for name in CREDITS)


class EdgeProbe:
    """Samples rst_n, the receive stream and the outputs that reset holds low at every edge, also in reset,
    where the cycle loop runs no agent. Row i is the cycle that ends at the probe's (i + 1)-th edge."""

    def __init__(self, tb):
        dut = tb.dut
        self.handles = {"rst_n": dut.rst_n, "rx_valid": dut.pcie_rx_valid, "rx_sop": dut.pcie_rx_sop,
                        "rx_eop": dut.pcie_rx_eop, "rx_type": dut.pcie_rx_type, "rx_len": dut.pcie_rx_len,
                        "rx_ready": dut.pcie_rx_ready, "mac_valid": dut.mac_rx_tvalid,
                        "mac_ready": dut.mac_rx_tready, "tx_valid": dut.pcie_tx_valid,
                        "mac_tx_valid": dut.mac_tx_tvalid}
        self.handles.update({"cred_" + name: getattr(dut, "pcie_rx_cred_" + name) for name in CREDITS})
        self.clk = dut.clk
        self.rows = []
        cocotb.start_soon(self.run())

    async def run(self):
        edge = RisingEdge(self.clk)
        while True:
            await edge
            self.rows.append({name: int(handle.value) for name, handle in self.handles.items()})

    @property
    def next_row(self):
        return len(self.rows)

    def window(self, start):
        """Rows of one reset, from its first cycle with rst_n low to the first cycle after rst_n rises."""
        end = start
        while self.rows[end]["rst_n"] == 0:
            end += 1
        return self.rows[start:end + 1]


async def after_drive(tb):
    """Wait for the next edge and for the agents to drive it."""
    await RisingEdge(tb.dut.clk)
    await Timer(1, "ns")


async def offered(tb, probe, match, limit, what):
    """Wait until the link core offers a beat that match picks, and return the row of that cycle."""
    link = tb.env.pcie
    for _ in range(limit):
        await after_drive(tb)
        current = link.rx_current
        if current is not None and link.rx["valid"].value and match(current[0], current[1], link.rx_index):
            return probe.next_row
    raise TestbenchError(f"the link core offered no {what} within {limit} cycles")


def reset_findings(window, what):
    """Outputs high in a reset window, which the specification holds low."""
    findings = []
    for position, row in enumerate(window):
        cycle = f"cycle {position + 1} of reset" if row["rst_n"] == 0 else "first cycle after reset"
        high = {name: row[name] for name in HELD_LOW if row[name]}
        if high:
            findings.append(f"{what}: {high} in the {cycle}")
    return findings


async def host_traffic(tb, state):
    """Host register writes, each read back, until state["stop"]; a reset ends a read without completion."""
    count = 0
    while not state["stop"]:
        value = tb.rng.getrandbits(32)
        epoch = tb.fabric.reset_epoch
        try:
            await tb.write_reg(tb.k.REG_MSI_DATA, value)
            seen = await tb.read_reg(tb.k.REG_MSI_DATA, timeout=3000)
        except TestbenchError:
            break
        if epoch == tb.fabric.reset_epoch:
            check(seen == value, f"MSI_DATA reads {seen:#x} after the write of {value:#x}")
            count += 1
    state["done"] = count


async def quiet_host_read(tb, offset):
    """A host read that a reset may leave without completion."""
    try:
        return await tb.read_reg(offset, timeout=3000)
    except TestbenchError:
        return None


class ResetEdgeBase(ResetFirstCycleBase):
    def config(self):
        cfg = super().config()
        cfg.pcie_tx_ready = 1.0
        cfg.fabric.credit_withhold_probability = 0.0
        return cfg

    async def setup(self, tb):
        self.image = tb.add_table(0, self.geom, 256)
        self.entries = populate(tb, self.image, 64, value_len=lambda i: [64, 300][i % 2])
        await tb.configure()
        self.probe = EdgeProbe(tb)
        self.findings = []

    def start_traffic(self, tb, gets=48):
        state = {"stop": False}
        state["task"] = cocotb.start_soon(host_traffic(tb, state))
        for entry in self.entries[:gets]:
            get(tb, entry.key)
        return state

    async def judge(self, tb, start, what):
        await tb.cycles(4)
        window = self.probe.window(start)
        check(window[0]["rst_n"] == 0 and self.probe.rows[start - 1]["rst_n"] == 1,
              f"{what}: row {start} is not the first cycle of reset")
        found = reset_findings(window, what)
        self.findings += found
        for text in found:
            self.logger.error("%s", text)
        self.logger.info("%s: %d cycles of reset and the first after it sampled, %d with an output high", what,
                         len(window), len(found))
        return window

    async def resume(self, tb, what, state=None):
        """Requests lost at the reset get no answer, and traffic after it is served."""
        k = tb.k
        if state is not None:
            state["stop"] = True
            await state["task"]
        tb.expect_no_response_for_lost()
        await repair_odd_versions(tb)
        await tb.configure()
        value = tb.rng.getrandbits(32)
        await tb.write_reg(k.REG_MSI_DATA, value)
        check(await tb.read_reg(k.REG_MSI_DATA) == value, f"after {what}: MSI_DATA does not read back its write")
        records = [get(tb, entry.key, expect=expect_current(tb, entry.key)) for entry in self.entries[:24]]
        await tb.drain()
        report_model(tb)
        check(all(r.response and r.response.status == k.ST_OK for r in records),
              f"after {what}: GETs answered {status_names(tb, records)}")
        self.logger.info("after %s: host write and read and %d GETs served", what, len(records))

    def finish(self):
        check(not self.findings, f"{len(self.findings)} reset cycles with outputs high:\n" + "\n".join(self.findings))


@pyuvm.test()
class ResetEdgeBeats(ResetEdgeBase):
    """Under GETs, host register writes and reads, rst_n falls while the link core offers a read
    completion, the first beat of a host request, and the second beat of a two-beat host write. In every
    cycle with rst_n low and in the first cycle after it rises pcie_rx_ready and every receive credit
    release are low. A request frame and the link's credits in the first cycle after a last reset are then
    served."""

    seed = 1362

    async def scenario(self, tb):
        k = tb.k
        await self.setup(tb)

        cases = [
            ("a read completion", lambda tlp, read, index: read is not None and tlp.ttype == CPLD, CPLD),
            ("the first beat of a host request", lambda tlp, read, index: read is None and index == 0, None),
        ]
        for what, match, kind in cases:
            state = self.start_traffic(tb)
            await tb.wait_for(lambda: len(tb.fabric.pending) >= 16, 4000, "16 reads outstanding")
            row = await offered(tb, self.probe, match, 4000, what)
            pending = len(tb.fabric.pending)
            await tb.reset(cycles=8, offer_first=True)
            window = await self.judge(tb, row, f"reset with {what} offered")
            first = window[0]
            check(first["rx_valid"] == 1 and (kind is None or first["rx_type"] == kind),
                  f"{what} not on the receive stream in the first cycle of reset: {first}")
            self.logger.info("reset with %s offered (type %d, sop %d) in its first cycle, %d reads pending", what,
                             first["rx_type"], first["rx_sop"], pending)
            await self.resume(tb, f"the reset with {what} offered", state)

        # A host write of 32 DW to BAR 0 takes two beats. It is unsupported, but the reset comes first.
        what = "the second beat of a two-beat host write"
        state = self.start_traffic(tb)
        await tb.wait_for(lambda: len(tb.fabric.pending) >= 16, 4000, "16 reads outstanding")
        cocotb.start_soon(tb.write_reg(0x0C0, 0, len_dw=32, data=random_bytes(tb.rng, 128)))
        row = await offered(tb, self.probe, lambda tlp, read, index: tlp.ttype == MWR and tlp.len_dw == 32
                            and index == 1, 6000, what)
        await tb.reset(cycles=8, offer_first=True)
        window = await self.judge(tb, row, f"reset with {what} offered")
        first, before = window[0], self.probe.rows[row - 1]
        check(before["rx_valid"] and before["rx_ready"] and before["rx_sop"] and before["rx_type"] == MWR
              and before["rx_len"] == 32, f"first beat of the 32-DW write not taken before the reset: {before}")
        check(first["rx_valid"] and not first["rx_sop"] and first["rx_eop"],
              f"second beat of the 32-DW write not offered in the first cycle of reset: {first}")
        await self.resume(tb, f"the reset with {what} offered", state)

        # A request frame and every credit in the first cycle after reset
        what = "the reset with a request in its first cycle after"
        target = self.entries[50]
        start = self.probe.next_row
        records, host_read = await reset_with_first_cycle(tb, lambda: [(get(tb, target.key), target)])
        begin = next(i for i in range(start, self.probe.next_row) if self.probe.rows[i]["rst_n"] == 0)
        window = await self.judge(tb, begin, what)
        check(window[-1]["mac_valid"] == 1, f"{what}: no request beat offered in the first cycle after reset")
        await self.after_reset(tb, records, host_read)
        await self.resume(tb, what)
        self.finish()


@pyuvm.test()
class ResetEdgeCredits(ResetEdgeBase):
    """The engine releases a posted credit a fixed number of cycles after it takes a host write, and a
    non-posted credit after a host read, measured three times each. rst_n then falls in exactly the cycle
    in which such a release is due. No credit is released, and pcie_rx_ready is low, in any cycle of the
    reset or the first cycle after it, and host and GET traffic is served afterwards."""

    seed = 1363

    async def release_latency(self, tb, kind):
        """Cycles from a host request taken by the engine to the release of its credits."""
        names = ("cred_ph", "cred_pd") if kind == "posted" else ("cred_nph", "cred_npd")
        samples = []
        for _ in range(3):
            await tb.drain()
            row = await self.send_request(tb, kind)
            await tb.cycles(200)
            rows = self.probe.rows
            check(rows[row]["rx_valid"] and rows[row]["rx_ready"], f"{kind} host request not taken in row {row}")
            release = next((i for i in range(row + 1, len(rows)) if any(rows[i][name] for name in names)), None)
            check(release is not None, f"no {kind} credit released within 200 cycles of the host request")
            samples.append(release - row)
        self.logger.info("%s credits released %s cycles after the host request was taken", kind, samples)
        check(len(set(samples)) == 1, f"{kind} credit release latency varies: {samples}")
        return samples[0]

    async def send_request(self, tb, kind):
        if kind == "posted":
            cocotb.start_soon(tb.write_reg(tb.k.REG_MSI_DATA, tb.rng.getrandbits(32)))
            match = lambda tlp, read, index: read is None and tlp.ttype == MWR
        else:
            cocotb.start_soon(quiet_host_read(tb, tb.k.REG_ID))
            match = lambda tlp, read, index: read is None and tlp.ttype == MRD
        return await offered(tb, self.probe, match, 2000, f"{kind} host request")

    async def scenario(self, tb):
        await self.setup(tb)
        state = self.start_traffic(tb)
        await tb.cycles(3000)
        state["stop"] = True
        await state["task"]
        self.logger.info("%d host writes read back under GET traffic", state["done"])

        for kind in ("posted", "non-posted"):
            latency = await self.release_latency(tb, kind)
            await tb.drain()
            names = ("cred_ph", "cred_pd") if kind == "posted" else ("cred_nph", "cred_npd")
            what = f"a {kind} credit release due in the first cycle of reset"
            taken = await self.send_request(tb, kind)
            due = taken + latency
            while self.probe.next_row < due:
                await after_drive(tb)
            await tb.reset(cycles=6, offer_first=True)
            await self.judge(tb, due, f"reset with {what}")
            rows = self.probe.rows
            early = [i for i in range(taken + 1, due) if any(rows[i][name] for name in names)]
            check(rows[taken]["rx_ready"] and not early,
                  f"{what}: request taken {bool(rows[taken]['rx_ready'])}, released early in rows {early}")
            self.logger.info("reset %d cycles after the %s host request was taken, when its release was due",
                             latency, kind)
            await self.resume(tb, f"the reset with {what}")
        self.finish()


# cache copies behind a conditional first line

COPY_TABLE = 5
READ_LATENCY = 30
# Cycles from the first hinted admission to the delivery of the held first line. For n keys they run from 5 to
# 5n + 6, which covers every cycle in which one of the n copies reaches the validator with no other read
# message between the first line and the copy.
FIRST_OFFSET = 5
# Kinds of round: the conditional request, a MULTI_GET or single GETs, and the number of cached keys
KINDS = [(OP_DELETE, batch, count) for batch in (False, True) for count in (1, 2, 3)] + [(OP_PUT, False, 1),
                                                                                      (OP_PUT, True, 3)]
# Cycles from the first line to a copy that every kind of round must show
COPY_GAPS = (1, 2, 3, 4)
COPY_COUNTERS = ("RESP_MISMATCH", "CACHE_HITS", "CACHE_FILLS", "CACHE_STALE", "CAS_ISSUED")


class ValidatorInputs:
    """Cycles in which the validator takes a cache copy, each with the cycles since the last read message it
    took. Sampled on the buses inside ukv_top, because the validator's input cycles cannot be seen at the
    ports."""

    def __init__(self, tb):
        self.tb = tb
        top = cocotb.top.u_top
        try:
            self.read = top.rdval_bus.valid
            self.copy = top.cacheval_bus.valid
            self.copy_ready = top.cacheval_bus.ready
            int(self.read.value)
        except (AttributeError, ValueError) as error:
            raise AssertionError(f"validator input buses not visible in the simulation: {error}") from error
        self.last_read = None
        self.taken = []
        tb.cycle_hooks.append(self.sample)

    def sample(self, now):
        if int(self.read.value):
            self.last_read = now
        if int(self.copy.value) and int(self.copy_ready.value):
            gap = now - self.last_read if self.last_read is not None else None
            self.taken.append((now, gap))
            self.tb.log.info("cycle %d: the validator takes a copy %s cycles after a read message", now, gap)

    def gaps(self, start, end):
        """Cycles since the last read message of each copy taken from start to end."""
        return {gap for now, gap in self.taken if start <= now <= end and gap is not None}


@pyuvm.test()
class CopyAfterConditionalLine(UkvBase):
    """Fixed read latency of 30 cycles, and table 5 with its cache bit set, where one to three keys are
    filled by GETs. A conditional DELETE or PUT of another key, whose object holds another even version,
    has its first-line read held at the host while GETs of the filled keys, or a MULTI_GET of them, are
    sent. The first line is delivered 5 to 5n + 6 cycles after the first hinted admission of n keys, so
    that copies reach the validator one to four input cycles after it with no read message between. Each
    round starts from a reset and fresh fills. The conditional request answers VERSION_MISMATCH with the
    object's version, every GET answers OK from the cache with one version read, nothing is written, and
    the counters agree."""

    seed = 1364

    def config(self):
        cfg = super().config()
        cfg.mac_rx_gap = 0.0
        cfg.mac_tx_ready = 1.0
        cfg.pcie_tx_ready = 1.0
        cfg.pcie_rx_gap = 0.0
        cfg.fabric.read_latency = READ_LATENCY
        cfg.fabric.read_jitter = 0
        cfg.fabric.split_probability = 0.0
        cfg.fabric.line_gap = (1, 1)
        cfg.fabric.credit_withhold_probability = 0.0
        return cfg

    async def scenario(self, tb):
        image = tb.add_table(COPY_TABLE, 8, 256, req_id=0x0505, delete=True, cache=True)
        keys = cache_keys(4, start=3000)

        # The cached objects hold the version that the conditional requests expect, one to four lines long
        version = tb.rng.randrange(0, 1 << 30) * 2
        target = image.insert(keys[0], random_bytes(tb.rng, 64), version=version)
        cached = [image.insert(key, random_bytes(tb.rng, size), version=version + 2)
                  for key, size in zip(keys[1:], (20, 150, 216))]
        self.watch = AdmissionWatch(tb)
        self.inputs = ValidatorInputs(tb)
        self.delivered = {}
        tb.delivery_hooks.append(self.on_delivery)
        await tb.configure()
        for opcode, batch, count in KINDS:
            what = (f"conditional {'DELETE' if opcode == OP_DELETE else 'PUT'} and "
                    f"{'a MULTI_GET of ' if batch else ''}{count} cached key{'s' if count > 1 else ''}")
            sweep = range(FIRST_OFFSET, 5 * count + 7)
            reached = set()
            gaps = set()
            for wanted in sweep:
                release = wanted
                for _ in range(4):
                    last = wanted == sweep[-1]
                    seen, after = await self.round(tb, target, cached[:count], opcode, batch, release, what, last)
                    reached.add(seen)
                    gaps |= after
                    if seen == wanted:
                        break
                    release += wanted - seen
            missing = sorted(set(sweep) - reached)
            check(not missing, f"{what}: the first line never arrived {missing} cycles after the first hinted "
                               f"admission")
            self.logger.info("%s: first line delivered %d to %d cycles after the admission, copies taken %s "
                             "cycles after it", what, min(reached), max(reached), sorted(gaps))
            check(set(COPY_GAPS) <= gaps, f"{what}: copies taken {sorted(gaps)} cycles after the conditional "
                                          f"request's first line, expected each of {list(COPY_GAPS)}")

    def on_delivery(self, tlp, read, now):
        if read is not None:
            self.delivered[id(read.tlp)] = now

    async def refill(self, tb, cached):
        """Reset, configure, then fill each key's cache entry and hit it once."""
        await tb.reset(cycles=4)
        await tb.configure()
        for _ in range(2):
            for entry in cached:
                get(tb, entry.key, table=COPY_TABLE, expect=expect_current(tb, entry.key, COPY_TABLE))
            await tb.drain()

    async def round(self, tb, target, cached, opcode, batch, release, what, last):
        """One conditional request behind the cached GETs. Returns the cycles from the first hinted admission
        to the delivery of the conditional request's first line, and the cycles from the last read message to
        each copy taken in the 20 cycles after that delivery. The counters are read in the last round and in
        every round with a copy one to four cycles behind the first line."""
        k = tb.k
        mem = tb.host.mem
        await self.refill(tb, cached)
        everything = [target] + list(cached)
        images = {entry.addr: mem.load(entry.addr, LINE * entry.lines) for entry in everything}
        version = mem.load32(target.addr)
        held = {}

        def hold_line(tlp, now):
            if not held and tlp.ttype == MRD and tlp.addr == target.addr and tlp.len_dw == 16:
                held["tlp"] = tlp
                return {"serve_at": now + 20000}
            return None
        tb.fabric.add_read_hook(hold_line)
        mark = len(tb.fabric.sent)
        value = random_bytes(tb.rng, 64) if opcode == OP_PUT else b""
        conditional = tb.send(tb.request(opcode, target.key, COPY_TABLE, value, flags=FLAG_IF_VERSION,
                                         expected=(version + 2) & MASK))
        conditional.expect = {"status": k.ST_MISMATCH, "version": version}
        await tb.wait_for(lambda: held, 2000, f"{what}: first-line read of the conditional request")
        keys = [entry.key for entry in cached]
        if batch:
            records = multi_get(tb, keys, table=COPY_TABLE,
                                expect=[expect_current(tb, key, COPY_TABLE) for key in keys])
        else:
            records = [get(tb, key, table=COPY_TABLE, expect=expect_current(tb, key, COPY_TABLE)) for key in keys]
        first_id = records[0].request.request_id
        await tb.wait_for(lambda: self.watch.of(first_id), 1000, f"{what}: admission of the first cached key")
        admitted = self.watch.of(first_id)[0].now
        check(tb.now < admitted + release - 1, f"{what}: admission at {admitted} seen too late to release the "
                                               f"first line {release} cycles after it")
        tb.fabric.release_held(lambda tlp: tlp is held["tlp"], admitted + release - 1)
        await tb.drain()
        tb.fabric.read_hooks.remove(hold_line)
        delivered = self.delivered.get(id(held["tlp"]))
        check(delivered is not None, f"{what}: first line of the conditional request never delivered")
        seen = delivered - admitted
        after = self.inputs.gaps(delivered, delivered + 20)
        versions = [t.time - admitted for t in tb.fabric.sent[mark:] if t.ttype == MRD and t.len_dw == 1]
        tb.log.info("%s: first line %d cycles after the admission at %d, copies taken %s cycles after it, version "
                    "reads %s cycles after the admission, answers %s", what, seen, admitted, sorted(after), versions,
                    status_names(tb, [conditional] + list(records)))

        # Answers, reads and writes at the PCIe port, host memory and counters
        report_model(tb)
        check(conditional.response.status == k.ST_MISMATCH and conditional.response.version == version,
              f"{what}: conditional request answered {status_names(tb, [conditional])} version "
              f"{conditional.response.version:#x}, expected VERSION_MISMATCH {version:#x}")
        check(all(r.response.status == k.ST_OK for r in records), f"{what}: GETs answered {status_names(tb, records)}")
        sent = tb.fabric.sent[mark:]
        writes = [t for t in sent if t.ttype in (CAS, MWR)]
        check(not writes, f"{what}: CAS or writes sent {writes}")
        reads = sorted((t.addr, t.len_dw) for t in sent if t.ttype == MRD)
        wanted = sorted([(target.bucket_addr, 16), (target.addr, 16)] + [(entry.addr, 1) for entry in cached])
        check(reads == wanted, f"{what}: reads {[(hex(a), n) for a, n in reads]}, expected "
                               f"{[(hex(a), n) for a, n in wanted]}")
        changed = [hex(addr) for addr, data in images.items() if mem.load(addr, len(data)) != data]
        check(not changed, f"{what}: objects at {changed} changed")
        if not last and not after & set(COPY_GAPS):
            return seen, after
        counted = await counters(tb, COPY_COUNTERS)
        count = len(cached)
        check(counted == {"RESP_MISMATCH": 1, "CACHE_HITS": 2 * count, "CACHE_FILLS": count, "CACHE_STALE": 0,
                          "CAS_ISSUED": 0},
              f"{what}: counters since the reset {counted}, expected one VERSION_MISMATCH, {count} fills and "
              f"{2 * count} hits, no stale attempt and no CAS")
        return seen, after
