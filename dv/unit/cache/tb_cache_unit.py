"""Object cache unit tests."""

from collections import deque
from dataclasses import dataclass, field

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly

from cache_model import (
    ENTRIES,
    FLUSH_GEN_MASK,
    MASK32,
    TABLES,
    CacheModel,
    index_of,
    new_rng,
)

LIFETIME_RESET = 7340032
FLUSH_GEN_W = 16


@dataclass
class FillSpec:
    table: int
    hash: int
    line_addr: int
    slot_lines: int
    stamp: int
    flush_gen: int
    lines: list
    gap: int = 0
    serial: int = None
    started: int = None
    ended: int = None
    abort_after: int = None

    @property
    def count(self):
        return len(self.lines)


@dataclass
class CopyResult:
    ctx: int
    copied: bool
    fields: dict = field(default_factory=dict)
    lines: dict = field(default_factory=dict)
    asked: int = 0
    answered: int = 0


class Bench:
    """Drives every input once per cycle on the falling edge and hands each cycle to the model."""

    def __init__(self, dut, seed=1):
        self.dut = dut
        self.log = dut._log
        self.rng = new_rng(seed)
        self.model = CacheModel(dut._log)
        self.cycle = 0
        self.rst_n = 0
        self.live = False
        self.written = {}
        self.admits = deque()
        self.copy_queue = deque()
        self.fill_queue = deque()
        self.fill_active = None
        self.fill_line = 0
        self.fill_serial = 0
        self.enable = 0
        self.gens = [0] * TABLES
        self.lifetime = LIFETIME_RESET
        self.flush_next = 0
        self.stamp_load = None
        self.region_ready = 1.0
        self.val_ready = 1.0
        self.region_hold = 0
        self.hints = []
        self.results = {}
        self.asked = {}
        self.open_lines = {}
        self.fill_events = []
        self.stamp = 0
        self.region_writes = []
        self.val_offers = []

    # Clock, reset and the cycle loop

    async def start(self, enable=0xFF):
        cocotb.start_soon(Clock(self.dut.clk, 2604, unit="ps").start())
        self.enable = enable
        self.stamp_load = 0x1000
        await self.reset(4)
        cocotb.start_soon(self.loop())

    async def reset(self, cycles):
        """Hold rst_n low for some cycles, with the loop running or not."""
        self.rst_n = 0
        self.admits.clear()
        self.copy_queue.clear()
        self.fill_queue.clear()
        self.fill_active = None
        self.asked.clear()
        self.open_lines.clear()
        if not self.cycle:
            for _ in range(cycles):
                await FallingEdge(self.dut.clk)
                self.drive()
            self.rst_n = 1
            return
        await self.cycles(cycles)
        self.rst_n = 1

    async def loop(self):
        while True:
            await FallingEdge(self.dut.clk)
            self.cycle += 1
            inputs = self.drive()
            await ReadOnly()
            obs = self.sample(inputs)
            self.model.step(self.cycle, obs)
            self.record(obs)

    def write(self, name, value):
        if self.written.get(name) != value:
            getattr(self.dut, name).value = value
            self.written[name] = value

    def drive(self):
        """Set this cycle's inputs and return them for the model."""
        # No valid in reset or in the first cycle after it, as the units around the cache behave
        live = self.live
        self.live = bool(self.rst_n)
        admit = None
        if self.admits and live:
            admit = self.admits.popleft()
            if callable(admit):
                admit()
                admit = None
        inputs = {"rst_n": self.rst_n, "cache_enable": self.enable, "flush_gen": list(self.gens),
                  "lifetime": self.lifetime, "cache_flush": self.flush_next}
        self.flush_next = 0
        self.write("rst_n", self.rst_n)
        self.write("cache_enable", self.enable)
        self.write("flush_gen", sum(gen << (FLUSH_GEN_W * table) for table, gen in enumerate(self.gens)))
        self.write("lifetime", self.lifetime)
        self.write("cache_flush", inputs["cache_flush"])
        if self.stamp_load is not None:
            self.write("stamp_load", 1)
            self.write("stamp_value", self.stamp_load)
            self.stamp_load = None
        else:
            self.write("stamp_load", 0)

        # Admission
        if admit is not None:
            ctx, table, hash_value, drop = admit[:4]
            if len(admit) > 4:
                admit[4].append(self.cycle)
            self.write("admit_valid", 1)
            self.write("admit_ctx", ctx)
            self.write("admit_table", table)
            self.write("admit_hash", hash_value)
            self.write("admit_drop", drop)
            self.write("admit_is_put", self.rng.getrandbits(1))
            inputs.update(admit_valid=1, admit_ctx=ctx, admit_table=table, admit_hash=hash_value, admit_drop=drop)
        else:
            self.write("admit_valid", 0)
            inputs.update(admit_valid=0, admit_drop=0)

        # Copy request
        copy = self.copy_queue.popleft() if self.copy_queue and live else None
        if copy is not None:
            ctx, table, hash_value = copy
            self.write("copy_valid", 1)
            self.write("copy_ctx", ctx)
            self.write("copy_table", table)
            self.write("copy_hash", hash_value)
            self.asked[ctx] = self.cycle
            self.open_lines[ctx] = {}
            inputs.update(copy_valid=1, copy_ctx=ctx, copy_table=table, copy_hash=hash_value)
        else:
            self.write("copy_valid", 0)
            inputs.update(copy_valid=0)

        # Fill line
        self.drive_fill(inputs, live)

        # Backpressure
        if self.region_hold:
            self.region_hold -= 1
            ready = 0
        else:
            ready = int(self.region_ready >= 1.0 or self.rng.random() < self.region_ready)
        self.write("region_ready", ready)
        val_ready = int(self.val_ready >= 1.0 or self.rng.random() < self.val_ready)
        self.write("val_ready", val_ready)
        inputs.update(region_ready=ready, val_ready=val_ready)
        return inputs

    def drive_fill(self, inputs, live):
        fill = self.fill_active
        if fill is None and self.fill_queue and live:
            head = self.fill_queue[0]
            if head.gap > 0:
                head.gap -= 1
            else:
                fill = self.fill_active = self.fill_queue.popleft()
                self.fill_line = 0
                self.fill_serial += 1
                fill.serial = self.fill_serial
                fill.started = self.cycle
                self.write("fill_table", fill.table)
                self.write("fill_hash", fill.hash)
                self.write("fill_line_addr", fill.line_addr)
                self.write("fill_slot_lines", fill.slot_lines)
                self.write("fill_stamp", fill.stamp)
                self.write("fill_flush_gen", fill.flush_gen)
        if fill is None or not self.rst_n:
            self.write("fill_valid", 0)
            inputs.update(fill_valid=0)
            return
        line = self.fill_line
        last = line == fill.count - 1
        self.write("fill_valid", 1)
        self.write("fill_first", int(line == 0))
        self.write("fill_last", int(last))
        self.write("fill_line", line)
        self.write("fill_data", fill.lines[line])
        inputs.update(fill_valid=1, fill_first=int(line == 0), fill_last=int(last), fill_line=line,
                      fill_data=fill.lines[line], fill_table=fill.table, fill_hash=fill.hash,
                      fill_line_addr=fill.line_addr, fill_slot_lines=fill.slot_lines, fill_stamp=fill.stamp,
                      fill_flush_gen=fill.flush_gen)
        self.fill_line += 1
        if last:
            fill.ended = self.cycle
            self.fill_active = None

    def sample(self, inputs):
        dut = self.dut
        obs = inputs
        obs["stamp"] = int(dut.stamp.value)
        for name in ("hint_valid", "region_valid", "val_valid", "stat_fills", "stat_fill_drops", "stat_other"):
            obs[name] = int(getattr(dut, name).value)
        if obs["hint_valid"]:
            obs["hint_ctx"] = int(dut.hint_ctx.value)
        if obs["region_valid"]:
            for name in ("region_ctx", "region_line", "region_data"):
                obs[name] = int(getattr(dut, name).value)
        if obs["val_valid"]:
            obs["val_ctx"] = int(dut.val_ctx.value)
            obs["val_copied"] = int(dut.val_copied.value)
            if obs["val_copied"]:
                for name in ("val_line_addr", "val_slot_lines", "val_copy_lines", "val_stamp", "val_data"):
                    obs[name] = int(getattr(dut, name).value)
        return obs

    def record(self, obs):
        self.stamp = obs["stamp"]
        if not obs["rst_n"]:
            return
        if obs["hint_valid"]:
            self.hints.append((self.cycle, obs["hint_ctx"]))
            del self.hints[:-64]
        if obs["region_valid"] and obs["region_ready"]:
            self.region_writes.append(self.cycle)
            lines = self.open_lines.get(obs["region_ctx"])
            if lines is not None:
                lines[obs["region_line"]] = obs["region_data"]
        if obs["val_valid"]:
            self.val_offers.append(self.cycle)
        if obs["val_valid"] and obs["val_ready"]:
            ctx = obs["val_ctx"]
            fields = {name[4:]: obs[name] for name in obs if name.startswith("val_") and name != "val_ready"}
            self.results[ctx] = CopyResult(ctx, bool(obs["val_copied"]), fields, self.open_lines.pop(ctx, {}),
                                           self.asked.pop(ctx, None), self.cycle)
        for kind, name in (("commit", "stat_fills"), ("drop", "stat_fill_drops")):
            if obs[name]:
                self.fill_events.append((self.cycle, kind))

    # Waiting

    async def cycles(self, count):
        target = self.cycle + count
        while self.cycle < target:
            await FallingEdge(self.dut.clk)

    async def wait_for(self, condition, limit, what):
        for _ in range(limit):
            if condition():
                return
            await FallingEdge(self.dut.clk)
        assert condition(), f"cycle {self.cycle}: timed out after {limit} cycles waiting for {what}"

    # Settings

    def set_enable(self, table, on):
        if on:
            self.enable |= 1 << table
        else:
            self.enable &= ~(1 << table)

    def flush(self, tables):
        """Step the flush generation of each table and pulse its flush, as a register write does."""
        mask = 0
        for table in tables:
            self.gens[table] = (self.gens[table] + 1) & FLUSH_GEN_MASK
            mask |= 1 << table
        self.flush_next = mask

    def write_lifetime(self, value):
        self.lifetime = value
        self.flush(range(TABLES))

    def deposit_stamp(self, value):
        self.stamp_load = value & MASK32

    # Stimulus

    def make_fill(self, table, hash_value, count=4, slot_lines=None, stamp=None, flush_gen=None, gap=0):
        """A fill of count lines whose GET was admitted a little earlier."""
        if stamp is None:
            stamp = (self.stamp - self.rng.randrange(40, 400)) & MASK32
        return FillSpec(table, hash_value, self.rng.getrandbits(40) << 2, slot_lines or max(count, 1), stamp & MASK32,
                        self.gens[table] if flush_gen is None else flush_gen,
                        [self.rng.getrandbits(512) for _ in range(count)], gap)

    async def fill(self, spec, settle=True):
        """Drive a fill and wait for its counter event."""
        self.fill_queue.append(spec)
        await self.wait_for(lambda: spec.ended is not None, 200, "the fill to be driven")
        if settle:
            return await self.fill_outcome(spec)
        return None

    async def fill_outcome(self, spec):
        def done():
            return any(fill.serial == spec.serial for fill, _, _ in self.model.fill_results)
        await self.wait_for(done, 40, f"the counter event of fill #{spec.serial}")
        await self.cycles(3)
        return next(kind for fill, kind, _ in self.model.fill_results if fill.serial == spec.serial)

    async def admit(self, ctx, table, hash_value, drop=0):
        """Admit one request and return whether it was hinted."""
        admitted = []
        self.admits.append((ctx, table, hash_value, drop, admitted))
        await self.wait_for(lambda: admitted, 50, "the admission")
        await self.cycles(3)
        return (admitted[0] + 1, ctx) in self.hints

    async def advance_stamp(self, target):
        """Move the stamp forward to target, through each quarter on the way, as a counter would."""
        while (self.stamp >> 30) != (target >> 30):
            self.deposit_stamp(((self.stamp & 0xC000_0000) + 0x4000_0000 + 0x10) & MASK32)
            await self.cycles(3)
        self.deposit_stamp(target)
        await self.cycles(3)

    async def copy(self, ctx, table, hash_value, limit=2000):
        self.results.pop(ctx, None)
        self.copy_queue.append((ctx, table, hash_value))
        await self.wait_for(lambda: ctx in self.results, limit, f"the copy outcome of ctx {ctx}")
        return self.results.pop(ctx)

    def check_copy(self, result, spec):
        """A copy that moved exactly the lines of this fill, with its fields."""
        assert result.copied, f"ctx {result.ctx}: copy refused, expected {spec.count} lines of fill #{spec.serial}"
        fields = result.fields
        assert fields["copy_lines"] == spec.count, f"copy_lines {fields['copy_lines']}, fill had {spec.count}"
        assert fields["slot_lines"] == spec.slot_lines, f"slot_lines {fields['slot_lines']} for {spec.slot_lines}"
        assert fields["line_addr"] == spec.line_addr, f"line_addr {fields['line_addr']:#x} for {spec.line_addr:#x}"
        assert fields["stamp"] == spec.stamp, f"stamp {fields['stamp']:#x} for {spec.stamp:#x}"
        assert fields["data"] == spec.lines[0], "line 0 to the validator differs from the fill's line 0"
        assert result.lines == dict(enumerate(spec.lines)), \
            f"region lines {sorted(result.lines)} differ from the {spec.count} lines of the fill"

    async def drain(self, limit=4000):
        self.region_ready = 1.0
        self.val_ready = 1.0
        await self.wait_for(lambda: not self.copy_queue and not self.fill_queue and self.fill_active is None,
                            limit, "the bench's queues to empty")
        await self.wait_for(self.model.idle, limit, "every copy and fill to finish")
        await self.cycles(4)

    def report(self, name):
        counts = self.model.counts
        self.log.info("%s: cycle %d, %d hints, %d misses, %d copies (%d copied, %d refused), %d region writes, "
                      "%d fills started, %d committed, %d dropped", name, self.cycle, counts["hints"],
                      counts["misses"], counts["copies"], counts["copied"], counts["refused"],
                      counts["region_writes"], counts["fills_started"], counts["fills"], counts["fill_drops"])


def key(rng, index=None, table=None):
    """A table and a hash, on a given index if asked."""
    value = rng.getrandbits(32)
    if index is not None:
        value = (value & ~(ENTRIES - 1)) | index
    return (rng.randrange(TABLES) if table is None else table), value


async def filled(bench, table, hash_value, count=4, **options):
    spec = bench.make_fill(table, hash_value, count, **options)
    outcome = await bench.fill(spec)
    assert outcome == "commit", f"fill of table {table} hash {hash_value:#010x} was {outcome}, expected a commit"
    return spec


# Hints


@cocotb.test()
async def test_hint(dut):
    """A hint the cycle after an admission of a valid entry's table and hash, and none otherwise."""
    bench = Bench(dut, 11)
    await bench.start()
    table, hash_value = 2, 0x5A5A_3C11
    spec = await filled(bench, table, hash_value, 2)
    assert await bench.admit(5, table, hash_value), "no hint for the filled entry"
    dut._log.info("hint for ctx 5 on the filled entry")

    # Misses of every kind
    cases = [("other table", 3, hash_value), ("hash bit 7 differs", table, hash_value ^ 0x80),
             ("hash bit 31 differs", table, hash_value ^ 0x8000_0000), ("other index", table, hash_value ^ 0x01),
             ("empty entry", table, 0x1234_0042)]
    for name, other_table, other_hash in cases:
        assert not await bench.admit(6, other_table, other_hash), f"hint on a miss: {name}"
        dut._log.info("no hint: %s", name)
    assert not await bench.admit(7, table, hash_value, drop=1), "hint for a dropped admission"
    dut._log.info("no hint for a dropped admission")

    # Cache bit clear, then set again
    bench.set_enable(table, False)
    await bench.cycles(2)
    assert not await bench.admit(8, table, hash_value), "hint while the table's cache bit is clear"
    bench.set_enable(table, True)
    await bench.cycles(2)
    assert await bench.admit(9, table, hash_value), "no hint once the cache bit is set again"
    dut._log.info("no hint while the cache bit is clear, a hint once it is set again")

    # Admissions back to back, hits and misses alternating
    ctxs = list(range(20, 36))
    for ctx in ctxs:
        bench.admits.append((ctx, table, hash_value if ctx % 2 else hash_value ^ 0x100, 0))
    await bench.wait_for(lambda: not bench.admits, 40, "the admissions")
    await bench.cycles(3)
    hinted = [ctx for _, ctx in bench.hints if ctx in ctxs]
    assert hinted == [ctx for ctx in ctxs if ctx % 2], f"back-to-back admissions hinted {hinted}"
    dut._log.info("16 back-to-back admissions: hints for exactly the 8 hits")
    result = await bench.copy(1, table, hash_value)
    bench.check_copy(result, spec)
    bench.report("test_hint")


# Copies


@cocotb.test()
async def test_copy_lines(dut):
    """Copies of 1 to 4 lines under region and validator backpressure."""
    bench = Bench(dut, 12)
    await bench.start()
    bench.region_ready = 0.4
    bench.val_ready = 0.5
    for count in (1, 2, 3, 4):
        for slot in sorted({count, 4}):
            table, hash_value = key(bench.rng)
            spec = await filled(bench, table, hash_value, count, slot_lines=slot)
            assert await bench.admit(count, table, hash_value), "no hint for a filled entry"
            result = await bench.copy(40 + count, table, hash_value)
            bench.check_copy(result, spec)
            dut._log.info("copy of %d lines in a %d-line slot: region lines and validator fields match, "
                          "%d cycles from request to message", count, slot, result.answered - result.asked)

    # A copy whose region writes wait long
    table, hash_value = key(bench.rng)
    spec = await filled(bench, table, hash_value, 4)
    bench.region_hold = 60
    result = await bench.copy(50, table, hash_value)
    bench.check_copy(result, spec)
    assert result.answered - result.asked > 60, "the copy finished while the region took no write"
    dut._log.info("copy held 60 cycles by the region: finished %d cycles after its request",
                  result.answered - result.asked)

    # Copies of one entry from several contexts at once
    bench.region_ready = 0.6
    for ctx in range(60, 68):
        bench.copy_queue.append((ctx, table, hash_value))
    await bench.wait_for(lambda: all(ctx in bench.results for ctx in range(60, 68)), 2000, "eight copies")
    for ctx in range(60, 68):
        bench.check_copy(bench.results.pop(ctx), spec)
    dut._log.info("eight copies of one entry queued together: every one moved the same 4 lines")
    await bench.drain()
    bench.report("test_copy_lines")


@cocotb.test()
async def test_recheck_fails(dut):
    """A copy after a hint is refused when the entry changed: replaced, flushed, expired, cache bit clear, too old."""
    bench = Bench(dut, 13)
    await bench.start()
    bench.region_ready = 0.7

    async def hinted_entry(table, hash_value, count=3, **options):
        spec = await filled(bench, table, hash_value, count, **options)
        assert await bench.admit(3, table, hash_value), "no hint for a filled entry"
        return spec

    async def refused(ctx, table, hash_value, what):
        result = await bench.copy(ctx, table, hash_value)
        assert not result.copied, f"{what}: the copy went ahead"
        assert not result.lines, f"{what}: region writes before a refusal"
        dut._log.info("%s: copy refused at once, %d cycles after its request", what,
                      result.answered - result.asked)

    # Replaced by a fill of another hash on the same index
    table, hash_value = 1, 0x0BAD_0005
    await hinted_entry(table, hash_value)
    other = await filled(bench, table, hash_value ^ 0x1000, 2)
    await refused(10, table, hash_value, "entry replaced")
    bench.check_copy(await bench.copy(11, table, hash_value ^ 0x1000), other)

    # Flushed
    await hinted_entry(table, hash_value)
    bench.flush([table])
    await bench.cycles(2)
    await refused(12, table, hash_value, "table flushed")

    # Cache bit clear
    await hinted_entry(table, hash_value)
    bench.set_enable(table, False)
    await bench.cycles(2)
    await refused(13, table, hash_value, "cache bit clear")
    bench.set_enable(table, True)
    await bench.cycles(2)
    result = await bench.copy(14, table, hash_value)
    assert result.copied, "the copy was refused once the cache bit was set again"

    # Too old for LIFETIME
    bench.lifetime = 5000
    spec = await hinted_entry(table, hash_value, stamp=bench.stamp - 4900)
    await bench.cycles(120)
    await refused(15, table, hash_value, "older than LIFETIME")
    bench.lifetime = 20000
    await bench.cycles(2)
    bench.check_copy(await bench.copy(16, table, hash_value), spec)
    dut._log.info("the same entry copies once LIFETIME is raised")

    # Expired: the stamp reaches the fill stamp's quarter plus 2
    bench.lifetime = MASK32
    spec = await hinted_entry(table, hash_value, stamp=bench.stamp)
    await bench.advance_stamp(((spec.stamp & 0xC000_0000) + 0x7FFF_FF00) & MASK32)
    bench.check_copy(await bench.copy(17, table, hash_value), spec)
    await bench.cycles(300)
    await refused(18, table, hash_value, "expired")
    await bench.drain()
    bench.report("test_recheck_fails")


@cocotb.test()
async def test_lifetime_age(dut):
    """The copy's age check: stamp minus fill stamp against LIFETIME, unsigned, across a stamp wrap."""
    bench = Bench(dut, 14)
    await bench.start()
    bench.lifetime = 3000
    table = 4
    for start in (0x0000_2000, 0xFFFF_FF00):
        await bench.advance_stamp(start)
        hash_value = bench.rng.getrandbits(32)
        spec = await filled(bench, table, hash_value, 2, stamp=start - 200)
        await bench.cycles(2000)
        bench.check_copy(await bench.copy(20, table, hash_value), spec)
        dut._log.info("stamp %#010x: copy at age %d of LIFETIME 3000 goes ahead", start,
                      (bench.stamp - spec.stamp) & MASK32)
        await bench.cycles(1000)
        result = await bench.copy(21, table, hash_value)
        assert not result.copied, f"copy at age {(bench.stamp - spec.stamp) & MASK32} went ahead"
        dut._log.info("stamp %#010x: copy at age %d refused", start, (bench.stamp - spec.stamp) & MASK32)
    bench.report("test_lifetime_age")


@cocotb.test()
async def test_copy_age_each_entry(dut):
    """Copies of a young and an old entry asked in consecutive cycles are each judged on their own fill stamp."""
    bench = Bench(dut, 26)
    await bench.start()
    bench.lifetime = 3000
    table = 5

    # Let the bench see the stamp before fill stamps are taken from it
    await bench.cycles(4)

    # Fill two young and two old entries on four indexes
    young = []
    old = []
    for number in range(4):
        hash_value = (bench.rng.getrandbits(25) << 7) | (16 + number)
        age = 100 if number % 2 == 0 else 6000
        spec = await filled(bench, table, hash_value, 1 + number % 2, stamp=bench.stamp - age)
        is_young = age < bench.lifetime
        (young if is_young else old).append((hash_value, spec, is_young))

    # Ask each pair in consecutive cycles, the young entry first and then the old one first
    ctx = 30
    for first, second in ((young[0], old[0]), (old[1], young[1]), (young[1], old[1]), (old[0], young[0])):
        pair = []
        for hash_value, spec, is_young in (first, second):
            bench.copy_queue.append((ctx, table, hash_value))
            pair.append((ctx, spec, is_young))
            ctx += 1
        await bench.wait_for(lambda: all(number in bench.results for number, _, _ in pair), 400, "the pair of copies")
        for number, spec, is_young in pair:
            result = bench.results.pop(number)
            age = (bench.stamp - spec.stamp) & MASK32
            if is_young:
                bench.check_copy(result, spec)
            else:
                assert not result.copied, f"ctx {number}: copy of an entry at age {age} went ahead, LIFETIME 3000"
            dut._log.info("ctx %d: entry at age %d %s", number, age, "copied" if result.copied else "refused")
        await bench.cycles(20)
    await bench.drain()
    bench.report("test_copy_age_each_entry")


# Fills


@cocotb.test()
async def test_fill_then_hit(dut):
    """A committed fill counts CACHE_FILLS and is hinted and copied; a fill replaces what the entry held."""
    bench = Bench(dut, 15)
    await bench.start()
    table, hash_value = 6, 0x7777_0101
    first = await filled(bench, table, hash_value, 4)
    assert bench.fill_events and bench.fill_events[-1][1] == "commit", "no CACHE_FILLS for the commit"
    assert await bench.admit(1, table, hash_value)
    bench.check_copy(await bench.copy(2, table, hash_value), first)
    dut._log.info("fill committed, hinted and copied")

    # Fills back to back on one index, the last one wins
    specs = [bench.make_fill(table, hash_value ^ (step << 8), 1 + step % 4) for step in range(4)]
    for spec in specs:
        bench.fill_queue.append(spec)
    await bench.wait_for(lambda: specs[-1].ended is not None, 100, "four fills")
    for spec in specs:
        assert await bench.fill_outcome(spec) == "commit", f"fill #{spec.serial} dropped"
    for spec in specs[:-1]:
        assert not await bench.admit(3, spec.table, spec.hash), "hint for a replaced fill"
    assert await bench.admit(4, table, specs[-1].hash)
    bench.check_copy(await bench.copy(5, table, specs[-1].hash), specs[-1])
    dut._log.info("four back-to-back fills of one index: the last one holds the entry")
    bench.report("test_fill_then_hit")


@cocotb.test()
async def test_fill_pinned(dut):
    """A fill whose first line comes while a copy of its entry is pinned is dropped whole."""
    bench = Bench(dut, 16)
    await bench.start()
    table = 3
    outcomes = {}
    for offset in range(0, 14):
        hash_value = (bench.rng.getrandbits(25) << 7) | (offset + 1)
        old = await filled(bench, table, hash_value, 4)
        new = bench.make_fill(table, hash_value, 1, slot_lines=4, gap=offset)
        bench.region_hold = 24
        bench.copy_queue.append((30, table, hash_value))
        bench.fill_queue.append(new)
        await bench.wait_for(lambda: 30 in bench.results, 400, "the copy")
        copy = bench.results.pop(30)
        fill = await bench.fill_outcome(new)

        # A fill that commits before the re-check is the one copied
        moved = "refused"
        if copy.copied:
            moved = "new" if fill == "commit" and copy.fields["copy_lines"] == new.count else "old"
            bench.check_copy(copy, new if moved == "new" else old)
        outcomes[offset] = (moved, fill)
        dut._log.info("fill %d cycles after the copy request: copy %s, fill %s", offset,
                      {"old": "moved the old lines", "new": "moved the new fill", "refused": "refused"}[moved],
                      fill)

        # A drop on the pin leaves the entry as it was. A fill that meets the re-check in its own cycle may
        # instead clear the entry and lose the data port to the copy's first read.
        if moved == "old" and fill == "drop":
            kept = await bench.admit(31, table, hash_value)
            if kept:
                bench.check_copy(await bench.copy(32, table, hash_value), old)
                outcomes[offset] += ("kept",)
        elif fill == "commit":
            bench.check_copy(await bench.copy(32, table, hash_value), new)
        assert (moved, fill) != ("refused", "drop"), "a refused copy pins nothing, yet the fill was dropped"
    pinned = [offset for offset, outcome in outcomes.items() if outcome == ("old", "drop", "kept")]
    assert pinned, f"no fill was dropped on a pinned entry, leaving it, at any offset: {outcomes}"
    dut._log.info("fills dropped on the pinned entry, which kept its lines, at offsets %s", pinned)
    bench.report("test_fill_pinned")


@cocotb.test()
async def test_fill_port_busy(dut):
    """A fill of another entry whose lines meet a copy's data reads is dropped whole, or commits intact."""
    bench = Bench(dut, 17)
    await bench.start()
    table = 5
    source_hash = 0x4444_0010
    source = await filled(bench, table, source_hash, 4)
    drops = 0
    for index_step in (1, 2, 3):
        for offset in range(-2, 8):
            hash_value = (bench.rng.getrandbits(25) << 7) | (0x10 + index_step * 8 + offset + 2)
            spec = bench.make_fill(table, hash_value, 4, gap=max(offset, 0))
            if offset < 0:
                bench.fill_queue.append(spec)
                await bench.cycles(-offset)
                bench.copy_queue.append((40, table, source_hash))
            else:
                bench.copy_queue.append((40, table, source_hash))
                bench.fill_queue.append(spec)
            await bench.wait_for(lambda: 40 in bench.results, 400, "the copy")
            bench.check_copy(bench.results.pop(40), source)
            outcome = await bench.fill_outcome(spec)
            hinted = await bench.admit(41, table, hash_value)
            if outcome == "commit":
                assert hinted, "no hint for a committed fill"
                bench.check_copy(await bench.copy(42, table, hash_value), spec)
            else:
                drops += 1
                assert not hinted, "hint on an entry whose fill was dropped"
            dut._log.info("fill starting %d cycles after the copy request, index %#x: %s", offset,
                          index_of(hash_value), outcome)
    assert drops, "no fill met a copy's read of the data port"
    dut._log.info("%d of 30 fills dropped on the busy data port, the copy always intact", drops)
    bench.report("test_fill_port_busy")


@cocotb.test()
async def test_fill_flush_and_cache_bit(dut):
    """A fill commits only with its table's cache bit set and its flush generation current at the last line."""
    bench = Bench(dut, 18)
    await bench.start()
    table = 7

    async def dropped(spec, action, when, what):
        bench.fill_queue.append(spec)
        await bench.wait_for(lambda: spec.started is not None, 50, "the fill's first line")
        await bench.cycles(when)
        action()
        outcome = await bench.fill_outcome(spec)
        assert outcome == "drop", f"{what}: fill {outcome}"
        assert not await bench.admit(1, spec.table, spec.hash), f"{what}: hint on the dropped fill's entry"
        dut._log.info("%s: dropped, CACHE_FILL_DROPS counted, entry empty", what)

    # Flush during the fill
    hash_value = 0x1111_0021
    await filled(bench, table, hash_value, 2)
    await dropped(bench.make_fill(table, hash_value, 4), lambda: bench.flush([table]), 0, "flush mid-fill")

    # Flush before the first line of a fill that carries the old generation
    spec = bench.make_fill(table, hash_value, 3, flush_gen=(bench.gens[table] - 1) & FLUSH_GEN_MASK)
    bench.fill_queue.append(spec)
    assert await bench.fill_outcome(spec) == "drop", "fill of an older generation committed"
    dut._log.info("fill of the generation before the flush: dropped")

    # Cache bit cleared before the last line
    await filled(bench, table, hash_value, 3)
    await dropped(bench.make_fill(table, hash_value, 4), lambda: bench.set_enable(table, False), 0,
                  "cache bit cleared before the last line")
    bench.set_enable(table, True)
    await bench.cycles(2)

    # Flush of another table leaves the fill alone
    spec = bench.make_fill(table, hash_value, 4)
    bench.fill_queue.append(spec)
    await bench.cycles(2)
    bench.flush([table - 1])
    assert await bench.fill_outcome(spec) == "commit", "fill dropped by a flush of another table"
    bench.check_copy(await bench.copy(2, table, hash_value), spec)
    dut._log.info("flush of another table mid-fill: committed and copied")
    bench.report("test_fill_flush_and_cache_bit")


@cocotb.test()
async def test_flush_lifetime_write(dut):
    """A LIFETIME write flushes every table and drops the fill in flight."""
    bench = Bench(dut, 19)
    await bench.start()
    keys = [(table, (bench.rng.getrandbits(25) << 7) | (table * 9)) for table in range(TABLES)]
    for table, hash_value in keys:
        await filled(bench, table, hash_value, 1 + table % 4)
    for table, hash_value in keys:
        assert await bench.admit(table, table, hash_value), f"no hint on table {table} before the write"
    spec = bench.make_fill(2, 0x2222_0077, 4)
    bench.fill_queue.append(spec)
    await bench.wait_for(lambda: spec.started is not None, 50, "the fill's first line")
    bench.write_lifetime(LIFETIME_RESET - 1)
    assert await bench.fill_outcome(spec) == "drop", "fill in flight at the LIFETIME write committed"
    for table, hash_value in keys:
        assert not await bench.admit(table, table, hash_value), f"hint on table {table} after the write"
    assert not await bench.admit(9, 2, spec.hash), "hint for the fill in flight"
    dut._log.info("LIFETIME write: every table's entries flushed, the fill in flight dropped")

    # New fills commit at the new generations
    spec = await filled(bench, 2, spec.hash, 2)
    bench.check_copy(await bench.copy(3, 2, spec.hash), spec)
    bench.report("test_flush_lifetime_write")


@cocotb.test()
async def test_flush_one_table(dut):
    """A flush of one table clears its entries in one cycle and leaves the others."""
    bench = Bench(dut, 20)
    await bench.start()
    entries = []
    for number in range(24):
        table = number % 4
        hash_value = (bench.rng.getrandbits(25) << 7) | (number * 5)
        entries.append((table, hash_value, await filled(bench, table, hash_value, 1 + number % 4)))
    bench.flush([2])
    await bench.cycles(1)
    for table, hash_value, spec in entries:
        hinted = await bench.admit(1, table, hash_value)
        assert hinted == (table != 2), f"table {table}: hint {hinted} after the flush of table 2"
    for table, hash_value, spec in entries[:8]:
        result = await bench.copy(2, table, hash_value)
        if table == 2:
            assert not result.copied, "copy of a flushed entry went ahead"
        else:
            bench.check_copy(result, spec)
    dut._log.info("flush of table 2: its 6 entries gone, 18 entries of tables 0, 1 and 3 kept")

    # Admission in the cycle right after the flush pulse
    table, hash_value, _ = entries[1]
    assert await bench.admit(5, table, hash_value), "no hint before the flush"
    admitted = []
    bench.admits.extend([lambda: bench.flush([table]), (6, table, hash_value, 0, admitted)])
    await bench.cycles(6)
    assert admitted and (admitted[0] + 1, 6) not in bench.hints, "hint for an admission the cycle after a flush"
    dut._log.info("admission in the cycle after the flush pulse: no hint")
    bench.report("test_flush_one_table")


# Expiry


@cocotb.test()
async def test_expiry(dut):
    """An entry expires when the stamp's top two bits reach its fill stamp's plus 2, around every boundary."""
    bench = Bench(dut, 21)
    await bench.start()
    bench.lifetime = MASK32
    table = 1
    # Fill stamp, then the stamps where the entry must still live and where it must be gone
    cases = [
        (0x3FFF_FFF0, [0x7FFF_FF00], 0x8000_0000),
        (0x0000_0010, [0x4000_0100, 0x7FFF_FF00], 0x8000_0000),
        (0x4000_0008, [0x8000_0010, 0xBFFF_FF00], 0xC000_0000),
        (0x7FFF_FFF8, [0x8000_0010, 0xBFFF_FF00], 0xC000_0000),
        (0x8000_0004, [0xC000_0010, 0xFFFF_FF00], 0x0000_0000),
        (0xFFFF_FFF0, [0x0000_0100, 0x3FFF_FF00], 0x4000_0000),
    ]
    for number, (fill_stamp, alive, boundary) in enumerate(cases):
        await bench.advance_stamp(fill_stamp + 4)
        hash_value = (bench.rng.getrandbits(25) << 7) | (number + 1)
        spec = await filled(bench, table, hash_value, 2, stamp=fill_stamp)
        for stamp in alive:
            await bench.advance_stamp(stamp)
            assert await bench.admit(1, table, hash_value), f"fill stamp {fill_stamp:#010x}: no hint at {stamp:#010x}"
        bench.check_copy(await bench.copy(2, table, hash_value), spec)

        # Admit every cycle across the boundary and find where the hints stop
        await bench.advance_stamp((boundary - 8) & MASK32)
        start = bench.cycle
        for ctx in range(16):
            bench.admits.append((ctx, table, hash_value, 0))
        await bench.cycles(22)
        hinted = [ctx for cycle, ctx in bench.hints if cycle > start]
        assert hinted and hinted == list(range(len(hinted))), f"hints {hinted} across the boundary"
        assert 5 <= len(hinted) <= 9, f"fill stamp {fill_stamp:#010x}: hints stopped after {len(hinted)} " \
                                      f"admissions, the boundary {boundary:#010x} came after 8"
        result = await bench.copy(3, table, hash_value)
        assert not result.copied, f"fill stamp {fill_stamp:#010x}: copy after expiry went ahead"
        dut._log.info("fill stamp %#010x: alive at %s, gone from %#010x (hints for %d of 16 admissions)",
                      fill_stamp, ", ".join(f"{stamp:#010x}" for stamp in alive), boundary, len(hinted))
    bench.report("test_expiry")


# DR-21 cases and reset


@cocotb.test()
async def test_short_refill(dut):
    """A 2-line fill over an entry that held 4 lines: the copy moves exactly 2."""
    bench = Bench(dut, 22)
    await bench.start()
    table, hash_value = 0, 0x2121_0003
    await filled(bench, table, hash_value, 4)
    spec = await filled(bench, table, hash_value, 2, slot_lines=4)
    result = await bench.copy(4, table, hash_value)
    bench.check_copy(result, spec)
    assert sorted(result.lines) == [0, 1], f"region lines {sorted(result.lines)}"
    dut._log.info("2-line fill over 4 lines: copy_lines 2, slot_lines 4, region lines 0 and 1 only")

    # Refill with one line from a different key, then with 3
    for count in (1, 3):
        spec = await filled(bench, table, hash_value, count, slot_lines=4)
        bench.check_copy(await bench.copy(5, table, hash_value), spec)
        dut._log.info("%d-line refill: exactly %d lines copied", count, count)
    bench.report("test_short_refill")


@cocotb.test()
async def test_reset_cases(dut):
    """Reset in a copy and in a fill, a fill and a copy right after reset, and nothing left from before."""
    bench = Bench(dut, 23)
    await bench.start()
    table, hash_value = 2, 0x3333_0050
    spec = await filled(bench, table, hash_value, 4)

    # Reset in the middle of a copy
    bench.region_ready = 0.3
    bench.copy_queue.append((9, table, hash_value))
    await bench.wait_for(lambda: 9 in bench.open_lines and bench.open_lines[9], 200, "the copy's first write")
    dut._log.info("reset after %d region writes of a copy", len(bench.open_lines[9]))
    await bench.reset(3)
    before = len(bench.region_writes)
    await bench.cycles(30)
    assert len(bench.region_writes) == before and 9 not in bench.results, "the copy went on after reset"
    assert not await bench.admit(1, table, hash_value), "hint on an entry from before reset"
    result = await bench.copy(2, table, hash_value)
    assert not result.copied, "copy of an entry from before reset"
    dut._log.info("after reset: no hint and a refused copy for the old entry, no write of the old copy")
    bench.region_ready = 1.0

    # Reset with copies queued
    spec = await filled(bench, table, hash_value, 4)
    bench.region_ready = 0.0
    for ctx in range(20, 30):
        bench.copy_queue.append((ctx, table, hash_value))
    await bench.cycles(16)
    await bench.reset(2)
    bench.region_ready = 1.0
    await bench.cycles(60)
    assert not any(ctx in bench.results for ctx in range(20, 30)), "a copy queued before reset was answered"
    dut._log.info("reset with 10 copies queued: none answered after it")

    # Reset in the middle of a fill
    spec = bench.make_fill(table, hash_value, 4)
    bench.fill_queue.append(spec)
    await bench.wait_for(lambda: spec.started is not None, 50, "the fill")
    await bench.cycles(1)
    events = len(bench.fill_events)
    await bench.reset(2)
    await bench.cycles(30)
    assert len(bench.fill_events) == events, "a counter event for a fill cut by reset"
    assert not await bench.admit(1, table, hash_value), "hint after a fill cut by reset"
    dut._log.info("reset in a fill: no counter event, entry empty")

    # Admission and copy at the first cycle that may carry them, then a fill right after reset
    await bench.reset(2)
    bench.admits.append((3, table, hash_value, 0))
    bench.copy_queue.append((4, table, hash_value))
    await bench.wait_for(lambda: bench.rst_n and not bench.admits, 10, "the admission")
    spec = bench.make_fill(table, hash_value, 2, slot_lines=3)
    bench.fill_queue.append(spec)
    await bench.wait_for(lambda: 4 in bench.results, 200, "the copy")
    assert not bench.results.pop(4).copied, "copy right after reset went ahead"
    assert not any(ctx == 3 for _, ctx in bench.hints[-4:]), "hint right after reset"
    assert await bench.fill_outcome(spec) == "commit", "fill right after reset dropped"
    result = await bench.copy(6, table, hash_value)
    bench.check_copy(result, spec)
    dut._log.info("first admission and copy after reset: no hint, refused; fill right after reset copies "
                  "exactly its 2 lines")
    bench.report("test_reset_cases")


# Counters and throughput


@cocotb.test()
async def test_counters(dut):
    """CACHE_FILLS and CACHE_FILL_DROPS count each fill once, and the cache raises no other event."""
    bench = Bench(dut, 24)
    await bench.start()
    table = 4
    expected = {"commit": 0, "drop": 0}
    for number in range(12):
        hash_value = (bench.rng.getrandbits(25) << 7) | number
        spec = bench.make_fill(table, hash_value, 1 + number % 4)
        if number % 3 == 1:
            spec.flush_gen = (spec.flush_gen + 1) & FLUSH_GEN_MASK
        bench.fill_queue.append(spec)
        expected["drop" if number % 3 == 1 else "commit"] += 1
    await bench.drain()
    seen = {kind: sum(1 for _, event in bench.fill_events if event == kind) for kind in expected}
    assert seen == expected, f"counter events {seen}, expected {expected}"
    spec = bench.make_fill(table, 0x0F0F_0070, 4)
    bench.fill_queue.append(spec)
    await bench.wait_for(lambda: spec.started is not None, 50, "the fill's first line")
    bench.set_enable(table, False)
    assert await bench.fill_outcome(spec) == "drop"
    seen = {kind: sum(1 for _, event in bench.fill_events if event == kind) for kind in expected}
    assert seen == {"commit": expected["commit"], "drop": expected["drop"] + 1}, f"counter events {seen}"
    dut._log.info("12 back-to-back fills and one whose cache bit cleared before its last line: %d CACHE_FILLS, "
                  "%d CACHE_FILL_DROPS", seen["commit"], seen["drop"])

    # A fill of a table whose cache bit is clear at its first line starts nothing
    await bench.cycles(4)
    spec = bench.make_fill(table, 0x0F0F_0071, 2)
    bench.fill_queue.append(spec)
    await bench.wait_for(lambda: any(fill.serial == spec.serial for fill, _, _ in bench.model.fill_results),
                         60, "the fill's outcome")
    outcome = next(kind for fill, kind, _ in bench.model.fill_results if fill.serial == spec.serial)
    dut._log.info("fill with the cache bit clear at its first line: %s", outcome)
    assert outcome in ("unstarted", "drop"), f"fill with the cache bit clear {outcome}"
    bench.report("test_counters")


@cocotb.test()
async def test_copy_throughput(dut):
    """One 4-line copy every 8 cycles is sustained without backpressure."""
    bench = Bench(dut, 25)
    await bench.start()
    keys = []
    for number in range(16):
        table, hash_value = number % TABLES, (bench.rng.getrandbits(25) << 7) | (number * 7)
        keys.append((table, hash_value, await filled(bench, table, hash_value, 4)))
    copies = 96
    start = bench.cycle
    for number in range(copies):
        table, hash_value, _ = keys[number % len(keys)]
        bench.copy_queue.append((number, table, hash_value))
        await bench.cycles(8)
    await bench.wait_for(lambda: all(ctx in bench.results for ctx in range(copies)), 400, "every copy")
    results = [bench.results.pop(ctx) for ctx in range(copies)]
    for number, result in enumerate(results):
        bench.check_copy(result, keys[number % len(keys)][2])
    latencies = [result.answered - result.asked for result in results]
    span = results[-1].answered - results[0].answered
    dut._log.info("%d copies asked every 8 cycles: latency %d to %d cycles, last message %d cycles after the "
                  "first (%.2f cycles per copy)", copies, min(latencies), max(latencies), span,
                  span / (copies - 1))
    assert max(latencies) - min(latencies) <= 8, f"latency grew from {min(latencies)} to {max(latencies)} cycles"
    assert span <= 8 * (copies - 1) + 8, f"{copies} copies took {span} cycles"

    # The most the unit takes when asked every cycle
    start = bench.cycle
    for number in range(32):
        table, hash_value, _ = keys[number % len(keys)]
        bench.copy_queue.append((number, table, hash_value))
    await bench.wait_for(lambda: all(ctx in bench.results for ctx in range(32)), 1000, "32 copies")
    for number in range(32):
        bench.check_copy(bench.results.pop(number), keys[number % len(keys)][2])
    dut._log.info("32 copies asked back to back finished in %d cycles (%.2f cycles per 4-line copy)",
                  bench.cycle - start, (bench.cycle - start) / 32)

    # Every context queued at once, hits and misses mixed, under backpressure
    bench.region_ready = 0.5
    bench.val_ready = 0.5
    for ctx in range(128):
        table, hash_value, _ = keys[ctx % len(keys)]
        bench.copy_queue.append((ctx, table, hash_value ^ (0x200 if ctx % 3 == 0 else 0)))
    await bench.wait_for(lambda: all(ctx in bench.results for ctx in range(128)), 6000, "128 copies")
    for ctx in range(128):
        result = bench.results.pop(ctx)
        if ctx % 3:
            bench.check_copy(result, keys[ctx % len(keys)][2])
        else:
            assert not result.copied, f"ctx {ctx}: copy of a missing key went ahead"
    dut._log.info("a copy from each of the 128 contexts queued back to back: every one answered")
    bench.report("test_copy_throughput")


# Random traffic


def held(bench, keys):
    """The keys whose entries hold them now, or every key when none does."""
    found = []
    for table, hash_value in keys:
        state = bench.model.entry(hash_value)
        if state and not isinstance(state, tuple) and state.matches(table, hash_value):
            found.append((table, hash_value))
    return found or keys


async def random_traffic(dut, seed, cycles, resets):
    bench = Bench(dut, seed)
    await bench.start()
    rng = bench.rng
    bench.lifetime = 6000
    keys = []
    for number in range(28):
        index = rng.randrange(12)
        table = rng.randrange(3)
        keys.append((table, (rng.getrandbits(25) << 7) | index))
    keys += [(table ^ 1, hash_value) for table, hash_value in keys[:6]]
    free = list(range(128))
    rng.shuffle(free)
    busy = {}
    reset_at = sorted(rng.randrange(cycles // 4, cycles) for _ in range(resets))
    deposit_at = bench.cycle + rng.randrange(cycles // 4, cycles // 2)
    end = bench.cycle + cycles
    next_report = bench.cycle + cycles // 4
    while bench.cycle < end:
        await FallingEdge(dut.clk)
        if reset_at and bench.cycle >= reset_at[0]:
            reset_at.pop(0)
            dut._log.info("seed %d: reset at cycle %d", seed, bench.cycle)
            await bench.reset(rng.randrange(2, 5))
            free = list(range(128))
            busy.clear()
            bench.results.clear()
            continue
        if bench.cycle >= next_report:
            next_report += cycles // 4
            bench.report(f"seed {seed}")

        # Free the contexts whose copies were answered
        for ctx in [ctx for ctx in busy if ctx in bench.results]:
            bench.results.pop(ctx)
            del busy[ctx]
            free.append(ctx)

        # Change the backpressure now and then
        if rng.random() < 0.004:
            bench.region_ready = rng.choice([1.0, 0.8, 0.5, 0.2])
            bench.val_ready = rng.choice([1.0, 0.7, 0.3])
        table, hash_value = rng.choice(keys)
        if rng.random() < 0.3 and not bench.admits:
            table, hash_value = rng.choice(held(bench, keys) if rng.random() < 0.5 else keys)
            bench.admits.append((rng.randrange(128), table, hash_value, int(rng.random() < 0.1)))
        if rng.random() < 0.12 and free and len(busy) < 24 and not bench.copy_queue:
            ctx = free.pop()
            busy[ctx] = bench.cycle
            bench.copy_queue.append((ctx, *rng.choice(held(bench, keys) if rng.random() < 0.8 else keys)))
        if rng.random() < 0.05 and len(bench.fill_queue) < 2:
            table, hash_value = rng.choice(keys)
            count = rng.randrange(1, 5)
            spec = bench.make_fill(table, hash_value, count, slot_lines=rng.randrange(count, 5),
                                   gap=rng.choice([0, 0, 1, 3, 10]))
            if rng.random() < 0.1:
                spec.stamp = (bench.stamp - rng.randrange(5000, 7000)) & MASK32
            if rng.random() < 0.05:
                spec.flush_gen = (spec.flush_gen - 1) & FLUSH_GEN_MASK
            bench.fill_queue.append(spec)

        # Settings
        draw = rng.random()
        if draw < 0.002:
            bench.flush([rng.randrange(3)])
        elif draw < 0.004:
            table = rng.randrange(3)
            on = not (bench.enable >> table) & 1
            bench.set_enable(table, on)
            if not on:
                bench.flush([table])
        elif draw < 0.0045:
            bench.write_lifetime(rng.choice([6000, 9000]))
        if bench.cycle == deposit_at:
            bench.deposit_stamp(((bench.stamp | 0x3FFF_FFFF) - rng.randrange(50, 400)) & MASK32)
    await bench.drain()
    for ctx in list(busy):
        assert ctx in bench.results, f"ctx {ctx}: copy never answered"
    counts = bench.model.counts
    bench.report(f"seed {seed} end")
    assert counts["copied"] > 50 and counts["refused"] > 20, "too few copies of each outcome"
    assert counts["fills"] > 50 and counts["fill_drops"] > 5, "too few fills of each outcome"
    assert counts["hints"] > 50, "too few hints"


@cocotb.test()
async def test_random_seed1(dut):
    """Admissions, copies, fills, flushes and backpressure mixed, every output checked, seed 1."""
    await random_traffic(dut, 1, 30000, 0)


@cocotb.test()
async def test_random_seed2(dut):
    """Admissions, copies, fills, flushes, backpressure and resets mixed, every output checked, seed 2."""
    await random_traffic(dut, 2, 30000, 2)
