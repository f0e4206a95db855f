"""Unit tests of the validator: PUTs that find their object not live, odd first versions, the lock
record window, failed reads of every kind, the conditional check, DELETE's bucket read under the lock,
the charged bucket read, the version a GET reports and the replay of a leader's bucket line."""

import os
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge

from common.pkg import parse_package_fallback

NAMES, ENUMS, _ = parse_package_fallback()
KIND = ENUMS["rd_kind_e"]
STATUS = ENUMS["rd_status_e"]
VD = ENUMS["verdict_e"]
VD_NAME = {value: name for name, value in VD.items()}
KEY_W = NAMES["KEY_W"]
KEY_BYTES = NAMES["KEY_BYTES"]
SIG_W = NAMES["SIG_W"]
OBJ_LINES_W = NAMES["OBJ_LINES_W"]
LINE_ADDR_W = NAMES["LINE_ADDR_W"]
VERSION_W = NAMES["VERSION_W"]
STAMP_W = NAMES["STAMP_W"]
NUM_LOCK_SLOTS = NAMES["NUM_LOCK_SLOTS"]
CTX_W = NAMES["CTX_W"]
LIVE_BIT = NAMES["OBJ_FLAG_LIVE"]
RETRY_BUDGET_RESET = NAMES["RETRY_BUDGET_RESET"]
MASK32 = (1 << 32) - 1
# A verdict leaves this many cycles after its done message
LATENCY = 6
OBJ_MAX_LINES = NAMES["OBJ_MAX_LINES"]
REC_W = 2 + LINE_ADDR_W + VERSION_W + STAMP_W
HOLD_W = 1 + CTX_W + LINE_ADDR_W
REPLAY_FIELDS = ("follower", "leader", "fresh", "locked", "is_put", "charge", "new_lines", "sig")
COPY_FIELDS = ("valid", "ctx", "copied", "line_addr", "slot_lines", "lines", "stamp", "data")


def put_enabled():
    return int(os.environ.get("VAL_PUT_EN", "1"))


def slot_word(line_addr, lines, sig):
    return (line_addr << (OBJ_LINES_W + SIG_W)) | (lines << SIG_W) | sig


def bucket_line(slots):
    """A bucket from a {slot index: (line address, lines, signature)} map."""
    return sum(slot_word(*fields) << (64 * index) for index, fields in slots.items())


def object_line(version, key, value_len, live=True):
    data = bytearray(64)
    data[0:4] = (version & MASK32).to_bytes(4, "little")
    data[4] = len(key)
    data[5] = int(live) << LIVE_BIT
    data[6:8] = value_len.to_bytes(2, "little")
    data[8:8 + KEY_BYTES] = key.ljust(KEY_BYTES, b"\0")
    return int.from_bytes(data, "little")


def key_record(key):
    return int.from_bytes(key.ljust(KEY_BYTES, b"\0"), "little") | (len(key) << KEY_W)


def lock_record(line_addr, version, released=False, release_stamp=0, valid=True):
    return ((int(valid) << (REC_W - 1)) | (int(released) << (REC_W - 2)) | (line_addr << (VERSION_W + STAMP_W))
            | ((version & MASK32) << STAMP_W) | (release_stamp & MASK32))


def lock_hold(ctx, line_addr, valid=True):
    return (int(valid) << (HOLD_W - 1)) | (ctx << LINE_ADDR_W) | line_addr


def expect(condition, text):
    assert condition, text


class Bench:
    """Sends read messages one per cycle, keeps the stamp counter and records every verdict."""

    def __init__(self, dut):
        self.dut = dut
        self.cycle = 0
        self.messages = []
        self.keys = []
        self.records = [0] * NUM_LOCK_SLOTS
        self.holds = [0] * NUM_LOCK_SLOTS
        self.verdicts = []
        self.done_cycles = {}
        self.replays = []
        self.replay_takes = []
        self.rd_cycles = []
        self.shared_cycles = []
        self.busy_ready = []
        self.idle_rng = random.Random(23)
        self.log = dut._log

    async def start(self, budget=RETRY_BUDGET_RESET):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk, 2604, unit="ps").start())
        dut.rst_n.value = 0
        dut.retry_budget.value = budget
        inputs = ("rd_valid", "rd_ctx", "rd_kind", "rd_fresh", "rd_locked", "rd_is_put", "rd_charge", "rd_cached",
                  "rd_new_lines", "rd_sig", "rd_line_valid", "rd_done", "rd_status", "rd_data", "key_we", "key_ctx",
                  "key_rec", "key_delete", "key_conditional", "key_expected", "records", "holds", "stamp",
                  "replay_valid", "lifetime")
        inputs += tuple("replay_" + field for field in REPLAY_FIELDS) + tuple("copy_" + field for field in COPY_FIELDS)
        for name in inputs:
            getattr(dut, name).value = 0
        for _ in range(5):
            await RisingEdge(dut.clk)
        dut.rst_n.value = 1
        cocotb.start_soon(self.run())
        await self.wait(3)

    async def run(self):
        while True:
            await RisingEdge(self.dut.clk)
            self.cycle += 1
            self.drive()
            await ReadOnly()
            self.sample()

    def drive(self):
        dut = self.dut
        dut.stamp.value = self.cycle & MASK32
        dut.records.value = sum(record << (REC_W * index) for index, record in enumerate(self.records))
        dut.holds.value = sum(hold << (HOLD_W * index) for index, hold in enumerate(self.holds))
        if self.keys:
            ctx, key, cond = self.keys.pop(0)
            dut.key_we.value = 1
            dut.key_ctx.value = ctx
            dut.key_rec.value = key_record(key)
            dut.key_delete.value = cond["is_delete"]
            dut.key_conditional.value = cond["conditional"]
            dut.key_expected.value = cond["expected"] & MASK32
        else:
            dut.key_we.value = 0
        self.drive_replay()
        message = self.messages.pop(0) if self.messages else None
        if message is None:
            self.drive_idle()
            return
        dut.rd_valid.value = 1
        dut.rd_cached.value = 0
        self.rd_cycles.append(self.cycle)
        for name, value in message.items():
            if name != "tag":
                getattr(dut, "rd_" + name).value = value
        if message["line_valid"]:
            message["tag"]["stamp"] = self.cycle
        if message["done"]:
            self.done_cycles[message["ctx"]] = self.cycle

    def drive_idle(self):
        """Leave the read path idle with junk on its fields, which the validator must not use."""
        dut = self.dut
        rng = self.idle_rng
        dut.rd_valid.value = 0
        dut.rd_ctx.value = rng.getrandbits(CTX_W)
        dut.rd_kind.value = rng.getrandbits(2)
        dut.rd_sig.value = rng.getrandbits(SIG_W)
        dut.rd_status.value = rng.randrange(5)
        dut.rd_data.value = rng.getrandbits(512)
        for name in ("rd_fresh", "rd_locked", "rd_is_put", "rd_charge", "rd_cached", "rd_line_valid", "rd_done"):
            getattr(dut, name).value = rng.getrandbits(1)

    def drive_replay(self):
        dut = self.dut
        if not self.replays:
            dut.replay_valid.value = 0
            return
        dut.replay_valid.value = 1
        for field in REPLAY_FIELDS:
            getattr(dut, "replay_" + field).value = self.replays[0][field]

    def sample(self):
        dut = self.dut
        rd_valid = int(dut.rd_valid.value)
        ready = int(dut.replay_ready.value)
        if ready and rd_valid:
            self.busy_ready.append(self.cycle)
        if self.replays and ready:
            replay = self.replays.pop(0)
            self.replay_takes.append({"cycle": self.cycle, "follower": replay["follower"]})
        if int(dut.stat_bucket_shared.value):
            self.shared_cycles.append(self.cycle)
        if int(dut.verdict_valid.value):
            self.verdicts.append({
                "cycle": self.cycle,
                "ctx": int(dut.verdict_ctx.value),
                "verdict": VD_NAME.get(int(dut.verdict_code.value), int(dut.verdict_code.value)),
                "line_addr": int(dut.verdict_line_addr.value),
                "lines": int(dut.verdict_lines.value),
                "version": int(dut.verdict_version.value),
                "value_len": int(dut.verdict_value_len.value),
                "attempt": int(dut.verdict_attempt.value),
                "slot": int(dut.verdict_slot.value),
                "attempt_fail": int(dut.stat_attempt_fail.value),
                "key_mismatch": int(dut.stat_key_mismatch.value),
            })

    async def wait(self, cycles):
        for _ in range(cycles):
            await RisingEdge(self.dut.clk)

    async def set_key(self, ctx, key, is_delete=0, conditional=0, expected=0):
        self.keys.append((ctx, key, {"is_delete": is_delete, "conditional": conditional, "expected": expected}))
        await self.wait(2)

    async def read(self, ctx, kind, line=None, status="RS_OK", split=False, fresh=0, locked=0, is_put=0,
                   new_lines=0, sig=0, charge=0, cached=0):
        """Send one command's messages and return its verdict and the line's stamp."""
        tag = {}
        common = {"ctx": ctx, "kind": KIND[kind], "fresh": fresh, "locked": locked, "is_put": is_put,
                  "charge": charge, "cached": cached, "new_lines": new_lines, "sig": sig, "tag": tag}
        if split and line is not None:
            self.messages.append(dict(common, line_valid=1, done=0, status=STATUS["RS_OK"], data=line))
            self.messages.append(dict(common, line_valid=0, done=1, status=STATUS[status], data=0))
        else:
            self.messages.append(dict(common, line_valid=int(line is not None), done=1, status=STATUS[status],
                                      data=line or 0))
        seen = len(self.verdicts)
        for _ in range(40):
            await RisingEdge(self.dut.clk)
            mine = [verdict for verdict in self.verdicts[seen:] if verdict["ctx"] == ctx]
            if mine:
                verdict = mine[0]
                delay = verdict["cycle"] - self.done_cycles[ctx]
                expect(delay == LATENCY, f"context {ctx}: verdict {delay} cycles after the done, expected {LATENCY}")
                verdict["stamp"] = tag.get("stamp")
                await self.wait(2)
                return verdict
        raise AssertionError(f"context {ctx}: no verdict for {kind}")

    def queue_replay(self, follower, leader, sig, fresh=1):
        """Offer a replay; it waits for a cycle without a read message."""
        self.replays.append({"follower": follower, "leader": leader, "fresh": fresh, "locked": 0, "is_put": 0,
                             "charge": 0, "new_lines": 0, "sig": sig})

    def replay_verdict(self, follower, taken):
        """The verdict of the replay for the follower taken at the given index of the takes."""
        take = self.replay_takes[taken]
        expect(take["follower"] == follower, f"replay take {take}, expected follower {follower}")
        mine = [verdict for verdict in self.verdicts if verdict["cycle"] > take["cycle"] and verdict["ctx"] == follower]
        expect(mine, f"context {follower}: no verdict for the replay taken in cycle {take['cycle']}")
        delay = mine[0]["cycle"] - take["cycle"]
        expect(delay == LATENCY, f"context {follower}: replay verdict {delay} cycles after the take, expected {LATENCY}")
        return mine[0]

    async def replay(self, follower, leader, sig, fresh=1):
        """Offer one replay on an idle read path and return its verdict."""
        taken = len(self.replay_takes)
        self.queue_replay(follower, leader, sig, fresh)
        for _ in range(40):
            await RisingEdge(self.dut.clk)
            if len(self.replay_takes) > taken and self.cycle >= self.replay_takes[taken]["cycle"] + LATENCY:
                await self.wait(2)
                return self.replay_verdict(follower, taken)
        raise AssertionError(f"context {follower}: replay from {leader} never taken or never decided")


def check_verdict(verdict, name, **fields):
    expect(verdict["verdict"] == name, f"verdict {verdict}, expected {name}")
    for field, value in fields.items():
        expect(verdict[field] == value, f"verdict {verdict}, expected {field} {value}")


async def find_candidate(bench, ctx, line_addr, lines, sig, attempt, fresh=0, is_put=0, other=None):
    """A bucket read whose lowest matching slot is the object; returns nothing, checks the verdict."""
    slots = {5: (line_addr, lines, sig)}
    if other is not None:
        slots[1] = other
    verdict = await bench.read(ctx, "RD_BUCKET", bucket_line(slots), fresh=fresh, is_put=is_put, sig=sig)
    check_verdict(verdict, "VD_CANDIDATE", line_addr=line_addr, lines=lines, attempt=attempt,
                  attempt_fail=0)


@cocotb.test()
async def put_not_live(dut):
    """A PUT whose matching object is not live fails its attempt, and answers BUSY at the budget."""
    bench = Bench(dut)
    await bench.start()
    ctx, key, sig, line_addr, lines = 9, b"moved-key", 0x1234, 0x40000, 2
    await bench.set_key(ctx, key)
    dead = object_line(10, key, 16, live=False)

    # Count failed attempts up to the budget, then BUSY
    for attempt in range(1, RETRY_BUDGET_RESET + 1):
        await find_candidate(bench, ctx, line_addr, lines, sig, attempt - 1, fresh=int(attempt == 1), is_put=1)
        verdict = await bench.read(ctx, "RD_LINE0", dead, is_put=1, new_lines=1, sig=sig)
        wanted = "VD_BUSY" if attempt == RETRY_BUDGET_RESET else "VD_RETRY"
        check_verdict(verdict, wanted, attempt=attempt, attempt_fail=1, key_mismatch=0)
        bench.log.info("attempt %d: %s", attempt, verdict["verdict"])

    # A fresh bucket read starts the count again, and a live object goes on to the lock
    await find_candidate(bench, ctx, line_addr, lines, sig, 0, fresh=1, is_put=1)
    verdict = await bench.read(ctx, "RD_LINE0", object_line(11, key, 16), is_put=1, new_lines=1, sig=sig)
    check_verdict(verdict, "VD_OBJECT_OK", version=12, attempt=0, attempt_fail=0)

    # Not live and too large is a failed attempt, because the size is judged on a live object
    await find_candidate(bench, ctx, line_addr, lines, sig, 0, fresh=1, is_put=1)
    verdict = await bench.read(ctx, "RD_LINE0", dead, is_put=1, new_lines=lines + 1, sig=sig)
    check_verdict(verdict, "VD_RETRY", attempt=1, attempt_fail=1)

    # Under the lock the check fails and counts nothing
    verdict = await bench.read(ctx, "RD_LINE0", dead, is_put=1, locked=1, new_lines=1, sig=sig)
    check_verdict(verdict, "VD_CHECK_FAIL", version=10, attempt_fail=0)

    # A GET on the locked path that finds its object not live fails the check and counts nothing
    other = 17
    await bench.set_key(other, key)
    await find_candidate(bench, other, line_addr, lines, sig, 0, fresh=1)
    verdict = await bench.read(other, "RD_LINE0", dead, sig=sig)
    check_verdict(verdict, "VD_CHECK_FAIL", attempt=0, attempt_fail=0, key_mismatch=0)
    bench.log.info("a GET on the locked path fails the check on a not-live object")


@cocotb.test()
async def put_not_found(dut):
    """A PUT answers NOT_FOUND only when no candidate of its bucket read matches its key."""
    bench = Bench(dut)
    await bench.start()
    ctx, key, sig = 3, b"absent-key", 0x0777
    await bench.set_key(ctx, key)

    # No slot with the signature
    verdict = await bench.read(ctx, "RD_BUCKET", bucket_line({2: (0x100, 1, sig ^ 1)}), fresh=1, is_put=1,
                               sig=sig)
    check_verdict(verdict, "VD_NOT_FOUND", attempt=0, attempt_fail=0)

    # Two candidates whose keys differ, the second one not live
    bucket = bucket_line({1: (0x200, 1, sig), 6: (0x300, 2, sig)})
    verdict = await bench.read(ctx, "RD_BUCKET", bucket, fresh=1, is_put=1, sig=sig)
    check_verdict(verdict, "VD_CANDIDATE", line_addr=0x200, lines=1)
    verdict = await bench.read(ctx, "RD_LINE0", object_line(4, b"other-key", 8), is_put=1, sig=sig)
    check_verdict(verdict, "VD_CANDIDATE", line_addr=0x300, lines=2, key_mismatch=1, attempt_fail=0)
    verdict = await bench.read(ctx, "RD_LINE0", object_line(4, b"third-key", 8, live=False), is_put=1, sig=sig)
    check_verdict(verdict, "VD_NOT_FOUND", key_mismatch=1, attempt_fail=0)


@cocotb.test()
async def put_budget(dut):
    """The budget register decides when a PUT answers BUSY, and 0 acts as 1."""
    bench = Bench(dut)
    ctx, key, sig, line_addr = 40, b"budget-key", 0x2222, 0x5000
    dead = object_line(6, key, 4, live=False)
    await bench.start(budget=2)
    await bench.set_key(ctx, key)
    for budget, verdicts in ((2, ["VD_RETRY", "VD_BUSY"]), (0, ["VD_BUSY"]), (7, ["VD_RETRY"] * 6 + ["VD_BUSY"])):
        bench.dut.retry_budget.value = budget
        for attempt, wanted in enumerate(verdicts, start=1):
            await find_candidate(bench, ctx, line_addr, 1, sig, attempt - 1, fresh=int(attempt == 1), is_put=1)
            verdict = await bench.read(ctx, "RD_LINE0", dead, is_put=1, new_lines=1, sig=sig)
            check_verdict(verdict, wanted, attempt=attempt, attempt_fail=1)
        bench.log.info("budget %d: BUSY after %d failed attempts", budget, len(verdicts))


@cocotb.test()
async def odd_first_version(dut):
    """An odd first version that no record excuses fails at the object read, so no re-read follows."""
    bench = Bench(dut)
    await bench.start()
    ctx, key, sig, line_addr, lines = 21, b"odd-key", 0x0abc, 0x123456, 2
    await bench.set_key(ctx, key)

    await find_candidate(bench, ctx, line_addr, lines, sig, 0, fresh=1)
    verdict = await bench.read(ctx, "RD_OBJECT", object_line(7, key, 20), split=True, sig=sig)
    check_verdict(verdict, "VD_RETRY", attempt=1, attempt_fail=1)

    # A read-only lock that took version 6 excuses 7, and the re-read of 7 hits with the release's 8
    bench.records[3] = lock_record(line_addr, 6)
    await find_candidate(bench, ctx, line_addr, lines, sig, 1)
    verdict = await bench.read(ctx, "RD_OBJECT", object_line(7, key, 20), split=True, sig=sig)
    check_verdict(verdict, "VD_OBJECT_OK", version=7, value_len=20, attempt=1)
    verdict = await bench.read(ctx, "RD_VERSION", 7, sig=sig)
    check_verdict(verdict, "VD_HIT", version=8, value_len=20, attempt=1)


@cocotb.test()
async def locked_get_not_live(dut):
    """A GET on the locked path whose first line matches an object that is not live restarts at the bucket read as
    a failed check does: no NOT_FOUND, no failed attempt, and the next bucket read goes on with the count."""
    bench = Bench(dut)
    await bench.start(budget=1)
    ctx, key, sig = 26, b"moved-twice", 0x3c3c
    object_a, object_n, object_p = 0x1_0000, 0x2_0000, 0x3_0000
    await bench.set_key(ctx, key)

    # Reach the locked path on A, whose lock a host thread holds
    await find_candidate(bench, ctx, object_a, 2, sig, 0, fresh=1)
    verdict = await bench.read(ctx, "RD_OBJECT", object_line(0x31, key, 16), sig=sig)
    check_verdict(verdict, "VD_FALLBACK", line_addr=object_a, version=0x32, attempt=1, attempt_fail=1)

    # The restart finds N, which host software has just moved on
    await find_candidate(bench, ctx, object_n, 1, sig, 1)
    verdict = await bench.read(ctx, "RD_LINE0", object_line(0x50, key, 16, live=False), sig=sig)
    check_verdict(verdict, "VD_CHECK_FAIL", attempt=1, attempt_fail=0, key_mismatch=0)
    bench.log.info("not-live first line of N: %s", verdict["verdict"])

    # A key mismatch first, then a not-live match, still restarts
    bucket = bucket_line({1: (object_a, 2, sig), 4: (object_n, 1, sig)})
    verdict = await bench.read(ctx, "RD_BUCKET", bucket, sig=sig)
    check_verdict(verdict, "VD_CANDIDATE", line_addr=object_a, attempt=1)
    verdict = await bench.read(ctx, "RD_LINE0", object_line(0x34, b"new-owner", 16), sig=sig)
    check_verdict(verdict, "VD_CANDIDATE", line_addr=object_n, key_mismatch=1, attempt_fail=0)
    verdict = await bench.read(ctx, "RD_LINE0", object_line(0x52, key, 16, live=False), sig=sig)
    check_verdict(verdict, "VD_CHECK_FAIL", attempt=1, attempt_fail=0, key_mismatch=0)

    # The next bucket read links P, whose live first line goes on to the CAS
    await find_candidate(bench, ctx, object_p, 1, sig, 1)
    verdict = await bench.read(ctx, "RD_LINE0", object_line(0x71, key, 16), sig=sig)
    check_verdict(verdict, "VD_OBJECT_OK", line_addr=object_p, version=0x72, attempt=1, attempt_fail=0)
    bench.log.info("live first line of P: %s with version %#x", verdict["verdict"], verdict["version"])


@cocotb.test()
async def fallback_version(dut):
    """The fallback compares the latest version seen: a re-read's v2, made even, or v1 made even when the object
    read fails the attempt."""
    bench = Bench(dut)
    await bench.start(budget=1)
    ctx, key, sig, line_addr, lines = 27, b"fallback-key", 0x4e4e, 0x5_5000, 1
    await bench.set_key(ctx, key)

    # Re-reads that differ from an even v1
    cases = [(0xcbcb318a, 0xcbcb318b), (0xcbcb318a, 0xcbcb318c), (0x100, 0x105), (MASK32 - 1, MASK32),
             (MASK32 - 1, 0), (MASK32 - 1, 1), (0x40, 0x3f)]
    for first, second in cases:
        wanted = (second + (second & 1)) & MASK32
        await find_candidate(bench, ctx, line_addr, lines, sig, 0, fresh=1)
        verdict = await bench.read(ctx, "RD_OBJECT", object_line(first, key, 8), sig=sig)
        check_verdict(verdict, "VD_OBJECT_OK", version=first)
        verdict = await bench.read(ctx, "RD_VERSION", second, sig=sig)
        check_verdict(verdict, "VD_FALLBACK", line_addr=line_addr, lines=lines, version=wanted, attempt=1,
                      attempt_fail=1)
        bench.log.info("v1 %#x, v2 %#x: fallback version %#x", first, second, verdict["version"])

    # An odd v1 fails at the object read
    for first in (0x77, MASK32):
        wanted = (first + 1) & MASK32
        await find_candidate(bench, ctx, line_addr, lines, sig, 0, fresh=1)
        verdict = await bench.read(ctx, "RD_OBJECT", object_line(first, key, 8), sig=sig)
        check_verdict(verdict, "VD_FALLBACK", version=wanted, attempt=1, attempt_fail=1)
        bench.log.info("odd v1 %#x: fallback version %#x", first, verdict["version"])


def excused(version, base, stamp, record):
    """The reference of the record match: distance below 3 and line 0 before the release."""
    near = (version - record["version"]) & MASK32 < 3 and (base - record["version"]) & MASK32 < 3
    before = ((stamp - record["stamp"]) & MASK32) >> 31
    return near and (not record["released"] or before)


@cocotb.test()
async def record_window(dut):
    """Versions around the record's, across the 32-bit wrap, with the release before and after line 0."""
    bench = Bench(dut)
    await bench.start(budget=7)
    rng = random.Random(5)
    ctx, key, sig, line_addr, lines = 33, b"window-key", 0x5a5a, 0x0fff_ffff_fff, 1
    await bench.set_key(ctx, key)
    bases = [1, 3, MASK32, MASK32 - 2, 0x7fff_ffff, 0x8000_0001] + [rng.getrandbits(32) | 1 for _ in range(3)]
    checked = 0
    hits = 0
    for base in bases:
        for distance in range(-4, 5):
            released = rng.random() < 0.5
            # Release stamps from well before to well after line 0, and across the sign of the difference
            offset = rng.choice([-(1 << 31), -1000, -1, 0, 1, 1000, (1 << 31) - 1, 1 << 31])
            record = {"version": (base - distance) & MASK32, "released": released, "stamp": None}
            await find_candidate(bench, ctx, line_addr, lines, sig, 0, fresh=1)

            # Place the release stamp against the stamp line 0 will sample
            line = object_line(base, key, 4)
            record["stamp"] = (bench.cycle + 1 + offset) & MASK32
            slot = rng.randrange(NUM_LOCK_SLOTS)
            bench.records = [lock_record(line_addr ^ 1, record["version"])] * NUM_LOCK_SLOTS
            bench.records[slot] = lock_record(line_addr, record["version"], released, record["stamp"])
            verdict = await bench.read(ctx, "RD_OBJECT", line, sig=sig)
            stamp = verdict["stamp"]
            wanted = excused(base, base, stamp, record)
            check_verdict(verdict, "VD_OBJECT_OK" if wanted else "VD_RETRY")

            # The re-read must lie in the window as well, whatever v1 did
            if wanted:
                second = (base + rng.choice([0, 1, 2, 3])) & MASK32
                verdict = await bench.read(ctx, "RD_VERSION", second, sig=sig)
                hit = excused(base, second, stamp, record)
                if hit:
                    check_verdict(verdict, "VD_HIT", version=(record["version"] + 2) & MASK32)
                else:
                    check_verdict(verdict, "VD_RETRY")
                hits += hit
            checked += 1
            bench.records = [0] * NUM_LOCK_SLOTS
    bench.log.info("%d object reads against one record, %d re-reads excused", checked, hits)
    expect(hits > 0, "no re-read was excused by a record")


@cocotb.test()
async def failed_reads(dut):
    """A failed read of any kind and status gives VD_ERROR with the attempt count and nothing else."""
    bench = Bench(dut)
    await bench.start()
    ctx, key, sig, line_addr, lines = 70, b"error-key", 0x0f0f, 0x777, 2
    await bench.set_key(ctx, key)
    line = object_line(4, key, 8)
    kinds = ["RD_BUCKET", "RD_OBJECT", "RD_VERSION"] + (["RD_LINE0"] if put_enabled() else [])
    for status in ("RS_CPL_ERROR", "RS_TIMEOUT", "RS_MALFORMED", "RS_REFUSED"):
        for kind in kinds:
            is_put = int(kind == "RD_LINE0")
            await find_candidate(bench, ctx, line_addr, lines, sig, 0, fresh=1, is_put=is_put)
            if kind == "RD_VERSION":
                verdict = await bench.read(ctx, "RD_OBJECT", line, sig=sig)
                check_verdict(verdict, "VD_OBJECT_OK", version=4)
            data = bucket_line({0: (line_addr, lines, sig)}) if kind == "RD_BUCKET" else 4 if kind == "RD_VERSION" \
                else line
            # Only an object read has lines after line 0, so only there can line 0 be good and the read fail
            verdict = await bench.read(ctx, kind, data, status=status, split=kind == "RD_OBJECT", is_put=is_put,
                                       sig=sig)
            check_verdict(verdict, "VD_ERROR", line_addr=0, lines=0, version=0, value_len=0, attempt=0,
                          attempt_fail=0, key_mismatch=0)
        bench.log.info("%s: VD_ERROR on %s", status, ", ".join(kinds))

    # A done without any line is a failed read as well
    verdict = await bench.read(ctx, "RD_OBJECT", None, sig=sig)
    check_verdict(verdict, "VD_ERROR", line_addr=0, version=0)

    # The state of the last good read is kept: the same candidate is read again after the error
    verdict = await bench.read(ctx, "RD_OBJECT", line, sig=sig)
    check_verdict(verdict, "VD_OBJECT_OK", line_addr=line_addr, lines=lines, version=4, value_len=8)


async def first_line(bench, ctx, key, version, sig, line_addr=0x3000, lines=2, new_lines=1, live=True, locked=0):
    """A writer's bucket read that finds the object, then its first line; returns the first-line verdict."""
    if not locked:
        await find_candidate(bench, ctx, line_addr, lines, sig, 0, fresh=1, is_put=1)
    return await bench.read(ctx, "RD_LINE0", object_line(version, key, 8, live=live), is_put=1, locked=locked,
                            new_lines=new_lines, sig=sig)


@cocotb.test()
async def conditional_first_line(dut):
    """A conditional PUT or DELETE compares its first version s with e: equal goes on with s, another even
    s is a mismatch, an odd s goes on with e."""
    bench = Bench(dut)
    await bench.start()
    rng = random.Random(11)
    ctx, key, sig = 12, b"cond-key", 0x0c0d
    checked = 0

    # Even, odd and wrapping versions, and versions one bit away from e
    pairs = [(20, 20), (22, 20), (18, 20), (21, 20), (0, 0), (1, 0), (MASK32 - 1, MASK32 - 1), (MASK32, 0),
             (0, MASK32 - 1), (0x8000_0000, 0)]
    for _ in range(6):
        expected = rng.getrandbits(32) & ~1
        pairs.append((expected ^ (1 << rng.randrange(1, 32)), expected))
        pairs.append((expected | 1, expected))
    for is_delete in (0, 1):
        for first, expected in pairs:
            await bench.set_key(ctx, key, is_delete=is_delete, conditional=1, expected=expected)
            new_lines = 0 if is_delete else 1
            verdict = await first_line(bench, ctx, key, first, sig, new_lines=new_lines)
            if first & 1:
                check_verdict(verdict, "VD_OBJECT_OK", version=expected, attempt_fail=0)
            elif first == expected:
                check_verdict(verdict, "VD_OBJECT_OK", version=first, attempt_fail=0)
            else:
                check_verdict(verdict, "VD_MISMATCH", version=first, attempt=0, attempt_fail=0, key_mismatch=0)
            checked += 1
    bench.log.info("%d conditional first lines decided", checked)

    # Without IF_VERSION the first version decides alone, as in release 1.0
    await bench.set_key(ctx, key, conditional=0, expected=40)
    verdict = await first_line(bench, ctx, key, 43, sig)
    check_verdict(verdict, "VD_OBJECT_OK", version=44)
    verdict = await first_line(bench, ctx, key, 46, sig)
    check_verdict(verdict, "VD_OBJECT_OK", version=46)

    # Size, then live, come before the condition
    await bench.set_key(ctx, key, conditional=1, expected=40)
    verdict = await first_line(bench, ctx, key, 42, sig, lines=1, new_lines=2)
    check_verdict(verdict, "VD_TOO_LARGE")
    verdict = await first_line(bench, ctx, key, 42, sig, live=False)
    check_verdict(verdict, "VD_RETRY", attempt=1, attempt_fail=1)

    # A DELETE is never too large, whatever the new lines say
    await bench.set_key(ctx, key, is_delete=1, conditional=1, expected=40)
    verdict = await first_line(bench, ctx, key, 40, sig, lines=1, new_lines=3)
    check_verdict(verdict, "VD_OBJECT_OK", version=40)
    await bench.set_key(ctx, key, is_delete=1)
    verdict = await first_line(bench, ctx, key, 41, sig, lines=1, new_lines=0)
    check_verdict(verdict, "VD_OBJECT_OK", version=42)

    # A key mismatch moves on without comparing
    await bench.set_key(ctx, key, conditional=1, expected=40)
    bucket = bucket_line({1: (0x500, 1, sig), 4: (0x600, 1, sig)})
    verdict = await bench.read(ctx, "RD_BUCKET", bucket, fresh=1, is_put=1, sig=sig)
    check_verdict(verdict, "VD_CANDIDATE", line_addr=0x500)
    verdict = await bench.read(ctx, "RD_LINE0", object_line(42, b"other-key", 8), is_put=1, new_lines=1, sig=sig)
    check_verdict(verdict, "VD_CANDIDATE", line_addr=0x600, key_mismatch=1)
    verdict = await bench.read(ctx, "RD_LINE0", object_line(44, key, 8), is_put=1, new_lines=1, sig=sig)
    check_verdict(verdict, "VD_MISMATCH", version=44, line_addr=0x600)

    # Under the lock the check reports the version read, never e
    verdict = await first_line(bench, ctx, key, 41, sig, locked=1)
    check_verdict(verdict, "VD_CHECK_OK", version=41)
    verdict = await first_line(bench, ctx, key, 44, sig, locked=1)
    check_verdict(verdict, "VD_CHECK_OK", version=44)

    # A GET never carries the condition into its decision
    other = 13
    await bench.set_key(other, key, conditional=1, expected=40)
    await find_candidate(bench, other, 0x3000, 2, sig, 0, fresh=1)
    verdict = await bench.read(other, "RD_LINE0", object_line(46, key, 8), sig=sig)
    check_verdict(verdict, "VD_OBJECT_OK", version=46)


@cocotb.test()
async def delete_locked_bucket(dut):
    """DELETE's bucket read under the lock finds the slot by the held lock's line address and leaves the
    candidates, remaining mask and attempt count alone."""
    bench = Bench(dut)
    await bench.start()
    ctx, key, sig = 50, b"delete-key", 0x4d4d
    object_x, object_w, object_y = 0x0abc_def0_123, 0x0abc_def0_124, 0x777
    await bench.set_key(ctx, key, is_delete=1)

    # Before the lock: one failed attempt, then X found in slot 2 with slot 6 left as a candidate
    before = bucket_line({2: (object_x, 1, sig), 6: (object_y, 2, sig)})
    verdict = await bench.read(ctx, "RD_BUCKET", before, fresh=1, is_put=1, sig=sig)
    check_verdict(verdict, "VD_CANDIDATE", line_addr=object_x, attempt=0)
    verdict = await bench.read(ctx, "RD_LINE0", object_line(9, key, 8, live=False), is_put=1, sig=sig)
    check_verdict(verdict, "VD_RETRY", attempt=1)
    verdict = await bench.read(ctx, "RD_BUCKET", before, is_put=1, sig=sig)
    check_verdict(verdict, "VD_CANDIDATE", line_addr=object_x, attempt=1)
    verdict = await bench.read(ctx, "RD_LINE0", object_line(10, key, 8), is_put=1, sig=sig)
    check_verdict(verdict, "VD_OBJECT_OK", line_addr=object_x, version=10, attempt=1)

    # Held locks: another context's on W, a stale one of this context on W, and this context's on X
    bench.holds[0] = lock_hold(ctx + 1, object_w)
    bench.holds[4] = lock_hold(ctx, object_w, valid=False)
    bench.holds[9] = lock_hold(ctx, object_x)

    async def locked_bucket(slots, status="RS_OK"):
        return await bench.read(ctx, "RD_BUCKET", bucket_line(slots), status=status, locked=1, is_put=1, sig=sig)

    # Host software deleted X and linked W into slot 2: no slot links X
    verdict = await locked_bucket({2: (object_w, 1, sig), 6: (object_y, 2, sig)})
    check_verdict(verdict, "VD_CHECK_FAIL", attempt=1, attempt_fail=0, key_mismatch=0)
    bench.log.info("W in the candidate's slot: VD_CHECK_FAIL")

    # X still linked, from slot 5: the line address alone decides, signature and size aside
    verdict = await locked_bucket({2: (object_w, 1, sig), 5: (object_x, 1, sig)})
    check_verdict(verdict, "VD_CHECK_OK", slot=5, attempt=1, attempt_fail=0)
    verdict = await locked_bucket({7: (object_x, 3, sig ^ 0x5555)})
    check_verdict(verdict, "VD_CHECK_OK", slot=7)
    verdict = await locked_bucket({0: (object_x, 1, sig)})
    check_verdict(verdict, "VD_CHECK_OK", slot=0)

    # Two links, which host rule 7 forbids, give the lower slot
    verdict = await locked_bucket({3: (object_x, 1, sig), 6: (object_x, 1, sig)})
    check_verdict(verdict, "VD_CHECK_OK", slot=3)

    # Line addresses one bit away from X's never match
    for bit in (0, 20, LINE_ADDR_W - 1):
        verdict = await locked_bucket({slot: (object_x ^ (1 << bit), 1, sig) for slot in range(8)})
        check_verdict(verdict, "VD_CHECK_FAIL", slot=0)

    # A failed read under the lock is an error, with or without its line
    for status in ("RS_CPL_ERROR", "RS_TIMEOUT"):
        verdict = await locked_bucket({5: (object_x, 1, sig)}, status=status)
        check_verdict(verdict, "VD_ERROR", line_addr=0, version=0, attempt=1, attempt_fail=0)
    verdict = await bench.read(ctx, "RD_BUCKET", None, status="RS_TIMEOUT", locked=1, is_put=1, sig=sig)
    check_verdict(verdict, "VD_ERROR", attempt=1)

    # Without a held lock nothing matches, not even an empty slot
    bench.holds[9] = 0
    verdict = await locked_bucket({5: (object_x, 1, sig)})
    check_verdict(verdict, "VD_CHECK_FAIL")
    bench.holds = [0] * NUM_LOCK_SLOTS

    # The candidates before the lock are untouched: X's key mismatch moves on to slot 6, not to W
    verdict = await bench.read(ctx, "RD_LINE0", object_line(12, b"another", 8), is_put=1, sig=sig)
    check_verdict(verdict, "VD_CANDIDATE", line_addr=object_y, lines=2, attempt=1, key_mismatch=1)
    verdict = await bench.read(ctx, "RD_LINE0", object_line(12, b"another", 8), is_put=1, sig=sig)
    check_verdict(verdict, "VD_NOT_FOUND", attempt=1)
    bench.log.info("candidates, remaining mask and attempt count kept across the locked bucket reads")


@cocotb.test()
async def charge_bucket(dut):
    """A charged bucket read counts the failed conditional CAS without a pulse, so the budget still ends in
    BUSY."""
    bench = Bench(dut)
    await bench.start(budget=4)
    ctx, key, sig, line_addr = 61, b"charge-key", 0x1c1c, 0x9000
    await bench.set_key(ctx, key, conditional=1, expected=30)

    # The first CAS finds another even version: the next bucket read counts it
    verdict = await first_line(bench, ctx, key, 30, sig, line_addr=line_addr)
    check_verdict(verdict, "VD_OBJECT_OK", version=30, attempt=0)
    verdict = await bench.read(ctx, "RD_BUCKET", bucket_line({5: (line_addr, 2, sig)}), is_put=1, charge=1, sig=sig)
    check_verdict(verdict, "VD_CANDIDATE", line_addr=line_addr, attempt=1, attempt_fail=0)

    # A failed attempt follows on from the charged count
    dead = object_line(30, key, 8, live=False)
    verdict = await bench.read(ctx, "RD_LINE0", dead, is_put=1, new_lines=1, sig=sig)
    check_verdict(verdict, "VD_RETRY", attempt=2, attempt_fail=1)
    verdict = await bench.read(ctx, "RD_BUCKET", bucket_line({5: (line_addr, 2, sig)}), is_put=1, charge=1, sig=sig)
    check_verdict(verdict, "VD_CANDIDATE", attempt=3, attempt_fail=0)
    verdict = await bench.read(ctx, "RD_LINE0", dead, is_put=1, new_lines=1, sig=sig)
    check_verdict(verdict, "VD_BUSY", attempt=4, attempt_fail=1)
    bench.log.info("charged bucket reads count toward the budget")

    # A charged bucket read without a candidate answers NOT_FOUND with the count
    verdict = await first_line(bench, ctx, key, 30, sig, line_addr=line_addr)
    check_verdict(verdict, "VD_OBJECT_OK", attempt=0)
    verdict = await bench.read(ctx, "RD_BUCKET", bucket_line({5: (line_addr, 2, sig ^ 1)}), is_put=1, charge=1,
                               sig=sig)
    check_verdict(verdict, "VD_NOT_FOUND", attempt=1, attempt_fail=0)

    # An uncharged bucket read keeps the count
    verdict = await bench.read(ctx, "RD_BUCKET", bucket_line({5: (line_addr, 2, sig)}), is_put=1, sig=sig)
    check_verdict(verdict, "VD_CANDIDATE", attempt=1, attempt_fail=0)


@cocotb.test()
async def get_version_report(dut):
    """VD_HIT reports the release version of the record that excused the attempt, and v1 otherwise."""
    bench = Bench(dut)
    await bench.start(budget=7)
    ctx, key, sig, line_addr, lines = 90, b"report-key", 0x2b2b, 0x4_0000, 1
    await bench.set_key(ctx, key)

    async def attempt(first, second, wanted, version=None):
        await find_candidate(bench, ctx, line_addr, lines, sig, 0, fresh=1)
        verdict = await bench.read(ctx, "RD_OBJECT", object_line(first, key, 4), sig=sig)
        check_verdict(verdict, "VD_OBJECT_OK")
        verdict = await bench.read(ctx, "RD_VERSION", second, sig=sig)
        if version is None:
            check_verdict(verdict, wanted)
        else:
            check_verdict(verdict, wanted, version=version)
        bench.log.info("v1 %#x, v2 %#x: %s %#x", first, second, verdict["verdict"], verdict["version"])

    # No record: v1
    await attempt(10, 10, "VD_HIT", 10)

    # One record, before, during and after its lock
    bench.records[6] = lock_record(line_addr, 10)
    await attempt(10, 10, "VD_HIT", 12)
    await attempt(10, 11, "VD_HIT", 12)
    await attempt(11, 12, "VD_HIT", 12)
    await attempt(12, 12, "VD_HIT", 12)
    await attempt(10, 13, "VD_RETRY")

    # Two records that both excuse: the newer release
    bench.records[2] = lock_record(line_addr, 12, released=True, release_stamp=bench.cycle + 1000)
    await attempt(12, 12, "VD_HIT", 14)
    bench.records[6] = 0
    await attempt(12, 13, "VD_HIT", 14)

    # A record of another object is never taken
    bench.records = [lock_record(line_addr + 1, 20)] * NUM_LOCK_SLOTS
    await attempt(20, 20, "VD_HIT", 20)

    # Across the wrap
    bench.records = [0] * NUM_LOCK_SLOTS
    bench.records[15] = lock_record(line_addr, MASK32 - 1)
    await attempt(MASK32, MASK32, "VD_HIT", 0)
    await attempt(MASK32 - 1, 0, "VD_HIT", 0)
    bench.records[15] = lock_record(line_addr, MASK32 - 3)
    await attempt(MASK32 - 1, MASK32 - 1, "VD_HIT", MASK32 - 1)


async def lead(bench, leader, slots, sig, line_addr, lines):
    """The leader's own bucket read, which leaves its line in the candidate RAM."""
    verdict = await bench.read(leader, "RD_BUCKET", bucket_line(slots), fresh=1, sig=sig)
    check_verdict(verdict, "VD_CANDIDATE", line_addr=line_addr, lines=lines, attempt=0)


@cocotb.test()
async def replay_found(dut):
    """A replay decides the leader's line with the follower's signature: a candidate, an empty mask, and the
    leader's own candidate for a follower with the leader's signature."""
    bench = Bench(dut)
    await bench.start()
    leader, sig_leader = 20, 0x1111
    sig_found, sig_absent, sig_bad = 0x2222, 0x3333, 0x4444
    slots = {1: (0x1000, 1, sig_found), 3: (0x2000, 2, sig_leader), 6: (0x3000, 3, sig_found),
             7: (0x4000, 0, sig_absent), 2: (0x5000, OBJ_MAX_LINES + 1, sig_bad)}
    await lead(bench, leader, slots, sig_leader, 0x2000, 2)

    # Lowest matching slot of the follower's signature
    verdict = await bench.replay(21, leader, sig_found)
    check_verdict(verdict, "VD_CANDIDATE", line_addr=0x1000, lines=1, version=0, value_len=0, attempt=0,
                  attempt_fail=0, key_mismatch=0)
    bench.log.info("follower 21: candidate %#x from the leader's line", verdict["line_addr"])

    # No slot, an empty slot and an oversized slot with the signature all answer NOT_FOUND
    for follower, sig in ((22, sig_absent), (23, sig_bad), (24, 0x0001)):
        verdict = await bench.replay(follower, leader, sig)
        check_verdict(verdict, "VD_NOT_FOUND", line_addr=0, lines=0, value_len=0, attempt=0, attempt_fail=0)
        bench.log.info("follower %d with signature %#x: NOT_FOUND", follower, sig)

    # The leader's signature gives the leader's candidate
    verdict = await bench.replay(25, leader, sig_leader)
    check_verdict(verdict, "VD_CANDIDATE", line_addr=0x2000, lines=2, attempt=0)
    expect(not bench.busy_ready, f"replay ready while a read message came, cycles {bench.busy_ready}")


@cocotb.test()
async def replay_back_to_back(dut):
    """Replays wait for cycles without read messages: bucket lines of other contexts back to back keep their
    cycles and verdicts, the replays follow, and every stored line stays whole."""
    bench = Bench(dut)
    await bench.start()
    leader, sig_leader = 30, 0x0a0a
    followers = (31, 32, 33)
    others = list(range(40, 48))
    sig_follower = 0x0b0b
    leader_slots = {0: (0x7000, 1, sig_leader), 2: (0x7100, 2, sig_follower), 5: (0x7200, 1, sig_follower)}
    await lead(bench, leader, leader_slots, sig_leader, 0x7000, 1)
    for ctx in others + list(followers):
        await bench.set_key(ctx, b"key-%d" % ctx)

    # One replay on the idle cycle right before eight lines, two more offered while the lines arrive
    def other_line(ctx):
        return bucket_line({1: (0x10000 + ctx, 1, 0x5000 + ctx), 4: (0x20000 + ctx, 2, 0x5000 + ctx)})

    start = len(bench.verdicts)
    bench.queue_replay(followers[0], leader, sig_follower)
    await RisingEdge(dut.clk)
    while len(bench.replay_takes) < 1:
        await RisingEdge(dut.clk)
    first_take = bench.replay_takes[0]["cycle"]
    for ctx in others:
        bench.messages.append({"ctx": ctx, "kind": KIND["RD_BUCKET"], "fresh": 1, "locked": 0, "is_put": 0,
                               "charge": 0, "new_lines": 0, "sig": 0x5000 + ctx, "line_valid": 1, "done": 1,
                               "status": STATUS["RS_OK"], "data": other_line(ctx), "tag": {}})
    bench.queue_replay(followers[1], leader, sig_follower)
    bench.queue_replay(followers[2], leader, sig_leader)
    await bench.wait(len(others) + 3 * LATENCY)

    # Every line kept its cycle and got its verdict at the fixed latency
    line_cycles = bench.rd_cycles[-len(others):]
    expect(line_cycles == list(range(line_cycles[0], line_cycles[0] + len(others))),
           f"lines were not sent back to back: {line_cycles}")
    expect(line_cycles[0] == first_take + 1, f"first line in cycle {line_cycles[0]}, replay taken in {first_take}")
    for ctx, cycle in zip(others, line_cycles):
        mine = [verdict for verdict in bench.verdicts[start:] if verdict["ctx"] == ctx]
        expect(len(mine) == 1, f"context {ctx}: {len(mine)} verdicts")
        expect(mine[0]["cycle"] == cycle + LATENCY, f"context {ctx}: verdict in {mine[0]['cycle']}, line in {cycle}")
        check_verdict(mine[0], "VD_CANDIDATE", line_addr=0x10000 + ctx, lines=1)
    takes = [take["cycle"] for take in bench.replay_takes]
    expect(takes[1:] == [line_cycles[-1] + 1, line_cycles[-1] + 2],
           f"replays taken in {takes}, last line in {line_cycles[-1]}")
    expect(not bench.busy_ready, f"replay ready while a read message came, cycles {bench.busy_ready}")
    for index, (follower, line_addr, lines) in enumerate(((31, 0x7100, 2), (32, 0x7100, 2), (33, 0x7000, 1))):
        check_verdict(bench.replay_verdict(follower, index), "VD_CANDIDATE", line_addr=line_addr, lines=lines)
    bench.log.info("replays taken in cycles %s around lines in cycles %d to %d", takes, line_cycles[0],
                   line_cycles[-1])

    # A key mismatch moves every context to its own next candidate, so no stored line was lost or mixed
    for ctx in others:
        verdict = await bench.read(ctx, "RD_OBJECT", object_line(8, b"stranger", 4), sig=0x5000 + ctx)
        check_verdict(verdict, "VD_CANDIDATE", line_addr=0x20000 + ctx, lines=2, key_mismatch=1)
    verdict = await bench.read(31, "RD_OBJECT", object_line(8, b"stranger", 4), sig=sig_follower)
    check_verdict(verdict, "VD_CANDIDATE", line_addr=0x7200, lines=1, key_mismatch=1)
    verdict = await bench.read(33, "RD_OBJECT", object_line(8, b"stranger", 4), sig=sig_leader)
    check_verdict(verdict, "VD_NOT_FOUND", key_mismatch=1)
    bench.log.info("%d stored lines intact after the replays", len(others) + 2)


@cocotb.test()
async def replay_next_candidate(dut):
    """The follower keeps the replayed line as its own: after a key mismatch its next candidate comes from that
    line even when the leader has read another bucket since, and it then runs as an ordinary GET."""
    bench = Bench(dut)
    await bench.start()
    leader, follower = 60, 61
    sig_leader, sig_follower = 0x6060, 0x6161
    key = b"follower-key"
    await bench.set_key(follower, key)

    # An older request of the follower's context left a failed attempt behind
    await find_candidate(bench, follower, 0x8888, 1, sig_follower, 0, fresh=1)
    verdict = await bench.read(follower, "RD_OBJECT", object_line(3, key, 4), sig=sig_follower)
    check_verdict(verdict, "VD_RETRY", attempt=1)

    slots = {1: (0x100, 1, sig_follower), 2: (0x200, 1, sig_leader), 5: (0x500, 2, sig_follower)}
    await lead(bench, leader, slots, sig_leader, 0x200, 1)
    verdict = await bench.replay(follower, leader, sig_follower)
    check_verdict(verdict, "VD_CANDIDATE", line_addr=0x100, lines=1, attempt=0)

    # The leader's entry changes, the follower's does not
    await lead(bench, leader, {0: (0x900, 1, sig_leader), 5: (0x950, 1, sig_follower)}, sig_leader, 0x900, 1)
    verdict = await bench.read(follower, "RD_OBJECT", object_line(8, b"other-key", 4), sig=sig_follower)
    check_verdict(verdict, "VD_CANDIDATE", line_addr=0x500, lines=2, attempt=0, key_mismatch=1, attempt_fail=0)
    bench.log.info("follower's next candidate %#x from the replayed line", verdict["line_addr"])

    # The follower's key is found in its second candidate and hits
    verdict = await bench.read(follower, "RD_OBJECT", object_line(12, key, 24), split=True, sig=sig_follower)
    check_verdict(verdict, "VD_OBJECT_OK", line_addr=0x500, lines=2, version=12, value_len=24, attempt=0)
    verdict = await bench.read(follower, "RD_VERSION", 12, sig=sig_follower)
    check_verdict(verdict, "VD_HIT", version=12, value_len=24)

    # A second mismatch on the replayed line has nothing left
    verdict = await bench.replay(follower, leader, sig_follower)
    check_verdict(verdict, "VD_CANDIDATE", line_addr=0x950, lines=1)
    verdict = await bench.read(follower, "RD_OBJECT", object_line(8, b"other-key", 4), sig=sig_follower)
    check_verdict(verdict, "VD_NOT_FOUND", key_mismatch=1)


@cocotb.test()
async def replay_counter(dut):
    """BUCKET_SHARED counts one per replay, in the cycle of its verdict, and never for a bucket read."""
    bench = Bench(dut)
    await bench.start()
    leader, sig = 70, 0x7777
    slots = {4: (0xabc, 1, sig)}
    await lead(bench, leader, slots, sig, 0xabc, 1)
    expect(not bench.shared_cycles, f"a bucket read counted as shared in cycles {bench.shared_cycles}")

    # Replays between ordinary bucket reads, one of them failed
    replay_verdicts = []
    for round_index in range(5):
        follower = 80 + round_index
        replay_verdicts.append(await bench.replay(follower, leader, sig ^ (round_index & 1)))
        other = 100 + round_index
        status = "RS_TIMEOUT" if round_index == 2 else "RS_OK"
        await bench.read(other, "RD_BUCKET", bucket_line(slots), status=status, fresh=1, sig=sig)

    # Three replays offered together on an idle path
    taken = len(bench.replay_takes)
    for follower in (90, 91, 92):
        bench.queue_replay(follower, leader, sig)
    await bench.wait(3 + LATENCY + 2)
    takes = [take["cycle"] for take in bench.replay_takes[taken:]]
    expect(takes == [takes[0], takes[0] + 1, takes[0] + 2], f"idle-path replays taken in {takes}")
    replay_verdicts += [bench.replay_verdict(follower, taken + index) for index, follower in enumerate((90, 91, 92))]

    wanted = [verdict["cycle"] for verdict in replay_verdicts]
    expect(bench.shared_cycles == wanted, f"BUCKET_SHARED in cycles {bench.shared_cycles}, replay verdicts in {wanted}")
    bench.log.info("BUCKET_SHARED counted %d times for %d replays", len(bench.shared_cycles), len(wanted))
