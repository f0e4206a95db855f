"""Unit tests of the lifetime limit, PUT retries and release hand-offs in the context table."""

import cocotb

from ctx_model import (
    ERR_LIFETIME, LE_BUSY, LE_EXPIRED, LE_GRANTED, LE_RELEASED, LK_ACQUIRE, LK_FINISH,
    LK_RELEASE, LK_RESTART, RD_BUCKET, RD_LINE0, RD_OBJECT, RD_VERSION, SRC_DONE, SRC_EXPIRY,
    SRC_LOCK, SRC_VERDICT, SRC_WAKE, STAMP_MASK, ST_BUSY, ST_ERROR, ST_NOT_FOUND, ST_OK,
    ST_TOO_LARGE, VD_BUSY, VD_CANDIDATE, VD_CHECK_FAIL, VD_CHECK_OK, VD_ERROR, VD_FALLBACK, VD_HIT,
    VD_NOT_FOUND, VD_OBJECT_OK, VD_RETRY, VD_TOO_LARGE, LE_CHANGED,
)
import tb_ctx
from tb_ctx import Bench, RandomTraffic, claim_contexts, get_req, put_req, sig

RETRY_BUDGET = 4
LINE_X = 0x1_2345_0040
LINE_Y = 0x1_2345_0080


async def new_bench(dut, seed, lifetime=400, stamp_start=0, **kwargs):
    bench = Bench(dut, seed, lifetime=lifetime, stamp_start=stamp_start, **kwargs)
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


async def wait_late(bench, ctx):
    """Wait until the stamp has passed the deadline of ctx."""
    deadline = bench.model.ctx[ctx].deadline

    def late():
        return bool(((deadline - sig(bench.dut.stamp)) & STAMP_MASK) >> 31)
    await bench.wait_until(late, 1 << 16, f"deadline of ctx {ctx}")


def answers(bench, ctx, since):
    return [s for c, x, s in bench.resp_log if x == ctx and c >= since]


def lock_ops(bench, ctx, since):
    return [cmd["op"] for c, x, cmd in bench.lock_log if x == ctx and c >= since]


def lifetime_logs(bench, ctx, since):
    return [err for c, x, err in bench.err_log if x == ctx and c >= since]


def check_lifetime_answer(bench, ctx, since, addr, what):
    """One ERROR answer, logged once with the candidate's address."""
    got = answers(bench, ctx, since)
    if got != [ST_ERROR]:
        raise AssertionError(f"{what}: ctx {ctx} answered {got}")
    logs = lifetime_logs(bench, ctx, since)
    if logs != [dict(code=ERR_LIFETIME, addr=addr, info=0)]:
        raise AssertionError(f"{what}: error log {logs}, expected address {addr:#x}")
    bench.log.info("%s: ERROR logged with address %#x", what, addr)


async def locked_get_to_acquire(bench, ctx, line_addr, version, lines=2):
    """Take a GET from its bucket read to its fallback verdict."""
    await next_read(bench, ctx, RD_BUCKET)
    bench.send_verdict(ctx, verdict=VD_CANDIDATE, line_addr=line_addr, lines=lines)
    await next_read(bench, ctx, RD_OBJECT)
    bench.send_verdict(ctx, verdict=VD_FALLBACK, line_addr=line_addr, lines=lines, version=version,
                       attempt=RETRY_BUDGET)


async def put_to_acquire(bench, ctx, line_addr, version, lines=2):
    """Take a PUT owner from its bucket read to its acquire."""
    await next_read(bench, ctx, RD_BUCKET)
    bench.send_verdict(ctx, verdict=VD_CANDIDATE, line_addr=line_addr, lines=lines)
    await next_read(bench, ctx, RD_LINE0)
    bench.send_verdict(ctx, verdict=VD_OBJECT_OK, version=version)
    return await next_lock(bench, ctx, LK_ACQUIRE)


@cocotb.test()
async def test_lifetime_lock_held(dut):
    """Past the deadline with the lock held: plain release, then ERROR at LE_RELEASED."""
    bench = await new_bench(dut, seed=31)

    # Lock granted after the deadline
    (ctx,) = await claim_contexts(bench, 1)
    since = bench.cycle
    bench.admit(ctx, get_req(0x4242_0101))
    await locked_get_to_acquire(bench, ctx, LINE_X, 0x80)
    await next_lock(bench, ctx, LK_ACQUIRE)
    await wait_late(bench, ctx)
    bench.send_lock_evt(ctx, LE_GRANTED, 0x80)
    cmd = await next_lock(bench, ctx, LK_RELEASE)
    if cmd["lines"] != 0:
        raise AssertionError("lifetime release with an image")
    await bench.wait_cycles(20)
    if answers(bench, ctx, since):
        raise AssertionError("answer before the release came back")
    bench.send_lock_evt(ctx, LE_RELEASED, 0x82)
    await bench.drain()
    if lock_ops(bench, ctx, since) != [LK_ACQUIRE, LK_RELEASE]:
        raise AssertionError(f"lock commands {lock_ops(bench, ctx, since)}")
    check_lifetime_answer(bench, ctx, since, LINE_X << 6, "grant past the deadline")

    # A PUT's check verdict after the deadline releases without its image
    (ctx,) = await claim_contexts(bench, 1)
    since = bench.cycle
    bench.admit(ctx, put_req(0x4242_0202, new_lines=3))
    await put_to_acquire(bench, ctx, LINE_Y, 0x90)
    bench.send_lock_evt(ctx, LE_GRANTED, 0x90)
    await next_read(bench, ctx, RD_LINE0, locked=True)
    await wait_late(bench, ctx)
    bench.send_verdict(ctx, verdict=VD_CHECK_OK)
    cmd = await next_lock(bench, ctx, LK_RELEASE)
    if cmd["lines"] != 0:
        raise AssertionError("PUT released with its image past the deadline")
    bench.send_lock_evt(ctx, LE_RELEASED, 0x92)
    await bench.drain()
    check_lifetime_answer(bench, ctx, since, LINE_Y << 6, "PUT check past the deadline")
    await bench.check_free_list_full()


def check_release_answer(bench, ctx, since, status, what):
    """The answer a release reached, with no lifetime report."""
    got = answers(bench, ctx, since)
    if got != [status]:
        raise AssertionError(f"{what}: ctx {ctx} answered {got}, expected {status}")
    logs = lifetime_logs(bench, ctx, since)
    if logs:
        raise AssertionError(f"{what}: lifetime logged {logs}")
    bench.log.info("%s: answered %d without a lifetime report", what, status)


@cocotb.test()
async def test_lifetime_release_in_time(dut):
    """A final release requested before the deadline answers its own status when it ends after it."""
    bench = await new_bench(dut, seed=39)
    key = 0x4343_0101

    # A PUT with its image, and a GET queued behind it
    owner, waiter = await claim_contexts(bench, 2)
    since = bench.cycle
    bench.admit(owner, put_req(key, new_lines=3))
    await next_read(bench, owner, RD_BUCKET)
    bench.set_lifetime(5000)
    await bench.wait_cycles(3)
    bench.admit(waiter, get_req(key))
    await put_to_acquire(bench, owner, LINE_X, 0x90)
    bench.send_lock_evt(owner, LE_GRANTED, 0x90)
    await next_read(bench, owner, RD_LINE0, locked=True)
    bench.send_verdict(owner, verdict=VD_CHECK_OK)
    cmd = await next_lock(bench, owner, LK_RELEASE)
    if cmd["lines"] != 3:
        raise AssertionError(f"PUT released with {cmd['lines']} image lines before the deadline")
    await wait_late(bench, owner)
    bench.send_lock_evt(owner, LE_RELEASED, 0x92)
    await next_read(bench, waiter, RD_BUCKET, limit=60)
    bench.send_verdict(waiter, verdict=VD_NOT_FOUND)
    await bench.drain()
    if lock_ops(bench, owner, since) != [LK_ACQUIRE, LK_RELEASE]:
        raise AssertionError(f"lock commands {lock_ops(bench, owner, since)}")
    check_release_answer(bench, owner, since, ST_OK, "PUT image released before the deadline")
    bench.set_lifetime(400)
    await bench.wait_cycles(3)

    # A locked GET answers OK with its value
    (ctx,) = await claim_contexts(bench, 1)
    since = bench.cycle
    bench.admit(ctx, get_req(0x4343_0202))
    await locked_get_to_acquire(bench, ctx, LINE_Y, 0x40)
    await next_lock(bench, ctx, LK_ACQUIRE)
    bench.send_lock_evt(ctx, LE_GRANTED, 0x40)
    await next_read(bench, ctx, RD_OBJECT, locked=True)
    bench.send_verdict(ctx, verdict=VD_CHECK_OK, value_len=24)
    await next_lock(bench, ctx, LK_RELEASE)
    await wait_late(bench, ctx)
    bench.send_lock_evt(ctx, LE_RELEASED, 0x42)
    await bench.drain()
    check_release_answer(bench, ctx, since, ST_OK, "locked GET released before the deadline")

    # Releases that end a request with another status keep it
    for verdict, status in ((VD_TOO_LARGE, ST_TOO_LARGE), (VD_ERROR, ST_ERROR)):
        (ctx,) = await claim_contexts(bench, 1)
        since = bench.cycle
        bench.admit(ctx, put_req(0x4343_0303 + verdict, new_lines=2))
        await put_to_acquire(bench, ctx, LINE_X, 0x20)
        bench.send_lock_evt(ctx, LE_GRANTED, 0x20)
        await next_read(bench, ctx, RD_LINE0, locked=True)
        bench.send_verdict(ctx, verdict=verdict)
        cmd = await next_lock(bench, ctx, LK_RELEASE)
        if cmd["lines"] != 0:
            raise AssertionError("PUT released with its image after a failed check")
        await wait_late(bench, ctx)
        bench.send_lock_evt(ctx, LE_RELEASED, 0x22)
        await bench.drain()
        check_release_answer(bench, ctx, since, status, f"release for verdict {verdict}")
    await bench.check_free_list_full()


@cocotb.test()
async def test_lifetime_slot_owned(dut):
    """Past the deadline on the locked path with no lock held: LK_FINISH and ERROR."""
    bench = await new_bench(dut, seed=32)

    # The restart release comes back after the deadline
    owner, waiter = await claim_contexts(bench, 2)
    since = bench.cycle
    key = 0x5151_0303
    bench.admit(owner, put_req(key))
    await next_read(bench, owner, RD_BUCKET)
    bench.set_lifetime(1500)
    await bench.wait_cycles(3)
    bench.admit(waiter, put_req(key))
    await put_to_acquire(bench, owner, LINE_X, 0x40)
    bench.send_lock_evt(owner, LE_GRANTED, 0x40)
    await next_read(bench, owner, RD_LINE0, locked=True)
    bench.send_verdict(owner, verdict=VD_CHECK_FAIL)
    await next_lock(bench, owner, LK_RESTART)
    await wait_late(bench, owner)
    bench.send_lock_evt(owner, LE_RELEASED, 0x42)
    await bench.wait_until(lambda: answers(bench, owner, since), 40, "answer of the owner")
    if lock_ops(bench, owner, since) != [LK_ACQUIRE, LK_RESTART, LK_FINISH]:
        raise AssertionError(f"lock commands {lock_ops(bench, owner, since)}")
    check_lifetime_answer(bench, owner, since, LINE_X << 6, "restart release past the deadline")

    # The waiting PUT takes over, and its bucket verdict after a restart comes late
    await put_to_acquire(bench, waiter, LINE_Y, 0x60)
    bench.send_lock_evt(waiter, LE_GRANTED, 0x60)
    await next_read(bench, waiter, RD_LINE0, locked=True)
    bench.send_verdict(waiter, verdict=VD_CHECK_FAIL)
    await next_lock(bench, waiter, LK_RESTART)
    bench.send_lock_evt(waiter, LE_RELEASED, 0x62)
    await next_read(bench, waiter, RD_BUCKET)
    await wait_late(bench, waiter)
    bench.send_verdict(waiter, verdict=VD_CANDIDATE, line_addr=LINE_Y, lines=2)
    await bench.drain()
    if lock_ops(bench, waiter, since) != [LK_ACQUIRE, LK_RESTART, LK_FINISH]:
        raise AssertionError(f"lock commands {lock_ops(bench, waiter, since)}")
    check_lifetime_answer(bench, waiter, since, LINE_Y << 6, "bucket verdict after a restart")
    await bench.check_free_list_full()


@cocotb.test()
async def test_lifetime_plain(dut):
    """Past the deadline without the lock: ERROR at a verdict, a backoff expiry or a wake-up."""
    bench = await new_bench(dut, seed=33)

    # Bucket verdict after the deadline, before any candidate
    (ctx,) = await claim_contexts(bench, 1)
    since = bench.cycle
    bench.admit(ctx, get_req(0x6060_0404))
    await next_read(bench, ctx, RD_BUCKET)
    await wait_late(bench, ctx)
    bench.send_verdict(ctx, verdict=VD_CANDIDATE, line_addr=LINE_X, lines=1)
    await bench.drain()
    check_lifetime_answer(bench, ctx, since, 0, "verdict before a candidate")

    # A hit that arrives after the deadline answers ERROR as well
    (ctx,) = await claim_contexts(bench, 1)
    since = bench.cycle
    bench.admit(ctx, get_req(0x6060_0505))
    await next_read(bench, ctx, RD_BUCKET)
    bench.send_verdict(ctx, verdict=VD_CANDIDATE, line_addr=LINE_X, lines=1)
    await next_read(bench, ctx, RD_OBJECT)
    bench.send_verdict(ctx, verdict=VD_OBJECT_OK, version=0x10, value_len=8)
    await next_read(bench, ctx, RD_VERSION)
    await wait_late(bench, ctx)
    bench.send_verdict(ctx, verdict=VD_HIT, version=0x10, value_len=8)
    await bench.drain()
    check_lifetime_answer(bench, ctx, since, LINE_X << 6, "hit past the deadline")

    # The deadline passes during a backoff
    bench.set_lifetime(60)
    bench.backoff_base = 100
    bench.model.backoff_base = 100
    dut.backoff_base.value = 100
    await bench.wait_cycles(3)
    (ctx,) = await claim_contexts(bench, 1)
    since = bench.cycle
    bench.admit(ctx, get_req(0x6060_0606))
    await next_read(bench, ctx, RD_BUCKET)
    bench.send_verdict(ctx, verdict=VD_CANDIDATE, line_addr=LINE_Y, lines=1)
    await next_read(bench, ctx, RD_OBJECT)
    bench.send_verdict(ctx, verdict=VD_RETRY, attempt=1)
    await bench.drain()
    decided = [s for c, x, s in bench.trace_log if x == ctx and c >= since]
    if decided[-2:] != [SRC_EXPIRY, SRC_DONE]:
        raise AssertionError(f"decisions {decided}, expected the answer at the expiry")
    check_lifetime_answer(bench, ctx, since, LINE_Y << 6, "backoff expiry past the deadline")

    # Waiters woken after their deadline answer ERROR and pass the wake-up on
    bench.set_lifetime(400)
    await bench.wait_cycles(3)
    owner, first, second, third = await claim_contexts(bench, 4)
    since = bench.cycle
    key = 0x6060_0707
    bench.admit(owner, put_req(key))
    await next_read(bench, owner, RD_BUCKET)
    bench.set_lifetime(30)
    await bench.wait_cycles(3)
    bench.admit(first, get_req(key))
    await bench.wait_cycles(2)
    bench.admit(second, put_req(key))
    await bench.wait_cycles(2)
    bench.set_lifetime(400)
    await bench.wait_cycles(3)
    bench.admit(third, get_req(key))
    await wait_late(bench, second)
    await bench.wait_cycles(10)
    if any(c in bench.held_reads for c in (first, second, third)):
        raise AssertionError("waiter started while the owner holds the entry")
    bench.send_verdict(owner, verdict=VD_NOT_FOUND)
    await next_read(bench, third, RD_BUCKET, limit=60)
    bench.send_verdict(third, verdict=VD_NOT_FOUND)
    await bench.drain()
    for ctx, what in ((first, "woken GET"), (second, "woken PUT")):
        check_lifetime_answer(bench, ctx, since, 0, what)
        wakes = [c for c, x, s in bench.trace_log if x == ctx and s == SRC_WAKE and c >= since]
        if len(wakes) != 1:
            raise AssertionError(f"{what} woken {len(wakes)} times")
    if answers(bench, third, since) != [ST_NOT_FOUND]:
        raise AssertionError(f"last waiter answered {answers(bench, third, since)}")
    (probe,) = await claim_contexts(bench, 1)
    bench.admit(probe, put_req(key))
    await next_read(bench, probe, RD_BUCKET, limit=20)
    bench.send_verdict(probe, verdict=VD_NOT_FOUND)
    await bench.drain()
    bench.log.info("late waiters answered ERROR, the chain went on and the entry is free")
    await bench.check_free_list_full()


@cocotb.test()
async def test_lock_expired(dut):
    """LE_EXPIRED answers ERROR and wakes the chain, whether or not the context saw the deadline."""
    bench = await new_bench(dut, seed=34, lifetime=5000)
    key = 0x7070_0808
    for step in ("acquire", "release"):
        owner, waiter = await claim_contexts(bench, 2)
        since = bench.cycle
        bench.admit(owner, put_req(key, new_lines=2))
        await next_read(bench, owner, RD_BUCKET)
        bench.admit(waiter, get_req(key))
        await put_to_acquire(bench, owner, LINE_X, 0x20)
        if step == "release":
            bench.send_lock_evt(owner, LE_GRANTED, 0x20)
            await next_read(bench, owner, RD_LINE0, locked=True)
            bench.send_verdict(owner, verdict=VD_CHECK_OK)
            cmd = await next_lock(bench, owner, LK_RELEASE)
            if cmd["lines"] != 2:
                raise AssertionError("release without the image before the deadline")
        bench.send_lock_evt(owner, LE_EXPIRED, 0x20)
        await next_read(bench, waiter, RD_BUCKET, limit=60)
        bench.send_verdict(waiter, verdict=VD_NOT_FOUND)
        await bench.drain()
        if lock_ops(bench, owner, since)[-1] == LK_FINISH:
            raise AssertionError("LK_FINISH after LE_EXPIRED")
        check_lifetime_answer(bench, owner, since, LINE_X << 6, f"LE_EXPIRED after the {step}")
    await bench.check_free_list_full()


@cocotb.test()
async def test_put_retry_busy(dut):
    """A PUT's VD_RETRY backs off and reads the bucket again, keeping its entry; VD_BUSY answers BUSY."""
    bench = await new_bench(dut, seed=35, lifetime=100000, backoff_base=8, backoff_max=2)
    key = 0x8080_0909
    owner, waiter = await claim_contexts(bench, 2)
    since = bench.cycle
    bench.admit(owner, put_req(key))
    rd = await next_read(bench, owner, RD_BUCKET)
    if not rd["fresh"]:
        raise AssertionError("first bucket read not fresh")
    bench.admit(waiter, get_req(key))
    for attempt in (1, 2):
        bench.send_verdict(owner, verdict=VD_CANDIDATE, line_addr=LINE_X, lines=2)
        await next_read(bench, owner, RD_LINE0)
        bench.send_verdict(owner, verdict=VD_RETRY, attempt=attempt)
        rd = await next_read(bench, owner, RD_BUCKET)
        if rd["fresh"]:
            raise AssertionError("bucket read after a PUT retry marked fresh")
        if waiter in bench.held_reads:
            raise AssertionError("waiter started during the PUT's backoff")
    expiries = [c for c, x, s in bench.trace_log if x == owner and s == SRC_EXPIRY and c >= since]
    if len(expiries) != 2:
        raise AssertionError(f"{len(expiries)} backoffs for two retries")
    bench.send_verdict(owner, verdict=VD_CANDIDATE, line_addr=LINE_X, lines=2)
    await next_read(bench, owner, RD_LINE0)
    bench.send_verdict(owner, verdict=VD_BUSY, attempt=3)
    await next_read(bench, waiter, RD_BUCKET, limit=60)
    bench.send_verdict(waiter, verdict=VD_NOT_FOUND)
    await bench.drain()
    if answers(bench, owner, since) != [ST_BUSY]:
        raise AssertionError(f"PUT answered {answers(bench, owner, since)}")
    bench.log.info("PUT backed off twice with its entry, answered BUSY and woke its waiter")

    # VD_BUSY after a restart also finishes the lock slot
    (ctx,) = await claim_contexts(bench, 1)
    since = bench.cycle
    bench.admit(ctx, put_req(key + 1))
    await put_to_acquire(bench, ctx, LINE_Y, 0x70)
    bench.send_lock_evt(ctx, LE_GRANTED, 0x70)
    await next_read(bench, ctx, RD_LINE0, locked=True)
    bench.send_verdict(ctx, verdict=VD_CHECK_FAIL)
    await next_lock(bench, ctx, LK_RESTART)
    bench.send_lock_evt(ctx, LE_RELEASED, 0x72)
    await next_read(bench, ctx, RD_BUCKET)
    bench.send_verdict(ctx, verdict=VD_CANDIDATE, line_addr=LINE_Y, lines=2)
    await next_read(bench, ctx, RD_LINE0)
    bench.send_verdict(ctx, verdict=VD_BUSY, attempt=4)
    await bench.drain()
    if lock_ops(bench, ctx, since) != [LK_ACQUIRE, LK_RESTART, LK_FINISH]:
        raise AssertionError(f"lock commands {lock_ops(bench, ctx, since)}")
    if answers(bench, ctx, since) != [ST_BUSY]:
        raise AssertionError(f"PUT answered {answers(bench, ctx, since)}")
    await bench.check_free_list_full()


async def release_owner(bench, ctx, granted, released):
    """Take a locked GET owner through its lock to its final release."""
    cmd = await next_lock(bench, ctx, LK_ACQUIRE)
    bench.send_lock_evt(ctx, LE_GRANTED, granted)
    await next_read(bench, ctx, RD_OBJECT, locked=True)
    bench.send_verdict(ctx, verdict=VD_CHECK_OK, value_len=16)
    await next_lock(bench, ctx, LK_RELEASE)
    bench.send_lock_evt(ctx, LE_RELEASED, released)
    return cmd


@cocotb.test()
async def test_release_handoff(dut):
    """A woken locked GET takes the version of its owner's final release on the same object."""
    bench = await new_bench(dut, seed=36, lifetime=100000)
    key = 0x9090_0A0A

    # Owner and waiter on one object: the waiter's first CAS carries v+2
    owner, waiter = await claim_contexts(bench, 2)
    bench.admit(owner, get_req(key))
    bench.admit(waiter, get_req(key), latency=2)
    await locked_get_to_acquire(bench, owner, LINE_X, 0x100)
    await locked_get_to_acquire(bench, waiter, LINE_X, 0x0F0)
    await release_owner(bench, owner, 0x100, 0x102)
    cmd = await release_owner(bench, waiter, 0x102, 0x104)
    if cmd["version"] != 0x102:
        raise AssertionError(f"woken GET acquires with {cmd['version']:#x}, the release wrote 0x102")
    await bench.drain()
    bench.log.info("woken locked GET acquired with the version of the owner's release")

    # The record passes a plain GET, and a GET on another object keeps its own version
    owner, plain, other, last = await claim_contexts(bench, 4)
    bench.admit(owner, get_req(key))
    bench.admit(other, get_req(key), latency=2)
    bench.admit(last, get_req(key), latency=3)
    await locked_get_to_acquire(bench, owner, LINE_X, 0x200)
    await next_lock(bench, owner, LK_ACQUIRE)
    bench.admit(plain, get_req(key))
    await bench.wait_cycles(10)
    await locked_get_to_acquire(bench, other, LINE_Y, 0x050)
    await locked_get_to_acquire(bench, last, LINE_X, 0x1F0)
    await bench.wait_cycles(10)
    if any(c in bench.held_reads or c in bench.held_locks for c in (plain, other, last)):
        raise AssertionError("waiter started while the owner holds the entry")
    bench.send_lock_evt(owner, LE_GRANTED, 0x200)
    await next_read(bench, owner, RD_OBJECT, locked=True)
    bench.send_verdict(owner, verdict=VD_CHECK_OK, value_len=16)
    await next_lock(bench, owner, LK_RELEASE)
    bench.send_lock_evt(owner, LE_RELEASED, 0x202)
    await next_read(bench, plain, RD_BUCKET, limit=60)
    bench.send_verdict(plain, verdict=VD_NOT_FOUND)
    cmd = await release_owner(bench, other, 0x050, 0x052)
    if cmd["version"] != 0x050:
        raise AssertionError(f"GET on another object acquires with {cmd['version']:#x}")
    cmd = await release_owner(bench, last, 0x1F0, 0x1F2)
    if cmd["version"] != 0x1F0:
        raise AssertionError(f"GET behind a release of another object acquires with {cmd['version']:#x}")
    await bench.drain()
    bench.log.info("record passed through a plain GET, no hand-off across objects")

    # A waiter whose own version is newer keeps it
    owner, waiter = await claim_contexts(bench, 2)
    bench.admit(owner, get_req(key))
    bench.admit(waiter, get_req(key), latency=2)
    await locked_get_to_acquire(bench, owner, LINE_X, 0x300)
    await locked_get_to_acquire(bench, waiter, LINE_X, 0x310)
    await release_owner(bench, owner, 0x300, 0x302)
    cmd = await release_owner(bench, waiter, 0x310, 0x312)
    if cmd["version"] != 0x310:
        raise AssertionError(f"waiter with a newer version acquires with {cmd['version']:#x}")

    # A BUSY owner hands on no version
    owner, waiter = await claim_contexts(bench, 2)
    bench.admit(owner, get_req(key))
    bench.admit(waiter, get_req(key), latency=2)
    await locked_get_to_acquire(bench, owner, LINE_X, 0x400)
    await locked_get_to_acquire(bench, waiter, LINE_X, 0x3F0)
    await next_lock(bench, owner, LK_ACQUIRE)
    bench.send_lock_evt(owner, LE_BUSY, 0x400)
    cmd = await release_owner(bench, waiter, 0x3F0, 0x3F2)
    if cmd["version"] != 0x3F0:
        raise AssertionError(f"waiter behind a BUSY owner acquires with {cmd['version']:#x}")
    await bench.drain()
    await bench.check_free_list_full()


@cocotb.test()
async def test_release_record_traffic(dut):
    """Events of other contexts between a wake-up and its decision leave the release record alone."""
    bench = await new_bench(dut, seed=39, lifetime=100000)
    key = 0x9191_0C0C
    others_key = 0x2323_4545

    # Put the waiter on context 0, where a decision that wakes nobody carries its wake index
    contexts = await claim_contexts(bench, 5)
    if contexts[0] != 0:
        raise AssertionError(f"free list offered {contexts} after reset, the waiter must be context 0")
    waiter, owner, *others = contexts
    bench.admit(owner, get_req(key))
    bench.admit(waiter, get_req(key), latency=2)
    await locked_get_to_acquire(bench, owner, LINE_X, 0x500)
    await locked_get_to_acquire(bench, waiter, LINE_X, 0x4F0)
    for ctx in others:
        bench.admit(ctx, get_req(others_key + ctx))
    for ctx in others:
        await next_read(bench, ctx, RD_BUCKET)

    # Take the owner to its final release
    await next_lock(bench, owner, LK_ACQUIRE)
    bench.send_lock_evt(owner, LE_GRANTED, 0x500)
    await next_read(bench, owner, RD_OBJECT, locked=True)
    bench.send_verdict(owner, verdict=VD_CHECK_OK, value_len=16)
    await next_lock(bench, owner, LK_RELEASE)

    # Follow the release with one verdict per cycle for the other contexts
    since = bench.cycle
    bench.send_lock_evt(owner, LE_RELEASED, 0x502)
    for offset, ctx in enumerate(others):
        bench.send_verdict(ctx, latency=2 + offset, verdict=VD_NOT_FOUND)
    cmd = await next_lock(bench, waiter, LK_ACQUIRE)
    decided = sorted(c for c, x, s in bench.trace_log
                     if c >= since and x in others and s == SRC_VERDICT)
    woken = [c for c, x, s in bench.trace_log if c >= since and x == waiter and s == SRC_WAKE]
    if not decided or not woken or decided[0] >= woken[0]:
        raise AssertionError(f"no other verdict decided before the wake-up: {decided}, wake {woken}")
    bench.log.info("verdicts of ctx %s decided at %s, wake-up of ctx %d at %d",
                   others, decided, waiter, woken[0])
    if cmd["version"] != 0x502:
        raise AssertionError(f"woken GET acquires with {cmd['version']:#x}, the release wrote 0x502")

    # Finish the waiter and check the answers
    bench.send_lock_evt(waiter, LE_GRANTED, 0x502)
    await next_read(bench, waiter, RD_OBJECT, locked=True)
    bench.send_verdict(waiter, verdict=VD_CHECK_OK, value_len=16)
    await next_lock(bench, waiter, LK_RELEASE)
    bench.send_lock_evt(waiter, LE_RELEASED, 0x504)
    await bench.drain()
    for ctx in others:
        if answers(bench, ctx, since) != [ST_NOT_FOUND]:
            raise AssertionError(f"ctx {ctx} answered {answers(bench, ctx, since)}")
    if answers(bench, waiter, since) != [ST_OK]:
        raise AssertionError(f"woken GET answered {answers(bench, waiter, since)}")
    bench.log.info("woken GET on ctx %d acquired with the released version amid other traffic", waiter)
    await bench.check_free_list_full()


@cocotb.test()
async def test_lifetime_wrap(dut):
    """Deadlines across the stamp's wrap, and the longest lifetime."""
    bench = await new_bench(dut, seed=37, lifetime=300, stamp_start=0xFFFF_FF00)

    # Admitted before the wrap with the deadline after it
    (ctx,) = await claim_contexts(bench, 1)
    since = bench.cycle
    bench.admit(ctx, get_req(0xA0A0_0B0B))
    await next_read(bench, ctx, RD_BUCKET)
    if bench.model.ctx[ctx].deadline > 0x100:
        raise AssertionError(f"deadline {bench.model.ctx[ctx].deadline:#x} does not wrap")
    await bench.wait_until(lambda: sig(dut.stamp) < 0x1000, 400, "wrap of the stamp")
    bench.send_verdict(ctx, verdict=VD_NOT_FOUND)
    await bench.drain()
    if answers(bench, ctx, since) != [ST_NOT_FOUND]:
        raise AssertionError(f"answered {answers(bench, ctx, since)} across the wrap")

    (ctx,) = await claim_contexts(bench, 1)
    since = bench.cycle
    bench.admit(ctx, get_req(0xA0A0_0C0C))
    await next_read(bench, ctx, RD_BUCKET)
    await wait_late(bench, ctx)
    bench.send_verdict(ctx, verdict=VD_NOT_FOUND)
    await bench.drain()
    check_lifetime_answer(bench, ctx, since, 0, "verdict late across the wrap")

    # The longest lifetime is never reached
    bench.set_lifetime((1 << 31) - 1)
    await bench.wait_cycles(3)
    (ctx,) = await claim_contexts(bench, 1)
    since = bench.cycle
    bench.admit(ctx, get_req(0xA0A0_0D0D))
    await next_read(bench, ctx, RD_BUCKET)
    bench.send_verdict(ctx, verdict=VD_NOT_FOUND)
    await bench.drain()
    if answers(bench, ctx, since) != [ST_NOT_FOUND]:
        raise AssertionError(f"answered {answers(bench, ctx, since)} with a lifetime of 2^31 - 1")
    await bench.check_free_list_full()


class LifetimeTraffic(RandomTraffic):
    """Random traffic with PUT retries, VD_BUSY and LE_EXPIRED."""

    def read(self, ctx, rd):
        if rd["is_put"] and rd["kind"] == RD_LINE0 and not rd["locked"] and self.rng.random() < 0.2:
            attempt = self.attempts.get(ctx, 0) + 1
            self.attempts[ctx] = attempt
            verdict = VD_RETRY if attempt < RETRY_BUDGET else VD_BUSY
            return self.rng.randint(1, 30), dict(verdict=verdict, attempt=attempt)
        return super().read(ctx, rd)

    def lock(self, ctx, cmd):
        rng = self.rng
        expirable = cmd["op"] == LK_ACQUIRE or (cmd["op"] == LK_RELEASE and cmd["lines"])
        if expirable and rng.random() < 0.05:
            return rng.randint(1, 40), dict(evt=LE_EXPIRED, version=cmd["version"])
        return super().lock(ctx, cmd)


@cocotb.test()
async def test_random_lifetime(dut):
    """Random traffic with a short lifetime across the stamp's wrap, against the model."""
    bench = await new_bench(dut, seed=38, lifetime=1200, stamp_start=0xFFFF_F400)
    traffic = LifetimeTraffic(bench)
    traffic.install()
    for _ in range(8):
        await bench.wait_cycles(1000)
        bench.log.info("cycle %d, stamp %#x: %d admitted, %d answered, %d lifetime answers",
                       bench.cycle, sig(dut.stamp), bench.admitted_total, bench.responded_total,
                       len(bench.err_log))
    traffic.admitting = False
    await bench.drain()
    if bench.admitted_total != bench.responded_total:
        raise AssertionError("admitted and answered counts differ")

    # Count the lifetime answers by the event that decided them
    decided = {}
    for cycle, ctx, _ in bench.err_log:
        source = [s for c, x, s in bench.trace_log if x == ctx and c == cycle - 1]
        decided[source[0]] = decided.get(source[0], 0) + 1
    ops = [cmd["op"] for _, _, cmd in bench.lock_log]
    bench.log.info("%d requests, %d lifetime answers by source %s, %d releases, %d finishes",
                   bench.admitted_total, len(bench.err_log), decided, ops.count(LK_RELEASE),
                   ops.count(LK_FINISH))
    for source, name in ((SRC_VERDICT, "verdict"), (SRC_LOCK, "lock event"),
                         (SRC_EXPIRY, "backoff expiry"), (SRC_WAKE, "wake-up")):
        if not decided.get(source):
            raise AssertionError(f"no lifetime answer at a {name}")
    await bench.check_free_list_full()


@cocotb.test()
async def test_lifetime_changed(dut):
    """Past the deadline at LE_CHANGED or at its backoff expiry: LK_FINISH and ERROR."""
    bench = await new_bench(dut, seed=39)

    # LE_CHANGED arrives late
    (ctx,) = await claim_contexts(bench, 1)
    since = bench.cycle
    bench.admit(ctx, put_req(0x6363_0101, expected=0x50))
    await put_to_acquire(bench, ctx, LINE_X, 0x50)
    await wait_late(bench, ctx)
    bench.send_lock_evt(ctx, LE_CHANGED, 0x54)
    await bench.drain()
    if lock_ops(bench, ctx, since) != [LK_ACQUIRE, LK_FINISH]:
        raise AssertionError(f"lock commands {lock_ops(bench, ctx, since)}")
    check_lifetime_answer(bench, ctx, since, LINE_X << 6, "LE_CHANGED past the deadline")

    # The backoff after LE_CHANGED ends past the deadline
    bench.set_lifetime(300)
    bench.backoff_base = bench.model.backoff_base = 400
    bench.dut.backoff_base.value = 400
    await bench.wait_cycles(3)
    (ctx,) = await claim_contexts(bench, 1)
    since = bench.cycle
    bench.admit(ctx, tb_ctx.delete_req(0x6363_0202, expected=0x60))
    await put_to_acquire(bench, ctx, LINE_Y, 0x60)
    bench.send_lock_evt(ctx, LE_CHANGED, 0x64)
    await bench.drain()
    if lock_ops(bench, ctx, since) != [LK_ACQUIRE, LK_FINISH]:
        raise AssertionError(f"lock commands {lock_ops(bench, ctx, since)}")
    if [rd for c, x, rd in bench.rd_log if x == ctx and c >= since and rd["charge"]]:
        raise AssertionError("charged read past the deadline")
    check_lifetime_answer(bench, ctx, since, LINE_Y << 6, "LE_CHANGED backoff past the deadline")
    await bench.check_free_list_full()
