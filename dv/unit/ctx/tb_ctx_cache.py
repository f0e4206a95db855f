"""Unit tests of cached attempts, stale verdicts and fill requests in the context table."""

import cocotb

import tb_ctx
from ctx_model import (
    RD_BUCKET, RD_OBJECT, RD_VERSION, SRC_ADMIT, SRC_EXPIRY, SRC_VERDICT, STAMP_MASK, ST_BUSY,
    ST_ERROR, ST_NOT_FOUND, ST_OK, VD_BUSY, VD_CANDIDATE, VD_HIT, VD_NOT_FOUND, VD_OBJECT_OK,
    Outcome,
)
from tb_ctx import claim_contexts, get_req, put_req, sig
from tb_ctx_batch import (
    SMALL_GEOM, SMALL_TABLE, BatchBench, BatchModel, BatchTraffic, batch_requests, check_bucket_addrs,
    decided, one_bucket_hashes,
)
from tb_ctx_recovery import answers

VD_STALE = 12
VD_STALE_ERR = 13
STAT_CACHE_HITS = 46
STAT_CACHE_STALE = 47

# A fill carries a value that ends within 4 lines of 64 bytes, after the 40-byte header
FILL_VALUE_MAX = 4 * 64 - 40
FILL_LINES_MAX = 4

# Stale verdicts go on to the bucket read in the same decision: pick, S0 to S3
STALE_READ_LATENCY = 8

# The bench compares the cache counters too in the runs of this module
tb_ctx.CHECKED_STATS.update({STAT_CACHE_HITS, STAT_CACHE_STALE})


class CacheModel(BatchModel):
    """Sequencer rules with the cached attempt of a hinted GET and the fill of a clean answer."""

    bench = None

    def admit(self, ctx, req, deadline=0):
        super().admit(ctx, req, deadline)
        state = self.ctx[ctx]
        bench = self.bench
        state.hinted = bench.hint_for.pop(ctx, False)
        state.stamp = sig(bench.dut.stamp)
        state.flush_gen = bench.flush_gens[req.table]
        if state.hinted:
            bench.hint_due.append((bench.cycle + 1, ctx))

    def _use_hint(self, ctx):
        """A hinted GET with early status OK that does not join a chain copies the entry."""
        state = self.ctx[ctx]
        req = state.req
        if not getattr(state, "hinted", False) or req.status != ST_OK or req.writes:
            return False
        entry = self.entry_of(ctx)
        return not (entry.busy and entry.owner_hash == req.hash)

    def process(self, source, ctx, payload=None):
        state = self.ctx[ctx]
        phase = state.phase
        if source == SRC_ADMIT and self._use_hint(ctx):
            out = self._copy(ctx)
        elif (source == SRC_VERDICT and phase in ("COPY", "CACHED")
              and not self.lifetime_end(source, ctx, payload)):
            out = Outcome()
            self._on_cached(out, ctx, payload)
        else:
            out = super().process(source, ctx, payload)
            if source == SRC_VERDICT and phase == "VERSION" and out.resp and not out.lifetime:
                self._fill(out, ctx, payload)
        if source == SRC_ADMIT:
            state.hinted = False
        return out

    def _copy(self, ctx):
        out = Outcome()
        state = self.ctx[ctx]
        req = state.req
        state.writer = False
        state.fresh = True
        state.phase = "COPY"
        out.copy = dict(ctx=ctx, table=req.table, hash=req.hash)
        batch = req.batch
        if batch and batch.multi:
            if batch.index == 0:
                self.groups = [None] * 8
            if batch.last:
                out.share.extend(self.held)
                self.held = []
        return out

    def _on_cached(self, out, ctx, v):
        state = self.ctx[ctx]
        kind = v["verdict"]
        if state.phase == "COPY" and kind == VD_OBJECT_OK:
            state.line_addr = v["line_addr"]
            state.lines = v["lines"]
            state.version = v["version"]
            state.value_len = v["value_len"]
            self._read(out, ctx, RD_VERSION, cached=True)
            state.phase = "CACHED"
        elif state.phase == "CACHED" and kind == VD_HIT:
            self._respond(out, ctx, ST_OK, v["value_len"], v["version"])
            out.stats.add(STAT_CACHE_HITS)
        elif kind == VD_STALE:
            out.stats.add(STAT_CACHE_STALE)
            self._read(out, ctx, RD_BUCKET)
        elif kind == VD_STALE_ERR and state.phase == "CACHED":
            out.stats.add(STAT_CACHE_STALE)
            if state.err_count < self.error_budget:
                state.err_count += 1
                self._read(out, ctx, RD_BUCKET)
            else:
                state.err_seen = True
                self._exit(out, ctx, ST_ERROR)
        else:
            raise AssertionError(f"model: verdict {kind} in phase {state.phase} of ctx {ctx}")

    def _fill(self, out, ctx, v):
        state = self.ctx[ctx]
        req = state.req
        if (v["verdict"] == VD_HIT and v["clean"] and not req.writes and not state.writer
                and 1 <= v["value_len"] <= FILL_VALUE_MAX and 1 <= v["lines"] <= FILL_LINES_MAX):
            out.fill = dict(table=req.table, hash=req.hash, line_addr=v["line_addr"],
                            slot_lines=v["lines"], stamp=state.stamp, flush_gen=state.flush_gen)


class CacheBench(BatchBench):
    """Plays the cache too: hints one cycle after an admission and takes copy requests."""

    def __init__(self, dut, seed, error_budget=2, **kwargs):
        super().__init__(dut, seed, error_budget=error_budget, **kwargs)
        self.flush_gens = [0x1100 + 0x111 * t for t in range(8)]
        self.model = CacheModel(self.bases, self.geoms, self.backoff_base, self.backoff_max,
                                error_budget)
        self.model.bench = self
        self.hint_for = {}
        self.hint_due = []
        self.copy_log = []
        self.fill_log = []

        # Random runs hint a share of the admissions and answer copies by a policy
        self.hint_rate = 0.0
        self.copy_policy = None

    def admit(self, ctx, req, latency=1, drop=False, hint=False):
        hint = hint or self.rng.random() < self.hint_rate
        self.hint_for[ctx] = hint and not drop
        super().admit(ctx, req, latency, drop)

    def observe_commands(self):
        super().observe_commands()
        dut = self.dut
        if sig(dut.copy_valid):
            ctx = sig(dut.copy_ctx)
            self.copy_log.append((self.cycle, ctx))
            decision = self.copy_policy(ctx) if self.copy_policy else None
            if decision is None:
                self.held_reads[ctx] = dict(kind="COPY")
            else:
                latency, verdict = decision
                base = dict(tb_ctx.VERDICT_DEFAULTS)
                base.update(verdict)
                self.verdict_q.append((self.cycle + latency, ctx, base))
        if sig(dut.resp_valid) and sig(dut.resp_fill_valid):
            self.fill_log.append(sig(dut.resp_ctx))

    def drive(self):
        super().drive()
        item = self.pop_due(self.hint_due, self.cycle)
        if item:
            _, ctx = item
            self.dut.hint_valid.value = 1
            self.dut.hint_ctx.value = ctx


async def new_bench(dut, seed, error_budget=2, **kwargs):
    bench = CacheBench(dut, seed, error_budget=error_budget, **kwargs)
    await bench.start()
    bench.read_policy = lambda ctx, rd: None
    bench.done_policy = lambda ctx: 1
    return bench


async def held(bench, ctx, kind, limit=400):
    """Wait until ctx holds a read or copy of the given kind, and return it."""
    await bench.wait_until(lambda: ctx in bench.held_reads, limit, f"command of ctx {ctx}")
    rd = bench.held_reads[ctx]
    if rd["kind"] != kind:
        raise AssertionError(f"ctx {ctx}: command {rd}, expected kind {kind}")
    return rd


def copies(bench, ctx, since=0):
    return [c for c, x in bench.copy_log if x == ctx and c >= since]


def reads(bench, ctx, since=0):
    return [(c, rd) for c, x, rd in bench.rd_log if x == ctx and c >= since]


def fields_of(bench, ctx, since=0):
    return [f for c, x, f in bench.resp_fields if x == ctx and c >= since]


async def cached_hit(bench, ctx, line_addr=0x2_0000, version=0x40, value_len=24, clean=False):
    """Answer the copy and the cached re-read as a hit."""
    await held(bench, ctx, "COPY")
    bench.send_verdict(ctx, verdict=VD_OBJECT_OK, line_addr=line_addr, lines=2, version=version,
                       value_len=value_len)
    await held(bench, ctx, RD_VERSION)
    bench.send_verdict(ctx, verdict=VD_HIT, line_addr=line_addr, lines=2, version=version,
                       value_len=value_len, clean=clean)


@cocotb.test()
async def test_cache_hint_copy(dut):
    """Hinted GETs send a copy request instead of the bucket read and answer from the cache.

    The first admission is taken directly. The next ones share its conflict entry, so S0 holds
    them behind it and they reach the decision from the arrival queue; each still sees its hint.
    A hinted PUT and an unhinted GET read their buckets.
    """
    bench = await new_bench(dut, seed=61)
    start = bench.cycle
    ctxs = await claim_contexts(bench, 6)
    hashes = [0x5100_0033 + (index << 12) for index in range(4)]
    for offset, (ctx, hash_value) in enumerate(zip(ctxs, hashes)):
        bench.admit(ctx, get_req(hash_value, table=2), latency=1 + offset, hint=True)
    bench.admit(ctxs[4], put_req(0x5200_0044, table=2), latency=5, hint=True)
    bench.admit(ctxs[5], get_req(0x5300_0055, table=2), latency=6)

    for ctx in ctxs[:4]:
        await cached_hit(bench, ctx, clean=True)
    rd = await held(bench, ctxs[4], RD_BUCKET)
    if not rd["fresh"] or copies(bench, ctxs[4], start):
        raise AssertionError(f"hinted PUT: read {rd}, copies {copies(bench, ctxs[4], start)}")
    bench.send_verdict(ctxs[4], verdict=VD_BUSY)
    await held(bench, ctxs[5], RD_BUCKET)
    bench.send_verdict(ctxs[5], verdict=VD_NOT_FOUND)
    await bench.drain()

    for ctx in ctxs[:4]:
        if len(copies(bench, ctx, start)) != 1 or [rd["kind"] for _, rd in reads(bench, ctx, start)] != [RD_VERSION]:
            raise AssertionError(f"ctx {ctx}: copies {copies(bench, ctx, start)}, reads {reads(bench, ctx, start)}")
        if fields_of(bench, ctx, start) != [dict(status=ST_OK, version=0x40, value_len=24)]:
            raise AssertionError(f"ctx {ctx}: answered {fields_of(bench, ctx, start)}")
    if copies(bench, ctxs[5], start):
        raise AssertionError("unhinted GET sent a copy request")
    admits = [decided(bench, ctx, SRC_ADMIT, start)[0] for ctx in ctxs[:4]]
    if admits[-1] - admits[0] < 6:
        raise AssertionError(f"admissions on one conflict entry were not held: decided at {admits}")
    bench.log.info("4 hinted GETs answered from the cache, admissions decided at %s", admits)
    await bench.check_free_list_full()


@cocotb.test()
async def test_cache_stale(dut):
    """A stale copy and a stale re-read go on to a fresh bucket read at once."""
    bench = await new_bench(dut, seed=62)
    start = bench.cycle
    first, second = await claim_contexts(bench, 2)
    bench.admit(first, get_req(0x6200_0101, table=3), hint=True)
    bench.admit(second, get_req(0x6200_0202, table=3), latency=2, hint=True)

    # The re-check of the entry fails: no copy
    await held(bench, first, "COPY")
    bench.send_verdict(first, verdict=VD_STALE)
    stale_at = bench.cycle + 1
    rd = await held(bench, first, RD_BUCKET)

    # The copy is good, the re-read finds another version
    await held(bench, second, "COPY")
    bench.send_verdict(second, verdict=VD_OBJECT_OK, line_addr=0x3_0000, lines=1, version=8,
                       value_len=16)
    await held(bench, second, RD_VERSION)
    bench.send_verdict(second, verdict=VD_STALE)
    second_stale_at = bench.cycle + 1
    rd2 = await held(bench, second, RD_BUCKET)

    # Both finish as ordinary GETs
    bench.send_verdict(first, verdict=VD_NOT_FOUND)
    bench.send_verdict(second, verdict=VD_CANDIDATE, line_addr=0x3_0000, lines=1)
    await held(bench, second, RD_OBJECT)
    bench.send_verdict(second, verdict=VD_OBJECT_OK, line_addr=0x3_0000, lines=1, version=10,
                       value_len=16)
    await held(bench, second, RD_VERSION)
    bench.send_verdict(second, verdict=VD_HIT, line_addr=0x3_0000, lines=1, version=10,
                       value_len=16)
    await bench.drain()

    for ctx, rd, at in ((first, rd, stale_at), (second, rd2, second_stale_at)):
        (read_cycle, _), = [(c, r) for c, r in reads(bench, ctx, start) if r["kind"] == RD_BUCKET]
        if not rd["fresh"] or rd["charge"] or read_cycle - at > STALE_READ_LATENCY:
            raise AssertionError(f"ctx {ctx}: bucket read {rd} at {read_cycle}, stale at {at}")
        if decided(bench, ctx, SRC_EXPIRY, start):
            raise AssertionError(f"ctx {ctx} backed off after a stale verdict")
    if answers(bench, first, start) != [ST_NOT_FOUND] or answers(bench, second, start) != [ST_OK]:
        raise AssertionError("stale GETs answered wrongly")
    bench.log.info("stale copy and stale re-read read their buckets %d and %d cycles on",
                   rd_gap(bench, first, stale_at, start), rd_gap(bench, second, second_stale_at, start))
    await bench.check_free_list_full()


def rd_gap(bench, ctx, at, since):
    return [c for c, r in reads(bench, ctx, since) if r["kind"] == RD_BUCKET][0] - at


async def stale_err(dut, error_budget, seed):
    bench = await new_bench(dut, seed=seed, error_budget=error_budget)
    start = bench.cycle
    (ctx,) = await claim_contexts(bench, 1)
    bench.admit(ctx, get_req(0x6300_0303, table=4), hint=True)
    await held(bench, ctx, "COPY")
    bench.send_verdict(ctx, verdict=VD_OBJECT_OK, line_addr=0x4_0000, lines=1, version=6,
                       value_len=10)
    await held(bench, ctx, RD_VERSION)
    bench.send_verdict(ctx, verdict=VD_STALE_ERR)
    at = bench.cycle + 1
    if error_budget:
        rd = await held(bench, ctx, RD_BUCKET)
        if not rd["fresh"] or rd_gap(bench, ctx, at, start) > STALE_READ_LATENCY:
            raise AssertionError(f"bucket read {rd} {rd_gap(bench, ctx, at, start)} cycles on")
        bench.send_verdict(ctx, verdict=VD_NOT_FOUND)
    await bench.drain()
    want = [ST_NOT_FOUND] if error_budget else [ST_ERROR]
    if answers(bench, ctx, start) != want:
        raise AssertionError(f"answered {answers(bench, ctx, start)}, expected {want}")
    if decided(bench, ctx, SRC_EXPIRY, start):
        raise AssertionError("backed off after a failed cached re-read")
    bench.log.info("failed cached re-read with error budget %d answered %s", error_budget, want)
    return bench


@cocotb.test()
async def test_cache_stale_err_restart(dut):
    """A failed cached re-read with a restart left is charged and reads the bucket at once."""
    bench = await stale_err(dut, error_budget=2, seed=63)
    await bench.check_free_list_full()


@cocotb.test()
async def test_cache_stale_err_spent(dut):
    """A failed cached re-read with no restart left answers ERROR as a failed read."""
    bench = await stale_err(dut, error_budget=0, seed=64)
    await bench.check_free_list_full()


async def hinted_batch(dut, seed, live_geom=None):
    """Five keys in one bucket: keys 0 and 2 are hinted. Key 1 leads and keys 3 and 4 follow it.

    Key 2's copy turns stale and it reads its own bucket. With live_geom, GEOMETRY of the table
    is written to it after the batch took its snapshot.
    """
    bench = await new_bench(dut, seed=seed)
    hashes = one_bucket_hashes(bench, 5)
    snapshot = None
    if live_geom is not None:
        snapshot = bench.geoms[SMALL_TABLE]
        bench.set_geometry(SMALL_TABLE, live_geom)
        await bench.wait_cycles(4)
    start = bench.cycle
    ctxs = await claim_contexts(bench, 5)
    hinted = {0, 2}
    requests = batch_requests(bench, hashes, geom=snapshot)
    for offset, (ctx, req) in enumerate(zip(ctxs, requests)):
        bench.admit(ctx, req, latency=1 + offset, hint=offset in hinted)
    leader = ctxs[1]
    followers = [ctxs[3], ctxs[4]]
    await held(bench, leader, RD_BUCKET)
    await held(bench, ctxs[2], "COPY")
    bench.send_verdict(ctxs[2], verdict=VD_STALE)
    await cached_hit(bench, ctxs[0])
    bench.send_verdict(leader, verdict=VD_NOT_FOUND)
    await bench.wait_until(lambda: all(f in bench.held_reads for f in followers), 200, "replays")
    for ctx in followers:
        bench.send_verdict(ctx, verdict=VD_NOT_FOUND)
    await held(bench, ctxs[2], RD_BUCKET)
    bench.send_verdict(ctxs[2], verdict=VD_NOT_FOUND)
    await bench.drain()

    sent = sorted((f, l) for _, f, l in bench.replay_log if _ >= start)
    if sent != sorted((f, leader) for f in followers):
        raise AssertionError(f"replays {sent}, expected followers {followers} of leader {leader}")
    bucket = sorted(x for c, x, rd in bench.rd_log if c >= start and rd["kind"] == RD_BUCKET)
    if bucket != sorted([leader, ctxs[2]]):
        raise AssertionError(f"bucket reads by {bucket}")
    if [answers(bench, ctx, start) for ctx in ctxs] != [[ST_OK]] + [[ST_NOT_FOUND]] * 4:
        raise AssertionError(f"answers {[answers(bench, ctx, start) for ctx in ctxs]}")
    bench.log.info("leader %d served followers %s, hinted keys %d and %d read alone", leader,
                   followers, ctxs[0], ctxs[2])
    await bench.check_free_list_full()
    return bench, ctxs, hashes, start


@cocotb.test()
async def test_cache_batch(dut):
    """Hinted keys of a batch neither lead nor follow their group."""
    await hinted_batch(dut, 65)


@cocotb.test()
async def test_cache_batch_snapshot(dut):
    """A hinted batch key whose copy turns stale reads the bucket of the snapshot's geometry."""
    bench, ctxs, hashes, start = await hinted_batch(dut, 69, live_geom=6)
    for index in (1, 2):
        check_bucket_addrs(bench, ctxs[index], hashes[index], SMALL_GEOM, start, 1)


@cocotb.test()
async def test_cache_hint_in_chain(dut):
    """A hinted GET that waits behind the owner of its key reads its bucket when woken."""
    bench = await new_bench(dut, seed=66)
    start = bench.cycle
    owner, waiter = await claim_contexts(bench, 2)
    key = 0x6600_0606
    bench.admit(owner, put_req(key, table=5))
    await held(bench, owner, RD_BUCKET)
    bench.admit(waiter, get_req(key, table=5), hint=True)
    await bench.wait_cycles(20)
    if copies(bench, waiter, start) or reads(bench, waiter, start):
        raise AssertionError("waiting GET sent a command before its wake-up")
    bench.send_verdict(owner, verdict=VD_BUSY)
    rd = await held(bench, waiter, RD_BUCKET)
    bench.send_verdict(waiter, verdict=VD_NOT_FOUND)
    await bench.drain()
    if copies(bench, waiter, start) or not rd["fresh"]:
        raise AssertionError(f"woken GET: copies {copies(bench, waiter, start)}, read {rd}")
    if answers(bench, owner, start) != [ST_BUSY] or answers(bench, waiter, start) != [ST_NOT_FOUND]:
        raise AssertionError("chain answered wrongly")
    bench.log.info("hinted GET waited behind the PUT and read its bucket when woken")
    await bench.check_free_list_full()


@cocotb.test()
async def test_cache_fill(dut):
    """A clean hit of an uncached GET within the cache's sizes carries a fill request.

    The bench's model gives the fill its expected fields, and the bench compares every answer's
    fill with it, so an answer outside the rule must carry a zero fill.
    """
    bench = await new_bench(dut, seed=67)
    start = bench.cycle
    cases = [
        # value length, slot lines, clean, filled
        (FILL_VALUE_MAX, FILL_LINES_MAX, True, True),
        (1, 1, True, True),
        (FILL_VALUE_MAX + 1, FILL_LINES_MAX, True, False),
        (64, FILL_LINES_MAX + 1, True, False),
        (0, 1, True, False),
        (32, 2, False, False),
    ]
    ctxs = await claim_contexts(bench, len(cases))
    for index, ctx in enumerate(ctxs):
        bench.admit(ctx, get_req(0x6700_0000 + (index << 8) + index, table=index % 8),
                    latency=1 + index)
    for ctx, (value_len, lines, clean, _) in zip(ctxs, cases):
        line_addr = 0x7_0000 + ctx
        await held(bench, ctx, RD_BUCKET)
        bench.send_verdict(ctx, verdict=VD_CANDIDATE, line_addr=line_addr, lines=lines)
        await held(bench, ctx, RD_OBJECT)
        bench.send_verdict(ctx, verdict=VD_OBJECT_OK, line_addr=line_addr, lines=lines,
                           version=0x22, value_len=value_len)
        await held(bench, ctx, RD_VERSION)
        before = bench.cycle
        bench.send_verdict(ctx, verdict=VD_HIT, line_addr=line_addr, lines=lines, version=0x22,
                           value_len=value_len, clean=clean)
        await bench.wait_until(lambda: answers(bench, ctx, before), 50, f"answer of ctx {ctx}")
    await bench.drain()
    if any(answers(bench, ctx, start) != [ST_OK] for ctx in ctxs):
        raise AssertionError("fill cases answered other than OK")
    want = [ctx for ctx, case in zip(ctxs, cases) if case[3]]
    if bench.fill_log != want:
        raise AssertionError(f"fills for contexts {bench.fill_log}, expected {want}")
    bench.log.info("fills for %d of %d clean answers", len(want), len(cases))
    await bench.check_free_list_full()


@cocotb.test()
async def test_cache_late(dut):
    """A cached attempt past its deadline answers ERROR at the lifetime limit."""
    bench = await new_bench(dut, seed=68, lifetime=300)
    start = bench.cycle
    at_copy, at_reread = await claim_contexts(bench, 2)
    bench.admit(at_copy, get_req(0x6800_0808, table=6), hint=True)
    bench.admit(at_reread, get_req(0x6800_0909, table=6), latency=2, hint=True)
    await held(bench, at_reread, "COPY")
    bench.send_verdict(at_reread, verdict=VD_OBJECT_OK, line_addr=0x8_0000, lines=1, version=4,
                       value_len=12)
    await held(bench, at_reread, RD_VERSION)
    await held(bench, at_copy, "COPY")
    await wait_late(bench, at_reread)
    bench.send_verdict(at_copy, verdict=VD_OBJECT_OK, line_addr=0x8_1000, lines=1, version=4,
                       value_len=12)
    bench.send_verdict(at_reread, verdict=VD_HIT, latency=2, line_addr=0x8_0000, lines=1,
                       version=4, value_len=12)
    await bench.drain()
    for ctx in (at_copy, at_reread):
        if answers(bench, ctx, start) != [ST_ERROR]:
            raise AssertionError(f"ctx {ctx} answered {answers(bench, ctx, start)}")
        if [e for e in bench.err_log if e[1] == ctx and e[0] >= start] == []:
            raise AssertionError(f"ctx {ctx} logged no lifetime error")
    if [rd["kind"] for _, rd in reads(bench, at_copy, start)]:
        raise AssertionError("late copy verdict sent a read")
    bench.log.info("late copy and late cached re-read answered ERROR at the lifetime limit")
    await bench.check_free_list_full()


async def wait_late(bench, ctx):
    """Wait until the stamp has passed the deadline of ctx."""
    deadline = bench.model.ctx[ctx].deadline

    def late():
        return bool(((deadline - sig(bench.dut.stamp)) & STAMP_MASK) >> 31)
    await bench.wait_until(late, 1 << 16, f"deadline of ctx {ctx}")


class CacheTraffic(BatchTraffic):
    """Random batches and single requests with hints, copies and cached re-reads."""

    def __init__(self, bench):
        super().__init__(bench)
        self.stale_sent = 0

    def install(self):
        super().install()
        self.bench.hint_rate = 0.4
        self.bench.copy_policy = self.copy

    def copy(self, ctx):
        rng = self.rng
        latency = rng.randint(2, 30)
        if rng.random() < 0.25:
            self.stale_sent += 1
            return latency, dict(verdict=VD_STALE)
        return latency, dict(verdict=VD_OBJECT_OK, line_addr=rng.getrandbits(44),
                             lines=rng.randint(1, 4), version=rng.getrandbits(31) * 2,
                             value_len=rng.randint(1, FILL_VALUE_MAX))

    def read(self, ctx, rd):
        rng = self.rng
        if rd.get("cached"):
            latency = rng.randint(1, 30)
            choice = self.pick([("hit", 60), ("stale", 25), ("err", 15)])
            if choice != "hit":
                self.stale_sent += 1
                return latency, dict(verdict=VD_STALE if choice == "stale" else VD_STALE_ERR)
            return latency, dict(verdict=VD_HIT, version=rng.getrandbits(31) * 2,
                                 value_len=rng.randint(1, FILL_VALUE_MAX), clean=rng.random() < 0.5)
        latency, verdict = super().read(ctx, rd)
        if verdict["verdict"] == VD_HIT:
            verdict = dict(verdict, line_addr=rng.getrandbits(44), lines=rng.randint(1, 6),
                           value_len=rng.randint(0, 300), clean=rng.random() < 0.7)
        return latency, verdict


async def cache_random(dut, seed, budget, cycles, lifetime=None):
    kwargs = {} if lifetime is None else dict(lifetime=lifetime)
    bench = await new_bench(dut, seed=seed, error_budget=budget, **kwargs)
    traffic = CacheTraffic(bench)
    traffic.install()
    bench.done_policy = lambda ctx: traffic.rng.randint(1, 20)
    await bench.wait_cycles(cycles)
    traffic.admitting = False
    await bench.wait_until(lambda: not traffic.unit, 2000, "the last batch's claims")
    await bench.drain(limit=40000)
    if bench.admitted_total != bench.responded_total:
        raise AssertionError("admitted and answered counts differ")
    cached = [c for c, _, rd in bench.rd_log if rd.get("cached")]
    bench.log.info("%d requests, %d copies, %d cached re-reads, %d stale verdicts, %d fills, "
                   "%d replays, %d lifetime answers", bench.admitted_total, len(bench.copy_log),
                   len(cached), traffic.stale_sent, len(bench.fill_log), len(bench.replay_log),
                   len(bench.err_log))
    if not (bench.copy_log and cached and traffic.stale_sent and bench.fill_log
            and bench.replay_log):
        raise AssertionError("random run made no copy, cached re-read, stale verdict, fill or replay")
    await bench.check_free_list_full()
    return bench


@cocotb.test()
async def test_cache_random(dut):
    """Random hinted traffic with batches, chains and failed reads against the model."""
    await cache_random(dut, 69, 2, 8000)


@cocotb.test()
async def test_cache_random_lifetime(dut):
    """Random hinted traffic with a lifetime short enough to end cached attempts."""
    bench = await cache_random(dut, 70, 1, 8000, lifetime=1200)
    if not bench.err_log:
        raise AssertionError("no answer at the lifetime limit")
