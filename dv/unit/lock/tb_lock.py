"""Unit tests of the lock unit: retry under the held lock, the CAS pick, images and build options."""

import os
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge

from common.pkg import parse_package_fallback

NAMES, ENUMS, _ = parse_package_fallback()
OP = ENUMS["lock_op_e"]
EVT = ENUMS["lock_evt_e"]
EVT_NAME = {value: name for name, value in EVT.items()}
LINE_SHIFT = NAMES["LINE_SHIFT"]
TLP_CAS = NAMES["TLP_CAS"]
NUM_SLOTS = NAMES["NUM_LOCK_SLOTS"]
MASK32 = (1 << 32) - 1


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
        self.req_ids = [0x0200 + table for table in range(8)]
        self.idos = [table % 2 for table in range(8)]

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
        for name in ("cmd_valid", "cmd_ctx", "cmd_op", "cmd_is_put", "cmd_table", "cmd_line_addr", "cmd_lines",
                     "cmd_version", "tx_ready", "cpl_valid", "cpl_tag", "cpl_status", "cpl_value",
                     "wr_done_valid", "wr_done_ctx"):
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
            dut.cmd_table.value = command.get("table", 0)
            dut.cmd_line_addr.value = command.get("line", 0)
            dut.cmd_lines.value = command.get("lines", 0)
            dut.cmd_version.value = command.get("version", 0)
        else:
            dut.cmd_valid.value = 0
        due = [item for item in self.completions if item[0] <= self.cycle]
        if due:
            self.completions.remove(due[0])
            _, tag, value = due[0]
            dut.cpl_valid.value = 1
            dut.cpl_tag.value = tag
            dut.cpl_status.value = 0
            dut.cpl_value.value = value
        else:
            dut.cpl_valid.value = 0
        done = [item for item in self.dones if item[0] <= self.cycle]
        if done:
            self.dones.remove(done[0])
            dut.wr_done_valid.value = 1
            dut.wr_done_ctx.value = done[0][1]
        else:
            dut.wr_done_valid.value = 0
        dut.tx_ready.value = int(self.rng.random() < self.tx_ready_prob)

    def sample(self):
        dut = self.dut
        if int(dut.evt_valid.value):
            self.events.append((self.cycle, int(dut.evt_ctx.value), EVT_NAME[int(dut.evt_kind.value)],
                                int(dut.evt_version.value)))
        if int(dut.tx_valid.value) and int(dut.tx_ready.value):
            data = int(dut.tx_data.value)
            cas = {"type": int(dut.tx_type.value), "addr": int(dut.tx_addr.value), "tag": int(dut.tx_tag.value),
                   "req_id": int(dut.tx_req_id.value), "ido": int(dut.tx_ido.value),
                   "compare": data & MASK32, "swap": data >> 32, "cycle": self.cycle}
            self.cas_sent.append(cas)
            line = cas["addr"] >> LINE_SHIFT
            old = self.memory.get(line, 0)
            if old == cas["compare"]:
                self.memory[line] = cas["swap"]
            self.completions.append((self.cycle + self.cas_delay, cas["tag"], old))
        if int(dut.wr_valid.value):
            write = {"ctx": int(dut.wr_ctx.value), "with_image": int(dut.wr_with_image.value),
                     "table": int(dut.wr_table.value), "line": int(dut.wr_line_addr.value),
                     "lines": int(dut.wr_lines.value), "version": int(dut.wr_release_version.value),
                     "cycle": self.cycle}
            self.writes.append(write)
            self.memory[write["line"]] = write["version"]
            self.dones.append((self.cycle + self.wr_delay, write["ctx"]))

    async def wait(self, cycles):
        for _ in range(cycles):
            await RisingEdge(self.dut.clk)

    def send(self, ctx, op, **fields):
        self.commands.append(dict(ctx=ctx, op=op, **fields))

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
