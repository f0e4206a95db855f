# Top-level tests of the shared bucket read

import cocotb
import pyuvm

from dv.common.crc32c import key_hash
from dv.common.fabric import ReadFault
from dv.common.frames import OP_DELETE
from dv.common.hostmem import TableImage, object_bytes
from dv.common.tlp import CA, CAS, MRD
from dv.model.kvs import TableConfig
from dv.top.env import HOST_BASE
from dv.top.tb_base import (UkvBase, check, expect_current, get, hold_lock, locked_config, make_key, multi_get, put,
                            random_bytes, recovery_config, release_lock, table_register)

# Contexts of the engine, and bytes in a bucket or object line
CONTEXTS = 128
LINE = 64


# keys and tables

def bucket_keys(geom, count, start=0, limit=60000, taken=(), distinct_entries=False, skip=0, spread=None):
    """count keys of one bucket under geometry geom, each alone with its signature there.

    With distinct_entries no two of them share a conflict entry (hash bits 7:0), and with spread no two share a
    bucket under that larger geometry. skip passes over that many buckets that would have served, so calls that
    differ only in skip give keys of different buckets.
    """
    mask = (1 << geom) - 1
    groups = {}
    done = set()
    for index in range(start, start + limit):
        key = make_key(index)
        value = key_hash(key)
        if key in taken or value & mask in done:
            continue
        group = groups.setdefault(value & mask, [])
        hashes = [key_hash(other) for other in group]
        if any(value >> 16 == other >> 16 for other in hashes):
            continue
        if distinct_entries and any(value & 0xFF == other & 0xFF for other in hashes):
            continue
        if spread is not None and any(value & ((1 << spread) - 1) == other & ((1 << spread) - 1)
                                      for other in hashes):
            continue
        group.append(key)
        if len(group) == count:
            if skip == 0:
                return group
            skip -= 1
            done.add(value & mask)
    raise AssertionError(f"no bucket of geometry {geom} holds {count} suitable keys among {limit}")


def other_bucket_key(image, bucket, start, taken=()):
    """A key of image that falls outside one bucket."""
    index = start
    while make_key(index) in taken or image.bucket_addr(make_key(index)) == bucket:
        index += 1
    return make_key(index)


def entry_mate(key, geom, start, taken=()):
    """A key with the conflict entry of key (hash bits 7:0) in another bucket of geometry geom."""
    mask = (1 << geom) - 1
    target = key_hash(key)
    index = start
    while True:
        other = make_key(index)
        value = key_hash(other)
        if value & 0xFF == target & 0xFF and value & mask != target & mask and other not in taken:
            return other
        index += 1


def insert_keys(tb, image, keys, value_len=64):
    return [image.insert(key, random_bytes(tb.rng, value_len), version=tb.rng.randrange(0, 1 << 30) * 2)
            for key in keys]


def host_update(tb, entry, value, held):
    """Write a new value into an object whose lock the host holds at held + 1, then release with held + 2."""
    mem = tb.host.mem
    mem.store(entry.addr, object_bytes(entry.key, value, held + 1, entry.lines), source="writer")
    mem.store32(entry.addr, held + 2, source="writer")


# the PCIe port

def bucket_reads(tb, addr, since=0):
    """64-byte reads of one bucket, in the order they left the engine."""
    return [t for t in tb.fabric.sent[since:] if t.ttype == MRD and t.addr == addr and t.len_dw == 16]


def object_reads(tb, entry, since=0):
    end = entry.addr + LINE * entry.lines
    return [t for t in tb.fabric.sent[since:] if t.ttype == MRD and entry.addr <= t.addr < end]


def cas_on(tb, entry, since=0):
    return [t for t in tb.fabric.sent[since:] if t.ttype == CAS and t.addr == entry.addr]


# answers and counters

async def answered(tb, records, limit, what):
    await tb.wait_for(lambda: all(r.response is not None for r in records), limit, what)


def statuses(tb, records):
    names = tb.k.STATUS_NAMES
    return [str(names.get(r.response.status, r.response.status)).replace("ST_", "") if r.response else "none"
            for r in records]


def check_batch(tb, records, wanted, what):
    """Every key of a batch answered with the status wanted, and with the index of its key."""
    seen = statuses(tb, records)
    wanted = wanted if isinstance(wanted, list) else [wanted] * len(records)
    check(seen == wanted, f"{what}: keys answered {seen}, expected {wanted}")
    indices = [r.response.index for r in records]
    check(indices == list(range(len(records))), f"{what}: answers carry indices {indices}")


async def counters(tb, names):
    values = await tb.read_stats(["STAT_" + name for name in names])
    return {name[5:]: value for name, value in values.items()}


async def check_counters(tb, before, wanted, what):
    now = await counters(tb, list(wanted))
    seen = {name: now[name] - before.get(name, 0) for name in wanted}
    check(seen == wanted, f"{what}: counters rose by {seen}, expected {wanted}")


COUNTERS = ("RESP_OK", "RESP_NOT_FOUND", "RESP_ERROR", "RESP_BAD_TABLE", "BUCKET_SHARED", "MGET_FRAMES",
            "MGET_KEYS", "CONFLICT_WAIT", "ATTEMPT_FAIL", "LOCKED_PATH", "CPL_ERROR", "CPL_TIMEOUT",
            "READ_REFUSED", "ERR_RECOVERED", "ERR_FAILED")


async def read_inflight(tb, table):
    return await tb.read_reg(table_register(tb.k, table, "INFLIGHT"))


async def check_contexts_free(tb, keys, logger, table=0):
    """Every context is free: single GETs whose bucket reads are held fill all of them at once."""
    # Hold the reads well inside the completion timeout, which some tests shorten
    hold = min(3000, tb.fabric.cpl_timeout // 2)
    state = {"holding": True, "peak": 0}

    def slow_buckets(tlp, now):
        if state["holding"] and tlp.ttype == MRD and tb.read_kind(tlp) == "bucket":
            return {"delay": hold}
        return None

    def watch(now):
        state["peak"] = max(state["peak"], len(tb.fabric.pending))
    tb.fabric.add_read_hook(slow_buckets)
    tb.cycle_hooks.append(watch)
    chosen = [keys[index % len(keys)] for index in range(CONTEXTS + 8)]
    records = [get(tb, key, table=table, expect=expect_current(tb, key, table)) for key in chosen]
    await tb.wait_for(lambda: state["peak"] >= CONTEXTS or all(r.response for r in records), hold + 2000,
                      "every context holding a GET")
    state["holding"] = False
    await answered(tb, records, 4 * hold, "GETs of the context check")
    tb.cycle_hooks.remove(watch)
    logger.info("context check: %d bucket reads pending at the peak", state["peak"])
    check(state["peak"] == CONTEXTS, f"{CONTEXTS + 8} GETs with their bucket reads held: expected {CONTEXTS} "
                                     f"reads pending at once (every context free), seen {state['peak']}")


class ShareBase(UkvBase):
    def config(self):
        cfg = super().config()
        cfg.mac_rx_gap = 0.0
        cfg.pcie_tx_ready = 1.0
        cfg.fabric.credit_withhold_probability = 0.0
        return cfg


# leaders and conflict chains

@pyuvm.test()
class MultiGetLeaderChained(ShareBase):
    """Key 0 of a group waits in a conflict chain behind a PUT, a DELETE and a locked GET of the same key. The
    second key of the group leads, the others follow it and are answered while the owner still holds the key.
    Key 0 reads its own bucket once woken."""

    async def scenario(self, tb):
        k = tb.k
        image = tb.add_table(0, 8, 256, delete=True)
        groups = [bucket_keys(8, 4, skip=index) for index in range(3)]
        entries = [insert_keys(tb, image, keys) for keys in groups]
        await tb.configure(**locked_config(tb, lease=16384, budget=1, backoff=32))

        for name, group in zip(("PUT", "DELETE", "locked GET"), entries):
            what = f"batch behind a {name}"
            self.logger.info("%s: key 0 waits, key 1 leads", what)
            chained = group[0]
            held = hold_lock(tb, chained)
            before = await counters(tb, COUNTERS)
            value = random_bytes(tb.rng, 48)

            # Start the owner and wait for its first CAS, so the key's entry is owned
            if name == "PUT":
                owner = put(tb, chained.key, value, expect={"status": k.ST_OK, "version": held + 4})
                last = {"status": k.ST_OK, "value": value, "version": held + 4}
            elif name == "DELETE":
                owner = tb.send(tb.request(OP_DELETE, chained.key))
                owner.expect = {"status": k.ST_OK, "version": held + 4}
                last = {"status": k.ST_NOT_FOUND}
            else:
                current = expect_current(tb, chained.key)
                owner = get(tb, chained.key, expect=dict(current, version=held + 4))
                last = dict(current, version=held + 4)
            mark = len(tb.fabric.sent)
            await tb.wait_for(lambda: cas_on(tb, chained, mark), 4000, f"{name} CAS on key 0")

            # Send the batch and let the leader and its followers finish while the owner waits for the host
            expect = [last] + [expect_current(tb, entry.key) for entry in group[1:]]
            mark = len(tb.fabric.sent)
            records = multi_get(tb, [entry.key for entry in group], expect=expect)
            await answered(tb, records[1:], 5000, f"{what}: keys 1 to 3")
            check(owner.response is None and records[0].response is None,
                  f"{what}: the owner or key 0 answered before the host released the lock")
            early = bucket_reads(tb, chained.bucket_addr, mark)
            check(len(early) == 1, f"{what}: {len(early)} reads of the bucket before the owner finished, expected "
                                   f"one by the leader (key 1)")

            # Release, then key 0 is woken and reads the bucket itself
            released = len(tb.fabric.sent)
            release_lock(tb, chained, held)
            await answered(tb, records + [owner], 12000, f"{what}: owner and key 0")
            check(owner.answered <= records[0].answered,
                  f"{what}: key 0 answered at {records[0].answered}, before its owner at {owner.answered}")
            late = bucket_reads(tb, chained.bucket_addr, released)
            wanted = 2 if name == "DELETE" else 1
            check(len(late) == wanted, f"{what}: {len(late)} reads of the bucket after the release, expected "
                                       f"{wanted} (key 0{' and the DELETE under its lock' if wanted == 2 else ''})")
            check_batch(tb, records, ["NOT_FOUND" if name == "DELETE" else "OK", "OK", "OK", "OK"], what)
            await tb.drain()
            await check_counters(tb, before, {"BUCKET_SHARED": 2, "MGET_FRAMES": 1, "MGET_KEYS": 4,
                                              "CONFLICT_WAIT": 1}, what)


# followers that leave the shared line

@pyuvm.test()
class MultiGetFollowerFailedAttempt(ShareBase):
    """A follower's object is locked by a host writer when it reads it after taking the leader's line. The
    failed attempt reads the follower's own bucket, and the follower returns the writer's value."""

    async def scenario(self, tb):
        k = tb.k
        image = tb.add_table(0, 8, 128)
        leader, follower, other = insert_keys(tb, image, bucket_keys(8, 3))
        await tb.configure()
        held = hold_lock(tb, follower)
        value = random_bytes(tb.rng, 56)
        before = await counters(tb, COUNTERS)
        mark = len(tb.fabric.sent)

        # Release with a new value once the follower has sampled the odd version
        state = {}

        def writer(now):
            reads = object_reads(tb, follower, mark)
            if reads and "at" not in state:
                state["at"] = reads[0].time + tb.cfg.fabric.read_latency + 200
            if "at" in state and now >= state["at"] and "done" not in state:
                state["done"] = now
                host_update(tb, follower, value, held)
        tb.cycle_hooks.append(writer)
        expect = [expect_current(tb, leader.key), {"status": k.ST_OK, "value": value, "version": held + 2},
                  expect_current(tb, other.key)]
        records = multi_get(tb, [leader.key, follower.key, other.key], expect=expect)
        await answered(tb, records, 12000, "batch with a follower behind a host writer")
        await tb.drain()
        tb.cycle_hooks.remove(writer)

        what = "follower behind a host writer"
        check_batch(tb, records, "OK", what)
        check("done" in state, f"{what}: the follower never read its object")
        reads = bucket_reads(tb, leader.bucket_addr, mark)
        first = object_reads(tb, follower, mark)[0]
        check(len(reads) == 2, f"{what}: {len(reads)} reads of the bucket, expected the leader's and one by the "
                               f"follower after its failed attempt")
        check(reads[1].time > first.time, f"{what}: second bucket read at {reads[1].time}, before the follower's "
                                          f"first object read at {first.time}")
        await check_counters(tb, before, {"BUCKET_SHARED": 2, "ATTEMPT_FAIL": 1, "LOCKED_PATH": 0, "RESP_OK": 3},
                             what)


@pyuvm.test()
class MultiGetFollowerLockedPath(ShareBase):
    """A follower whose object a host writer holds reaches the locked path, once straight from the shared line
    (RETRY_BUDGET 1) and once after a read of its own bucket (RETRY_BUDGET 2). It locks its own object only and
    answers with the version of its own release."""

    async def scenario(self, tb):
        k = tb.k
        image = tb.add_table(0, 8, 256)
        groups = [insert_keys(tb, image, bucket_keys(8, 3, skip=index)) for index in range(2)]
        await tb.configure(**locked_config(tb, lease=16384, budget=1, backoff=32))

        for budget, (leader, follower, other) in zip((1, 2), groups):
            what = f"follower on the locked path with RETRY_BUDGET {budget}"
            self.logger.info(what)
            await tb.write_reg(k.REG_RETRY_BUDGET, budget)
            held = hold_lock(tb, follower)
            before = await counters(tb, COUNTERS)
            mark = len(tb.fabric.sent)
            current = expect_current(tb, follower.key)
            expect = [expect_current(tb, leader.key), dict(current, version=held + 4), expect_current(tb, other.key)]
            records = multi_get(tb, [leader.key, follower.key, other.key], expect=expect)
            await tb.wait_for(lambda: cas_on(tb, follower, mark), 8000, f"{what}: CAS")
            await tb.cycles(300)
            release_lock(tb, follower, held)
            await answered(tb, records, 12000, what)
            await tb.drain()

            check_batch(tb, records, "OK", what)
            reads = bucket_reads(tb, leader.bucket_addr, mark)
            check(len(reads) == budget, f"{what}: {len(reads)} reads of the bucket, expected the leader's and "
                                        f"{budget - 1} by the follower")
            locked = [t.addr for t in tb.fabric.sent[mark:] if t.ttype == CAS]
            check(set(locked) == {follower.addr}, f"{what}: CAS on {sorted(set(map(hex, locked)))}, expected "
                                                  f"only the follower's object {follower.addr:#x}")
            await check_counters(tb, before, {"BUCKET_SHARED": 2, "ATTEMPT_FAIL": budget, "LOCKED_PATH": 1,
                                              "RESP_OK": 3}, what)


# DR-17: the leader's read is held until the batch is admitted

@pyuvm.test()
class Dr17AdmissionWakeups(ShareBase):
    """A batch of 8 keys of one bucket arrives while their conflict entry wakes 40 GETs chained behind a PUT
    of another key of that entry, so the batch's admissions meet wake-ups in the context pipeline. Each round
    shifts the batch against the wake-ups. Every key is answered, the bucket is read once per batch, and no
    context is left behind."""

    waiters = 40
    offsets = (16, 40, 64, 96, 128, 160)

    async def scenario(self, tb):
        k = tb.k
        image = tb.add_table(0, 10, 512)
        keys = bucket_keys(10, 8)
        batch = insert_keys(tb, image, keys)
        await tb.configure()
        bucket = batch[0].bucket_addr
        taken = set(keys)
        state = {}
        overlapped = 0

        # Serve the owner's bucket read at a known cycle
        def owner_read(tlp, now):
            if state.get("owner_bucket") == tlp.addr and tlp.ttype == MRD and "serve" not in state:
                state["serve"] = now + 1000
                return {"serve_at": state["serve"]}
            return None
        tb.fabric.add_read_hook(owner_read)

        for round_index, offset in enumerate(self.offsets):
            what = f"batch of 8 sent {offset} cycles after the owner's bucket read is served"
            mate = entry_mate(keys[0], 10, 2000 + 500 * round_index, taken)
            taken.add(mate)
            state.clear()
            state["owner_bucket"] = image.bucket_addr(mate)
            before = await counters(tb, COUNTERS)
            mark = len(tb.fabric.sent)

            # Chain the waiters behind a PUT of an absent key of the same entry
            owner = put(tb, mate, b"absent", expect={"status": k.ST_NOT_FOUND})
            chain = [get(tb, mate, expect={"status": k.ST_NOT_FOUND}) for _ in range(self.waiters)]
            await tb.wait_for(lambda: "serve" in state, 3000, f"{what}: owner's bucket read")
            await tb.wait_for(lambda: all(r.sent is not None for r in chain), 3000, f"{what}: waiters received")
            check(tb.now < state["serve"] + offset - 20, f"{what}: waiters received at {tb.now}, too late for the "
                                                         f"batch at {state['serve'] + offset}")

            records = multi_get(tb, keys, expect=[expect_current(tb, key) for key in keys],
                                not_before=state["serve"] + offset)
            await answered(tb, records + chain + [owner], 10000, what)
            await tb.drain()
            # Each woken waiter sends its bucket read a few cycles after its wake-up
            woken = [t.time for t in bucket_reads(tb, state["owner_bucket"], mark)[1:]]
            arrival = records[0].sent
            if woken and woken[0] - 10 <= arrival <= woken[-1] + 10:
                overlapped += 1
            self.logger.info("%s: batch received at %d, owner's read served at %d, waiters' reads from %s to %s",
                             what, arrival, state["serve"], woken[:1], woken[-1:])
            check_batch(tb, records, "OK", what)
            reads = bucket_reads(tb, bucket, mark)
            check(len(reads) == 1, f"{what}: {len(reads)} reads of the batch's bucket, expected one by the leader")
            await check_counters(tb, before, {"BUCKET_SHARED": 7, "RESP_OK": 8, "RESP_NOT_FOUND": self.waiters + 1,
                                              "CONFLICT_WAIT": self.waiters}, what)

        check(overlapped >= len(self.offsets) // 2,
              f"the batch's last beat fell among the waiters' wake-ups in {overlapped} of {len(self.offsets)} "
              f"rounds, too few to test admission beside wake-ups")
        inflight = await read_inflight(tb, 0)
        check(inflight == 0, f"INFLIGHT {inflight} after every batch was answered")
        await check_contexts_free(tb, keys, self.logger)


@pyuvm.test()
class Dr17RefusedLeader(ShareBase):
    """With QUARANTINE_MAX 1 and ERROR_BUDGET 0, a malformed completion quarantines one slot of the table and
    the leader of a batch of 8 keys of one bucket has its bucket read refused. The leader answers ERROR, and so
    does every follower, which is released with no error restart left. Nothing is left waiting, and the same
    batch after the quarantine shares one bucket read."""

    async def scenario(self, tb):
        k = tb.k
        timeout = 3000
        image = tb.add_table(0, 8, 256)
        keys = bucket_keys(8, 8)
        insert_keys(tb, image, keys)
        spoiler = insert_keys(tb, image, [other_bucket_key(image, image.bucket_addr(keys[0]), 3000, keys)])[0]
        await tb.configure(**recovery_config(tb, timeout=timeout, QUARANTINE_MAX=1, ERROR_BUDGET=0))
        bucket = image.bucket_addr(keys[0])

        what = "batch whose leader's read is refused"
        fault = tb.fabric.add_fault(ReadFault("bucket", fault="malformed", variant="lower_addr",
                                              where=(spoiler.bucket_addr, spoiler.bucket_addr + LINE)))
        spoiled = get(tb, spoiler.key, expect={"status": k.ST_ERROR})
        await answered(tb, [spoiled], 4000, "GET with a malformed bucket completion")
        check(len(fault.hits) == 1, f"{len(fault.hits)} malformed completions, expected one")
        before = await counters(tb, COUNTERS)
        mark = len(tb.fabric.sent)
        records = multi_get(tb, keys, expect=[{"status": k.ST_ERROR}] * 8)
        await answered(tb, records, 4000, what)
        check(tb.now < fault.hits[0][0] + timeout, f"{what}: answered at {tb.now}, after the quarantine")
        check_batch(tb, records, "ERROR", what)
        reads = bucket_reads(tb, bucket, mark)
        check(not reads, f"{what}: {len(reads)} reads of the bucket left the engine, expected none")
        await check_counters(tb, before, {"READ_REFUSED": 1, "RESP_ERROR": 8, "BUCKET_SHARED": 0}, what)

        what = "same batch after the quarantine"
        await tb.cycles(2 * timeout)
        await tb.write_reg(k.REG_ERROR_BUDGET, 2)
        before = await counters(tb, COUNTERS)
        mark = len(tb.fabric.sent)
        records = multi_get(tb, keys, expect=[expect_current(tb, key) for key in keys])
        await answered(tb, records, 6000, what)
        await tb.drain()
        check_batch(tb, records, "OK", what)
        reads = bucket_reads(tb, bucket, mark)
        check(len(reads) == 1, f"{what}: {len(reads)} reads of the bucket, expected one")
        await check_counters(tb, before, {"READ_REFUSED": 0, "RESP_OK": 8, "BUCKET_SHARED": 7}, what)

        inflight = await read_inflight(tb, 0)
        check(inflight == 0, f"INFLIGHT {inflight} after every batch was answered")
        await check_contexts_free(tb, keys, self.logger)


# DR-18: one descriptor snapshot per batch

@pyuvm.test()
class Dr18ReconfigureWaiting(ShareBase):
    """A batch of 4 keys of table 0 waits for contexts, with only three free beside held GETs of table 1.
    Software disables table 0, sees the batch in INFLIGHT, waits for zero, then moves the table to a new base
    with geometry 10, where the batch's keys fall in four buckets. The waiting batch answers from its snapshot,
    one bucket read for its one group, and a batch after the change reads its four new buckets."""

    async def scenario(self, tb):
        k = tb.k
        old = tb.add_table(0, 4, 128)
        chosen = bucket_keys(4, 4, spread=10)
        old_entries = insert_keys(tb, old, chosen)
        filler_table = tb.add_table(1, 8, 128, req_id=0x0201)
        fillers = [entry.key for entry in insert_keys(tb, filler_table, [make_key(9000 + i) for i in range(16)])]

        # Build the new layout of table 0 with the same objects' values and versions
        new_base = HOST_BASE + 0x500000
        new = TableImage(tb.host.mem, 0, new_base, 10, new_base + (LINE << 10), 128, tb.rng)
        for entry in old_entries:
            state = tb.tables[0].read_object(entry.key)
            new.insert(entry.key, state["value"], version=state["version"])
        await tb.configure()

        # Hold table 1's bucket reads so its GETs take all but three contexts. The batch is then received and
        # checked, and waits for its fourth context.
        state = {"holding": True}
        busy = CONTEXTS - 3

        def slow_table1(tlp, now):
            if state["holding"] and tlp.ttype == MRD and filler_table.base <= tlp.addr < filler_table.object_base:
                return {"delay": 4000}
            return None
        tb.fabric.add_read_hook(slow_table1)
        held = [get(tb, fillers[index % 16], table=1, expect=expect_current(tb, fillers[index % 16], 1))
                for index in range(busy)]
        await tb.wait_for(lambda: len(tb.fabric.pending) >= busy, 3000, f"{busy} contexts holding a GET of "
                                                                        f"table 1")
        state["holding"] = False

        what = "batch waiting for contexts across a reconfiguration"
        before = await counters(tb, COUNTERS)
        mark = len(tb.fabric.sent)
        records = multi_get(tb, chosen, expect=[expect_current(tb, key) for key in chosen])
        await tb.wait_for(lambda: records[0].sent is not None, 1000, f"{what}: batch received with three contexts "
                                                                     f"free")
        await tb.cycles(40)
        check(all(r.response is None for r in records), f"{what}: answered before a context was free")
        waiting = await read_inflight(tb, 0)
        check(waiting == 4, f"{what}: INFLIGHT of table 0 is {waiting} while the batch waits, expected 4")

        # Disable, wait for INFLIGHT to reach zero, move the table and enable it again
        control = table_register(k, 0, "CTRL")
        await tb.write_reg(control, 0)
        tb.cfg.engine.tables[0].enable = False
        waiting = await read_inflight(tb, 0)
        check(waiting == 4 or all(r.response for r in records),
              f"{what}: INFLIGHT of table 0 is {waiting} after the disable, with the batch unanswered")
        polls = 0
        while await read_inflight(tb, 0):
            polls += 1
            check(polls < 400, f"{what}: INFLIGHT of table 0 never reached zero")
            await tb.cycles(50)
        check(all(r.response for r in records), f"{what}: INFLIGHT zero with keys of the batch unanswered")
        await tb.write_reg(table_register(k, 0, "BASE_LO"), new_base & 0xFFFFFFFF)
        await tb.write_reg(table_register(k, 0, "BASE_HI"), new_base >> 32)
        await tb.write_reg(table_register(k, 0, "GEOMETRY"), 10)
        tb.tables[0] = new
        tb.cfg.engine.tables[0] = TableConfig(new_base, 10, 0x0200, True, True, False, False)
        await tb.write_reg(control, 1 << k.TBL_CTRL_ENABLE | 1 << k.TBL_CTRL_PUT)
        # Read the register back, so that the enable has landed before the next batch arrives
        await tb.read_reg(control)
        await answered(tb, held, 12000, "GETs of table 1")

        check_batch(tb, records, "OK", what)
        reads = [t for t in tb.fabric.sent[mark:] if t.ttype == MRD and old.base <= t.addr < old.object_base]
        check(len(reads) == 1 and reads[0].addr == old_entries[0].bucket_addr,
              f"{what}: reads of the old buckets {[hex(t.addr) for t in reads]}, expected one of "
              f"{old_entries[0].bucket_addr:#x}")

        what = "batch after the reconfiguration"
        mark = len(tb.fabric.sent)
        after = multi_get(tb, chosen, expect=[expect_current(tb, key) for key in chosen])
        await answered(tb, after, 6000, what)
        await tb.drain()
        check_batch(tb, after, "OK", what)
        reads = sorted(t.addr for t in tb.fabric.sent[mark:] if t.ttype == MRD and new_base <= t.addr < new.object_base)
        wanted = sorted(new.bucket_addr(key) for key in chosen)
        check(reads == wanted, f"{what}: bucket reads {[hex(a) for a in reads]}, expected "
                               f"{[hex(a) for a in wanted]}")
        await check_counters(tb, before, {"BUCKET_SHARED": 3, "RESP_OK": 8 + busy, "RESP_BAD_TABLE": 0,
                                          "RESP_NOT_FOUND": 0}, "both batches and the GETs of table 1")


@pyuvm.test()
class Dr18EnableDuringAdmission(ShareBase):
    """Table 0 is disabled at a different cycle of each batch's arrival and admission, then enabled again.
    Every batch answers BAD_TABLE for all of its keys or for none, and never NOT_FOUND."""

    offsets = tuple(range(-12, 40, 3))

    async def scenario(self, tb):
        k = tb.k
        image = tb.add_table(0, 8, 256)
        keys = bucket_keys(8, 4) + bucket_keys(8, 4, skip=1)
        insert_keys(tb, image, keys)
        await tb.configure()
        control = table_register(k, 0, "CTRL")
        enabled = 1 << k.TBL_CTRL_ENABLE | 1 << k.TBL_CTRL_PUT
        outcomes = []
        before = await counters(tb, COUNTERS)

        for offset in self.offsets:
            what = f"disable {offset} cycles after the batch's first beat may start"
            start = tb.now + 20
            records = multi_get(tb, keys, allowed=[{k.ST_BAD_TABLE}] * 8, not_before=start)
            state = {}

            def disable(now, start=start, state=state):
                if now >= start + offset and not state:
                    state["at"] = now
                    cocotb.start_soon(tb.write_reg(control, enabled & ~(1 << k.TBL_CTRL_ENABLE)))
            tb.cycle_hooks.append(disable)
            await answered(tb, records, 6000, what)
            tb.cycle_hooks.remove(disable)
            tb.cfg.engine.tables[0].enable = False
            seen = set(statuses(tb, records))
            self.logger.info("%s: first beat at %d, disable written at %d, answers %s", what, records[0].accepted,
                             state["at"], sorted(seen))
            check(seen in ({"OK"}, {"BAD_TABLE"}), f"{what}: answers {statuses(tb, records)}, expected all OK or "
                                                   f"all BAD_TABLE")
            check_batch(tb, records, statuses(tb, records), what)
            outcomes.append(seen.pop())
            await tb.write_reg(control, enabled)
            tb.cfg.engine.tables[0].enable = True
            await tb.drain()

        self.logger.info("outcomes by offset: %s", list(zip(self.offsets, outcomes)))
        check("OK" in outcomes and "BAD_TABLE" in outcomes,
              f"outcomes {outcomes}: the offsets never straddled the batch's descriptor snapshot")
        bad = outcomes.count("BAD_TABLE")
        await check_counters(tb, before, {"RESP_BAD_TABLE": 8 * bad, "RESP_OK": 8 * (len(outcomes) - bad),
                                          "RESP_NOT_FOUND": 0}, "every batch")


# DR-19: a leader that answers NOT_FOUND while its followers replay

@pyuvm.test()
class Dr19LeaderNotFoundQuick(ShareBase):
    """Key 0 of a batch is absent from its bucket and answers NOT_FOUND from the shared read while its three
    followers, present in that bucket but on other conflict entries, take the line. The rounds send 0 to 24
    other GETs right behind the batch, so their lines compete with the replays for the validator, and change
    the transmit readiness that paces the leader's answer. No context is left behind."""

    rounds = 16
    background_sizes = (0, 8, 16, 24)

    async def scenario(self, tb):
        k = tb.k
        image = tb.add_table(0, 4, 256)
        group = bucket_keys(4, 4, distinct_entries=True)
        absent, present = group[0], group[1:]
        insert_keys(tb, image, present)
        others = [make_key(5000 + i) for i in range(80)]
        others = [key for key in others if image.bucket_addr(key) != image.bucket_addr(absent)]
        others = others[:max(self.background_sizes)]
        insert_keys(tb, image, others)
        await tb.configure()
        bucket = image.bucket_addr(absent)
        before = await counters(tb, COUNTERS)

        for index in range(self.rounds):
            size = self.background_sizes[index % len(self.background_sizes)]
            what = f"round {index} with {size} other GETs"
            mark = len(tb.fabric.sent)
            tb.env.mac_tx.ready_override = 1 if index < self.rounds // 2 else None
            expect = [{"status": k.ST_NOT_FOUND}] + [expect_current(tb, key) for key in present]
            records = multi_get(tb, group, expect=expect)

            # Send the other GETs right behind the batch, so their bucket lines return around the leader's
            background = [get(tb, key, expect=expect_current(tb, key)) for key in others[:size]]
            await answered(tb, records + background, 6000, what)
            check_batch(tb, records, ["NOT_FOUND", "OK", "OK", "OK"], what)
            followers = min(r.answered for r in records[1:])
            check(records[0].answered < followers, f"{what}: leader answered at {records[0].answered}, after a "
                                                   f"follower at {followers}")
            reads = bucket_reads(tb, bucket, mark)
            check(len(reads) == 1, f"{what}: {len(reads)} reads of the bucket, expected one by the leader")
        tb.env.mac_tx.ready_override = None
        await tb.drain()
        await check_counters(tb, before, {"BUCKET_SHARED": 3 * self.rounds, "RESP_NOT_FOUND": self.rounds},
                             "every round")
        inflight = await read_inflight(tb, 0)
        check(inflight == 0, f"INFLIGHT {inflight} after every batch was answered")
        await check_contexts_free(tb, present + others, self.logger)


# DR-20: a failed first read of the leader releases its followers

def lifetime_bound(lease, timeout, backoff, backoff_max, retry, error):
    """Cycles within which a request that never waits for credits or an owner ends, with B the largest backoff."""
    largest = 2 * (backoff << backoff_max) - 1
    return lease + 2 * timeout + (retry + error) * (4 * timeout + largest)


@pyuvm.test()
class Dr20LeaderReadFails(ShareBase):
    """The leader's first bucket read of a batch of 4 keys of one bucket gets an error status, and in a second
    batch times out. Each follower is released at once, charged one error restart, reads its own bucket after
    the backoff, and answers within the bound of a single request, which LIFETIME is set to. With ERROR_BUDGET
    0 the followers answer ERROR without a read. With ERROR_BUDGET 1 the next read of the bucket fails too,
    and the key that sent it answers ERROR whether it led or followed, because the release used a restart."""

    async def scenario(self, tb):
        k = tb.k
        timeout, lease, backoff = 1500, 8000, 256
        bound = lifetime_bound(lease, timeout, backoff, 2, k.RETRY_BUDGET_RESET, k.ERROR_BUDGET_RESET)
        image = tb.add_table(0, 8, 256)
        groups = [insert_keys(tb, image, bucket_keys(8, 4, skip=index)) for index in range(4)]
        await tb.configure(**recovery_config(tb, timeout=timeout, lease=lease, backoff=backoff, LIFETIME=bound))
        state = {}

        # Fail the first reads of the phase's bucket
        def fail_reads(tlp, now):
            if tlp.ttype == MRD and tlp.len_dw == 16 and tlp.addr == state.get("bucket") and state["left"]:
                state["left"] -= 1
                state.setdefault("hits", []).append(now)
                return {"drop": True} if state["fault"] == "timeout" else {"error_piece": 0, "status": CA}
            return None
        tb.fabric.add_read_hook(fail_reads)

        phases = (("error status", "status", 2, 1), ("timeout", "timeout", 2, 1),
                  ("error status with ERROR_BUDGET 0", "status", 0, 1),
                  ("error status with ERROR_BUDGET 1 and a second failed read", "status", 1, 2))
        for (what, fault, budget, failing), group in zip(phases, groups):
            self.logger.info("leader's first bucket read fails: %s", what)
            await tb.write_reg(k.REG_ERROR_BUDGET, budget)
            state.clear()
            state.update(bucket=group[0].bucket_addr, fault=fault, left=failing)
            before = await counters(tb, COUNTERS + ("CPL_STALE",))
            errors_before = await tb.read_reg(k.REG_ERR_COUNT)
            failures_before = len(tb.fabric.failures)
            mark = len(tb.fabric.sent)
            keys = [entry.key for entry in group]
            if budget == 0:
                records = multi_get(tb, keys, expect=[{"status": k.ST_ERROR}] * 4)
            elif failing == 1:
                records = multi_get(tb, keys, expect=[expect_current(tb, key) for key in keys])
            else:
                records = multi_get(tb, keys, allowed=[{k.ST_ERROR}] * 4)
            await answered(tb, records, bound + 2000, what)
            await tb.drain()

            # Check the failed reads, the bound and the error log
            hits = state.get("hits", [])
            check(len(hits) == failing, f"{what}: {len(hits)} bucket reads failed, expected {failing}")
            failures = tb.fabric.failures[failures_before:]
            check(len(failures) == failing, f"{what}: {len(failures)} failed reads seen, expected {failing}")
            failed = failures[0].detected
            reads = bucket_reads(tb, group[0].bucket_addr, mark)
            slow = [r.answered - r.accepted for r in records if r.answered - r.accepted > bound]
            check(not slow, f"{what}: keys answered {slow} cycles after their first beat, beyond the bound of "
                            f"{bound}")
            errors = await tb.read_reg(k.REG_ERR_COUNT) - errors_before
            check(errors == failing, f"{what}: ERR_COUNT rose by {errors}, expected {failing} for the failed reads")
            if budget == 0:
                check_batch(tb, records, "ERROR", what)
                check(len(reads) == 1, f"{what}: {len(reads)} bucket reads, expected only the leader's")
                await check_counters(tb, before, {"RESP_ERROR": 4, "ERR_FAILED": 4, "ERR_RECOVERED": 0,
                                                  "BUCKET_SHARED": 0, "CPL_ERROR": 1}, what)
                continue

            # Check that every key reads the bucket again once, no sooner than the backoff after the failure
            check(len(reads) == 5, f"{what}: {len(reads)} bucket reads, expected the leader's failed one and one "
                                   f"by each key after it")
            slack = 64 if fault == "status" else 600
            times = [t.time - failed for t in reads[1:]]
            check(all(backoff - 4 <= t <= 2 * backoff + slack for t in times),
                  f"{what}: bucket reads {times} cycles after the failure at {failed}, expected each within "
                  f"{backoff} to {2 * backoff + slack}")
            if failing == 2:
                seen = statuses(tb, records)
                check(seen.count("ERROR") == 1 and seen.count("OK") == 3,
                      f"{what}: keys answered {seen}, expected ERROR for the key whose own read failed and OK "
                      f"for the other three")
                check_batch(tb, records, seen, what)
                await check_counters(tb, before, {"RESP_OK": 3, "RESP_ERROR": 1, "ERR_RECOVERED": 3,
                                                  "ERR_FAILED": 1, "BUCKET_SHARED": 0, "CPL_ERROR": 2}, what)
                continue
            check_batch(tb, records, "OK", what)
            wanted = {"RESP_OK": 4, "ERR_RECOVERED": 4, "ERR_FAILED": 0, "BUCKET_SHARED": 0,
                      "CPL_ERROR": int(fault == "status"), "CPL_TIMEOUT": int(fault == "timeout"),
                      "CPL_STALE": 0}
            await check_counters(tb, before, wanted, what)
