"""Unit tests of the lock unit: retry under the held lock, the CAS pick, images, build options, CAS
timeouts from the send notice, malformed CAS completions, the request lifetime limit, the
conditional CAS loop, held lock records, DELETE releases, the end of a read-only lock record, the
count of odd CAS results behind the backoff and a reset with CASes outstanding."""

import os
import random

import cocotb
from cocotb.clock import Clock
from cocotb.handle import Deposit
from cocotb.triggers import ReadOnly, RisingEdge

from common.pkg import parse_package_fallback

NAMES, ENUMS, _ = parse_package_fallback()
OP = ENUMS["lock_op_e"]
EVT = ENUMS["lock_evt_e"]
EVT_NAME = {value: name for name, value in EVT.items()}
LINE_SHIFT = NAMES["LINE_SHIFT"]
TLP_CAS = NAMES["TLP_CAS"]
TLP_CPL = NAMES["TLP_CPL"]
TLP_CPLD = NAMES["TLP_CPLD"]
CPL_UR = ENUMS["cpl_status_e"]["CPL_UR"]
STAT = ENUMS["stat_e"]
ERR = ENUMS["err_code_e"]
ERR_NAME = {value: name for name, value in ERR.items()}
TAG_LOCK = NAMES["TAG_LOCK"]
COUNTED = ("STAT_CPL_TIMEOUT", "STAT_CPL_ERROR", "STAT_CPL_MALFORMED", "STAT_CPL_STALE", "STAT_CAS_ISSUED",
           "STAT_CAS_FAILED", "STAT_ATTEMPT_FAIL", "STAT_LEASE_EXPIRED")
# A timeout is acted on within this many cycles after it expires (interface specification, "Tags")
TIMEOUT_ACT_CYCLES = 260
NUM_SLOTS = NAMES["NUM_LOCK_SLOTS"]
CTX_W = NAMES["CTX_W"]
LINE_ADDR_W = NAMES["LINE_ADDR_W"]
MASK32 = (1 << 32) - 1
# Deadline of a command that gives none, far enough ahead never to pass in a test
FAR = 1 << 30


def past(deadline, stamp):
    """A deadline has passed when deadline - stamp is negative as a 32-bit number."""
    return ((deadline - stamp) & MASK32) >> 31 == 1


def build_options():
    put_en = int(os.environ.get("LOCK_PUT_EN", "1"))
    ido_en = int(os.environ.get("LOCK_IDO_EN", "1"))
    tables = int(os.environ.get("LOCK_TABLES", "8"))
    return put_en, ido_en, tables


class Bench:
    """Drives commands, plays the host's CAS and the write engine, and records every output."""

    def __init__(self, dut, seed=1):
        self.dut = dut
        self.rng = random.Random(seed)
        self.cycle = 0
        self.commands = []
        self.memory = {}
        self.completions = []
        self.cas_delay = 30
        self.tx_ready_prob = 1.0
        self.wr_delay = 8
        self.dones = []
        self.events = []
        self.cas_sent = []
        self.writes = []
        self.send_delay = 2
        self.hold_sends = False
        self.held = []
        self.notices = []
        self.read_notices = []
        self.answer_cas = True
        self.lost_lines = set()
        self.cpl_forms = []
        self.stats = {name: 0 for name in COUNTED}
        self.errors = []
        self.req_ids = [0x0200 + table for table in range(8)]
        self.idos = [table % 2 for table in range(8)]
        self.stamp = 0
        self.deadlines = {}
        self.active = set()
        self.last_op = {}
        self.cancel = 0
        self.cancel_seen = []
        self.discard_queue = True
        self.discards = []
        self.skips = []
        self.offered = {}
        self.holds = []
        self.script = {}

    async def start(self, lease, cpl_timeout=100000):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk, 2604, unit="ps").start())
        dut.rst_n.value = 0
        dut.lease.value = lease
        dut.cpl_timeout.value = cpl_timeout
        dut.backoff_base.value = 32
        dut.backoff_max.value = 4
        dut.table_req_id.value = sum(req_id << (16 * table) for table, req_id in enumerate(self.req_ids))
        dut.table_ido.value = sum(ido << table for table, ido in enumerate(self.idos))
        for name in ("cmd_valid", "cmd_ctx", "cmd_op", "cmd_is_put", "cmd_conditional", "cmd_delete_writes",
                     "cmd_bucket_line", "cmd_slot", "cmd_table", "cmd_line_addr", "cmd_lines",
                     "cmd_version", "cmd_deadline", "tx_ready", "sent_valid", "sent_tag", "discard_valid",
                     "discard_tag", "cpl_valid", "cpl_type", "cpl_tag", "cpl_status", "cpl_len", "cpl_byte_count",
                     "cpl_lower_addr", "cpl_value", "wr_done_valid", "wr_done_ctx", "wr_done_skipped"):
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
            self.drive()
            await ReadOnly()
            self.sample()

    def drive(self):
        dut = self.dut
        if self.commands:
            command = self.commands.pop(0)
            dut.cmd_valid.value = 1
            dut.cmd_ctx.value = command["ctx"]
            dut.cmd_op.value = OP[command["op"]]
            dut.cmd_is_put.value = command.get("is_put", 0)
            dut.cmd_conditional.value = command.get("conditional", 0)
            dut.cmd_delete_writes.value = command.get("delete_writes", 0)
            dut.cmd_bucket_line.value = command.get("bucket_line", 0)
            dut.cmd_slot.value = command.get("slot", 0)
            dut.cmd_table.value = command.get("table", 0)
            dut.cmd_line_addr.value = command.get("line", 0)
            dut.cmd_lines.value = command.get("lines", 0)
            dut.cmd_version.value = command.get("version", 0)
            dut.cmd_deadline.value = command["deadline"]
        else:
            dut.cmd_valid.value = 0
        self.drive_notice()
        self.drive_discard()
        due = [item for item in self.completions if item[0] <= self.cycle]
        if due:
            self.completions.remove(due[0])
            cpl = due[0][1]
            dut.cpl_valid.value = 1
            dut.cpl_type.value = cpl["type"]
            dut.cpl_tag.value = cpl["tag"]
            dut.cpl_status.value = cpl["status"]
            dut.cpl_len.value = cpl["len"]
            dut.cpl_byte_count.value = cpl["byte_count"]
            dut.cpl_lower_addr.value = cpl["lower_addr"]
            dut.cpl_value.value = cpl["value"]
        else:
            dut.cpl_valid.value = 0
        done = [item for item in self.dones if item[0] <= self.cycle]
        if done:
            self.dones.remove(done[0])
            dut.wr_done_valid.value = 1
            dut.wr_done_ctx.value = done[0][1]
            dut.wr_done_skipped.value = done[0][2]
        else:
            dut.wr_done_valid.value = 0
            dut.wr_done_skipped.value = 0
        dut.tx_ready.value = int(self.rng.random() < self.tx_ready_prob)

    def drive_notice(self):
        """Report one CAS, or else one memory read, as taken on the PCIe transmit stream."""
        dut = self.dut
        due = [item for item in self.notices if item[0] <= self.cycle]
        if due:
            self.notices.remove(due[0])
            cas = due[0][1]
            dut.sent_valid.value = 1
            dut.sent_tag.value = cas["tag"]
            self.host_cas(cas)
        elif self.read_notices:
            dut.sent_valid.value = 1
            dut.sent_tag.value = self.read_notices.pop(0)
        else:
            dut.sent_valid.value = 0

    def drive_discard(self):
        """Play the transmit queue: remove one held CAS whose slot is cancelled, with a notice."""
        dut = self.dut
        cancelled = [cas for cas in self.held if (self.cancel >> (cas["tag"] & (NUM_SLOTS - 1))) & 1]
        if self.discard_queue and cancelled:
            cas = cancelled[0]
            self.held.remove(cas)
            cas["discarded"] = self.cycle
            self.discards.append(cas)
            dut.discard_valid.value = 1
            dut.discard_tag.value = cas["tag"]
        else:
            dut.discard_valid.value = 0

    def host_cas(self, cas):
        """Apply a CAS in host memory as it leaves, and answer it after the CAS delay."""
        cas["sent"] = self.cycle
        line = cas["addr"] >> LINE_SHIFT
        # A host thread may have changed the version word since the last CAS
        if self.script.get(line):
            self.memory[line] = self.script[line].pop(0)
        old = self.memory.get(line, 0)
        if old == cas["compare"]:
            self.memory[line] = cas["swap"]
        cas["old"] = old
        if not self.answer_cas or line in self.lost_lines:
            return
        cpl = self.cas_completion(cas)
        if self.cpl_forms:
            cpl.update(self.cpl_forms.pop(0))
        self.completions.append((self.cycle + self.cas_delay, cpl))

    @staticmethod
    def cas_completion(cas):
        """The one well-formed completion of a CAS: a CplD of one dword and 4 bytes at the CAS address."""
        return {"type": TLP_CPLD, "tag": cas["tag"], "status": 0, "len": 1, "byte_count": 4,
                "lower_addr": cas["addr"] & 0x7F, "value": cas["old"]}

    def release_sends(self):
        for cas in self.held:
            self.notices.append((self.cycle, cas))
        self.held = []

    def sample(self):
        dut = self.dut
        self.stamp = int(dut.stamp.value)
        cancel = int(dut.cancel.value)
        if cancel & ~self.cancel:
            self.cancel_seen.append((self.cycle, cancel & ~self.cancel))
        self.cancel = cancel
        if int(dut.evt_valid.value):
            ctx, kind = int(dut.evt_ctx.value), EVT_NAME[int(dut.evt_kind.value)]
            self.events.append((self.cycle, ctx, kind, int(dut.evt_version.value)))
            if kind in ("LE_BUSY", "LE_ERROR", "LE_EXPIRED") or (
                    kind == "LE_RELEASED" and self.last_op.get(ctx) != "LK_RESTART"):
                self.active.discard(ctx)
        if int(dut.tx_valid.value):
            owner = self.owner_of({"tag": int(dut.tx_tag.value)})
            if owner is not None:
                self.offered[owner] = int(dut.tx_tag.value)
        if int(dut.tx_valid.value) and int(dut.tx_ready.value):
            data = int(dut.tx_data.value)
            cas = {"type": int(dut.tx_type.value), "addr": int(dut.tx_addr.value), "tag": int(dut.tx_tag.value),
                   "req_id": int(dut.tx_req_id.value), "ido": int(dut.tx_ido.value),
                   "compare": data & MASK32, "swap": data >> 32, "cycle": self.cycle, "stamp": self.stamp}
            owner = self.owner_of(cas)
            if owner is not None and past(self.deadlines[owner], self.stamp):
                raise AssertionError(f"CAS {cas} of context {owner} taken past its deadline "
                                     f"{self.deadlines[owner]} at stamp {self.stamp}")
            self.cas_sent.append(cas)
            if self.hold_sends:
                self.held.append(cas)
            else:
                self.notices.append((self.cycle + self.send_delay, cas))
        if int(dut.wr_valid.value):
            write = {"ctx": int(dut.wr_ctx.value), "with_image": int(dut.wr_with_image.value),
                     "with_delete": int(dut.wr_with_delete.value), "bucket_line": int(dut.wr_bucket_line.value),
                     "slot": int(dut.wr_slot.value),
                     "table": int(dut.wr_table.value), "line": int(dut.wr_line_addr.value),
                     "lines": int(dut.wr_lines.value), "version": int(dut.wr_release_version.value),
                     "deadline": int(dut.wr_deadline.value), "cycle": self.cycle}
            self.writes.append(write)
            self.memory[write["line"]] = write["version"]
            # The write engine starts an image or the DELETE writes a cycle after the command at
            # the earliest
            skipped = int((write["with_image"] or write["with_delete"]) and past(write["deadline"], self.stamp + 1))
            if skipped:
                self.skips.append(write)
            self.dones.append((self.cycle + self.wr_delay, write["ctx"], skipped))
        self.sample_holds()
        stat_inc = int(dut.stat_inc.value)
        for name in COUNTED:
            self.stats[name] += (stat_inc >> STAT[name]) & 1
        if int(dut.err_valid.value):
            self.errors.append({"cycle": self.cycle, "code": ERR_NAME[int(dut.err_code.value)],
                                "addr": int(dut.err_addr.value), "info": int(dut.err_info.value)})

    def sample_holds(self):
        """Log every change of the held lock records as (cycle, {slot: (ctx, line)})."""
        valid = int(self.dut.hold_valid.value)
        ctxs = int(self.dut.hold_ctx.value)
        lines = int(self.dut.hold_line_addr.value)
        holds = {slot: ((ctxs >> (CTX_W * slot)) & ((1 << CTX_W) - 1),
                        (lines >> (LINE_ADDR_W * slot)) & ((1 << LINE_ADDR_W) - 1))
                 for slot in range(NUM_SLOTS) if (valid >> slot) & 1}
        if not self.holds or self.holds[-1][1] != holds:
            self.holds.append((self.cycle, holds))

    def holds_at(self, cycle):
        """The held lock records in one cycle."""
        current = {}
        for when, holds in self.holds:
            if when > cycle:
                break
            current = holds
        return current

    async def wait(self, cycles):
        for _ in range(cycles):
            await RisingEdge(self.dut.clk)

    def send(self, ctx, op, **fields):
        """Queue a command. An acquire without a deadline gets one far ahead; later commands of the
        context carry the deadline of its last acquire."""
        if op == "LK_ACQUIRE" and ctx not in self.active:
            if "deadline" not in fields:
                fields["deadline"] = (self.stamp + FAR) & MASK32
            self.deadlines[ctx] = fields["deadline"]
            self.active.add(ctx)
        else:
            fields.setdefault("deadline", self.deadlines.get(ctx, 0))
        if op == "LK_FINISH":
            self.active.discard(ctx)
        self.last_op[ctx] = op
        self.commands.append(dict(ctx=ctx, op=op, **fields))

    def cas_slot(self, ctx):
        """The slot of the last CAS a context offered to the transmit queue."""
        expect(ctx in self.offered, f"context {ctx} offered no CAS")
        return self.offered[ctx] & (NUM_SLOTS - 1)

    def stamp_at(self, cycle):
        return (self.stamp - (self.cycle - cycle)) & MASK32

    def owner_of(self, cas):
        """The context that owns the CAS's slot, read from the unit."""
        slot = cas["tag"] & (NUM_SLOTS - 1)
        owner = (int(self.dut.u_lock.slot_owner.value) >> (CTX_W * slot)) & ((1 << CTX_W) - 1)
        return owner if owner in self.deadlines else None

    async def next_event(self, ctx, limit=2000):
        """Wait for the next event of one context and return (kind, version)."""
        seen = len([event for event in self.events if event[1] == ctx])
        for _ in range(limit):
            mine = [event for event in self.events if event[1] == ctx]
            if len(mine) > seen:
                return mine[seen][2], mine[seen][3]
            await RisingEdge(self.dut.clk)
        raise AssertionError(f"context {ctx} got no lock event within {limit} cycles")


def expect(condition, text):
    assert condition, text


async def acquire(bench, ctx, line, version, table=0, is_put=0):
    bench.send(ctx, "LK_ACQUIRE", line=line, version=version, table=table, is_put=is_put)
    kind, got = await bench.next_event(ctx)
    expect((kind, got) == ("LE_GRANTED", version), f"context {ctx} acquire answered {kind} {got}")


@cocotb.test()
async def retry_under_held_lock(dut):
    put_en, ido_en, tables = build_options()
    bench = Bench(dut)
    lease = 3000
    await bench.start(lease)
    ctx, line, version, table = 5, 0x123, 10, 2
    used_table = table if tables > 1 else 0
    bench.memory[line] = version

    dut._log.info("taking the lock of context %d", ctx)
    await acquire(bench, ctx, line, version, table=table)
    cas = bench.cas_sent[-1]
    expect(cas["type"] == TLP_CAS and cas["addr"] == line << LINE_SHIFT, f"CAS {cas}")
    expect((cas["compare"], cas["swap"]) == (version, version + 1), f"CAS values {cas}")
    expect(cas["tag"] >> 8 == NAMES["TAG_LOCK"], f"CAS tag {cas['tag']:#x}")
    expect(cas["req_id"] == bench.req_ids[used_table], f"CAS requester ID {cas['req_id']:#x}")
    expect(cas["ido"] == (bench.idos[used_table] if ido_en else 0), f"CAS IDO {cas['ido']}")
    granted_at = cas["cycle"]

    dut._log.info("retrying three times within the lease")
    for _ in range(3):
        bench.send(ctx, "LK_RETRY")
        kind, got = await bench.next_event(ctx)
        expect((kind, got) == ("LE_GRANTED", version), f"retry within the lease answered {kind} {got}")
    expect(not bench.writes, f"a retry within the lease wrote {bench.writes}")
    expect(len(bench.cas_sent) == 1, f"a retry sent another CAS: {bench.cas_sent}")

    dut._log.info("retrying after the lease has expired")
    await bench.wait(granted_at + lease + 10 - bench.cycle)
    bench.send(ctx, "LK_RETRY")
    kind, got = await bench.next_event(ctx)
    expect((kind, got) == ("LE_RELEASED", version + 2), f"retry after the lease answered {kind} {got}")
    expect(len(bench.writes) == 1, f"release writes {bench.writes}")
    write = bench.writes[0]
    expect(write["ctx"] == ctx and write["line"] == line and write["version"] == version + 2,
           f"release write {write}")
    expect(write["with_image"] == 0, f"the release after a retry carries an image: {write}")
    expect(write["table"] == used_table, f"release write table {write['table']}")

    dut._log.info("checking that the slot is free again")
    await bench.wait(20)
    expect(int(dut.u_lock.slot_owned.value) == 0, f"slots still owned: {int(dut.u_lock.slot_owned.value):#x}")
    await acquire(bench, ctx, line, version + 2, table=table)
    bench.send(ctx, "LK_RELEASE")
    kind, got = await bench.next_event(ctx)
    expect((kind, got) == ("LE_RELEASED", version + 4), f"final release answered {kind} {got}")


@cocotb.test()
async def put_release_image(dut):
    put_en, _, _ = build_options()
    bench = Bench(dut)
    lease = 2000
    await bench.start(lease)

    dut._log.info("releasing a PUT with its image")
    bench.memory[0x40] = 20
    await acquire(bench, 1, 0x40, 20, is_put=1)
    bench.send(1, "LK_RELEASE", lines=3)
    kind, got = await bench.next_event(1)
    expect((kind, got) == ("LE_RELEASED", 22), f"PUT release answered {kind} {got}")
    write = bench.writes[-1]
    expect(write["with_image"] == put_en and write["lines"] == (3 if put_en else 0), f"PUT release {write}")

    dut._log.info("restarting a PUT, then retrying it past the lease")
    bench.memory[0x80] = 30
    await acquire(bench, 2, 0x80, 30, is_put=1)
    granted_at = bench.cas_sent[-1]["cycle"]
    bench.send(2, "LK_RESTART")
    kind, got = await bench.next_event(2)
    expect((kind, got) == ("LE_RELEASED", 32), f"PUT restart answered {kind} {got}")
    expect(bench.writes[-1]["with_image"] == 0, f"restart release {bench.writes[-1]}")
    bench.send(2, "LK_ACQUIRE", line=0x80, version=32, is_put=1)
    kind, got = await bench.next_event(2)
    expect((kind, got) == ("LE_GRANTED", 32), f"PUT acquire after restart answered {kind} {got}")
    await bench.wait(granted_at + lease + 10 - bench.cycle)
    bench.send(2, "LK_RETRY")
    kind, got = await bench.next_event(2)
    expect((kind, got) == ("LE_RELEASED", 34), f"PUT retry after the lease answered {kind} {got}")
    expect(bench.writes[-1]["with_image"] == 0, f"expired retry release {bench.writes[-1]}")

    dut._log.info("releasing a GET, which never carries an image")
    bench.memory[0xC0] = 40
    await acquire(bench, 3, 0xC0, 40)
    bench.send(3, "LK_RELEASE", lines=2)
    kind, got = await bench.next_event(3)
    expect((kind, got) == ("LE_RELEASED", 42), f"GET release answered {kind} {got}")
    expect(bench.writes[-1]["with_image"] == 0, f"GET release {bench.writes[-1]}")


@cocotb.test()
async def cas_pick_all_slots(dut):
    _, _, tables = build_options()
    bench = Bench(dut, seed=7)
    bench.tx_ready_prob = 0.4
    bench.cas_delay = 12
    await bench.start(100000)
    contexts = list(range(3, 3 + 20))

    dut._log.info("acquiring for %d contexts at once with a stalling transmit queue", len(contexts))
    for ctx in contexts:
        line = 0x1000 + 3 * ctx
        bench.memory[line] = 2 * ctx
        bench.send(ctx, "LK_ACQUIRE", line=line, version=2 * ctx, table=ctx % 8)
    granted = []
    for _ in range(5000):
        await RisingEdge(dut.clk)
        granted = [event for event in bench.events if event[2] == "LE_GRANTED"]
        if len(granted) == NUM_SLOTS:
            break
    expect(len(granted) == NUM_SLOTS, f"{len(granted)} grants, expected {NUM_SLOTS} with every slot busy")
    for _, ctx, _, version in granted:
        expect(version == 2 * ctx, f"context {ctx} granted version {version}")
    for cas in bench.cas_sent:
        ctx = (cas["addr"] >> LINE_SHIFT) - 0x1000
        expect(ctx % 3 == 0, f"CAS address {cas['addr']:#x} belongs to no context")
        ctx //= 3
        used_table = ctx % 8 if tables > 1 else 0
        expect((cas["compare"], cas["swap"]) == (2 * ctx, 2 * ctx + 1), f"CAS of context {ctx}: {cas}")
        expect(cas["req_id"] == bench.req_ids[used_table], f"CAS of context {ctx} requester ID {cas['req_id']:#x}")
    slots = {cas["tag"] & (NUM_SLOTS - 1) for cas in bench.cas_sent}
    expect(len(slots) == NUM_SLOTS, f"CAS tags used {len(slots)} slots")

    dut._log.info("releasing them so that the waiting contexts get slots")
    for _, ctx, _, _ in granted:
        bench.send(ctx, "LK_RELEASE")
    for _ in range(5000):
        await RisingEdge(dut.clk)
        granted = [event for event in bench.events if event[2] == "LE_GRANTED"]
        if len(granted) == len(contexts):
            break
    expect(sorted(event[1] for event in granted) == contexts, f"granted contexts {[event[1] for event in granted]}")


async def wait_for_cas(bench, count, limit=500):
    for _ in range(limit):
        if len(bench.cas_sent) >= count:
            return bench.cas_sent[count - 1]
        await RisingEdge(bench.dut.clk)
    raise AssertionError(f"CAS {count} was not taken by the transmit queue within {limit} cycles")


def events_of(bench, ctx):
    return [event for event in bench.events if event[1] == ctx]


@cocotb.test()
async def cas_send_held_past_timeout(dut):
    bench = Bench(dut, seed=3)
    timeout = 200
    await bench.start(100000, cpl_timeout=timeout)
    ctx, line, version = 9, 0x2A1, 6
    bench.memory[line] = version

    dut._log.info("holding the send of a CAS for three timeouts")
    bench.hold_sends = True
    bench.send(ctx, "LK_ACQUIRE", line=line, version=version)
    cas = await wait_for_cas(bench, 1)
    # Reports of memory reads that share the tag's low bits must not start the timeout
    for high in (NAMES["TAG_READ_GEN0"], NAMES["TAG_READ_GEN1"]):
        bench.read_notices += [(high << 8) | (cas["tag"] & 0xFF)] * 4
    await bench.wait(3 * timeout)
    expect(not events_of(bench, ctx), f"an unsent CAS answered {events_of(bench, ctx)}")
    expect(not bench.errors, f"an unsent CAS reported {bench.errors}")
    expect(bench.stats["STAT_CPL_TIMEOUT"] == 0, f"statistics {bench.stats}")

    dut._log.info("sending it, the completion comes %d cycles later", bench.cas_delay)
    bench.hold_sends = False
    bench.release_sends()
    kind, got = await bench.next_event(ctx)
    expect((kind, got) == ("LE_GRANTED", version), f"held CAS answered {kind} {got}")
    granted_at = events_of(bench, ctx)[-1][0]
    expect(granted_at >= cas["sent"] + bench.cas_delay, f"granted at {granted_at} before its completion")
    expect(not bench.errors and bench.stats["STAT_CPL_TIMEOUT"] == 0,
           f"errors {bench.errors}, statistics {bench.stats}")
    bench.send(ctx, "LK_RELEASE")
    kind, got = await bench.next_event(ctx)
    expect((kind, got) == ("LE_RELEASED", version + 2), f"release answered {kind} {got}")


@cocotb.test()
async def cas_timeout_from_send(dut):
    bench = Bench(dut, seed=4)
    timeout = 300
    await bench.start(100000, cpl_timeout=timeout)
    ctx, line, version = 4, 0x300, 12
    bench.memory[line] = version

    dut._log.info("holding the send for two timeouts, then dropping the completion")
    bench.hold_sends = True
    bench.answer_cas = False
    bench.send(ctx, "LK_ACQUIRE", line=line, version=version)
    cas = await wait_for_cas(bench, 1)
    await bench.wait(2 * timeout)
    expect(not events_of(bench, ctx), f"an unsent CAS answered {events_of(bench, ctx)}")
    bench.hold_sends = False
    bench.release_sends()
    kind, got = await bench.next_event(ctx, limit=timeout + TIMEOUT_ACT_CYCLES + 50)
    answered_at = events_of(bench, ctx)[-1][0]
    sent_at = cas["sent"]
    dut._log.info("sent at cycle %d, answered %s at cycle %d", sent_at, kind, answered_at)
    expect(kind == "LE_ERROR", f"CAS without a completion answered {kind} {got}")
    expect(sent_at + timeout <= answered_at <= sent_at + timeout + TIMEOUT_ACT_CYCLES,
           f"timed out at {answered_at}, expected {timeout} to {timeout + TIMEOUT_ACT_CYCLES} cycles after "
           f"the send at {sent_at}")
    await bench.wait(20)
    expect(len(bench.errors) == 1, f"error reports {bench.errors}")
    error = bench.errors[0]
    expect((error["code"], error["addr"], error["info"]) == ("ERR_CAS_TIMEOUT", line << LINE_SHIFT, version + 1),
           f"error report {error}")
    expect(bench.stats["STAT_CPL_TIMEOUT"] == 1 and bench.stats["STAT_CPL_ERROR"] == 0,
           f"statistics {bench.stats}")
    expect(not bench.writes, f"a timed-out CAS was released: {bench.writes}")

    dut._log.info("delivering the completion late, within two timeouts of the send")
    late = Bench.cas_completion(cas)
    bench.completions.append((bench.cycle, late))
    await bench.wait(20)
    expect(bench.stats["STAT_CPL_STALE"] == 1, f"late completion not counted stale: {bench.stats}")
    expect(len(events_of(bench, ctx)) == 1 and len(bench.errors) == 1,
           f"late completion acted on: events {events_of(bench, ctx)}, errors {bench.errors}")

    dut._log.info("locking another object once the CAS is answered again")
    bench.answer_cas = True
    bench.memory[0x340] = 2
    await acquire(bench, ctx, 0x340, 2)


@cocotb.test()
async def cas_timeout_beside_other_slot(dut):
    bench = Bench(dut, seed=9)
    timeout = 3000
    await bench.start(100000, cpl_timeout=timeout)
    first, second, third = 5, 6, 7
    lines = {first: 0x600, second: 0x604, third: 0x608}
    for ctx, line in lines.items():
        bench.memory[line] = 2 * ctx

    dut._log.info("taking slots 0 and 1, the CAS of slot 1 gets no completion")
    bench.lost_lines.add(lines[second])
    bench.send(first, "LK_ACQUIRE", line=lines[first], version=2 * first, is_put=1)
    bench.send(second, "LK_ACQUIRE", line=lines[second], version=2 * second, is_put=1)
    kind, got = await bench.next_event(first)
    expect((kind, got) == ("LE_GRANTED", 2 * first), f"context {first} acquire answered {kind} {got}")
    expect((bench.cas_slot(first), bench.cas_slot(second)) == (0, 1),
           f"slots {bench.cas_slot(first)} and {bench.cas_slot(second)}, expected 0 and 1")
    lost = [cas for cas in bench.cas_sent if cas["addr"] >> LINE_SHIFT == lines[second]][0]

    dut._log.info("releasing slot 0 and sending a third CAS on it before slot 1 times out")
    bench.send(first, "LK_RELEASE", lines=2)
    kind, got = await bench.next_event(first)
    expect((kind, got) == ("LE_RELEASED", 2 * first + 2), f"context {first} release answered {kind} {got}")
    await acquire(bench, third, lines[third], 2 * third, is_put=1)
    expect(bench.cas_slot(third) == 0, f"third CAS on slot {bench.cas_slot(third)}, expected 0")

    dut._log.info("waiting for the timeout of slot 1")
    kind, got = await bench.next_event(second, limit=timeout + TIMEOUT_ACT_CYCLES + 50)
    answered_at = events_of(bench, second)[-1][0]
    dut._log.info("sent at cycle %d, answered %s at cycle %d", lost["sent"], kind, answered_at)
    expect(kind == "LE_ERROR", f"CAS without a completion answered {kind} {got}")
    expect(lost["sent"] + timeout <= answered_at <= lost["sent"] + timeout + TIMEOUT_ACT_CYCLES,
           f"timed out at {answered_at}, expected {timeout} to {timeout + TIMEOUT_ACT_CYCLES} cycles after "
           f"the send at {lost['sent']}")
    await bench.wait(20)
    codes = [error["code"] for error in bench.errors]
    expect(codes == ["ERR_CAS_TIMEOUT"], f"error reports {bench.errors}")
    expect(not [write for write in bench.writes if write["ctx"] == second], "a timed-out CAS was released")
    bench.send(third, "LK_RELEASE", lines=2)
    kind, got = await bench.next_event(third)
    expect((kind, got) == ("LE_RELEASED", 2 * third + 2), f"context {third} release answered {kind} {got}")


@cocotb.test()
async def cas_malformed_completion(dut):
    bench = Bench(dut, seed=5)
    await bench.start(100000, cpl_timeout=2000)
    cases = [
        ("a Cpl without data", 0x500, {"type": TLP_CPL, "len": 0}, "STAT_CPL_MALFORMED"),
        ("a length of two dwords", 0x502, {"len": 2}, "STAT_CPL_MALFORMED"),
        ("a byte count of 8", 0x504, {"byte_count": 8}, "STAT_CPL_MALFORMED"),
        ("a lower address of 0x40 for an even line", 0x506, {"lower_addr": 0x40}, "STAT_CPL_MALFORMED"),
        ("a lower address of 0 for an odd line", 0x509, {"lower_addr": 0x00}, "STAT_CPL_MALFORMED"),
        ("an error status without data", 0x50A, {"type": TLP_CPL, "len": 0, "status": CPL_UR}, "STAT_CPL_ERROR"),
    ]
    for index, (name, line, form, counter) in enumerate(cases):
        ctx, version = 20 + index, 2 * index + 40
        bench.memory[line] = version
        dut._log.info("answering the CAS of context %d with %s", ctx, name)
        before = dict(bench.stats)
        errors_before = len(bench.errors)
        bench.cpl_forms.append(form)
        bench.send(ctx, "LK_ACQUIRE", line=line, version=version)
        kind, got = await bench.next_event(ctx)
        expect(kind == "LE_ERROR", f"{name} answered {kind} {got}")
        await bench.wait(20)
        errors = bench.errors[errors_before:]
        expect(len(errors) == 1, f"{name}: error reports {errors}")
        expect((errors[0]["code"], errors[0]["addr"], errors[0]["info"]) ==
               ("ERR_CAS_STATUS", line << LINE_SHIFT, version + 1), f"{name}: error report {errors[0]}")
        delta = {key: bench.stats[key] - before[key] for key in COUNTED}
        expected = {"STAT_CPL_MALFORMED": 0, "STAT_CPL_ERROR": 0, "STAT_CPL_TIMEOUT": 0}
        expected[counter] = 1
        expect({key: delta[key] for key in expected} == expected, f"{name}: counted {delta}")

        # The generation moved on, so the well-formed answer is now stale
        cas = bench.cas_sent[-1]
        bench.completions.append((bench.cycle, Bench.cas_completion(cas)))
        await bench.wait(20)
        expect(bench.stats["STAT_CPL_STALE"] - before["STAT_CPL_STALE"] == 1,
               f"{name}: a later completion was not stale, counted {bench.stats}")
        expect(len(events_of(bench, ctx)) == 1, f"{name}: events {events_of(bench, ctx)}")
    expect(not bench.writes, f"a failed CAS was released: {bench.writes}")


async def wait_past(bench, deadline, extra=0):
    """Wait until the stamp is past a deadline, plus some cycles."""
    for _ in range(100000):
        if past(deadline, bench.stamp - extra):
            return
        await RisingEdge(bench.dut.clk)
    raise AssertionError(f"stamp never passed {deadline}")


def slots_owned(bench):
    return int(bench.dut.u_lock.slot_owned.value)


async def next_events(bench, contexts, limit=5000):
    """Wait for one new event of each context, and return their kinds in the order given."""
    seen = {ctx: len(events_of(bench, ctx)) for ctx in contexts}
    for _ in range(limit):
        if all(len(events_of(bench, ctx)) > seen[ctx] for ctx in contexts):
            return [events_of(bench, ctx)[seen[ctx]][2] for ctx in contexts]
        await RisingEdge(bench.dut.clk)
    raise AssertionError(f"contexts {contexts} got no lock event within {limit} cycles")


async def expect_expired(bench, ctx, deadline, limit=2000, slack=6):
    """Wait for LE_EXPIRED of a context, answered within a few cycles of its deadline."""
    kind, _ = await bench.next_event(ctx, limit=limit)
    expect(kind == "LE_EXPIRED", f"context {ctx} answered {kind} at its deadline")
    expect(past(deadline, bench.stamp) and not past(deadline + slack, bench.stamp),
           f"context {ctx} expired at stamp {bench.stamp}, deadline {deadline}")


@cocotb.test()
async def cas_refused_at_deadline(dut):
    bench = Bench(dut, seed=8)
    await bench.start(100000)

    dut._log.info("stalling the transmit queue with CASes in both registers and a third request waiting")
    bench.tx_ready_prob = 0.0
    now = bench.stamp
    plan = {30: (0x600, now + 200), 31: (0x610, now + 300), 32: (0x620, now + 50)}
    for ctx, (line, deadline) in plan.items():
        bench.memory[line] = 4
        bench.send(ctx, "LK_ACQUIRE", line=line, version=4, deadline=deadline)
        await bench.wait(3)
    await expect_expired(bench, 32, plan[32][1])
    dut._log.info("context 32 refused at its deadline while it waited for the CAS registers")

    bench.memory[0x630] = 4
    plan[33] = (0x630, now + 250)
    bench.send(33, "LK_ACQUIRE", line=0x630, version=4, deadline=plan[33][1])
    await expect_expired(bench, 30, plan[30][1])
    expect(any((seen >> (bench.cas_slot(30))) & 1 for _, seen in bench.cancel_seen),
           f"no cancel bit for the withdrawn CAS of context 30: {bench.cancel_seen}")
    dut._log.info("context 30 withdrawn from the CAS register with its cancel bit")
    await expect_expired(bench, 33, plan[33][1])
    dut._log.info("context 33 dropped from the pick register")
    await expect_expired(bench, 31, plan[31][1])
    dut._log.info("context 31 withdrawn from the CAS register after moving up")
    expect(not bench.cas_sent and not bench.writes, f"CAS {bench.cas_sent} or writes {bench.writes} sent")
    await bench.wait(5)
    expect(slots_owned(bench) == 0, f"slots still owned: {slots_owned(bench):#x}")

    dut._log.info("allocating a slot to a request already past its deadline")
    bench.tx_ready_prob = 1.0
    holders = list(range(40, 40 + NUM_SLOTS))
    for ctx in holders:
        bench.memory[0x700 + ctx] = 2
        bench.send(ctx, "LK_ACQUIRE", line=0x700 + ctx, version=2)
    for kind in await next_events(bench, holders):
        expect(kind == "LE_GRANTED", f"holder answered {kind}")
    late_deadline = bench.stamp + 30
    bench.memory[0x800] = 2
    bench.send(70, "LK_ACQUIRE", line=0x800, version=2, deadline=late_deadline)
    await wait_past(bench, late_deadline, extra=30)
    expect(not events_of(bench, 70), f"queued request answered early: {events_of(bench, 70)}")
    sent_before = len(bench.cas_sent)
    bench.send(holders[0], "LK_RELEASE")
    kind, _ = await bench.next_event(70)
    expect(kind == "LE_EXPIRED", f"late allocation answered {kind}")
    expect(len(bench.cas_sent) == sent_before, f"late allocation sent a CAS: {bench.cas_sent[sent_before:]}")
    for ctx in holders[1:]:
        bench.send(ctx, "LK_RELEASE")
    for kind in await next_events(bench, holders[1:]):
        expect(kind == "LE_RELEASED", f"holder release answered {kind}")

    dut._log.info("retrying at once after an even result that arrives past the deadline")
    bench.memory[0x900] = 8
    deadline = bench.stamp + 20
    issued_before = bench.stats["STAT_CAS_ISSUED"]
    bench.send(50, "LK_ACQUIRE", line=0x900, version=6, deadline=deadline)
    kind, _ = await bench.next_event(50)
    expect(kind == "LE_EXPIRED", f"even result past the deadline answered {kind}")
    mine = [cas for cas in bench.cas_sent if cas["addr"] == 0x900 << LINE_SHIFT]
    expect(len(mine) == 1, f"CASes after an even result past the deadline: {mine}")
    expect(bench.stats["STAT_CAS_ISSUED"] - issued_before == 1, f"statistics {bench.stats}")

    dut._log.info("backing off after an odd result and reaching the deadline in the backoff")
    bench.memory[0xA00] = 9
    deadline = bench.stamp + 55
    bench.send(51, "LK_ACQUIRE", line=0xA00, version=6, deadline=deadline)
    await expect_expired(bench, 51, deadline)
    mine = [cas for cas in bench.cas_sent if cas["addr"] == 0xA00 << LINE_SHIFT]
    expect(len(mine) == 1, f"CASes after an odd result past the deadline: {mine}")

    dut._log.info("acquiring again after a restart past the deadline")
    bench.memory[0xB00] = 10
    deadline = bench.stamp + 150
    await acquire_with(bench, 52, 0xB00, 10, deadline)
    bench.send(52, "LK_RESTART")
    kind, got = await bench.next_event(52)
    expect((kind, got) == ("LE_RELEASED", 12), f"restart answered {kind} {got}")
    await wait_past(bench, deadline)
    sent_before = len(bench.cas_sent)
    bench.send(52, "LK_ACQUIRE", line=0xB00, version=12)
    kind, _ = await bench.next_event(52)
    expect(kind == "LE_EXPIRED", f"acquire after a restart past the deadline answered {kind}")
    expect(len(bench.cas_sent) == sent_before, "acquire past the deadline sent a CAS")
    await bench.wait(5)
    expect(slots_owned(bench) == 0, f"slots still owned: {slots_owned(bench):#x}")
    expect(not bench.errors, f"error reports {bench.errors}")


async def acquire_with(bench, ctx, line, version, deadline, is_put=0):
    bench.send(ctx, "LK_ACQUIRE", line=line, version=version, deadline=deadline, is_put=is_put)
    kind, got = await bench.next_event(ctx)
    expect((kind, got) == ("LE_GRANTED", version), f"context {ctx} acquire answered {kind} {got}")


@cocotb.test()
async def cas_discarded_in_queue(dut):
    bench = Bench(dut, seed=9)
    await bench.start(100000, cpl_timeout=400)

    dut._log.info("holding a CAS in the transmit queue past its deadline")
    bench.hold_sends = True
    ctx, line = 12, 0x440
    bench.memory[line] = 2
    deadline = bench.stamp + 50
    bench.send(ctx, "LK_ACQUIRE", line=line, version=2, deadline=deadline)
    cas = await wait_for_cas(bench, 1)
    await expect_expired(bench, ctx, deadline, slack=8)
    expect([item["tag"] for item in bench.discards] == [cas["tag"]], f"discards {bench.discards}")
    expect(past(deadline, bench.stamp_at(bench.discards[0]["discarded"])),
           "the cancel bit rose before the deadline")
    expect("sent" not in cas and bench.stats["STAT_CAS_ISSUED"] == 0,
           f"a discarded CAS was sent or counted: {cas}, {bench.stats}")
    expect(not bench.writes and not bench.errors, f"writes {bench.writes}, errors {bench.errors}")
    await bench.wait(5)
    expect(slots_owned(bench) == 0 and bench.cancel == 0,
           f"slots {slots_owned(bench):#x}, cancel {bench.cancel:#x} after the discard")

    dut._log.info("a completion with the discarded tag is stale")
    bench.completions.append((bench.cycle, Bench.cas_completion(dict(cas, old=2))))
    await bench.wait(10)
    expect(bench.stats["STAT_CPL_STALE"] == 1 and len(events_of(bench, ctx)) == 1,
           f"statistics {bench.stats}, events {events_of(bench, ctx)}")

    dut._log.info("the slot takes a new generation for its next CAS")
    bench.hold_sends = False
    await acquire(bench, ctx, line, 2)
    again = bench.cas_sent[-1]
    expect(again["tag"] & (NUM_SLOTS - 1) == cas["tag"] & (NUM_SLOTS - 1) and again["tag"] != cas["tag"],
           f"tag {again['tag']:#x} after the discard of {cas['tag']:#x}")
    bench.send(ctx, "LK_RELEASE")
    kind, _ = await bench.next_event(ctx)
    expect(kind == "LE_RELEASED", f"release answered {kind}")

    dut._log.info("a CAS that leaves after its cancel is answered as usual")
    bench.hold_sends = True
    bench.discard_queue = False
    ctx, line = 13, 0x480
    bench.memory[line] = 6
    deadline = bench.stamp + 40
    bench.send(ctx, "LK_ACQUIRE", line=line, version=6, deadline=deadline)
    await wait_for_cas(bench, len(bench.cas_sent) + 1)
    await wait_past(bench, deadline, extra=10)
    expect(bench.cancel != 0 and not events_of(bench, ctx), f"cancel {bench.cancel:#x}")
    bench.hold_sends = False
    bench.release_sends()
    kind, got = await bench.next_event(ctx)
    expect((kind, got) == ("LE_GRANTED", 6), f"CAS sent past its cancel answered {kind} {got}")
    expect(bench.cancel == 0, f"cancel {bench.cancel:#x} still set after the send")
    bench.send(ctx, "LK_RELEASE")
    kind, got = await bench.next_event(ctx)
    expect((kind, got) == ("LE_RELEASED", 8), f"release answered {kind} {got}")


@cocotb.test()
async def image_skipped_expired(dut):
    put_en, _, _ = build_options()
    bench = Bench(dut, seed=10)
    await bench.start(100000)

    dut._log.info("releasing a PUT with its image before its deadline")
    bench.memory[0x140] = 20
    deadline = bench.stamp + 5000
    await acquire_with(bench, 7, 0x140, 20, deadline, is_put=1)
    bench.send(7, "LK_RELEASE", lines=3)
    kind, got = await bench.next_event(7)
    expect((kind, got) == ("LE_RELEASED", 22), f"PUT release answered {kind} {got}")
    expect(bench.writes[-1]["deadline"] == deadline, f"write command {bench.writes[-1]}")

    dut._log.info("releasing a PUT whose image the write engine skips past the deadline")
    bench.memory[0x180] = 30
    deadline = bench.stamp + 80
    await acquire_with(bench, 8, 0x180, 30, deadline, is_put=1)
    await wait_past(bench, deadline)
    bench.send(8, "LK_RELEASE", lines=3)
    kind, got = await bench.next_event(8)
    write = bench.writes[-1]
    expect(write["version"] == 32 and write["deadline"] == deadline, f"write command {write}")
    if put_en:
        expect(write["with_image"] and bench.skips == [write], f"skipped writes {bench.skips}")
        expect(kind == "LE_EXPIRED", f"PUT whose image was skipped answered {kind} {got}")
    else:
        expect(kind == "LE_RELEASED" and not bench.skips, f"release without PUT answered {kind} {got}")
    await bench.wait(5)
    expect(slots_owned(bench) == 0, f"slots still owned: {slots_owned(bench):#x}")
    expect(bench.memory[0x180] == 32, "the release was not written")


QUIET_OUTPUTS = ("evt_valid", "tx_valid", "wr_valid", "err_valid", "stat_inc", "cancel")


async def watch_reset(dut, seen):
    """Record the outputs after every clock edge taken with rst_n low. The registers hold these
    values until the next edge, so they cover the first cycle after reset as well."""
    reset_edge = False
    while True:
        await RisingEdge(dut.clk)
        await ReadOnly()
        if reset_edge:
            seen.append({name: int(getattr(dut, name).value) for name in QUIET_OUTPUTS})
        reset_edge = not int(dut.rst_n.value)


@cocotb.test()
async def outputs_quiet_in_reset(dut):
    seen = []
    cocotb.start_soon(watch_reset(dut, seen))
    bench = Bench(dut, seed=11)
    await bench.start(100000)

    dut._log.info("checking every valid and statistic pulse through the power-on reset")
    busy = [outputs for outputs in seen if any(outputs.values())]
    expect(len(seen) >= 4 and not busy, f"outputs raised in reset or the cycle after it: {busy}")
    await bench.wait(20)
    expect(not any(bench.stats.values()) and not bench.errors,
           f"idle unit counted {bench.stats}, reported {bench.errors}")

    dut._log.info("acquiring and releasing a lock, then resetting the idle unit")
    bench.memory[0x240] = 50
    await acquire(bench, 1, 0x240, 50)
    bench.send(1, "LK_RELEASE")
    kind, got = await bench.next_event(1)
    expect((kind, got) == ("LE_RELEASED", 52), f"release answered {kind} {got}")
    await bench.wait(10)
    before = dict(bench.stats)
    expect(before["STAT_CAS_ISSUED"] == 1 and before["STAT_CPL_MALFORMED"] == 0, f"statistics {before}")
    seen.clear()
    dut.rst_n.value = 0
    await bench.wait(3)
    dut.rst_n.value = 1
    await bench.wait(20)
    busy = [outputs for outputs in seen if any(outputs.values())]
    expect(len(seen) == 3 and not busy, f"outputs raised in the second reset or the cycle after it: {busy}")
    expect(bench.stats == before and not bench.errors, f"reset counted {bench.stats}, reported {bench.errors}")

    dut._log.info("acquiring after the reset")
    bench.active.clear()
    bench.memory[0x280] = 60
    await acquire(bench, 2, 0x280, 60)


@cocotb.test()
async def reset_with_cas_waiting(dut):
    seen = []
    cocotb.start_soon(watch_reset(dut, seen))
    bench = Bench(dut, seed=19)
    await bench.start(100000)
    bench.cas_delay = 60
    contexts = {20 + index: 0x400 + 4 * index for index in range(4)}
    for ctx, line in contexts.items():
        bench.memory[line] = 2 * ctx

    dut._log.info("sending four CAS and waiting for their send notices")
    for ctx, line in contexts.items():
        bench.send(ctx, "LK_ACQUIRE", line=line, version=2 * ctx)
    await wait_for_cas(bench, len(contexts))
    for _ in range(100):
        if len(bench.completions) == len(contexts):
            break
        await RisingEdge(dut.clk)
    expect(len(bench.completions) == len(contexts), f"completions pending {bench.completions}")
    due = min(when for when, _ in bench.completions)

    dut._log.info("resetting for two cycles from the cycle the first completion arrives, cycle %d", due)
    while True:
        await RisingEdge(dut.clk)
        await ReadOnly()
        if bench.cycle == due - 1:
            break
    await RisingEdge(dut.clk)
    seen.clear()
    dut.rst_n.value = 0
    await ReadOnly()
    waiting = int(dut.u_lock.slot_cas_wait.value)
    expect(int(dut.cpl_valid.value) == 1, "no completion in the first cycle of reset")
    expect(bin(waiting).count("1") == len(contexts), f"slots waiting for a completion: {waiting:#x}")
    await bench.wait(2)
    dut.rst_n.value = 1

    # The link core delivers no completion for a CAS sent before the reset
    bench.completions.clear()
    bench.notices.clear()
    bench.active.clear()
    await bench.wait(30)
    busy = [outputs for outputs in seen if any(outputs.values())]
    expect(len(seen) == 2 and not busy, f"outputs raised in the reset or the cycle after it: {busy}")
    expect(slots_owned(bench) == 0, f"slots still owned after the reset: {slots_owned(bench):#x}")
    late = [event for event in bench.events if event[0] >= due]
    expect(not late, f"events from the first cycle of reset on: {late}")
    expect(not [cas for cas in bench.cas_sent if cas["cycle"] >= due], "a CAS left in or after the reset")
    expect(not bench.errors and not bench.writes, f"errors {bench.errors}, writes {bench.writes}")

    dut._log.info("taking and releasing a lock after the reset")
    bench.memory[0x480] = 8
    await acquire(bench, 30, 0x480, 8)
    bench.send(30, "LK_RELEASE")
    kind, got = await bench.next_event(30)
    expect((kind, got) == ("LE_RELEASED", 10), f"release after the reset answered {kind} {got}")


def stats_since(bench, before):
    return {key: bench.stats[key] - before[key] for key in COUNTED}


def cas_to(bench, line):
    return [cas for cas in bench.cas_sent if cas["addr"] == line << LINE_SHIFT]


@cocotb.test()
async def conditional_odd_retry(dut):
    bench = Bench(dut, seed=12)
    await bench.start(100000)
    ctx, line = 60, 0xC40

    dut._log.info("a conditional PUT meets two host writers in a row, then the expected version")
    bench.memory[line] = 10
    bench.script[line] = [13, 15, 10]
    before = dict(bench.stats)
    bench.send(ctx, "LK_ACQUIRE", line=line, version=10, is_put=1, conditional=1)
    kind, got = await bench.next_event(ctx)
    expect((kind, got) == ("LE_GRANTED", 10), f"conditional acquire answered {kind} {got}")
    mine = cas_to(bench, line)
    expect([(cas["compare"], cas["swap"]) for cas in mine] == [(10, 11)] * 3,
           f"conditional CAS values {[(cas['compare'], cas['swap']) for cas in mine]}")
    expect(len({cas["tag"] & (NUM_SLOTS - 1) for cas in mine}) == 1, "the retries changed slot")
    # Backoff of attempt n is at least base << (n - 1) after the completion
    for attempt, (first, second) in enumerate(zip(mine, mine[1:]), start=1):
        gap = second["cycle"] - (first["sent"] + bench.cas_delay)
        expect(gap >= 32 << (attempt - 1), f"retry {attempt} came {gap} cycles after the odd result")
    delta = stats_since(bench, before)
    expect(delta["STAT_CAS_FAILED"] == 2 and delta["STAT_ATTEMPT_FAIL"] == 0, f"counted {delta}")

    dut._log.info("an unconditional CAS still follows the odd value")
    other, other_line = 61, 0xC80
    bench.memory[other_line] = 10
    bench.script[other_line] = [13, 14]
    bench.send(other, "LK_ACQUIRE", line=other_line, version=10, is_put=1)
    kind, got = await bench.next_event(other)
    expect((kind, got) == ("LE_GRANTED", 14), f"unconditional acquire answered {kind} {got}")
    expect([cas["compare"] for cas in cas_to(bench, other_line)] == [10, 14],
           f"unconditional compare values {[cas['compare'] for cas in cas_to(bench, other_line)]}")

    dut._log.info("releasing both")
    bench.send(ctx, "LK_RELEASE")
    bench.send(other, "LK_RELEASE")
    kinds = await next_events(bench, [ctx, other])
    expect(kinds == ["LE_RELEASED", "LE_RELEASED"], f"releases answered {kinds}")
    expect((bench.memory[line], bench.memory[other_line]) == (12, 16), f"memory {bench.memory}")


@cocotb.test()
async def conditional_changed(dut):
    bench = Bench(dut, seed=13)
    lease = 2000
    await bench.start(lease)

    dut._log.info("a conditional CAS that finds another even version keeps its slot without the lock")
    ctx, line = 62, 0xCC0
    bench.memory[line] = 14
    before = dict(bench.stats)
    bench.send(ctx, "LK_ACQUIRE", line=line, version=10, is_put=1, conditional=1)
    kind, got = await bench.next_event(ctx)
    expect((kind, got) == ("LE_CHANGED", 14), f"conditional acquire answered {kind} {got}")
    await bench.wait(5)
    delta = stats_since(bench, before)
    expect(delta["STAT_CAS_FAILED"] == 1 and delta["STAT_ATTEMPT_FAIL"] == 1, f"counted {delta}")
    expect(len(cas_to(bench, line)) == 1 and not bench.writes, f"CAS {cas_to(bench, line)}, writes {bench.writes}")
    slot = bench.cas_slot(ctx)
    expect((slots_owned(bench) >> slot) & 1, f"slot {slot} given up: {slots_owned(bench):#x}")
    expect(all(not holds for _, holds in bench.holds), f"held records {bench.holds}")

    dut._log.info("the next acquire of the context uses the same slot with the new compare value")
    bench.send(ctx, "LK_ACQUIRE", line=line, version=14, is_put=1, conditional=1)
    kind, got = await bench.next_event(ctx)
    expect((kind, got) == ("LE_GRANTED", 14), f"second acquire answered {kind} {got}")
    again = cas_to(bench, line)[-1]
    expect(again["tag"] & (NUM_SLOTS - 1) == slot and again["compare"] == 14, f"second CAS {again}")
    bench.send(ctx, "LK_RELEASE")
    kind, got = await bench.next_event(ctx)
    expect((kind, got) == ("LE_RELEASED", 16), f"release answered {kind} {got}")

    dut._log.info("an odd value backs off, then an even one ends the loop, and a finish frees the slot")
    ctx, line = 63, 0xD00
    bench.memory[line] = 10
    bench.script[line] = [11, 12]
    before = dict(bench.stats)
    bench.send(ctx, "LK_ACQUIRE", line=line, version=10, is_put=1, conditional=1)
    kind, got = await bench.next_event(ctx)
    expect((kind, got) == ("LE_CHANGED", 12), f"conditional acquire answered {kind} {got}")
    expect([cas["compare"] for cas in cas_to(bench, line)] == [10, 10], f"CASes {cas_to(bench, line)}")
    delta = stats_since(bench, before)
    expect(delta["STAT_CAS_FAILED"] == 2 and delta["STAT_ATTEMPT_FAIL"] == 1, f"counted {delta}")
    bench.send(ctx, "LK_FINISH")
    await bench.wait(10)
    expect(slots_owned(bench) == 0, f"slots still owned after the finish: {slots_owned(bench):#x}")

    dut._log.info("the lease keeps running from the first CAS after LE_CHANGED")
    ctx, line = 64, 0xD40
    bench.memory[line] = 20
    before = dict(bench.stats)
    bench.send(ctx, "LK_ACQUIRE", line=line, version=18, conditional=1, is_put=1)
    kind, got = await bench.next_event(ctx)
    expect((kind, got) == ("LE_CHANGED", 20), f"conditional acquire answered {kind} {got}")
    first = cas_to(bench, line)[0]
    await bench.wait(first["cycle"] + lease + 10 - bench.cycle)
    bench.send(ctx, "LK_ACQUIRE", line=line, version=20, conditional=1, is_put=1)
    kind, _ = await bench.next_event(ctx)
    expect(kind == "LE_BUSY", f"acquire after the lease answered {kind}")
    expect(len(cas_to(bench, line)) == 1, f"an acquire past the lease sent a CAS: {cas_to(bench, line)}")
    expect(stats_since(bench, before)["STAT_LEASE_EXPIRED"] == 1, f"counted {stats_since(bench, before)}")

    dut._log.info("the deadline applies to the acquire after LE_CHANGED")
    ctx, line = 65, 0xD80
    bench.memory[line] = 30
    deadline = bench.stamp + 300
    bench.send(ctx, "LK_ACQUIRE", line=line, version=28, conditional=1, is_put=1, deadline=deadline)
    kind, got = await bench.next_event(ctx)
    expect((kind, got) == ("LE_CHANGED", 30), f"conditional acquire answered {kind} {got}")
    await wait_past(bench, deadline)
    bench.send(ctx, "LK_ACQUIRE", line=line, version=30, conditional=1, is_put=1)
    kind, _ = await bench.next_event(ctx)
    expect(kind == "LE_EXPIRED", f"acquire past the deadline answered {kind}")
    expect(len(cas_to(bench, line)) == 1, f"an acquire past the deadline sent a CAS: {cas_to(bench, line)}")

    dut._log.info("an unconditional CAS still retries at once with the even value")
    ctx, line = 66, 0xDC0
    bench.memory[line] = 40
    before = dict(bench.stats)
    bench.send(ctx, "LK_ACQUIRE", line=line, version=38, is_put=1)
    kind, got = await bench.next_event(ctx)
    expect((kind, got) == ("LE_GRANTED", 40), f"unconditional acquire answered {kind} {got}")
    expect([cas["compare"] for cas in cas_to(bench, line)] == [38, 40], f"CASes {cas_to(bench, line)}")
    expect(stats_since(bench, before)["STAT_ATTEMPT_FAIL"] == 0, f"counted {stats_since(bench, before)}")
    await bench.wait(5)
    expect(slots_owned(bench) == 1 << bench.cas_slot(ctx), f"slots owned {slots_owned(bench):#x}")


# Cycles a retry may take beyond its backoff, from the completion to the CAS on the transmit stream
RETRY_TURN = 16


def backoff_span(base, most, odd):
    """B of the backoff after the odd-th odd result on an object: base << min(odd - 1, most)."""
    return base << min(odd - 1, most)


def check_retries(bench, requests, spans, what):
    """Check the CAS values and the gap to each retry after an odd result, against the backoff span
    of that result. The gap runs from the completion to the next CAS on the transmit stream."""
    for number, (first, second) in enumerate(zip(requests, requests[1:]), start=1):
        expect(first["old"] % 2 == 1, f"{what}: CAS {number} met {first['old']}, expected an odd value")
        expect(second["compare"] == (first["old"] + 1) & MASK32,
               f"{what}: CAS {number + 1} compares {second['compare']} after the odd value {first['old']}")
        gap = second["cycle"] - (first["sent"] + bench.cas_delay)
        span = spans[number - 1]
        bench.dut._log.info("%s: retry after odd result %d came %d cycles later, window [%d, %d)", what, number,
                            gap, span, 2 * span + RETRY_TURN)
        expect(span <= gap < 2 * span + RETRY_TURN,
               f"{what}: retry after odd result {number} came {gap} cycles after it, expected "
               f"[{span}, {2 * span + RETRY_TURN})")


async def odd_loop(bench, ctx, line, version, odd, what, limit, **fields):
    """Acquire a line whose host writer holds the lock for the given number of CAS results, each a new
    odd value, and return the CASes once the lock is granted on the value after the last one."""
    olds = [version + 1 + 2 * number for number in range(odd)]
    bench.memory[line] = version
    bench.script[line] = olds + [olds[-1] + 1]
    start = len(cas_to(bench, line))
    bench.send(ctx, "LK_ACQUIRE", line=line, version=version, **fields)
    kind, got = await bench.next_event(ctx, limit=limit)
    expect((kind, got) == ("LE_GRANTED", olds[-1] + 1), f"{what}: acquire answered {kind} {got}")
    mine = cas_to(bench, line)[start:]
    expect(len(mine) == odd + 1, f"{what}: {len(mine)} CASes, expected {odd + 1}")
    return mine


@cocotb.test()
async def odd_results_saturate(dut):
    bench = Bench(dut, seed=17)
    await bench.start(1 << 30)

    base, most = 16, 4
    dut._log.info("a GET meets 18 odd results with BACKOFF_BASE %d and BACKOFF_MAX %d", base, most)
    dut.backoff_base.value = base
    dut.backoff_max.value = most
    await bench.wait(4)
    odd = 18
    mine = await odd_loop(bench, 110, 0x1100, 10, odd, "BACKOFF_MAX 4", limit=40000)
    check_retries(bench, mine, [backoff_span(base, most, number) for number in range(1, odd + 1)], "BACKOFF_MAX 4")
    bench.send(110, "LK_RELEASE")
    kind, _ = await bench.next_event(110)
    expect(kind == "LE_RELEASED", f"release answered {kind}")

    # The largest BACKOFF_MAX needs the 16th result to reach the shift of 15 and the 17th to stay there
    base, most = 1, 15
    dut._log.info("a GET meets 17 odd results with BACKOFF_BASE %d and BACKOFF_MAX %d", base, most)
    dut.backoff_base.value = base
    dut.backoff_max.value = most
    await bench.wait(4)
    odd = 17
    mine = await odd_loop(bench, 111, 0x1140, 20, odd, "BACKOFF_MAX 15", limit=300000)
    check_retries(bench, mine, [backoff_span(base, most, number) for number in range(1, odd + 1)], "BACKOFF_MAX 15")
    bench.send(111, "LK_RELEASE")
    kind, _ = await bench.next_event(111)
    expect(kind == "LE_RELEASED", f"release answered {kind}")


@cocotb.test()
async def odd_count_per_object(dut):
    put_en, _, _ = build_options()
    bench = Bench(dut, seed=18)
    await bench.start(1 << 30)
    base, most = 128, 4
    dut.backoff_base.value = base
    dut.backoff_max.value = most
    await bench.wait(4)

    def spans(first, count):
        return [backoff_span(base, most, number) for number in range(first, first + count)]

    dut._log.info("three odd results on object A, a failed check, then one odd result on object N")
    ctx = 112
    mine = await odd_loop(bench, ctx, 0x1200, 10, 3, "object A", limit=20000)
    check_retries(bench, mine, spans(1, 3), "object A")
    bench.send(ctx, "LK_RESTART")
    kind, got = await bench.next_event(ctx)
    expect((kind, got) == ("LE_RELEASED", 18), f"restart on object A answered {kind} {got}")
    mine = await odd_loop(bench, ctx, 0x1240, 30, 1, "object N after the restart", limit=20000)
    check_retries(bench, mine, spans(1, 1), "object N after the restart")
    bench.send(ctx, "LK_RELEASE")
    kind, _ = await bench.next_event(ctx)
    expect(kind == "LE_RELEASED", f"release of object N answered {kind}")

    dut._log.info("two odd results on an object, a failed check, and the restart finds the same object")
    ctx, line = 113, 0x1280
    mine = await odd_loop(bench, ctx, line, 40, 2, "first pass", limit=20000)
    check_retries(bench, mine, spans(1, 2), "first pass")
    bench.send(ctx, "LK_RESTART")
    kind, got = await bench.next_event(ctx)
    expect((kind, got) == ("LE_RELEASED", 46), f"restart answered {kind} {got}")
    mine = await odd_loop(bench, ctx, line, 46, 2, "same object after the restart", limit=20000)
    check_retries(bench, mine, spans(3, 2), "same object after the restart")
    bench.send(ctx, "LK_RELEASE")
    kind, _ = await bench.next_event(ctx)
    expect(kind == "LE_RELEASED", f"release answered {kind}")

    if not put_en:
        return
    dut._log.info("a conditional PUT meets two odd results and an even one, then an odd result on N")
    ctx, line, moved = 114, 0x12C0, 0x1300
    expected = 50
    bench.memory[line] = expected
    bench.script[line] = [51, 53, 56]
    bench.send(ctx, "LK_ACQUIRE", line=line, version=expected, is_put=1, conditional=1)
    kind, got = await bench.next_event(ctx, limit=20000)
    expect((kind, got) == ("LE_CHANGED", 56), f"conditional acquire answered {kind} {got}")
    mine = cas_to(bench, line)
    expect([cas["compare"] for cas in mine] == [expected] * 3, f"conditional CASes {mine}")
    for number, (first, second) in enumerate(zip(mine[:2], mine[1:]), start=1):
        gap = second["cycle"] - (first["sent"] + bench.cas_delay)
        span = backoff_span(base, most, number)
        expect(span <= gap < 2 * span + RETRY_TURN,
               f"conditional retry after odd result {number} came {gap} cycles after it")
    bench.memory[moved] = expected
    bench.script[moved] = [expected + 1, expected]
    bench.send(ctx, "LK_ACQUIRE", line=moved, version=expected, is_put=1, conditional=1)
    kind, got = await bench.next_event(ctx, limit=20000)
    expect((kind, got) == ("LE_GRANTED", expected), f"conditional acquire of N answered {kind} {got}")
    mine = cas_to(bench, moved)
    expect([cas["compare"] for cas in mine] == [expected] * 2, f"conditional CASes on N {mine}")
    gap = mine[1]["cycle"] - (mine[0]["sent"] + bench.cas_delay)
    bench.dut._log.info("conditional retry on N came %d cycles after its first odd result", gap)
    expect(base <= gap < 2 * base + RETRY_TURN,
           f"conditional retry on N came {gap} cycles after its first odd result, expected "
           f"[{base}, {2 * base + RETRY_TURN})")
    bench.send(ctx, "LK_RELEASE")
    kind, _ = await bench.next_event(ctx)
    expect(kind == "LE_RELEASED", f"release of N answered {kind}")


@cocotb.test()
async def hold_records(dut):
    bench = Bench(dut, seed=14)
    lease = 2000
    await bench.start(lease)

    dut._log.info("a GET and a PUT hold their locks, each record named by context and object")
    bench.memory[0xE00] = 2
    bench.memory[0xE40] = 4
    bench.send(70, "LK_ACQUIRE", line=0xE00, version=2)
    bench.send(71, "LK_ACQUIRE", line=0xE40, version=4, is_put=1, conditional=1)
    kinds = await next_events(bench, [70, 71])
    expect(kinds == ["LE_GRANTED", "LE_GRANTED"], f"acquires answered {kinds}")
    slot_get, slot_put = bench.cas_slot(70), bench.cas_slot(71)
    holds = bench.holds_at(bench.cycle)
    expect(holds == {slot_get: (70, 0xE00), slot_put: (71, 0xE40)}, f"held records {holds}")
    for ctx, slot, line in ((70, slot_get, 0xE00), (71, slot_put, 0xE40)):
        completion = cas_to(bench, line)[-1]["sent"] + bench.cas_delay
        expect(slot not in bench.holds_at(completion), f"slot {slot} held before its completion")
        granted = [event[0] for event in events_of(bench, ctx) if event[2] == "LE_GRANTED"][-1]
        expect(slot in bench.holds_at(granted), f"slot {slot} not held at its grant")

    dut._log.info("a retry keeps the record, the release command ends it")
    bench.send(70, "LK_RETRY")
    kind, _ = await bench.next_event(70)
    expect(kind == "LE_GRANTED" and slot_get in bench.holds_at(bench.cycle), f"retry answered {kind}")
    bench.send(70, "LK_RELEASE")
    kind, _ = await bench.next_event(70)
    write = bench.writes[-1]
    expect(kind == "LE_RELEASED" and write["ctx"] == 70, f"release answered {kind}, write {write}")
    expect(slot_get in bench.holds_at(write["cycle"] - 1) and slot_get not in bench.holds_at(write["cycle"]),
           f"record of slot {slot_get} around the release command: {bench.holds}")

    dut._log.info("a restart ends the record, the next grant takes the new object")
    bench.send(71, "LK_RESTART")
    kind, _ = await bench.next_event(71)
    write = bench.writes[-1]
    expect(kind == "LE_RELEASED" and write["ctx"] == 71, f"restart answered {kind}, write {write}")
    expect(slot_put in bench.holds_at(write["cycle"] - 1) and slot_put not in bench.holds_at(write["cycle"]),
           f"record of slot {slot_put} around the restart command: {bench.holds}")
    expect(not bench.holds_at(bench.cycle), f"records after the restart {bench.holds_at(bench.cycle)}")
    bench.memory[0xE80] = 8
    bench.send(71, "LK_ACQUIRE", line=0xE80, version=8, is_put=1, conditional=1)
    kind, _ = await bench.next_event(71)
    expect(kind == "LE_GRANTED" and bench.holds_at(bench.cycle) == {slot_put: (71, 0xE80)},
           f"second acquire answered {kind}, records {bench.holds_at(bench.cycle)}")

    dut._log.info("a finish under the lock ends the record with the slot")
    bench.send(71, "LK_FINISH")
    await bench.wait(3)
    expect(not bench.holds_at(bench.cycle) and slots_owned(bench) == 0,
           f"records {bench.holds_at(bench.cycle)}, slots {slots_owned(bench):#x} after the finish")

    dut._log.info("a grant after the lease holds the lock until its release command")
    bench.memory[0xEC0] = 6
    bench.cas_delay = lease + 100
    bench.send(72, "LK_ACQUIRE", line=0xEC0, version=6)
    kind, _ = await bench.next_event(72, limit=3 * lease)
    write = bench.writes[-1]
    expect(kind == "LE_BUSY" and write["ctx"] == 72 and write["version"] == 8, f"answered {kind}, write {write}")
    slot = bench.cas_slot(72)
    expect(slot in bench.holds_at(write["cycle"] - 1) and slot not in bench.holds_at(write["cycle"]),
           f"record of slot {slot} around the release of the late grant: {bench.holds}")
    expect(not bench.holds_at(bench.cycle), f"records left {bench.holds_at(bench.cycle)}")


@cocotb.test()
async def delete_release(dut):
    bench = Bench(dut, seed=15)
    await bench.start(100000)

    dut._log.info("a DELETE releases with the slot clear and the flags write")
    bench.memory[0xF00] = 50
    deadline = bench.stamp + 20000
    await acquire_with(bench, 80, 0xF00, 50, deadline, is_put=1)
    bench.send(80, "LK_RELEASE", delete_writes=1, bucket_line=0x12345, slot=5)
    kind, got = await bench.next_event(80)
    write = bench.writes[-1]
    expect((kind, got) == ("LE_RELEASED", 52), f"DELETE release answered {kind} {got}")
    expect((write["with_delete"], write["with_image"], write["bucket_line"], write["slot"], write["line"],
            write["version"], write["deadline"]) == (1, 0, 0x12345, 5, 0xF00, 52, deadline),
           f"DELETE write command {write}")

    dut._log.info("a DELETE that also gives image lines sends no image")
    bench.memory[0xF40] = 60
    await acquire(bench, 81, 0xF40, 60, is_put=1)
    bench.send(81, "LK_RELEASE", delete_writes=1, bucket_line=0x777, slot=7, lines=2)
    kind, _ = await bench.next_event(81)
    write = bench.writes[-1]
    expect(kind == "LE_RELEASED" and (write["with_delete"], write["with_image"], write["slot"]) == (1, 0, 7),
           f"answered {kind}, write command {write}")

    dut._log.info("a restart of a DELETE is a bare release, its final release carries the writes")
    bench.memory[0xF80] = 70
    await acquire(bench, 82, 0xF80, 70, is_put=1)
    bench.send(82, "LK_RESTART")
    kind, got = await bench.next_event(82)
    write = bench.writes[-1]
    expect((kind, got) == ("LE_RELEASED", 72) and not write["with_delete"] and not write["with_image"],
           f"restart answered {kind} {got}, write command {write}")
    await acquire(bench, 82, 0xF80, 72, is_put=1)
    bench.send(82, "LK_RELEASE", delete_writes=1, bucket_line=0x400, slot=0)
    kind, got = await bench.next_event(82)
    write = bench.writes[-1]
    expect((kind, got) == ("LE_RELEASED", 74) and (write["with_delete"], write["bucket_line"], write["slot"]) ==
           (1, 0x400, 0), f"answered {kind} {got}, write command {write}")

    dut._log.info("a PUT release without lines is the bare release")
    bench.memory[0xFC0] = 80
    await acquire(bench, 83, 0xFC0, 80, is_put=1)
    bench.send(83, "LK_RELEASE")
    kind, _ = await bench.next_event(83)
    write = bench.writes[-1]
    expect(kind == "LE_RELEASED" and not write["with_delete"] and not write["with_image"],
           f"answered {kind}, write command {write}")

    dut._log.info("a DELETE released past its deadline has its writes skipped")
    bench.memory[0x1000] = 90
    deadline = bench.stamp + 80
    await acquire_with(bench, 84, 0x1000, 90, deadline, is_put=1)
    await wait_past(bench, deadline)
    bench.send(84, "LK_RELEASE", delete_writes=1, bucket_line=0x99, slot=3)
    kind, _ = await bench.next_event(84)
    write = bench.writes[-1]
    expect(kind == "LE_EXPIRED" and write["with_delete"] and bench.skips == [write],
           f"answered {kind}, write command {write}, skips {bench.skips}")
    expect(bench.memory[0x1000] == 92, "the release was not written")
    await bench.wait(5)
    expect(slots_owned(bench) == 0, f"slots still owned: {slots_owned(bench):#x}")


@cocotb.test()
async def put_fields_ignored(dut):
    bench = Bench(dut, seed=16)
    await bench.start(100000)

    dut._log.info("without the PUT path a conditional acquire runs the plain CAS loop")
    line = 0xA40
    bench.memory[line] = 14
    before = dict(bench.stats)
    bench.send(90, "LK_ACQUIRE", line=line, version=10, is_put=1, conditional=1)
    kind, got = await bench.next_event(90)
    expect((kind, got) == ("LE_GRANTED", 14), f"acquire answered {kind} {got}")
    expect([cas["compare"] for cas in cas_to(bench, line)] == [10, 14], f"CASes {cas_to(bench, line)}")
    expect(stats_since(bench, before)["STAT_ATTEMPT_FAIL"] == 0, f"counted {stats_since(bench, before)}")

    dut._log.info("and a release never carries DELETE writes")
    bench.send(90, "LK_RELEASE", delete_writes=1, bucket_line=0x55, slot=3, lines=2)
    kind, got = await bench.next_event(90)
    write = bench.writes[-1]
    expect((kind, got) == ("LE_RELEASED", 16), f"release answered {kind} {got}")
    expect((write["with_delete"], write["with_image"], write["bucket_line"], write["slot"]) == (0, 0, 0, 0),
           f"write command {write}")
    expect(all(not holds for _, holds in bench.holds), f"held records in a build without PUT: {bench.holds}")


# Ages of a released read-only lock record: kept below the first, dropped past the second
RECORD_KEPT = 1 << 30
RECORD_GONE = 1 << 31
RECORD_WINDOW = 48


class RecordWatch:
    """Logs the stamp and the read-only lock record of one slot on every cycle."""

    def __init__(self, dut, slot):
        self.dut = dut
        self.slot = slot
        self.log = []
        self.running = True

    async def run(self):
        dut = self.dut
        while self.running:
            await RisingEdge(dut.clk)
            await ReadOnly()
            stamp = int(dut.stamp.value)
            valid = (int(dut.rec_valid.value) >> self.slot) & 1
            released = (int(dut.rec_released.value) >> self.slot) & 1
            self.log.append((stamp, valid, released))


def set_stamp(bench, value):
    """Move the unit's stamp, which stands for that many cycles passing at once."""
    expect(slots_owned(bench) == 0, f"stamp moved while slots {slots_owned(bench):#x} are owned")
    bench.dut.u_lock.stamp.value = Deposit(value & MASK32)


async def locked_get(bench, ctx, line, version):
    """Take a read-only lock and release it, and return its slot and the stamp of the release command."""
    bench.memory[line] = version
    await acquire(bench, ctx, line, version)
    slot = bench.cas_slot(ctx)
    bench.send(ctx, "LK_RELEASE")
    kind, got = await bench.next_event(ctx)
    expect((kind, got) == ("LE_RELEASED", version + 2), f"release of context {ctx} answered {kind} {got}")
    write = bench.writes[-1]
    expect(write["ctx"] == ctx and write["line"] == line, f"release write {write}")
    return slot, bench.stamp_at(write["cycle"])


def record_at(dut, slot):
    """The read-only lock record of one slot at the unit's record port."""
    def field(port, width):
        return (int(getattr(dut, port).value) >> (width * slot)) & ((1 << width) - 1)

    return {"valid": field("rec_valid", 1), "released": field("rec_released", 1),
            "line": field("rec_line_addr", LINE_ADDR_W), "version": field("rec_version", NAMES["VERSION_W"]),
            "release_stamp": field("rec_release_stamp", NAMES["STAMP_W"])}


@cocotb.test()
async def record_dropped_after_release(dut):
    bench = Bench(dut, seed=22)
    await bench.start(100000)

    dut._log.info("measuring the cycles from an acquire to its release command")
    start = bench.stamp
    _, released = await locked_get(bench, 100, 0xF00, 40)
    latency = (released - start) & MASK32
    await bench.wait(4)

    # Release stamps on either side of two quarters of the stamp range, in a quarter and around the stamp wrap
    targets = (0x3FFF_FFFF, 0x4000_0000, 0x4000_0001, 0x7FFF_FFFF, 0x8000_0000, 0x8000_0001, 0x9234_5678,
               0xFFFF_FFF0, 0xFFFF_FFFF)
    for number, target in enumerate(targets):
        ctx, line, version = 101 + number, 0xF40 + 0x40 * number, 60 + 4 * number
        dut._log.info("releasing a locked GET near stamp %#010x", target)
        set_stamp(bench, target - latency)
        await bench.wait(1)
        slot, release = await locked_get(bench, ctx, line, version)
        record = record_at(dut, slot)
        dut._log.info("slot %d released at stamp %#010x, record %s", slot, release, record)
        expect(record["valid"] and record["released"] and record["line"] == line and record["version"] == version,
               f"record of slot {slot} after the release of context {ctx}: {record}")

        # Watch the record after its release, then just below the first age, then past the second
        # A jump skips the stamps in between, so a drop tied to one exact stamp value would be missed.
        watch = RecordWatch(dut, slot)
        task = cocotb.start_soon(watch.run())
        await bench.wait(RECORD_WINDOW)
        for age in (RECORD_KEPT - RECORD_WINDOW // 2, RECORD_GONE - RECORD_WINDOW // 2):
            set_stamp(bench, release + age)
            await bench.wait(RECORD_WINDOW)
        watch.running = False
        await task
        await bench.wait(1)

        ages = []
        dropped_at = None
        for stamp, valid, is_released in watch.log:
            age = (stamp - release) & MASK32
            ages.append(age)
            if age < RECORD_KEPT:
                expect(valid and is_released, f"record of slot {slot} gone {age:#x} cycles after its release")
            if age > RECORD_GONE:
                expect(not valid, f"record of slot {slot} still valid {age:#x} cycles after its release")
            if dropped_at is None and not valid:
                dropped_at = age
            if dropped_at is not None:
                expect(not valid, f"record of slot {slot} came back {age:#x} cycles after its release, "
                                  f"dropped at {dropped_at:#x}")
        expect(min(ages) < RECORD_WINDOW and any(RECORD_KEPT - 4 <= age < RECORD_KEPT for age in ages)
               and any(age > RECORD_GONE for age in ages), f"the watch missed an age range: {sorted(set(ages))[:8]}")
        dut._log.info("record of slot %d first seen dropped %#x cycles after its release", slot, dropped_at)
