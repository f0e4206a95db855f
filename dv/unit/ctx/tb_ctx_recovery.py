"""Unit tests of completion-error recovery in the context table."""

import itertools

import cocotb

import tb_ctx
from ctx_model import (
    LE_GRANTED, LE_RELEASED, LK_ACQUIRE, LK_FINISH, LK_RELEASE, LK_RESTART,
    RD_BUCKET, RD_LINE0, RD_OBJECT, RD_VERSION, SRC_EXPIRY, SRC_LOCK, ST_ERROR, ST_NOT_FOUND, ST_OK,
    VD_BUSY, VD_CANDIDATE, VD_CHECK_FAIL, VD_CHECK_OK, VD_ERROR, VD_FALLBACK, VD_HIT, VD_NOT_FOUND,
    VD_OBJECT_OK, VD_RETRY, Outcome, SeqModel, backoff_delay, VD_MISMATCH,
)
from tb_ctx import Bench, RandomTraffic, claim_contexts, get_req, put_req

LK_RETRY = 4
STAT_ERR_RECOVERED = 37
STAT_ERR_FAILED = 38

# The bench compares these counters too in the runs of this module
tb_ctx.CHECKED_STATS.update({STAT_ERR_RECOVERED, STAT_ERR_FAILED})


class RecoveryModel(SeqModel):
    """Sequencer rules with error restarts against the error budget."""

    def __init__(self, bases, geoms, backoff_base, backoff_max, error_budget):
        self.error_budget = error_budget
        super().__init__(bases, geoms, backoff_base, backoff_max)

    def admit(self, ctx, req, deadline=0):
        super().admit(ctx, req, deadline)
        self.ctx[ctx].err_count = 0
        self.ctx[ctx].err_seen = False

    def _respond(self, out, ctx, status, value_len=0, version=0):
        super()._respond(out, ctx, status, value_len, version)
        state = self.ctx[ctx]
        # An answer at the lifetime limit counts in neither
        if status == ST_ERROR and getattr(state, "err_seen", False) and not out.lifetime:
            out.stats.add(STAT_ERR_FAILED)
        if status != ST_ERROR and getattr(state, "err_count", 0):
            out.stats.add(STAT_ERR_RECOVERED)

    def _on_verdict(self, out, ctx, v):
        state = self.ctx[ctx]
        if v["verdict"] == VD_ERROR:
            # Only an ERROR that a failed read decides counts as failed
            if state.err_count < self.error_budget:
                state.err_count += 1
                if state.held:
                    # Read again under the lock while the lease runs
                    state.err_seen = True
                    state.final_status = ST_ERROR
                    state.phase = "RETRY"
                    self._lock(out, ctx, LK_RETRY, lines=0)
                else:
                    out.backoff = backoff_delay(v["attempt"], self.backoff_base,
                                                self.backoff_max, self.lfsr.value)
                    self.lfsr.step()
                    # A PUT restarts at the bucket, its object may have moved
                    restart_bucket = state.phase == "BUCKET" or state.req.writes
                    state.phase = "BACKOFF" if restart_bucket else "ERR_WAIT"
                return
            state.err_seen = True
        super()._on_verdict(out, ctx, v)

    def process(self, source, ctx, payload=None):
        state = self.ctx[ctx]
        if self.lifetime_end(source, ctx, payload):
            return super().process(source, ctx, payload)
        if source == SRC_LOCK and payload["evt"] == LE_GRANTED:
            state.err_seen = False
        if source == SRC_EXPIRY and state.phase == "ERR_WAIT":
            out = Outcome()
            self._read(out, ctx, RD_LINE0 if state.writer else RD_OBJECT)
            return out
        return super().process(source, ctx, payload)


class RecoveryBench(Bench):
    def __init__(self, dut, seed, error_budget=2, **kwargs):
        self.error_budget = error_budget
        super().__init__(dut, seed, **kwargs)
        self.model = RecoveryModel(self.bases, self.geoms, self.backoff_base, self.backoff_max,
                                   error_budget)

    def set_error_budget(self, budget):
        """Change the budget between requests, as software would."""
        self.error_budget = budget
        self.model.error_budget = budget
        self.dut.error_budget.value = budget


async def new_bench(dut, seed, error_budget=2, **kwargs):
    bench = RecoveryBench(dut, seed, error_budget=error_budget, **kwargs)
    await bench.start()
    bench.done_policy = lambda ctx: 1
    return bench


async def next_read(bench, ctx, kind, locked=False, limit=2000):
    """Wait for the next read of ctx and check its kind."""
    await bench.wait_until(lambda: ctx in bench.held_reads, limit, f"read of ctx {ctx}")
    rd = bench.held_reads[ctx]
    if rd["kind"] != kind or rd["locked"] != locked:
        raise AssertionError(f"ctx {ctx}: read {rd}, expected kind {kind} locked {locked}")
    return rd


async def next_lock(bench, ctx, op, limit=200):
    await bench.wait_until(lambda: ctx in bench.held_locks, limit, f"lock command of ctx {ctx}")
    cmd = bench.held_locks[ctx]
    if cmd["op"] != op:
        raise AssertionError(f"ctx {ctx}: lock command {cmd}, expected op {op}")
    return cmd


def answers(bench, ctx, since):
    return [s for c, x, s in bench.resp_log if x == ctx and c >= since]


def lock_ops(bench, ctx, since):
    return [cmd["op"] for c, x, cmd in bench.lock_log if x == ctx and c >= since]


def last_rd(bench, ctx):
    return [rd for _, x, rd in bench.rd_log if x == ctx][-1]


@cocotb.test()
async def test_recover_get(dut):
    """A failed bucket read restarts at the bucket, a failed version re-read at the object."""
    bench = await new_bench(dut, seed=11, error_budget=2)
    (ctx,) = await claim_contexts(bench, 1)
    start = bench.cycle
    bench.admit(ctx, get_req(0x1357_9BDF, table=3))
    rd = await next_read(bench, ctx, RD_BUCKET)
    if not rd["fresh"]:
        raise AssertionError("first bucket read not fresh")
    bench.send_verdict(ctx, verdict=VD_ERROR, attempt=0)

    # The bucket is read again after the backoff of the first attempt, not fresh
    rd = await next_read(bench, ctx, RD_BUCKET)
    if rd["fresh"]:
        raise AssertionError("bucket read after an error restart marked fresh")
    bench.send_verdict(ctx, verdict=VD_CANDIDATE, line_addr=0x4_5678_9ABC, lines=5)
    await next_read(bench, ctx, RD_OBJECT)
    bench.send_verdict(ctx, verdict=VD_OBJECT_OK, version=0x10, value_len=100)
    await next_read(bench, ctx, RD_VERSION)
    bench.send_verdict(ctx, verdict=VD_ERROR, attempt=0)

    # The object of the same candidate is read again, whole
    await next_read(bench, ctx, RD_OBJECT)
    bench.send_verdict(ctx, verdict=VD_OBJECT_OK, version=0x12, value_len=100)
    await next_read(bench, ctx, RD_VERSION)
    bench.send_verdict(ctx, verdict=VD_HIT, version=0x12, value_len=100)
    await bench.drain()
    if answers(bench, ctx, start) != [ST_OK]:
        raise AssertionError(f"answered {answers(bench, ctx, start)}")
    expiries = [c for c, x, s in bench.trace_log if x == ctx and s == SRC_EXPIRY and c >= start]
    if len(expiries) != 2:
        raise AssertionError(f"{len(expiries)} backoffs for two error restarts")
    bench.log.info("GET recovered from a bucket and a version error")
    await bench.check_free_list_full()


@cocotb.test()
async def test_budget_exhausted(dut):
    """The error after the last restart answers ERROR, a budget of 0 at the first error."""
    bench = await new_bench(dut, seed=12, error_budget=1)
    for budget in (1, 0):
        bench.set_error_budget(budget)
        await bench.wait_cycles(2)
        (ctx,) = await claim_contexts(bench, 1)
        start = bench.cycle
        bench.admit(ctx, get_req(0x2468_ACE0 + budget))
        await next_read(bench, ctx, RD_BUCKET)
        bench.send_verdict(ctx, verdict=VD_CANDIDATE, line_addr=0x777, lines=2)
        for _ in range(budget):
            await next_read(bench, ctx, RD_OBJECT)
            bench.send_verdict(ctx, verdict=VD_ERROR, attempt=0)
        await next_read(bench, ctx, RD_OBJECT)
        bench.send_verdict(ctx, verdict=VD_ERROR, attempt=0)
        await bench.drain()
        if answers(bench, ctx, start) != [ST_ERROR]:
            raise AssertionError(f"budget {budget}: answered {answers(bench, ctx, start)}")
        if last_rd(bench, ctx)["kind"] != RD_OBJECT:
            raise AssertionError("read after the last error")
        bench.log.info("budget %d: ERROR after %d restarts", budget, budget)
    await bench.check_free_list_full()


@cocotb.test()
async def test_backoff_of_latest_attempt(dut):
    """An error restart waits the backoff of the latest failed attempt."""
    bench = await new_bench(dut, seed=13, error_budget=2, backoff_base=16, backoff_max=3)
    (ctx,) = await claim_contexts(bench, 1)
    bench.admit(ctx, get_req(0x0F0F_1234))
    await next_read(bench, ctx, RD_BUCKET)
    bench.send_verdict(ctx, verdict=VD_CANDIDATE, line_addr=0x999, lines=1)
    await next_read(bench, ctx, RD_OBJECT)
    bench.send_verdict(ctx, verdict=VD_RETRY, attempt=3)
    await next_read(bench, ctx, RD_BUCKET)
    bench.send_verdict(ctx, verdict=VD_CANDIDATE, line_addr=0x999, lines=1)
    await next_read(bench, ctx, RD_OBJECT)

    # The validator reports the three failed attempts with the error
    lfsr = bench.model.lfsr.value
    bench.send_verdict(ctx, verdict=VD_ERROR, attempt=3)
    decided = bench.cycle
    await next_read(bench, ctx, RD_OBJECT)
    waited = bench.rd_log[-1][0] - decided
    delay = backoff_delay(3, 16, 3, lfsr)
    if delay < 64 or waited < delay:
        raise AssertionError(f"error restart waited {waited} cycles, backoff of attempt 3 is {delay}")
    bench.send_verdict(ctx, verdict=VD_NOT_FOUND)
    await bench.drain()
    bench.log.info("error restart after attempt 3 waited %d cycles for a backoff of %d", waited, delay)
    await bench.check_free_list_full()


@cocotb.test()
async def test_put_recovery(dut):
    """A PUT's failed first-line read restarts at the bucket, its locked read is sent again under LK_RETRY."""
    bench = await new_bench(dut, seed=14, error_budget=3)
    (ctx,) = await claim_contexts(bench, 1)
    start = bench.cycle
    bench.admit(ctx, put_req(0x5555_0101, new_lines=3))
    await next_read(bench, ctx, RD_BUCKET)
    bench.send_verdict(ctx, verdict=VD_CANDIDATE, line_addr=0x1_0000, lines=4)
    await next_read(bench, ctx, RD_LINE0)
    bench.send_verdict(ctx, verdict=VD_ERROR, attempt=0)
    await next_read(bench, ctx, RD_BUCKET)
    bench.send_verdict(ctx, verdict=VD_CANDIDATE, line_addr=0x1_0000, lines=4)
    await next_read(bench, ctx, RD_LINE0)
    bench.send_verdict(ctx, verdict=VD_OBJECT_OK, version=0x20)
    cmd = await next_lock(bench, ctx, LK_ACQUIRE)
    bench.send_lock_evt(ctx, LE_GRANTED, cmd["version"])
    await next_read(bench, ctx, RD_LINE0, locked=True)
    bench.send_verdict(ctx, verdict=VD_ERROR)
    cmd = await next_lock(bench, ctx, LK_RETRY)
    if cmd["version"] != 0x20:
        raise AssertionError(f"LK_RETRY with version {cmd['version']:#x}")
    bench.send_lock_evt(ctx, LE_GRANTED, 0x20)
    await next_read(bench, ctx, RD_LINE0, locked=True)
    bench.send_verdict(ctx, verdict=VD_CHECK_OK)
    cmd = await next_lock(bench, ctx, LK_RELEASE)
    if cmd["lines"] != 3:
        raise AssertionError("release without the new image")
    bench.send_lock_evt(ctx, LE_RELEASED)
    await bench.drain()
    if answers(bench, ctx, start) != [ST_OK]:
        raise AssertionError(f"answered {answers(bench, ctx, start)}")
    bench.log.info("PUT recovered from an unlocked and a locked read error")
    await bench.check_free_list_full()


@cocotb.test()
async def test_lease_expired_retry(dut):
    """LE_RELEASED after LK_RETRY answers ERROR and hands the entry to the waiters."""
    bench = await new_bench(dut, seed=15, error_budget=2)
    owner, waiter = await claim_contexts(bench, 2)
    key = 0x7777_0042
    start = bench.cycle
    bench.admit(owner, put_req(key, new_lines=1))
    await next_read(bench, owner, RD_BUCKET)
    bench.admit(waiter, get_req(key))
    await bench.wait_cycles(10)
    bench.send_verdict(owner, verdict=VD_CANDIDATE, line_addr=0x2_0000, lines=1)
    await next_read(bench, owner, RD_LINE0)
    bench.send_verdict(owner, verdict=VD_OBJECT_OK, version=0x40)
    await next_lock(bench, owner, LK_ACQUIRE)
    bench.send_lock_evt(owner, LE_GRANTED, 0x40)
    await next_read(bench, owner, RD_LINE0, locked=True)
    bench.send_verdict(owner, verdict=VD_ERROR)
    await next_lock(bench, owner, LK_RETRY)
    await bench.wait_cycles(20)
    if waiter in bench.held_reads:
        raise AssertionError("waiter started while the owner holds the lock")
    bench.send_lock_evt(owner, LE_RELEASED, 0x42)
    await next_read(bench, waiter, RD_BUCKET, limit=100)
    bench.send_verdict(waiter, verdict=VD_NOT_FOUND)
    await bench.drain()
    if answers(bench, owner, start) != [ST_ERROR]:
        raise AssertionError(f"owner answered {answers(bench, owner, start)}")
    bench.log.info("lease expiry at LK_RETRY answered ERROR and woke the waiter")
    await bench.check_free_list_full()


@cocotb.test()
async def test_exhausted_under_lock(dut):
    """A locked GET with no restart left releases, then answers ERROR."""
    bench = await new_bench(dut, seed=16, error_budget=1)
    (ctx,) = await claim_contexts(bench, 1)
    start = bench.cycle
    bench.admit(ctx, get_req(0x3333_0077))
    await next_read(bench, ctx, RD_BUCKET)
    bench.send_verdict(ctx, verdict=VD_CANDIDATE, line_addr=0x3_0000, lines=2)
    await next_read(bench, ctx, RD_OBJECT)
    bench.send_verdict(ctx, verdict=VD_FALLBACK, line_addr=0x3_0000, lines=2, version=0x60,
                       attempt=4)
    await next_lock(bench, ctx, LK_ACQUIRE)
    bench.send_lock_evt(ctx, LE_GRANTED, 0x60)
    await next_read(bench, ctx, RD_OBJECT, locked=True)
    bench.send_verdict(ctx, verdict=VD_ERROR)
    await next_lock(bench, ctx, LK_RETRY)
    bench.send_lock_evt(ctx, LE_GRANTED, 0x60)
    await next_read(bench, ctx, RD_OBJECT, locked=True)
    bench.send_verdict(ctx, verdict=VD_ERROR)
    cmd = await next_lock(bench, ctx, LK_RELEASE)
    if cmd["lines"] != 0:
        raise AssertionError("final release of a GET with an image")
    bench.send_lock_evt(ctx, LE_RELEASED, 0x62)
    await bench.drain()
    if answers(bench, ctx, start) != [ST_ERROR]:
        raise AssertionError(f"answered {answers(bench, ctx, start)}")
    bench.log.info("locked GET released and answered ERROR with no restart left")
    await bench.check_free_list_full()


@cocotb.test()
async def test_undefined_verdict(dut):
    """A verdict code above VD_MISMATCH ends the request with ERROR at every step."""
    bench = await new_bench(dut, seed=17, error_budget=2)
    codes = itertools.cycle(range(VD_MISMATCH + 1, 16))

    # Plain GET at its bucket read
    (ctx,) = await claim_contexts(bench, 1)
    start = bench.cycle
    bench.admit(ctx, get_req(0x6161_0001))
    await next_read(bench, ctx, RD_BUCKET)
    bench.send_verdict(ctx, verdict=next(codes))
    await bench.drain()
    if answers(bench, ctx, start) != [ST_ERROR] or lock_ops(bench, ctx, start):
        raise AssertionError(f"bucket read: answered {answers(bench, ctx, start)}, "
                             f"lock commands {lock_ops(bench, ctx, start)}")
    bench.log.info("undefined verdict at a bucket read answered ERROR")

    # Plain GET at its version read
    (ctx,) = await claim_contexts(bench, 1)
    start = bench.cycle
    bench.admit(ctx, get_req(0x6161_0002))
    await next_read(bench, ctx, RD_BUCKET)
    bench.send_verdict(ctx, verdict=VD_CANDIDATE, line_addr=0x5_0000, lines=2)
    await next_read(bench, ctx, RD_OBJECT)
    bench.send_verdict(ctx, verdict=VD_OBJECT_OK, version=0x30, value_len=40)
    await next_read(bench, ctx, RD_VERSION)
    bench.send_verdict(ctx, verdict=next(codes))
    await bench.drain()
    if answers(bench, ctx, start) != [ST_ERROR]:
        raise AssertionError(f"version read: answered {answers(bench, ctx, start)}")
    bench.log.info("undefined verdict at a version read answered ERROR")

    # Locked GET with the lock held releases first
    (ctx,) = await claim_contexts(bench, 1)
    start = bench.cycle
    bench.admit(ctx, get_req(0x6161_0003))
    await next_read(bench, ctx, RD_BUCKET)
    bench.send_verdict(ctx, verdict=VD_CANDIDATE, line_addr=0x5_0040, lines=2)
    await next_read(bench, ctx, RD_OBJECT)
    bench.send_verdict(ctx, verdict=VD_FALLBACK, line_addr=0x5_0040, lines=2, version=0x80,
                       attempt=4)
    await next_lock(bench, ctx, LK_ACQUIRE)
    bench.send_lock_evt(ctx, LE_GRANTED, 0x80)
    await next_read(bench, ctx, RD_OBJECT, locked=True)
    bench.send_verdict(ctx, verdict=next(codes))
    cmd = await next_lock(bench, ctx, LK_RELEASE)
    if cmd["lines"] != 0:
        raise AssertionError("release with an image after an undefined verdict")
    bench.send_lock_evt(ctx, LE_RELEASED, 0x82)
    await bench.drain()
    if answers(bench, ctx, start) != [ST_ERROR]:
        raise AssertionError(f"locked read: answered {answers(bench, ctx, start)}")
    bench.log.info("undefined verdict under the lock released it and answered ERROR")

    # PUT after a restart release finishes its lock slot
    (ctx,) = await claim_contexts(bench, 1)
    start = bench.cycle
    bench.admit(ctx, put_req(0x6161_0004, new_lines=2))
    await next_read(bench, ctx, RD_BUCKET)
    bench.send_verdict(ctx, verdict=VD_CANDIDATE, line_addr=0x5_0080, lines=2)
    await next_read(bench, ctx, RD_LINE0)
    bench.send_verdict(ctx, verdict=VD_OBJECT_OK, version=0x90)
    await next_lock(bench, ctx, LK_ACQUIRE)
    bench.send_lock_evt(ctx, LE_GRANTED, 0x90)
    await next_read(bench, ctx, RD_LINE0, locked=True)
    bench.send_verdict(ctx, verdict=VD_CHECK_FAIL)
    await next_lock(bench, ctx, LK_RESTART)
    bench.send_lock_evt(ctx, LE_RELEASED, 0x92)
    await next_read(bench, ctx, RD_BUCKET)
    bench.send_verdict(ctx, verdict=next(codes))
    await bench.drain()
    if lock_ops(bench, ctx, start) != [LK_ACQUIRE, LK_RESTART, LK_FINISH]:
        raise AssertionError(f"restarted PUT: lock commands {lock_ops(bench, ctx, start)}")
    if answers(bench, ctx, start) != [ST_ERROR]:
        raise AssertionError(f"restarted PUT: answered {answers(bench, ctx, start)}")
    bench.log.info("undefined verdict after a restart finished the slot and answered ERROR")

    # PUT owner hands its entry to a waiting GET
    owner, waiter = await claim_contexts(bench, 2)
    start = bench.cycle
    bench.admit(owner, put_req(0x6161_0005, new_lines=1))
    await next_read(bench, owner, RD_BUCKET)
    bench.admit(waiter, get_req(0x6161_0005))
    await bench.wait_cycles(10)
    if waiter in bench.held_reads:
        raise AssertionError("waiter started while the PUT owns the entry")
    bench.send_verdict(owner, verdict=VD_CANDIDATE, line_addr=0x5_00C0, lines=1)
    await next_read(bench, owner, RD_LINE0)
    bench.send_verdict(owner, verdict=next(codes))
    await next_read(bench, waiter, RD_BUCKET, limit=100)
    bench.send_verdict(waiter, verdict=VD_NOT_FOUND)
    await bench.drain()
    if answers(bench, owner, start) != [ST_ERROR] or answers(bench, waiter, start) != [ST_NOT_FOUND]:
        raise AssertionError(f"owner answered {answers(bench, owner, start)}, "
                             f"waiter {answers(bench, waiter, start)}")
    bench.log.info("undefined verdict of a PUT owner answered ERROR and woke its waiter")
    await bench.check_free_list_full()


class RecoveryTraffic(RandomTraffic):
    """Random traffic with more failed reads, and lock answers to LK_RETRY."""

    def read(self, ctx, rd):
        if rd["kind"] == RD_BUCKET and rd["fresh"]:
            self.attempts[ctx] = 0
        if self.rng.random() < 0.12:
            return self.rng.randint(1, 30), dict(verdict=VD_ERROR, attempt=self.attempts.get(ctx, 0))
        return super().read(ctx, rd)

    def lock(self, ctx, cmd):
        if cmd["op"] == LK_RETRY:
            latency = self.rng.randint(1, 40)
            if self.rng.random() < 0.8:
                return latency, dict(evt=LE_GRANTED, version=cmd["version"])
            return latency, dict(evt=LE_RELEASED, version=cmd["version"] + 2)
        return super().lock(ctx, cmd)


async def recovery_random(dut, seed, budget, cycles=6000):
    bench = await new_bench(dut, seed=seed, error_budget=budget)
    traffic = RecoveryTraffic(bench)
    traffic.install()
    await bench.wait_cycles(cycles)
    traffic.admitting = False
    await bench.drain()
    if bench.admitted_total != bench.responded_total:
        raise AssertionError("admitted and answered counts differ")
    ops = [cmd["op"] for _, _, cmd in bench.lock_log]
    bench.log.info("budget %d: %d requests, %d LK_RETRY, %d restarts, %d acquires", budget,
                   bench.admitted_total, ops.count(LK_RETRY), ops.count(LK_RESTART),
                   ops.count(LK_ACQUIRE))
    if not ops.count(LK_RETRY):
        raise AssertionError("random run sent no LK_RETRY")
    await bench.check_free_list_full()


@cocotb.test()
async def test_recovery_random_budget2(dut):
    """Random traffic with failed reads against the model, error budget 2."""
    await recovery_random(dut, 21, 2)


@cocotb.test()
async def test_recovery_random_budget7(dut):
    """Random traffic with failed reads against the model, error budget 7."""
    await recovery_random(dut, 22, 7)


@cocotb.test()
async def test_delete_recovery(dut):
    """A DELETE's failed bucket read under the lock is read again after LK_RETRY."""
    bench = await new_bench(dut, seed=19, error_budget=2)
    (ctx,) = await claim_contexts(bench, 1)
    start = bench.cycle
    bench.admit(ctx, tb_ctx.delete_req(0x5656_0202))
    await next_read(bench, ctx, RD_BUCKET)
    bench.send_verdict(ctx, verdict=VD_CANDIDATE, line_addr=0x2_0000, lines=2)
    await next_read(bench, ctx, RD_LINE0)
    bench.send_verdict(ctx, verdict=VD_ERROR, attempt=0)

    # The unlocked error goes back to the bucket, as for a PUT
    await next_read(bench, ctx, RD_BUCKET)
    bench.send_verdict(ctx, verdict=VD_CANDIDATE, line_addr=0x2_0000, lines=2)
    await next_read(bench, ctx, RD_LINE0)
    bench.send_verdict(ctx, verdict=VD_OBJECT_OK, version=0x40)
    await next_lock(bench, ctx, LK_ACQUIRE)
    bench.send_lock_evt(ctx, LE_GRANTED, 0x40)
    await next_read(bench, ctx, RD_BUCKET, locked=True)
    bench.send_verdict(ctx, verdict=VD_ERROR)
    await next_lock(bench, ctx, LK_RETRY)
    bench.send_lock_evt(ctx, LE_GRANTED, 0x40)
    await next_read(bench, ctx, RD_BUCKET, locked=True)
    bench.send_verdict(ctx, verdict=VD_CHECK_OK, slot=7)
    cmd = await next_lock(bench, ctx, LK_RELEASE)
    if not cmd["delete_writes"]:
        raise AssertionError(f"DELETE release {cmd}")
    bench.send_lock_evt(ctx, LE_RELEASED, 0x42)
    await bench.drain()
    if answers(bench, ctx, start) != [ST_OK]:
        raise AssertionError(f"answered {answers(bench, ctx, start)}")
    if lock_ops(bench, ctx, start) != [LK_ACQUIRE, LK_RETRY, LK_RELEASE]:
        raise AssertionError(f"lock commands {lock_ops(bench, ctx, start)}")
    bench.log.info("DELETE recovered from an unlocked and a locked read error")
    await bench.check_free_list_full()
