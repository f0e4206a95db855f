"""Unit tests of the validator's cache inputs: copies judged as line 0 of an object read, the version re-read of a
cached attempt against the copy, its lock records and LIFETIME, the clean flag of an ordinary hit, and the spare
input cycles shared by copies and replays."""

import random

import cocotb
from cocotb.triggers import RisingEdge

from tb_val import (KIND, LATENCY, MASK32, NAMES, NUM_LOCK_SLOTS, STATUS, Bench, bucket_line, check_verdict, excused,
                    expect, find_candidate, lead, lock_record, object_line)

VALUE_MAX_BYTES = NAMES["VALUE_MAX_BYTES"]
OBJ_VALUE_OFFSET = NAMES["OBJ_VALUE_OFFSET"]
LINE_BYTES = NAMES["LINE_BYTES"]
COPY_LINES_MAX = (1 << (NAMES["CACHE_LINE_IDX_W"] + 1)) - 1
SLOT_LINES_MAX = (1 << NAMES["OBJ_LINES_W"]) - 1
LIFETIME_RESET = NAMES["LIFETIME_RESET"]


def value_lines(value_len):
    """Lines from line 0 to the value's last line."""
    return (OBJ_VALUE_OFFSET + value_len + LINE_BYTES - 1) // LINE_BYTES


def copy_outcome(copy, key):
    """The verdict of a copy by the rules: key, header, live bit and an even version."""
    if not copy["copied"]:
        return "VD_STALE"
    obj = copy["object"]
    value_len = obj["value_len"]
    key_ok = obj["key"] == key
    header_ok = (1 <= value_len <= VALUE_MAX_BYTES and OBJ_VALUE_OFFSET + value_len <= copy["slot_lines"] * LINE_BYTES
                 and value_lines(value_len) == copy["copy_lines"])
    good = key_ok and header_ok and obj["live"] and obj["version"] % 2 == 0
    return "VD_OBJECT_OK" if good else "VD_STALE"


def make_copy(ctx, key, version=10, value_len=64, live=True, line_addr=0x5_0000, slot_lines=None, copy_lines=None,
              stamp=0, copied=1):
    """A copy message whose header fits its slot and copied lines unless told otherwise."""
    lines = value_lines(value_len)
    return {"ctx": ctx, "copied": copied, "line_addr": line_addr,
            "slot_lines": lines if slot_lines is None else slot_lines,
            "copy_lines": lines if copy_lines is None else copy_lines, "stamp": stamp & MASK32,
            "object": {"version": version & MASK32, "key": key, "value_len": value_len, "live": live}}


class CacheBench(Bench):
    """The validator bench with a cache source of copy messages beside the read and replay sources."""

    def __init__(self, dut):
        super().__init__(dut)
        self.copies = []
        self.copy_takes = []
        self.copy_busy = []
        self.ready_alone = []
        self.copy_rng = random.Random(41)
        self.stamp_offset = 0

    async def start(self, budget=7, lifetime=LIFETIME_RESET):
        await super().start(budget)
        self.dut.lifetime.value = lifetime

    def drive(self):
        super().drive()
        self.dut.stamp.value = (self.cycle + self.stamp_offset) & MASK32

    def drive_replay(self):
        super().drive_replay()
        dut = self.dut
        if not self.copies:
            # Junk on the idle copy path, which the validator must not use
            dut.copy_valid.value = 0
            dut.copy_ctx.value = self.copy_rng.getrandbits(7)
            dut.copy_copied.value = self.copy_rng.getrandbits(1)
            dut.copy_data.value = self.copy_rng.getrandbits(512)
            return
        copy = self.copies[0]
        obj = copy["object"]
        dut.copy_valid.value = 1
        dut.copy_ctx.value = copy["ctx"]
        dut.copy_copied.value = copy["copied"]
        dut.copy_line_addr.value = copy["line_addr"]
        dut.copy_slot_lines.value = copy["slot_lines"]
        dut.copy_lines.value = copy["copy_lines"]
        dut.copy_stamp.value = copy["stamp"]
        dut.copy_data.value = object_line(obj["version"], obj["key"], obj["value_len"], obj["live"])

    def sample(self):
        dut = self.dut
        if int(dut.replay_ready.value) and not self.replays:
            self.ready_alone.append(("replay", self.cycle))
        super().sample()
        ready = int(dut.copy_ready.value)
        if ready and int(dut.rd_valid.value):
            self.copy_busy.append(self.cycle)
        if ready and not self.copies:
            self.ready_alone.append(("copy", self.cycle))
        if ready and self.copies:
            copy = self.copies.pop(0)
            self.copy_takes.append({"cycle": self.cycle, "ctx": copy["ctx"]})
        if int(dut.verdict_valid.value):
            self.verdicts[-1]["clean"] = int(dut.verdict_clean.value)

    def copy_verdict(self, ctx, taken):
        take = self.copy_takes[taken]
        expect(take["ctx"] == ctx, f"copy take {take}, expected context {ctx}")
        mine = [verdict for verdict in self.verdicts if verdict["cycle"] > take["cycle"] and verdict["ctx"] == ctx]
        expect(mine, f"context {ctx}: no verdict for the copy taken in cycle {take['cycle']}")
        delay = mine[0]["cycle"] - take["cycle"]
        expect(delay == LATENCY, f"context {ctx}: copy verdict {delay} cycles after the take, expected {LATENCY}")
        return mine[0]

    async def copy(self, copy):
        """Offer one copy and return its verdict, with the stamp of the cycle it was taken."""
        taken = len(self.copy_takes)
        self.copies.append(copy)
        for _ in range(40):
            await RisingEdge(self.dut.clk)
            if len(self.copy_takes) > taken and self.cycle >= self.copy_takes[taken]["cycle"] + LATENCY:
                await self.wait(2)
                verdict = self.copy_verdict(copy["ctx"], taken)
                verdict["stamp"] = self.copy_takes[taken]["cycle"]
                return verdict
        raise AssertionError(f"context {copy['ctx']}: copy never taken or never decided")

    async def reread(self, ctx, version, status="RS_OK", line=True):
        """The version re-read of a cached attempt."""
        return await self.read(ctx, "RD_VERSION", version if line else None, status=status, cached=1)

    def check_quiet(self):
        expect(not self.copy_busy, f"copy ready while a read message came, cycles {self.copy_busy}")
        expect(not self.busy_ready, f"replay ready while a read message came, cycles {self.busy_ready}")
        expect(not self.ready_alone, f"ready without a message: {self.ready_alone}")


def bucket_message(ctx, sig, line):
    return {"ctx": ctx, "kind": KIND["RD_BUCKET"], "fresh": 1, "locked": 0, "is_put": 0, "charge": 0, "new_lines": 0,
            "sig": sig, "line_valid": 1, "done": 1, "status": STATUS["RS_OK"], "data": line, "tag": {}}


def check_held(verdict, attempt):
    """A copy or cached re-read counts nothing and keeps the attempt count."""
    check_verdict(verdict, verdict["verdict"], attempt=attempt, attempt_fail=0, key_mismatch=0, clean=0)


async def aged_reread(bench, ctx, version, fill, age, lifetime):
    """A cached re-read sent with its stamp placed age cycles after the fill stamp, under the given LIFETIME."""
    sent = bench.cycle + 1
    bench.stamp_offset = (fill + age - sent) & MASK32
    bench.dut.lifetime.value = lifetime & MASK32
    verdict = await bench.reread(ctx, version)
    bench.stamp_offset = 0
    expect(verdict["stamp"] == sent, f"re-read sent in cycle {verdict['stamp']}, expected {sent}")
    return verdict


async def fail_once(bench, ctx, key, sig):
    """An ordinary failed attempt, which leaves an attempt count of 1 for the copies to keep."""
    await find_candidate(bench, ctx, 0x77000, 2, sig, 0, fresh=1)
    verdict = await bench.read(ctx, "RD_OBJECT", object_line(5, key, 8), sig=sig)
    check_verdict(verdict, "VD_RETRY", attempt=1, attempt_fail=1)


@cocotb.test()
async def copy_header(dut):
    """A copy gives VD_OBJECT_OK with its object only when the key matches and the header, live bit and version
    pass, and VD_STALE otherwise, without counting a failed attempt or a key mismatch."""
    bench = CacheBench(dut)
    await bench.start()
    ctx, key, sig = 12, b"cached-key", 0x3c3c
    await bench.set_key(ctx, key)
    await fail_once(bench, ctx, key, sig)

    # A good copy, then one with nothing copied, which must not reuse the results of the first
    copy = make_copy(ctx, key, version=20, value_len=100, line_addr=0x1234_5678, slot_lines=3)
    verdict = await bench.copy(copy)
    check_verdict(verdict, "VD_OBJECT_OK", line_addr=0x1234_5678, lines=3, version=20, value_len=100)
    check_held(verdict, 1)
    verdict = await bench.copy(make_copy(ctx, key, copied=0))
    check_verdict(verdict, "VD_STALE", line_addr=0, lines=0, version=0, value_len=0)
    check_held(verdict, 1)

    # Directed cases at each rule's edge
    cases = [
        ("one byte", make_copy(ctx, key, value_len=1)),
        ("line 0 full", make_copy(ctx, key, value_len=24)),
        ("line 1 first byte", make_copy(ctx, key, value_len=25)),
        ("four lines", make_copy(ctx, key, value_len=216)),
        ("empty value", make_copy(ctx, key, value_len=0, copy_lines=1)),
        ("value too long", make_copy(ctx, key, value_len=VALUE_MAX_BYTES + 1, slot_lines=8, copy_lines=7)),
        ("slot too small", make_copy(ctx, key, value_len=25, slot_lines=1, copy_lines=2)),
        ("slot larger than the value", make_copy(ctx, key, value_len=25, slot_lines=8)),
        ("a line too many copied", make_copy(ctx, key, value_len=24, slot_lines=2, copy_lines=2)),
        ("a line too few copied", make_copy(ctx, key, value_len=90, slot_lines=2, copy_lines=1)),
        ("nothing copied", make_copy(ctx, key, copied=0)),
        ("not live", make_copy(ctx, key, live=False)),
        ("odd version", make_copy(ctx, key, version=21)),
        ("another key", make_copy(ctx, b"cached-kez")),
        ("a longer key", make_copy(ctx, key + b"\0")),
        ("a shorter key", make_copy(ctx, key[:-1])),
    ]
    for name, copy in cases:
        verdict = await bench.copy(copy)
        wanted = copy_outcome(copy, key)
        if wanted == "VD_OBJECT_OK":
            obj = copy["object"]
            check_verdict(verdict, wanted, line_addr=copy["line_addr"], lines=copy["slot_lines"],
                          version=obj["version"], value_len=obj["value_len"])
        else:
            check_verdict(verdict, wanted, line_addr=0, lines=0, version=0, value_len=0)
        check_held(verdict, 1)
        bench.log.info("%s: %s", name, verdict["verdict"])

    # A record that would excuse an odd first version of an ordinary read does not excuse a copy's
    bench.records[4] = lock_record(0x5_0000, 20)
    verdict = await bench.copy(make_copy(ctx, key, version=21))
    check_verdict(verdict, "VD_STALE")
    bench.records = [0] * NUM_LOCK_SLOTS

    # Random headers around the limits
    rng = random.Random(7)
    outcomes = {"VD_OBJECT_OK": 0, "VD_STALE": 0}
    for _ in range(120):
        value_len = rng.choice([0, 1, 23, 24, 25, 88, 89, 152, 153, 216, 217, 280, 472, 473, rng.randrange(512)])
        lines = value_lines(value_len)
        copy = make_copy(ctx, key if rng.random() < 0.85 else b"cached-kex", version=rng.getrandbits(32) & ~1
                         if rng.random() < 0.85 else rng.getrandbits(32) | 1, value_len=value_len,
                         live=rng.random() < 0.9, line_addr=rng.getrandbits(44),
                         slot_lines=min(SLOT_LINES_MAX, max(0, lines + rng.choice([0, 0, 0, 1, 4, -1]))),
                         copy_lines=min(COPY_LINES_MAX, max(0, lines + rng.choice([0, 0, 0, 0, 1, -1]))),
                         copied=int(rng.random() < 0.95))
        verdict = await bench.copy(copy)
        wanted = copy_outcome(copy, key)
        if wanted == "VD_OBJECT_OK":
            obj = copy["object"]
            check_verdict(verdict, wanted, line_addr=copy["line_addr"], lines=copy["slot_lines"],
                          version=obj["version"], value_len=obj["value_len"])
        else:
            check_verdict(verdict, wanted)
        check_held(verdict, 1)
        outcomes[wanted] += 1
    bench.log.info("random copies: %s", outcomes)
    expect(min(outcomes.values()) >= 20, f"random copies too one-sided: {outcomes}")

    # The next request's fresh bucket read starts the count again
    await find_candidate(bench, ctx, 0x78000, 1, sig, 0, fresh=1)
    bench.check_quiet()


@cocotb.test()
async def cached_reread(dut):
    """The re-read of a cached attempt hits with v1 when v2 equals it and the copy is younger than LIFETIME, goes
    stale on another version or an old copy, and stale with an error on a failed read."""
    bench = CacheBench(dut)
    await bench.start()
    ctx, key, sig = 44, b"hot-key", 0x4444
    await bench.set_key(ctx, key)
    await fail_once(bench, ctx, key, sig)

    async def copy_then(version, value_len=48, slot_lines=2, stamp=None, line_addr=0xabc_0000):
        fill = bench.cycle - 1000 if stamp is None else stamp
        verdict = await bench.copy(make_copy(ctx, key, version=version, value_len=value_len, slot_lines=slot_lines,
                                             line_addr=line_addr, stamp=fill))
        check_verdict(verdict, "VD_OBJECT_OK", version=version & MASK32, lines=slot_lines)
        return fill & MASK32

    # Equal versions, then every other second version
    await copy_then(40)
    verdict = await bench.reread(ctx, 40)
    check_verdict(verdict, "VD_HIT", version=40, value_len=48, line_addr=0xabc_0000, lines=2)
    check_held(verdict, 1)
    for second in (41, 42, 38, 39, 40 + (1 << 31)):
        await copy_then(40)
        verdict = await bench.reread(ctx, second)
        check_verdict(verdict, "VD_STALE", line_addr=0, lines=0, version=0, value_len=0)
        check_held(verdict, 1)
        bench.log.info("v1 40, v2 %#x: stale", second)

    # Failed re-reads of every status, and a done without its line
    for status in ("RS_CPL_ERROR", "RS_TIMEOUT", "RS_MALFORMED", "RS_REFUSED"):
        await copy_then(40)
        verdict = await bench.reread(ctx, 40, status=status)
        check_verdict(verdict, "VD_STALE_ERR", line_addr=0, lines=0, version=0, value_len=0)
        check_held(verdict, 1)
    await copy_then(40)
    verdict = await bench.reread(ctx, 40, line=False)
    check_verdict(verdict, "VD_STALE_ERR", version=0)
    check_held(verdict, 1)
    bench.log.info("failed re-reads: VD_STALE_ERR")

    # LIFETIME: the re-read hits exactly when its stamp minus the fill stamp is below it
    fill = await copy_then(64)
    verdict = await aged_reread(bench, ctx, 64, fill, 99, 100)
    check_verdict(verdict, "VD_HIT", version=64)
    fill = await copy_then(64)
    verdict = await aged_reread(bench, ctx, 64, fill, 100, 100)
    check_verdict(verdict, "VD_STALE", version=0)
    check_held(verdict, 1)
    bench.check_quiet()


@cocotb.test()
async def cached_lifetime(dut):
    """The age of the copy at its re-read is the re-read's stamp minus the fill stamp, as an unsigned 32-bit value,
    and the re-read hits exactly when that age is below LIFETIME."""
    bench = CacheBench(dut)
    await bench.start()
    ctx, key = 45, b"aging-key"
    await bench.set_key(ctx, key)
    rng = random.Random(11)
    cases = [(0, 1), (0, 0), (5, 6), (5, 5), (5, 4), (1 << 20, (1 << 20) + 1), (1 << 20, 1 << 20),
             ((1 << 31) - 1, 1 << 31), (1 << 31, 1 << 31), (1 << 31, (1 << 31) + 1), (MASK32 - 1, MASK32),
             (MASK32, MASK32), (3, MASK32)]
    cases += [(rng.getrandbits(32), rng.getrandbits(32)) for _ in range(12)]
    counts = {"VD_HIT": 0, "VD_STALE": 0}
    for age, lifetime in cases:
        fill = rng.getrandbits(32)
        verdict = await bench.copy(make_copy(ctx, key, version=8, value_len=10, stamp=fill))
        check_verdict(verdict, "VD_OBJECT_OK", version=8)
        verdict = await aged_reread(bench, ctx, 8, fill, age, lifetime)
        wanted = "VD_HIT" if age < lifetime else "VD_STALE"
        check_verdict(verdict, wanted, version=8 if wanted == "VD_HIT" else 0)
        check_held(verdict, 0)
        counts[wanted] += 1
        bench.log.info("age %#x, LIFETIME %#x: %s", age, lifetime, wanted)
    expect(min(counts.values()) >= 8, f"LIFETIME cases too one-sided: {counts}")
    bench.check_quiet()


@cocotb.test()
async def cached_record(dut):
    """A read-only lock record excuses a cached re-read as it would an ordinary one, against the stamp at which the
    copy reached the validator, and the hit then reports the record's version + 2."""
    bench = CacheBench(dut)
    await bench.start()
    ctx, key, line_addr = 50, b"record-key", 0xdd_0000

    async def copied(version):
        verdict = await bench.copy(make_copy(ctx, key, version=version, value_len=30, line_addr=line_addr,
                                             stamp=bench.cycle))
        check_verdict(verdict, "VD_OBJECT_OK", version=version & MASK32, line_addr=line_addr)
        return verdict["stamp"]

    await bench.set_key(ctx, key)

    # A record taken at v1 and not released excuses v1 to v1 + 2 and reports v1 + 2
    bench.records[3] = lock_record(line_addr, 30)
    for second, wanted, version in ((30, "VD_HIT", 32), (31, "VD_HIT", 32), (32, "VD_HIT", 32), (33, "VD_STALE", 0),
                                    (29, "VD_STALE", 0)):
        await copied(30)
        verdict = await bench.reread(ctx, second)
        check_verdict(verdict, wanted, version=version)
        check_held(verdict, 0)
        bench.log.info("record 30, v2 %d: %s %d", second, verdict["verdict"], verdict["version"])

    # A record of another object is never taken
    bench.records[3] = lock_record(line_addr + 1, 30)
    await copied(30)
    check_verdict(await bench.reread(ctx, 31), "VD_STALE")

    # A record released before the copy came excuses nothing, one released after it does
    bench.records[3] = lock_record(line_addr, 30, released=True, release_stamp=bench.cycle - 5)
    await copied(30)
    check_verdict(await bench.reread(ctx, 31), "VD_STALE")
    await copied(30)
    check_verdict(await bench.reread(ctx, 30), "VD_HIT", version=30)
    stamp = await copied(30)
    bench.records[3] = lock_record(line_addr, 30, released=True, release_stamp=stamp + 1)
    check_verdict(await bench.reread(ctx, 31), "VD_HIT", version=32)

    # An excused re-read of a copy as old as LIFETIME is still stale
    bench.records[3] = lock_record(line_addr, 30)
    verdict = await bench.copy(make_copy(ctx, key, version=30, value_len=30, line_addr=line_addr, stamp=1000))
    check_verdict(verdict, "VD_OBJECT_OK")
    verdict = await aged_reread(bench, ctx, 31, 1000, 500, 500)
    check_verdict(verdict, "VD_STALE")
    bench.records = [0] * NUM_LOCK_SLOTS
    dut.lifetime.value = LIFETIME_RESET

    # Records around v1, across the wrap, released before and after the copy
    rng = random.Random(3)
    excuses = 0
    for _ in range(40):
        first = rng.choice([0, 2, MASK32 - 1, 0x8000_0000, rng.getrandbits(32) & ~1])
        stamp = await copied(first)
        record = {"version": (first - rng.randrange(-2, 5)) & MASK32, "released": rng.random() < 0.5,
                  "stamp": (stamp + rng.choice([-(1 << 31), -1000, -1, 0, 1, 1000, (1 << 31) - 1])) & MASK32}
        slot = rng.randrange(NUM_LOCK_SLOTS)
        bench.records[slot] = lock_record(line_addr, record["version"], record["released"], record["stamp"])
        second = (first + rng.choice([-1, 0, 0, 1, 2, 3])) & MASK32
        verdict = await bench.reread(ctx, second)
        if excused(first, second, stamp, record):
            check_verdict(verdict, "VD_HIT", version=(record["version"] + 2) & MASK32)
            excuses += 1
        elif second == first:
            check_verdict(verdict, "VD_HIT", version=first)
        else:
            check_verdict(verdict, "VD_STALE")
        check_held(verdict, 0)
        bench.records[slot] = 0
    bench.log.info("%d of 40 cached re-reads excused by a record", excuses)
    expect(excuses >= 5, "too few excused re-reads")
    bench.check_quiet()


@cocotb.test()
async def clean_flag(dut):
    """Only a VD_HIT of an uncached object read whose versions were equal and even with no record excusing them is
    clean."""
    bench = CacheBench(dut)
    await bench.start()
    ctx, key, sig, line_addr = 61, b"clean-key", 0x6161, 0x3300

    async def ordinary(first, second, wanted, clean, version=None):
        await find_candidate(bench, ctx, line_addr, 1, sig, 0, fresh=1)
        verdict = await bench.read(ctx, "RD_OBJECT", object_line(first, key, 12), sig=sig)
        check_verdict(verdict, "VD_OBJECT_OK", clean=0)
        verdict = await bench.read(ctx, "RD_VERSION", second, sig=sig)
        check_verdict(verdict, wanted, clean=clean)
        if version is not None:
            check_verdict(verdict, wanted, version=version)
        bench.log.info("v1 %d, v2 %d: %s clean %d", first, second, verdict["verdict"], verdict["clean"])

    await bench.set_key(ctx, key)
    await ordinary(10, 10, "VD_HIT", 1, version=10)
    await ordinary(10, 12, "VD_RETRY", 0)

    # Hits that a record excused are not clean, even with equal versions
    bench.records[9] = lock_record(line_addr, 10)
    await ordinary(10, 10, "VD_HIT", 0, version=12)
    await ordinary(11, 11, "VD_HIT", 0, version=12)
    await ordinary(10, 11, "VD_HIT", 0, version=12)
    bench.records[9] = 0

    # Other verdicts never are
    verdict = await bench.read(ctx, "RD_BUCKET", bucket_line({0: (line_addr, 1, sig ^ 1)}), fresh=1, sig=sig)
    check_verdict(verdict, "VD_NOT_FOUND", clean=0)
    verdict = await bench.read(ctx, "RD_VERSION", 10, status="RS_TIMEOUT", sig=sig)
    check_verdict(verdict, "VD_ERROR", clean=0)

    # Nor is the hit of a cached re-read with equal versions
    verdict = await bench.copy(make_copy(ctx, key, version=14, value_len=12, line_addr=line_addr, stamp=bench.cycle))
    check_verdict(verdict, "VD_OBJECT_OK", clean=0)
    verdict = await bench.reread(ctx, 14)
    check_verdict(verdict, "VD_HIT", version=14, clean=0)

    # The next ordinary hit of the context is clean again
    await ordinary(16, 16, "VD_HIT", 1, version=16)
    bench.check_quiet()


@cocotb.test()
async def copy_arbitration(dut):
    """Copies take only the input cycles without a read message, in turn with replays when both wait, each ready is
    high only in the cycle its message is taken, and every verdict leaves at the fixed latency."""
    bench = CacheBench(dut)
    await bench.start()
    leader, sig = 2, 0x0202
    await lead(bench, leader, {3: (0x9000, 1, sig)}, sig, 0x9000, 1)
    copiers = list(range(100, 112))
    for ctx in copiers:
        await bench.set_key(ctx, b"copy-%d" % ctx)

    def good(ctx):
        return make_copy(ctx, b"copy-%d" % ctx, version=2 * ctx, value_len=ctx - 90, line_addr=0x40000 + ctx)

    def check_copy(ctx, taken):
        verdict = bench.copy_verdict(ctx, taken)
        check_verdict(verdict, "VD_OBJECT_OK", version=2 * ctx, value_len=ctx - 90, line_addr=0x40000 + ctx)

    # A copy offered with six lines waits for them, and the lines keep their cycles
    others = list(range(20, 26))
    start = len(bench.verdicts)
    for ctx in others:
        bench.messages.append(bucket_message(ctx, sig, bucket_line({1: (0x100 + ctx, 1, sig)})))
    bench.copies.append(good(copiers[0]))
    await bench.wait(len(others) + LATENCY + 4)
    line_cycles = bench.rd_cycles[-len(others):]
    expect(line_cycles == list(range(line_cycles[0], line_cycles[0] + len(others))),
           f"lines not back to back: {line_cycles}")
    expect(bench.copy_takes[0]["cycle"] == line_cycles[-1] + 1,
           f"copy taken in cycle {bench.copy_takes[0]['cycle']}, last line in {line_cycles[-1]}")
    for ctx, cycle in zip(others, line_cycles):
        mine = [verdict for verdict in bench.verdicts[start:] if verdict["ctx"] == ctx]
        expect(len(mine) == 1 and mine[0]["cycle"] == cycle + LATENCY, f"context {ctx}: verdicts {mine}")
    check_copy(copiers[0], 0)
    bench.log.info("copy taken in cycle %d after lines in %d to %d", bench.copy_takes[0]["cycle"], line_cycles[0],
                   line_cycles[-1])

    # Three replays and three copies offered together on an idle path take six cycles in turn
    followers = (30, 31, 32)
    for index in range(3):
        bench.queue_replay(followers[index], leader, sig)
        bench.copies.append(good(copiers[1 + index]))
    await bench.wait(6 + LATENCY + 4)
    takes = sorted([("replay", take["cycle"]) for take in bench.replay_takes]
                   + [("copy", take["cycle"]) for take in bench.copy_takes[1:]], key=lambda take: take[1])
    cycles = [cycle for _, cycle in takes]
    kinds = [kind for kind, _ in takes]
    expect(cycles == list(range(cycles[0], cycles[0] + 6)), f"takes not in six cycles: {takes}")
    expect(all(kinds[index] != kinds[index + 1] for index in range(5)), f"takes not in turn: {kinds}")
    for index, follower in enumerate(followers):
        check_verdict(bench.replay_verdict(follower, index), "VD_CANDIDATE", line_addr=0x9000)
    for index in range(3):
        check_copy(copiers[1 + index], 1 + index)
    bench.log.info("idle path takes: %s", kinds)

    # Copies and replays both waiting while lines come every other cycle: neither waits two spare cycles
    replay_base = len(bench.replay_takes)
    copy_base = len(bench.copy_takes)
    followers = tuple(range(40, 48))
    for index, follower in enumerate(followers):
        bench.queue_replay(follower, leader, sig)
        bench.copies.append(good(copiers[4 + index]))
        # An empty entry leaves the read path idle for a cycle
        bench.messages.append(bucket_message(50 + index, sig, bucket_line({2: (0x200 + index, 1, sig)})))
        bench.messages.append(None)
    await bench.wait(3 * len(followers) + LATENCY + 8)
    takes = sorted([("replay", take["cycle"]) for take in bench.replay_takes[replay_base:]]
                   + [("copy", take["cycle"]) for take in bench.copy_takes[copy_base:]], key=lambda take: take[1])
    expect(len(takes) == 2 * len(followers), f"{len(takes)} takes of {2 * len(followers)}")
    kinds = [kind for kind, _ in takes]
    both_waiting = [kinds[index] != kinds[index + 1] for index in range(len(kinds) - 1)]
    expect(all(both_waiting[:2 * len(followers) - 2]), f"takes not in turn with lines between: {kinds}")
    for index, follower in enumerate(followers):
        check_verdict(bench.replay_verdict(follower, replay_base + index), "VD_CANDIDATE", line_addr=0x9000)
        check_copy(copiers[4 + index], copy_base + index)
    bench.log.info("%d takes between lines, in turn", len(takes))
    bench.check_quiet()


@cocotb.test()
async def copy_reset(dut):
    """A copy offered through reset is not taken in reset or in the first cycle after it, and is taken in the
    second."""
    bench = CacheBench(dut)
    await bench.start()
    ctx, key = 7, b"reset-key"
    await bench.set_key(ctx, key)
    reset_cycles = []
    taken = len(bench.copy_takes)

    # Offer the copy once the reset has reached the registers
    dut.rst_n.value = 0
    await RisingEdge(dut.clk)
    bench.copies.append(make_copy(ctx, key, version=4, value_len=40))
    for _ in range(4):
        await RisingEdge(dut.clk)
        reset_cycles.append(bench.cycle)
    expect(len(bench.copy_takes) == taken, f"copy taken in reset: {bench.copy_takes[taken:]}")
    dut.rst_n.value = 1
    await bench.wait(LATENCY + 6)
    expect(len(bench.copy_takes) == taken + 1, f"{len(bench.copy_takes) - taken} copies taken after reset")
    take = bench.copy_takes[taken]["cycle"]
    expect(take == reset_cycles[-1] + 2, f"copy taken in cycle {take}, reset last sampled in {reset_cycles[-1]}")
    verdict = bench.copy_verdict(ctx, taken)
    check_verdict(verdict, "VD_OBJECT_OK", version=4, value_len=40)
    bench.log.info("copy taken in cycle %d, two cycles after the last reset cycle", take)
    bench.check_quiet()


class ResetBench(CacheBench):
    """The cache bench with resets and offers placed in chosen cycles, so that an offer meets a reset exactly."""

    def __init__(self, dut):
        super().__init__(dut)
        self.plan = {}
        self.reset_cycles = set()

    def at(self, cycle, action):
        self.plan.setdefault(cycle, []).append(action)

    def drive(self):
        for action in self.plan.pop(self.cycle, ()):
            action()
        self.dut.rst_n.value = int(self.cycle not in self.reset_cycles)
        super().drive()


@cocotb.test()
async def reset_first_cycle(dut):
    """From the first cycle of reset the readies, the key read and the verdict stay low, with verdicts on the way and a
    replay or a copy first offered in that cycle, and a copy offered through reset is taken in the second cycle after
    it."""
    bench = ResetBench(dut)
    await bench.start()
    leader, sig = 2, 0x0202
    ctx, key = 9, b"reset-first"
    await bench.set_key(ctx, key)
    await lead(bench, leader, {3: (0x9000, 1, sig)}, sig, 0x9000, 1)

    # Place two verdicts in the two reset cycles and a replay in the first
    start = bench.cycle + 10
    lost = (70, 71)
    for offset, other in zip((LATENCY, LATENCY - 1), lost):
        line = bucket_line({1: (0x700 + other, 1, sig)})
        bench.at(start - offset, lambda other=other, line=line: bench.messages.append(bucket_message(other, sig, line)))
    bench.at(start, lambda: bench.queue_replay(72, leader, sig))
    bench.reset_cycles = {start, start + 1}
    # Withdraw the replay after reset, as the context table drops it in reset
    bench.at(start + 2, bench.replays.clear)
    seen = len(bench.verdicts)
    await bench.wait(start - bench.cycle + 2 + LATENCY + 4)
    late = [verdict for verdict in bench.verdicts[seen:] if verdict["cycle"] >= start]
    expect(not late, f"verdicts in or after reset: {late}")
    expect(not bench.replay_takes, f"replay taken around reset: {bench.replay_takes}")
    bench.log.info("reset in cycles %d and %d: verdicts of contexts %s dropped, replay not taken", start, start + 1,
                   lost)

    # Offer a copy in the first cycle of a second reset and keep it through
    start = bench.cycle + 4
    taken = len(bench.copy_takes)
    bench.at(start, lambda: bench.copies.append(make_copy(ctx, key, version=6, value_len=30)))
    bench.reset_cycles = {start, start + 1}
    await bench.wait(start - bench.cycle + 2 + LATENCY + 6)
    expect(len(bench.copy_takes) == taken + 1, f"{len(bench.copy_takes) - taken} copies taken around reset")
    take = bench.copy_takes[taken]["cycle"]
    expect(take == start + 3, f"copy taken in cycle {take}, reset in {start} and {start + 1}")
    check_verdict(bench.copy_verdict(ctx, taken), "VD_OBJECT_OK", version=6, value_len=30)
    bench.log.info("copy offered from cycle %d taken in cycle %d, two cycles after the last reset cycle", start, take)
    bench.check_quiet()


class HoldBench(CacheBench):
    """The cache bench with the read path's fields held from the last message while it is idle, as the read engine
    leaves them."""

    def drive_idle(self):
        self.dut.rd_valid.value = 0


@cocotb.test()
async def copy_after_conditional_line(dut):
    """A copy taken in the input cycle right after a conditional writer's first line reads its own key record, so
    the writer's condition and first version stay filed under the writer's context."""
    bench = HoldBench(dut)
    await bench.start()
    writer, writer_key, sig, line_addr = 12, b"cond-writer", 0x0c0d, 0x6_1000
    copiers = (44, 45, 46)
    for ctx in copiers:
        await bench.set_key(ctx, b"copy-%d" % ctx)

    # PUT and DELETE whose object holds another even version, each line followed by one copy
    for number, (is_delete, first, expected) in enumerate(((0, 42, 40), (1, 0x9e, 0x9c), (0, 0, MASK32 - 1))):
        ctx = copiers[number]
        await bench.set_key(writer, writer_key, is_delete=is_delete, conditional=1, expected=expected)
        await find_candidate(bench, writer, line_addr, 2, sig, 0, fresh=1, is_put=1)
        taken = len(bench.copy_takes)
        bench.copies.append(make_copy(ctx, b"copy-%d" % ctx, version=2 * ctx, value_len=40))
        verdict = await bench.read(writer, "RD_LINE0", object_line(first, writer_key, 8), is_put=1,
                                   new_lines=0 if is_delete else 1, sig=sig)
        check_verdict(verdict, "VD_MISMATCH", version=first, attempt=0, attempt_fail=0, key_mismatch=0)
        expect(len(bench.copy_takes) == taken + 1, f"{len(bench.copy_takes) - taken} copies taken")
        take = bench.copy_takes[taken]["cycle"]
        expect(take == verdict["stamp"] + 1, f"copy taken in cycle {take}, first line in {verdict['stamp']}")
        check_verdict(bench.copy_verdict(ctx, taken), "VD_OBJECT_OK", version=2 * ctx, value_len=40)
        bench.log.info("first line in cycle %d, copy of context %d in %d: VD_MISMATCH %#x", verdict["stamp"], ctx,
                       take, verdict["version"])
    bench.check_quiet()


class KeyBench(CacheBench):
    """The cache bench with a record of the key record reads against the messages taken in the same cycle."""

    def __init__(self, dut):
        super().__init__(dut)
        self.key_reads = {"line": 0, "copy": 0}
        self.key_errors = []

    def sample(self):
        dut = self.dut
        wanted = None
        if int(dut.rd_valid.value) and int(dut.rd_line_valid.value) and int(dut.rd_kind.value) != KIND["RD_VERSION"]:
            wanted = ("line", int(dut.rd_ctx.value))
        elif int(dut.copy_ready.value) and int(dut.copy_copied.value):
            wanted = ("copy", int(dut.copy_ctx.value))
        port = dut.u_val.u_input
        read = int(port.key_req_valid.value)
        read_ctx = int(port.key_req_ctx.value) if read else None
        if read != (wanted is not None) or (read and read_ctx != wanted[1]):
            self.key_errors.append({"cycle": self.cycle, "wanted": wanted, "read": read_ctx})
        elif wanted:
            self.key_reads[wanted[0]] += 1
        super().sample()


@cocotb.test()
async def key_requests(dut):
    """The key record is read for each line message other than RD_VERSION and for each copy with a line, in the
    cycle it is taken, and in no other cycle."""
    bench = KeyBench(dut)
    await bench.start()
    leader, sig = 2, 0x0202
    ctx, key = 60, b"key-reads"
    await bench.set_key(ctx, key)
    for number in range(2, 8):
        await bench.set_key(ctx + number, key + bytes([number]))

    # Send a bucket line, line 0 of an object read and its version re-read
    bench.log.info("bucket, object and version reads of context %d", ctx)
    await find_candidate(bench, ctx, 0x7_7000, 1, sig, 0, fresh=1)
    await bench.read(ctx, "RD_OBJECT", object_line(10, key, 8), sig=sig)
    await bench.read(ctx, "RD_VERSION", 10)

    # Send a failed read, whose done carries no line
    bench.log.info("failed object read of context %d", ctx + 1)
    await bench.read(ctx + 1, "RD_OBJECT", None, status="RS_TIMEOUT")

    # Offer copies with and without a line beside bucket lines, idle cycles and replays
    bench.log.info("copies, replays and bucket lines mixed")
    await lead(bench, leader, {3: (0x9000, 1, sig)}, sig, 0x9000, 1)
    for number in range(6):
        copied = number % 2
        bench.copies.append(make_copy(ctx + 2 + number, key + bytes([2 + number]), version=2 * number,
                                      value_len=20, copied=copied))
        bench.queue_replay(30 + number, leader, sig)
        bench.messages.append(bucket_message(40 + number, sig, bucket_line({2: (0x200 + number, 1, sig)})))
        bench.messages.append(None)
    await bench.wait(40 + LATENCY)

    bench.log.info("key reads for %d line messages and %d copies", bench.key_reads["line"], bench.key_reads["copy"])
    expect(not bench.key_errors, f"key reads differ from the messages taken: {bench.key_errors[:6]}")
    expect(bench.key_reads == {"line": 9, "copy": 3}, f"key reads {bench.key_reads}, expected 9 lines and 3 copies")
