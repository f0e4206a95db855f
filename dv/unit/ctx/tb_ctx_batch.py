"""Unit tests of multi-GET batches that share the leader's bucket read."""

import copy

import cocotb

from ctx_model import (
    LE_GRANTED, LE_RELEASED, LK_ACQUIRE, LK_RELEASE, LK_RESTART,
    NUM_CTX, RD_BUCKET, RD_LINE0, RD_OBJECT, SRC_ADMIT, SRC_DONE, SRC_EXPIRY, SRC_SHARE,
    SRC_VERDICT, ST_ERROR, ST_NOT_FOUND, ST_OK,
    VD_CANDIDATE, VD_CHECK_FAIL, VD_CHECK_OK, VD_ERROR, VD_FALLBACK, VD_HIT, VD_NOT_FOUND,
    VD_OBJECT_OK, VD_RETRY, Batch, Context, Outcome,
)
from tb_ctx import claim_contexts, get_req, put_req, sig
from tb_ctx_recovery import (
    STAT_ERR_RECOVERED, RecoveryBench, RecoveryModel, RecoveryTraffic, answers, next_lock,
    next_read,
)

# Table 1 runs at geometry 4 in these tests, so that keys of one bucket can sit on different
# conflict entries
SMALL_TABLE = 1
SMALL_GEOM = 4


class BatchModel(RecoveryModel):
    """Sequencer rules with the followers of batch leaders."""

    def reset(self):
        super().reset()
        self.groups = [None] * 8
        self.held = []
        self.leader_of = {}
        self.waiting = set()
        self.count = [0] * NUM_CTX
        self.parked = set()

    def admit(self, ctx, req, deadline=0):
        super().admit(ctx, req, deadline)
        self.ctx[ctx].lead = False
        self.ctx[ctx].parked = False

    def process(self, source, ctx, payload=None):
        state = self.ctx[ctx]
        saved = copy.copy(state)
        lead = getattr(state, "lead", False)
        follower = state.phase == "SHARE"
        if source == SRC_SHARE:
            out = self._on_share(ctx)
        elif source == SRC_ADMIT and state.req.batch and state.req.batch.multi:
            out = self._on_batch_admit(ctx)
        else:
            if source == SRC_VERDICT and follower:
                # The replayed line stands for the follower's first bucket read
                state.phase = "BUCKET"
                state.fresh = False
            out = super().process(source, ctx, payload)

        # Take the line: the leader's count drops and a parked leader resumes at zero
        if source == SRC_VERDICT and follower:
            leader = self.leader_of.pop(ctx)
            self.count[leader] -= 1
            assert self.count[leader] >= 0, f"model: count of leader {leader} below zero"
            if self.count[leader] == 0 and leader in self.parked:
                self.parked.remove(leader)
                out.share.append(leader)

        # Share a good first line, release the followers on any other end of that read
        if lead and (source == SRC_VERDICT or out.lifetime):
            self.ctx[ctx].lead = False
            good = (source == SRC_VERDICT and not out.lifetime
                    and payload["verdict"] in (VD_CANDIDATE, VD_NOT_FOUND))
            followers = sorted(f for f in self.waiting if self.leader_of[f] == ctx)
            self.waiting.difference_update(followers)
            if good:
                out.replays.extend((f, ctx) for f in followers)
            else:
                for f in followers:
                    del self.leader_of[f]
                out.share.extend(followers)
                self.count[ctx] = 0

        # Park a further bucket read or the free while followers need the line
        rd_bucket = out.rd is not None and out.rd["kind"] == RD_BUCKET
        if not lead and self.count[ctx] and (rd_bucket or out.free):
            if out.free:
                out.free = False
                self.ctx[ctx] = saved
            else:
                out.rd = None
                state.fresh = saved.fresh
                state.charge = saved.charge
                state.phase = "BUCKET"
            self.ctx[ctx].parked = True
            self.parked.add(ctx)
        return out

    def _on_batch_admit(self, ctx):
        out = Outcome()
        state = self.ctx[ctx]
        req = state.req
        batch = req.batch
        state.writer = False
        state.fresh = True
        if batch.index == 0:
            self.groups = [None] * 8
        entry = self.entry_of(ctx)
        if req.status != ST_OK:
            self._respond(out, ctx, req.status)
        elif entry.busy and entry.owner_hash == req.hash:
            self._append(out, ctx)
        elif batch.index != 0 and self.groups[batch.group] is not None:
            leader = self.groups[batch.group]
            state.phase = "SHARE"
            self.leader_of[ctx] = leader
            self.waiting.add(ctx)
            self.count[leader] += 1
        else:
            state.lead = True
            self.groups[batch.group] = ctx
            if batch.last:
                self._read(out, ctx, RD_BUCKET)
            else:
                state.phase = "HOLD"
                self.held.append(ctx)
        if batch.last:
            out.share.extend(self.held)
            self.held = []
        return out

    def _on_share(self, ctx):
        out = Outcome()
        state = self.ctx[ctx]
        parked = getattr(state, "parked", False)
        state.parked = False
        if self.late(ctx) and not (parked and state.phase == "RESPOND"):
            self._lifetime(out, ctx, SRC_SHARE, None)
        elif state.phase == "SHARE":
            # Charged as if its own bucket read had failed
            state.phase = "BUCKET"
            self._on_verdict(out, ctx, dict(verdict=VD_ERROR, attempt=0))
        elif parked and state.phase == "RESPOND":
            out.free = True
            self.ctx[ctx] = Context()
        else:
            self._read(out, ctx, RD_BUCKET)
        return out


class BatchBench(RecoveryBench):
    def __init__(self, dut, seed, error_budget=2, **kwargs):
        super().__init__(dut, seed, error_budget=error_budget, **kwargs)
        self.geoms[SMALL_TABLE] = SMALL_GEOM
        self.model = BatchModel(self.bases, self.geoms, self.backoff_base, self.backoff_max,
                                error_budget)

    def bucket(self, table, hash_value):
        return hash_value & ((1 << self.geoms[table]) - 1)


async def new_bench(dut, seed, error_budget=2, **kwargs):
    bench = BatchBench(dut, seed, error_budget=error_budget, **kwargs)
    await bench.start()
    bench.done_policy = lambda ctx: 1
    return bench


def batch_requests(bench, hashes, table=SMALL_TABLE, geom=None):
    """GET requests of one batch, grouped by bucket as the receive unit groups them.

    geom is the GEOMETRY of the batch's descriptor snapshot, the table's live one when None.
    """
    snapshot = bench.geoms[table] if geom is None else geom
    buckets = [h & ((1 << snapshot) - 1) for h in hashes]
    requests = []
    for index, hash_value in enumerate(hashes):
        req = get_req(hash_value, table=table)
        req.batch = Batch(last=index == len(hashes) - 1, index=index,
                          group=buckets.index(buckets[index]))
        req.geom = geom
        requests.append(req)
    return requests


async def admit_batch(bench, hashes, table=SMALL_TABLE, geom=None):
    """Claim a context per key and admit the keys on consecutive cycles."""
    ctxs = await claim_contexts(bench, len(hashes))
    for offset, (ctx, req) in enumerate(zip(ctxs, batch_requests(bench, hashes, table, geom))):
        bench.admit(ctx, req, latency=1 + offset)
    return ctxs


def one_bucket_hashes(bench, count, bucket=0x5, table=SMALL_TABLE, spread=True):
    """Hashes of distinct keys in one bucket, on distinct conflict entries when spread."""
    geom = bench.geoms[table]
    hashes = []
    for index in range(count):
        entry_bits = (index << geom) if spread else 0
        hashes.append(0x3A00_0000 + (index << 16) + (entry_bits & 0xF0) + bucket)
    return hashes


def decided(bench, ctx, source, since=0):
    return [c for c, x, s in bench.trace_log if x == ctx and s == source and c >= since]


def bucket_reads(bench, ctxs, since=0):
    return [(c, x) for c, x, rd in bench.rd_log
            if x in ctxs and rd["kind"] == RD_BUCKET and c >= since]


def replays(bench, since=0):
    return [(c, f, l) for c, f, l in bench.replay_log if c >= since]


async def finish_ok(bench, ctx, value_len=8):
    """Answer a held object read, then the version read, as a hit."""
    await bench.wait_until(lambda: ctx in bench.held_reads, 400, f"object read of ctx {ctx}")
    bench.send_verdict(ctx, verdict=VD_OBJECT_OK, version=0x20, value_len=value_len)
    await bench.wait_until(lambda: ctx in bench.held_reads, 400, f"version read of ctx {ctx}")
    bench.send_verdict(ctx, verdict=VD_HIT, version=0x20, value_len=value_len)


def check_answers(bench, ctxs, since, want):
    for ctx in ctxs:
        got = answers(bench, ctx, since)
        if got != [want]:
            raise AssertionError(f"ctx {ctx} answered {got}, expected [{want}]")


async def share_batch(dut, followers, seed):
    """A batch of one leader and its followers in one bucket, served from one line."""
    bench = await new_bench(dut, seed=seed)
    bench.read_policy = lambda ctx, rd: None
    start = bench.cycle
    hashes = one_bucket_hashes(bench, followers + 1)
    ctxs = await admit_batch(bench, hashes)
    leader, rest = ctxs[0], ctxs[1:]
    await bench.wait_until(lambda: leader in bench.held_reads, 200, "leader's bucket read")
    bench.send_verdict(leader, verdict=VD_CANDIDATE, line_addr=0x1234, lines=1)
    await bench.wait_until(lambda: all(f in bench.held_reads for f in rest), 200, "replays")
    for ctx in rest:
        bench.send_verdict(ctx, verdict=VD_NOT_FOUND)
    await finish_ok(bench, leader)
    await bench.drain()
    check_answers(bench, [leader], start, ST_OK)
    check_answers(bench, rest, start, ST_NOT_FOUND)
    reads = bucket_reads(bench, ctxs, start)
    if [x for _, x in reads] != [leader]:
        raise AssertionError(f"bucket reads {reads}, expected one by leader {leader}")
    sent = sorted(f for _, f, _ in replays(bench, start))
    if sent != sorted(rest):
        raise AssertionError(f"replays to {sent}, expected {sorted(rest)}")
    bench.log.info("leader %d served %d followers from one bucket read", leader, followers)
    await bench.check_free_list_full()


@cocotb.test()
async def test_batch_one_follower(dut):
    """A leader with one follower: one bucket read, one replay."""
    await share_batch(dut, 1, seed=31)


@cocotb.test()
async def test_batch_seven_followers(dut):
    """A leader with seven followers: one bucket read, seven replays."""
    await share_batch(dut, 7, seed=32)


async def slowed_batch(bench, hashes, blockers):
    """Admit a batch while verdicts of other requests on its conflict entries hold the pipeline.

    The blockers are GETs on the conflict entries of the batch keys, each with its bucket read
    held, and their verdicts arrive one per cycle while the batch is admitted.
    """
    await bench.wait_until(lambda: all(b in bench.held_reads for b in blockers), 200,
                           "blocker reads")
    ctxs = await claim_contexts(bench, len(hashes))
    for offset, (ctx, req) in enumerate(zip(ctxs, batch_requests(bench, hashes))):
        bench.admit(ctx, req, latency=1 + offset)
    for offset, blocker in enumerate(blockers):
        bench.send_verdict(blocker, latency=offset, verdict=VD_CANDIDATE, line_addr=0x4000 + offset,
                           lines=1)
    return ctxs


async def start_blockers(bench, hashes, count):
    blockers = await claim_contexts(bench, count)
    for index, ctx in enumerate(blockers):
        # Another key on the same conflict entry as a batch key
        bench.admit(ctx, get_req((hashes[index % len(hashes)] & 0xFF) | 0x7700_0000 | index << 8,
                                 table=SMALL_TABLE))
    return blockers


@cocotb.test()
async def test_batch_held_refused(dut):
    """A batch of 8 in one bucket, admitted behind same-entry events, leader refused.

    The leader's bucket read must leave only after the last key's admission was decided. Its
    read is refused at the quarantine bound with no error restart left, so every key answers
    ERROR, each follower charged as if its own read had failed.
    """
    bench = await new_bench(dut, seed=33, error_budget=0)
    bench.read_policy = lambda ctx, rd: None
    start = bench.cycle
    hashes = one_bucket_hashes(bench, 8, spread=False)
    blockers = await start_blockers(bench, hashes, 6)
    ctxs = await slowed_batch(bench, hashes, blockers)
    leader, rest = ctxs[0], ctxs[1:]
    await bench.wait_until(lambda: leader in bench.held_reads, 400, "leader's bucket read")
    admits = [decided(bench, ctx, SRC_ADMIT, start)[0] for ctx in ctxs]
    arrivals = sorted(admits)
    if admits != arrivals:
        raise AssertionError(f"batch admissions decided out of order: {admits}")
    if admits[-1] - admits[0] < len(ctxs):
        raise AssertionError(f"admissions not slowed by the blockers: decided at {admits}")
    (read_cycle, _), = bucket_reads(bench, [leader], start)
    if read_cycle <= admits[-1]:
        raise AssertionError(f"leader read at {read_cycle}, last admission decided at {admits[-1]}")

    # The validator reports the refused read as a failed read
    bench.send_verdict(leader, verdict=VD_ERROR, attempt=0)
    for blocker in blockers:
        await finish_ok(bench, blocker)
    await bench.drain()
    check_answers(bench, ctxs, start, ST_ERROR)
    if bucket_reads(bench, rest, start) or replays(bench, start):
        raise AssertionError("followers read or were replayed after the leader's refusal")
    bench.log.info("leader read at %d after the last admission at %d, 8 keys answered ERROR",
                   read_cycle, admits[-1])
    await bench.check_free_list_full()


@cocotb.test()
async def test_batch_held_shared(dut):
    """A batch of 8 in one bucket admitted behind same-entry events shares the leader's line."""
    bench = await new_bench(dut, seed=34)
    bench.read_policy = lambda ctx, rd: None
    start = bench.cycle
    hashes = one_bucket_hashes(bench, 8, spread=False)
    blockers = await start_blockers(bench, hashes, 6)
    ctxs = await slowed_batch(bench, hashes, blockers)
    leader, rest = ctxs[0], ctxs[1:]
    await bench.wait_until(lambda: leader in bench.held_reads, 400, "leader's bucket read")
    last_admit = decided(bench, ctxs[-1], SRC_ADMIT, start)[0]
    (read_cycle, _), = bucket_reads(bench, [leader], start)
    if read_cycle <= last_admit:
        raise AssertionError(f"leader read at {read_cycle}, last admission decided at {last_admit}")
    bench.send_verdict(leader, verdict=VD_NOT_FOUND)
    await bench.wait_until(lambda: all(f in bench.held_reads for f in rest), 200, "replays")
    for ctx in rest:
        bench.send_verdict(ctx, verdict=VD_NOT_FOUND)
    for blocker in blockers:
        await finish_ok(bench, blocker)
    await bench.drain()
    check_answers(bench, ctxs, start, ST_NOT_FOUND)
    if len(replays(bench, start)) != 7 or len(bucket_reads(bench, ctxs, start)) != 1:
        raise AssertionError("expected 1 bucket read and 7 replays")
    await bench.check_free_list_full()


async def adjacent_exit(dut, follower_first, seed):
    bench = await new_bench(dut, seed=seed)
    bench.read_policy = lambda ctx, rd: None
    bench.done_policy = lambda ctx: None
    start = bench.cycle
    hashes = one_bucket_hashes(bench, 2, spread=True)
    leader, follower = await admit_batch(bench, hashes)
    if (hashes[0] & 0xFF) == (hashes[1] & 0xFF):
        raise AssertionError("leader and follower share a conflict entry")
    await bench.wait_until(lambda: leader in bench.held_reads, 200, "leader's bucket read")
    bench.send_verdict(leader, verdict=VD_NOT_FOUND)
    await bench.wait_until(lambda: follower in bench.held_reads and leader in bench.held_resps,
                           200, "replay and the leader's answer")

    # The follower's verdict and the leader's done arrive on adjacent cycles
    if follower_first:
        bench.send_verdict(follower, latency=1, verdict=VD_NOT_FOUND)
        bench.send_done(leader, latency=2)
    else:
        bench.send_done(leader, latency=1)
        bench.send_verdict(follower, latency=2, verdict=VD_NOT_FOUND)
    bench.done_policy = lambda ctx: 1
    await bench.drain()
    taken = decided(bench, follower, SRC_VERDICT, start)[-1]
    done = decided(bench, leader, SRC_DONE, start)[0]
    if abs(taken - done) != 1 or (taken < done) != follower_first:
        raise AssertionError(f"follower decided at {taken}, leader's done at {done}")
    check_answers(bench, [leader, follower], start, ST_NOT_FOUND)
    # The leader's first share event starts its held read, any later one resumes it
    resumes = decided(bench, leader, SRC_SHARE, start)[1:]
    if follower_first and resumes:
        raise AssertionError("leader parked although its follower had taken the line")
    if not follower_first and len(resumes) != 1:
        raise AssertionError(f"leader resumed {len(resumes)} times after its follower")
    bench.log.info("follower at %d, leader's done at %d, leader resumed %d times", taken, done,
                   len(resumes))
    await bench.check_free_list_full()


@cocotb.test()
async def test_batch_follower_then_leader_exit(dut):
    """The follower takes the line one cycle before the leader's done."""
    await adjacent_exit(dut, True, seed=35)


@cocotb.test()
async def test_batch_leader_exit_then_follower(dut):
    """The leader's done one cycle before its follower takes the line."""
    await adjacent_exit(dut, False, seed=36)


async def leader_fails(dut, timeout, seed):
    bench = await new_bench(dut, seed=seed, error_budget=2)
    bench.read_policy = lambda ctx, rd: None
    start = bench.cycle
    hashes = one_bucket_hashes(bench, 4, spread=True)
    ctxs = await admit_batch(bench, hashes)
    leader, rest = ctxs[0], ctxs[1:]
    await bench.wait_until(lambda: leader in bench.held_reads, 200, "leader's bucket read")
    if timeout:
        # The read engine gives up on the completion and the validator reports a failed read
        await bench.wait_cycles(300)
    bench.send_verdict(leader, verdict=VD_ERROR, attempt=0)

    # Each follower backs off and reads its own bucket, fresh, and so does the leader
    await bench.wait_until(lambda: all(c in bench.held_reads for c in ctxs), 2000,
                           "own bucket reads")
    for ctx in ctxs:
        rd = bench.held_reads[ctx]
        if rd["kind"] != RD_BUCKET or rd.get("replay"):
            raise AssertionError(f"ctx {ctx} read {rd} after the release")
        if rd["fresh"] != (ctx != leader):
            raise AssertionError(f"ctx {ctx} bucket read fresh {rd['fresh']}")
        if bench.model.ctx[ctx].err_count != 1:
            raise AssertionError(f"ctx {ctx} charged {bench.model.ctx[ctx].err_count} restarts")
        bench.send_verdict(ctx, verdict=VD_CANDIDATE, line_addr=0x800 + ctx, lines=1)
    for ctx in ctxs:
        await finish_ok(bench, ctx)
    await bench.drain()
    check_answers(bench, ctxs, start, ST_OK)
    if replays(bench, start):
        raise AssertionError("replays after the leader's failed read")
    releases = [decided(bench, f, SRC_SHARE, start) for f in rest]
    if any(len(r) != 1 for r in releases):
        raise AssertionError(f"releases per follower {releases}")
    bench.log.info("leader's %s read released %d followers", "timed-out" if timeout else "failed",
                   len(rest))
    await bench.check_free_list_full()


@cocotb.test()
async def test_batch_leader_read_error(dut):
    """The leader's first read fails: its followers are released, each charged one restart."""
    await leader_fails(dut, False, seed=37)


@cocotb.test()
async def test_batch_leader_read_timeout(dut):
    """The leader's first read times out: its followers are released, each charged one restart."""
    await leader_fails(dut, True, seed=38)


@cocotb.test()
async def test_batch_chained_leader(dut):
    """The first key of the group waits in a conflict chain, so the next key leads."""
    bench = await new_bench(dut, seed=39)
    bench.read_policy = lambda ctx, rd: None
    start = bench.cycle
    hashes = one_bucket_hashes(bench, 3, spread=True)

    # A PUT of the first key owns its conflict entry
    (writer,) = await claim_contexts(bench, 1)
    bench.admit(writer, put_req(hashes[0], table=SMALL_TABLE))
    await bench.wait_until(lambda: writer in bench.held_reads, 200, "PUT's bucket read")
    chained, leader, follower = await admit_batch(bench, hashes)
    await bench.wait_until(lambda: leader in bench.held_reads, 200, "second key's bucket read")
    if bench.model.ctx[chained].phase != "WAIT":
        raise AssertionError("first key does not wait in the chain")
    bench.send_verdict(leader, verdict=VD_NOT_FOUND)
    await bench.wait_until(lambda: follower in bench.held_reads, 200, "replay to the third key")
    if replays(bench, start) != [(replays(bench, start)[0][0], follower, leader)]:
        raise AssertionError(f"replays {replays(bench, start)}")
    bench.send_verdict(follower, verdict=VD_NOT_FOUND)

    # The PUT ends and wakes the first key, which reads its own bucket
    bench.send_verdict(writer, verdict=VD_NOT_FOUND)
    await bench.wait_until(lambda: chained in bench.held_reads, 200, "woken key's bucket read")
    if bench.held_reads[chained].get("replay"):
        raise AssertionError("woken key was replayed a line")
    bench.send_verdict(chained, verdict=VD_NOT_FOUND)
    await bench.drain()
    check_answers(bench, [chained, leader, follower], start, ST_NOT_FOUND)
    reads = [x for _, x in bucket_reads(bench, [chained, leader, follower], start)]
    if sorted(reads) != sorted([chained, leader]):
        raise AssertionError(f"bucket reads by {reads}")
    await bench.check_free_list_full()


class BatchTraffic(RecoveryTraffic):
    """Random single requests and batches of 1 to 8 keys, admitted in order.

    Batch keys are drawn from a few buckets of the small table, and single GETs and PUTs use
    the same keys too, so batch keys meet conflict chains and other events on their entries.
    """

    def __init__(self, bench, batch_share=0.5):
        super().__init__(bench, put_share=0.25)
        self.batch_share = batch_share
        self.batch_keys = [0x5A00_0000 + (index << 16) + ((index % 4) << 4) + index % 3
                           for index in range(10)]
        self.keys = self.keys + self.batch_keys * 2
        self.unit = []
        self.unit_size = 0
        self.next_admit = 0

        # Snapshot geometry of the next batch, the live one when None
        self.snapshot = lambda: None

    def install(self):
        super().install()
        bench = self.bench
        bench.claim_policy = lambda: ((self.admitting and self.rng.random() < 0.7)
                                      or 0 < len(self.unit) < self.unit_size)
        bench.on_claim = self.on_claim

        # The validator takes a replay only on its free input cycles
        bench.replay_policy = lambda: self.rng.random() < 0.6

    def slot(self, count):
        """Admission latencies of count requests on consecutive cycles after the last one."""
        first = max(self.bench.cycle + self.rng.randint(1, 4), self.next_admit)
        self.next_admit = first + count
        return [first + offset - self.bench.cycle for offset in range(count)]

    def on_claim(self, ctx):
        rng = self.rng
        bench = self.bench
        if not self.unit:
            self.unit_size = rng.randint(1, 8) if rng.random() < self.batch_share else 0
        if self.unit_size == 0:
            is_put = rng.random() < self.put_share
            req = get_req(rng.choice(self.keys), table=rng.randrange(8))
            if is_put:
                req = put_req(req.hash, new_lines=rng.randint(1, 8), table=req.table)
            (latency,) = self.slot(1)
            bench.admit(ctx, req, latency=latency, drop=rng.random() < 0.03)
            return
        self.unit.append(ctx)
        if len(self.unit) == self.unit_size:
            hashes = [rng.choice(self.batch_keys) for _ in self.unit]
            requests = batch_requests(bench, hashes, geom=self.snapshot())
            for ctx_key, req, latency in zip(self.unit, requests, self.slot(len(self.unit))):
                bench.admit(ctx_key, req, latency=latency)
            self.unit = []
            self.unit_size = 0


class SnapshotTraffic(BatchTraffic):
    """Batch traffic while software rewrites GEOMETRY of the small table.

    Each batch carries the geometry of its descriptor snapshot, taken before it waited for
    contexts: the live one or one written before it. Single requests take the live one.
    """

    GEOMS = (3, 4, 5, 6)

    def __init__(self, bench):
        super().__init__(bench)
        self.history = [bench.geoms[SMALL_TABLE]]
        self.snapshot = lambda: self.rng.choice(self.history[-3:])
        self.writes = 0

    def on_claim(self, ctx):
        if not self.unit and self.rng.random() < 0.1:
            geom = self.rng.choice(self.GEOMS)
            self.bench.set_geometry(SMALL_TABLE, geom)
            self.history.append(geom)
            self.writes += 1
        super().on_claim(ctx)


async def batch_random(dut, seed, budget, cycles, lifetime=None, traffic_class=BatchTraffic):
    kwargs = {} if lifetime is None else dict(lifetime=lifetime)
    bench = await new_bench(dut, seed=seed, error_budget=budget, **kwargs)
    traffic = traffic_class(bench)
    traffic.install()
    bench.done_policy = lambda ctx: traffic.rng.randint(1, 20)
    await bench.wait_cycles(cycles)
    traffic.admitting = False
    await bench.wait_until(lambda: not traffic.unit, 2000, "the last batch's claims")
    await bench.drain(limit=40000)
    if bench.admitted_total != bench.responded_total:
        raise AssertionError("admitted and answered counts differ")
    shares = [c for c, _, s in bench.trace_log if s == SRC_SHARE]
    bench.log.info("%d requests, %d replays, %d share events, %d answers at the lifetime limit",
                   bench.admitted_total, len(bench.replay_log), len(shares), len(bench.err_log))
    if not bench.replay_log or not shares:
        raise AssertionError("random run made no replay or no share event")
    await bench.check_free_list_full()
    return bench, traffic


@cocotb.test()
async def test_batch_random_budget2(dut):
    """Random batches and single requests against the model, error budget 2."""
    await batch_random(dut, 41, 2, 8000)


@cocotb.test()
async def test_batch_random_budget0(dut):
    """Random batches and single requests against the model, no error restart."""
    await batch_random(dut, 42, 0, 8000)


@cocotb.test()
async def test_batch_random_lifetime(dut):
    """Random batches with a lifetime short enough to end held, waiting and parked keys."""
    await batch_random(dut, 43, 2, 8000, lifetime=1500)


@cocotb.test()
async def test_batch_random_snapshot(dut):
    """Random batches with snapshot geometries other than the live one, against the model."""
    bench, traffic = await batch_random(dut, 44, 2, 8000, traffic_class=SnapshotTraffic)
    bench.log.info("%d GEOMETRY writes, %d batch keys with a snapshot other than the live geometry",
                   traffic.writes, bench.old_snapshots)
    if traffic.writes < 10 or bench.old_snapshots < 50:
        raise AssertionError("random run made too few geometry writes or stale snapshots")


# Geometry of the small table's descriptor snapshot, and the one written after it
SNAPSHOT_GEOM = SMALL_GEOM
LIVE_GEOM = 6


def geometry_addr(bench, hash_value, geom, table=SMALL_TABLE):
    """Bucket address of the interface specification: base plus (hash AND (2^geom - 1)) lines."""
    return (bench.bases[table] & ~0x3F) + ((hash_value & ((1 << geom) - 1)) << 6)


def check_bucket_addrs(bench, ctx, hash_value, geom, since, count):
    """Every bucket read of ctx since the given cycle, count of them, goes to the given geometry."""
    addrs = [rd["addr"] for c, x, rd in bench.rd_log
             if x == ctx and c >= since and rd["kind"] == RD_BUCKET]
    want = geometry_addr(bench, hash_value, geom)
    if addrs != [want] * count:
        raise AssertionError(f"ctx {ctx}: bucket reads at {[hex(a) for a in addrs]}, expected "
                             f"{count} at {want:#x} (geometry {geom})")


@cocotb.test()
async def test_batch_snapshot_geometry(dut):
    """Every bucket read of a batch key uses the geometry of the batch's descriptor snapshot.

    GEOMETRY of the table is written to 6 after the batch took its snapshot at 4 and before its
    keys are admitted. Keys of one bucket under geometry 4 lie in different buckets under 6. The
    keys reach their bucket reads by every way: the leaders' first reads, followers released by
    a failed leader read, the leader's error restart, a follower's failed attempt and a
    locked-path restart.
    """
    bench = await new_bench(dut, seed=45, error_budget=2)
    bench.read_policy = lambda ctx, rd: None
    bench.set_geometry(SMALL_TABLE, LIVE_GEOM)
    await bench.wait_cycles(4)
    start = bench.cycle

    # Groups of keys 0 (bucket 0xB), 3 (bucket 0x3) and 5 (bucket 0x7) under the snapshot
    hashes = [0x4600_000B, 0x4601_001B, 0x4602_002B, 0x4603_0013, 0x4604_0023, 0x4605_0037]
    ctxs = await admit_batch(bench, hashes, geom=SNAPSHOT_GEOM)
    lead_a, follow_a1, follow_a2, lead_b, follow_b, alone = ctxs
    for ctx in (lead_a, lead_b, alone):
        await next_read(bench, ctx, RD_BUCKET)

    # The first leader's read fails: it and its two released followers read their own buckets
    bench.send_verdict(lead_a, verdict=VD_ERROR, attempt=0)
    for ctx in (lead_a, follow_a1, follow_a2):
        await next_read(bench, ctx, RD_BUCKET)
        bench.send_verdict(ctx, verdict=VD_CANDIDATE, line_addr=0x800 + ctx, lines=1)
        await finish_ok(bench, ctx)

    # The second leader shares its line, and its follower's failed attempt restarts at the bucket
    bench.send_verdict(lead_b, verdict=VD_CANDIDATE, line_addr=0x900, lines=1)
    await finish_ok(bench, lead_b)
    await bench.wait_until(lambda: follow_b in bench.held_reads, 200, "replay")
    bench.send_verdict(follow_b, verdict=VD_CANDIDATE, line_addr=0x901, lines=1)
    await next_read(bench, follow_b, RD_OBJECT)
    bench.send_verdict(follow_b, verdict=VD_RETRY, attempt=1)
    await next_read(bench, follow_b, RD_BUCKET)
    bench.send_verdict(follow_b, verdict=VD_CANDIDATE, line_addr=0x901, lines=1)
    await finish_ok(bench, follow_b)

    # The lone key takes the locked path and fails its check under the lock
    bench.send_verdict(alone, verdict=VD_CANDIDATE, line_addr=0xA00, lines=2)
    await next_read(bench, alone, RD_OBJECT)
    bench.send_verdict(alone, verdict=VD_FALLBACK, line_addr=0xA00, lines=2, version=0x40,
                       attempt=4)
    await next_lock(bench, alone, LK_ACQUIRE)
    bench.send_lock_evt(alone, LE_GRANTED, version=0x40)
    await next_read(bench, alone, RD_OBJECT, locked=True)
    bench.send_verdict(alone, verdict=VD_CHECK_FAIL)
    await next_lock(bench, alone, LK_RESTART)
    bench.send_lock_evt(alone, LE_RELEASED, version=0x42)
    await next_read(bench, alone, RD_BUCKET)
    bench.send_verdict(alone, verdict=VD_CANDIDATE, line_addr=0xA40, lines=2)
    await next_read(bench, alone, RD_LINE0)
    bench.send_verdict(alone, verdict=VD_OBJECT_OK, version=0x54, value_len=8)
    await next_lock(bench, alone, LK_ACQUIRE)
    bench.send_lock_evt(alone, LE_GRANTED, version=0x54)
    await next_read(bench, alone, RD_OBJECT, locked=True)
    bench.send_verdict(alone, verdict=VD_CHECK_OK, value_len=8)
    await next_lock(bench, alone, LK_RELEASE)
    bench.send_lock_evt(alone, LE_RELEASED, version=0x56)
    await bench.drain()

    check_answers(bench, ctxs, start, ST_OK)
    reads = {lead_a: 2, follow_a1: 1, follow_a2: 1, lead_b: 1, follow_b: 1, alone: 2}
    for ctx, hash_value in zip(ctxs, hashes):
        check_bucket_addrs(bench, ctx, hash_value, SNAPSHOT_GEOM, start, reads[ctx])
    if [f for _, f, _ in replays(bench, start)] != [follow_b]:
        raise AssertionError(f"replays {replays(bench, start)}, expected one to ctx {follow_b}")
    bench.log.info("%d bucket reads of 6 keys at geometry %d while the table is at %d",
                   sum(reads.values()), SNAPSHOT_GEOM, LIVE_GEOM)
    await bench.check_free_list_full()


@cocotb.test()
async def test_single_admission_geometry(dut):
    """A single GET keeps the geometry of its admission, and one admitted after a write takes the new.

    The interface specification lets a request admitted before a GEOMETRY write use either value.
    The unit keeps the old one, so that its later bucket reads match its first.
    """
    bench = await new_bench(dut, seed=46, error_budget=2)
    bench.read_policy = lambda ctx, rd: None
    key = 0x4700_0029
    other = 0x4701_003A
    start = bench.cycle
    (before,) = await claim_contexts(bench, 1)
    bench.admit(before, get_req(key, table=SMALL_TABLE))
    await next_read(bench, before, RD_BUCKET)
    bench.set_geometry(SMALL_TABLE, LIVE_GEOM)
    await bench.wait_cycles(4)
    written = bench.cycle
    (after,) = await claim_contexts(bench, 1)
    bench.admit(after, get_req(other, table=SMALL_TABLE))
    bench.send_verdict(before, verdict=VD_ERROR, attempt=0)
    await next_read(bench, before, RD_BUCKET)
    bench.send_verdict(before, verdict=VD_NOT_FOUND)
    await next_read(bench, after, RD_BUCKET)
    bench.send_verdict(after, verdict=VD_NOT_FOUND)
    await bench.drain()
    check_answers(bench, [before, after], start, ST_NOT_FOUND)
    check_bucket_addrs(bench, before, key, SMALL_GEOM, start, 2)
    check_bucket_addrs(bench, after, other, LIVE_GEOM, written, 1)
    await bench.check_free_list_full()


# Counterexamples of the pipeline model, replayed on the unit

# Conflict entries 0 and 1 of the cases stand for entries 0x00 and 0x10 here, which share bucket 0
# of the small table
CASE_H0 = 0x3C3C_5A00
CASE_H1 = 0x7E7E_A510
MULTI_GET = 0x04
REPLY_INDEX_MASK = 0x7
REPLY_TABLE_SHIFT = 3
REPLY_OPCODE_SHIFT = 11
REPLY_LOW_BITS = 19


class CaseBench(BatchBench):
    """Batch bench with each key's index in its reply record and the unit's own share state logged."""

    def clear(self):
        super().clear()
        self.group_log = []
        self.done_log = []
        self.reply_reads = []
        self.resp_stats = []

    def drive(self):
        due = next((item for item in self.admit_q if item[0] <= self.cycle), None)
        super().drive()
        if due is None or due in self.admit_q:
            return
        _, ctx, req, drop = due
        if drop or not (req.batch and req.batch.multi):
            return

        # Write the batch's opcode, table and the key's index as the receive unit does
        low = (MULTI_GET << REPLY_OPCODE_SHIFT) | (req.table << REPLY_TABLE_SHIFT) | req.batch.index
        reply = (self.rng.getrandbits(139) >> REPLY_LOW_BITS << REPLY_LOW_BITS) | low
        self.dut.admit_reply.value = reply
        self.reply_store[ctx] = reply

    def trace(self):
        dut = self.dut
        if sig(dut.trace_valid) and sig(dut.trace_source) == SRC_ADMIT:
            self.group_log.append((self.cycle, sig(dut.trace_ctx), sig(dut.u_ctx.s2_group_valid),
                                   sig(dut.u_ctx.s2_group_leader)))
        super().trace()

    def check_outputs(self):
        dut = self.dut
        expect = self.reply_expect
        if sig(dut.u_ctx.u_free.done_valid):
            self.done_log.append((self.cycle, sig(dut.u_ctx.u_free.done_ctx)))
        if sig(dut.resp_valid):
            self.resp_stats.append((self.cycle, sig(dut.resp_ctx), sig(dut.stat_inc)))
        super().check_outputs()
        if expect is not None:
            self.reply_reads.append((self.cycle, expect[0], expect[1]))


async def case_bench(dut, seed, error_budget=2):
    bench = CaseBench(dut, seed, error_budget=error_budget)
    await bench.start()
    bench.read_policy = lambda ctx, rd: None
    bench.done_policy = lambda ctx: 1
    return bench


def check_group(bench, ctx, leader, since):
    """The admission of ctx was decided with leader in the group register."""
    seen = [(valid, recorded) for c, x, valid, recorded in bench.group_log if x == ctx and c >= since]
    if seen != [(1, leader)]:
        raise AssertionError(f"admission of ctx {ctx} saw group register {seen}, "
                             f"expected leader {leader}")


def check_answer(bench, ctx, index, status, since):
    """One answer with its status, and the reply record read for it names the key's index."""
    got = answers(bench, ctx, since)
    if got != [status]:
        raise AssertionError(f"ctx {ctx} answered {got}, expected [{status}]")
    replies = [data for c, x, data in bench.reply_reads if x == ctx and c >= since]
    if len(replies) != 1:
        raise AssertionError(f"reply record of ctx {ctx} read {len(replies)} times")
    reply = replies[0]
    if reply & REPLY_INDEX_MASK != index or (reply >> REPLY_OPCODE_SHIFT) & 0xFF != MULTI_GET:
        raise AssertionError(f"ctx {ctx} answered with reply record {reply:#x}, "
                             f"expected index {index}")


async def check_freed_once(bench, ctxs, since):
    # Wait past the last free, which leaves S3 a cycle after the model retires its context, so
    # that a late resume of a parked leader is seen too
    await bench.wait_cycles(12)
    frees = {ctx: [c for c, x in bench.done_log if x == ctx and c >= since] for ctx in ctxs}
    if any(len(cycles) != 1 for cycles in frees.values()):
        raise AssertionError(f"frees per context {frees}")
    return {ctx: cycles[0] for ctx, cycles in frees.items()}


@cocotb.test()
async def test_case_pipe_share_admit_race(dut):
    """model_pipe_share_admit_race: keys of one bucket on two conflict entries, back to back."""
    bench = await case_bench(dut, seed=51)
    start = bench.cycle
    leader, follower = await admit_batch(bench, [CASE_H0, CASE_H1])
    await bench.wait_until(lambda: leader in bench.held_reads, 200, "leader's bucket read")

    # Check the group register and the hold at the follower's admission
    check_group(bench, follower, leader, start)
    admitted = decided(bench, follower, SRC_ADMIT, start)
    if admitted[0] - decided(bench, leader, SRC_ADMIT, start)[0] != 1:
        raise AssertionError("admissions not decided on consecutive cycles")
    bench.send_verdict(leader, verdict=VD_NOT_FOUND)

    # Answer the replay
    await bench.wait_until(lambda: follower in bench.held_reads, 200, "replay to the follower")
    bench.send_verdict(follower, verdict=VD_NOT_FOUND)
    await bench.drain()

    reads = bucket_reads(bench, [leader, follower], start)
    if [x for _, x in reads] != [leader] or reads[0][0] <= admitted[0]:
        raise AssertionError(f"bucket reads {reads}, follower's admission decided at {admitted[0]}")
    sent = [(f, l) for _, f, l in replays(bench, start)]
    if sent != [(follower, leader)]:
        raise AssertionError(f"replays {sent}, expected one to {follower} from {leader}")
    check_answer(bench, leader, 0, ST_NOT_FOUND, start)
    check_answer(bench, follower, 1, ST_NOT_FOUND, start)
    await check_freed_once(bench, [leader, follower], start)
    bench.log.info("follower %d admitted at %d under leader %d, leader read at %d", follower,
                   admitted[0], leader, reads[0][0])
    await bench.check_free_list_full()


async def replay_race(bench, done_first):
    """Leader answers NOT_FOUND, then its done and the follower's replay verdict on adjacent cycles."""
    start = bench.cycle
    bench.done_policy = lambda ctx: None
    leader, follower = await admit_batch(bench, [CASE_H0, CASE_H1])
    await bench.wait_until(lambda: leader in bench.held_reads, 200, "leader's bucket read")
    bench.send_verdict(leader, verdict=VD_NOT_FOUND)
    await bench.wait_until(lambda: follower in bench.held_reads and leader in bench.held_resps,
                           200, "replay and the leader's answer")

    # Send the done and the replay verdict so that the pipeline takes them a cycle apart
    if done_first:
        bench.send_done(leader, latency=1)
        bench.send_verdict(follower, latency=2, verdict=VD_NOT_FOUND)
    else:
        bench.send_verdict(follower, latency=1, verdict=VD_NOT_FOUND)
        bench.send_done(leader, latency=2)
    bench.done_policy = lambda ctx: 1
    await bench.drain()

    taken = decided(bench, follower, SRC_VERDICT, start)[-1]
    done = decided(bench, leader, SRC_DONE, start)[0]
    if done - taken != (-1 if done_first else 1):
        raise AssertionError(f"replay verdict decided at {taken}, leader's done at {done}")
    sent = [(f, l) for _, f, l in replays(bench, start)]
    if sent != [(follower, leader)]:
        raise AssertionError(f"replays {sent}, expected one to {follower} from {leader}")
    check_answer(bench, leader, 0, ST_NOT_FOUND, start)
    check_answer(bench, follower, 1, ST_NOT_FOUND, start)
    frees = await check_freed_once(bench, [leader, follower], start)
    if frees[leader] <= taken:
        raise AssertionError(f"leader freed at {frees[leader]}, replay verdict decided at {taken}")
    order = "done first" if done_first else "replay verdict first"
    bench.log.info("%s: verdict at %d, done at %d, leader freed once at %d", order, taken, done,
                   frees[leader])


@cocotb.test()
async def test_case_pipe_share_replay_race(dut):
    """model_pipe_share_replay_race: the leader's done a cycle after, then before, the replay verdict."""
    bench = await case_bench(dut, seed=52)
    await replay_race(bench, done_first=False)
    await replay_race(bench, done_first=True)
    await bench.check_free_list_full()


@cocotb.test()
async def test_case_pipe_share_no_hold(dut):
    """model_pipe_share_no_hold: the leader's first read fails, its follower held behind entry 0."""
    bench = await case_bench(dut, seed=53, error_budget=2)
    start = bench.cycle
    leader, follower = await admit_batch(bench, [CASE_H0, CASE_H0])
    await bench.wait_until(lambda: leader in bench.held_reads, 200, "leader's bucket read")

    # The follower's admission waits out the leader's in S1 to S3, and the leader's read waits for it
    admitted = decided(bench, follower, SRC_ADMIT, start)[0]
    if admitted - decided(bench, leader, SRC_ADMIT, start)[0] < 3:
        raise AssertionError("follower's admission not held behind the leader's")
    (first_read, _), = bucket_reads(bench, [leader], start)
    if first_read <= admitted:
        raise AssertionError(f"leader read at {first_read}, follower's admission decided at {admitted}")
    bench.send_verdict(leader, verdict=VD_ERROR, attempt=0)

    # Both back off and read their own buckets
    await bench.wait_until(lambda: leader in bench.held_reads and follower in bench.held_reads, 2000,
                           "own bucket reads")
    failed = decided(bench, leader, SRC_VERDICT, start)[0]
    released = decided(bench, follower, SRC_SHARE, start)
    if len(released) != 1 or released[0] <= failed:
        raise AssertionError(f"follower released at {released}, leader's read failed at {failed}")
    for ctx, after in ((leader, failed), (follower, released[0])):
        expiries = decided(bench, ctx, SRC_EXPIRY, start)
        reads = bucket_reads(bench, [ctx], after)
        if len(expiries) != 1 or expiries[0] <= after or len(reads) != 1 or reads[0][0] <= expiries[0]:
            raise AssertionError(f"ctx {ctx}: backoff ended at {expiries}, bucket reads {reads}")
        if bench.model.ctx[ctx].err_count != 1:
            raise AssertionError(f"ctx {ctx} charged {bench.model.ctx[ctx].err_count} restarts")
        bench.send_verdict(ctx, verdict=VD_NOT_FOUND)
    await bench.drain()

    if replays(bench, start):
        raise AssertionError(f"replays {replays(bench, start)} after the leader's failed read")
    for ctx, index in ((leader, 0), (follower, 1)):
        check_answer(bench, ctx, index, ST_NOT_FOUND, start)
        stats = [s for c, x, s in bench.resp_stats if x == ctx and c >= start]
        if not (stats[0] >> STAT_ERR_RECOVERED) & 1:
            raise AssertionError(f"answer of ctx {ctx} not counted as recovered from an error restart")
    await check_freed_once(bench, [leader, follower], start)
    bench.log.info("leader's read failed at %d, follower released at %d, both read their own buckets",
                   failed, released[0])
    await bench.check_free_list_full()
