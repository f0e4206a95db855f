# Top-level tests of the object cache

import random

import cocotb
import pyuvm

from dv.common.crc32c import colliding_key, key_hash
from dv.common.fabric import ReadFault
from dv.common.frames import FLAG_IF_VERSION, OP_DELETE, OP_PUT
from dv.common.hostmem import LINE
from dv.common.tlp import MRD, MWR
from dv.common.writers import SeqlockStats, host_delete, host_move
from dv.top.tb_base import (UkvBase, check, expect_current, get, make_key, multi_get, put, random_bytes,
                            recovery_config, report_model, table_register)

CACHE_COUNTERS = ("CACHE_HITS", "CACHE_STALE", "CACHE_FILLS", "CACHE_FILL_DROPS")
HIT = ["version"]
MISS = ["bucket", "object", "version"]
STALE = ["version"] + MISS
CAP_VALUE = 0x00040080


# keys

def cache_keys(count, start=0, taken=(), geom=8):
    """Keys that share no cache entry (hash bits 6:0), no conflict entry and no bucket."""
    keys, indices, buckets = [], set(), set()
    index = start
    while len(keys) < count:
        key = make_key(index)
        value = key_hash(key)
        index += 1
        bucket = value & ((1 << geom) - 1)
        if key in taken or value & 0x7F in indices or bucket in buckets:
            continue
        keys.append(key)
        indices.add(value & 0x7F)
        buckets.add(bucket)
    return keys


def index_mate(key, start, geom=8):
    """A key with the cache entry of key but another full hash, conflict entry and bucket."""
    target = key_hash(key)
    index = start
    while True:
        other = make_key(index)
        value = key_hash(other)
        if value & 0x7F == target & 0x7F and value & 0x80 != target & 0x80 \
                and value & ((1 << geom) - 1) != target & ((1 << geom) - 1):
            return other
        index += 1


def bucket_mates(count, geom, start=0):
    """Keys of one bucket with their own signatures and cache entries."""
    groups = {}
    for index in range(start, start + 200000):
        key = make_key(index)
        value = key_hash(key)
        group = groups.setdefault(value & ((1 << geom) - 1), [])
        if any(value >> 16 == key_hash(other) >> 16 or value & 0x7F == key_hash(other) & 0x7F for other in group):
            continue
        group.append(key)
        if len(group) == count:
            return group
    raise AssertionError(f"no bucket holds {count} suitable keys")


def insert(tb, image, key, value_len=64, version=None, **options):
    version = tb.rng.randrange(0, 1 << 30) * 2 if version is None else version
    return image.insert(key, random_bytes(tb.rng, value_len), version=version, **options)


# the PCIe port and the counters

def port_reads(tb, mark, tables=None):
    """Kinds of the engine's reads since mark: bucket, object or version."""
    images = tables or list(tb.tables.values())
    kinds = []
    for tlp in tb.fabric.sent[mark:]:
        if tlp.ttype != MRD:
            continue
        if any(image.base <= tlp.addr < image.base + (LINE << image.geom) for image in images):
            kinds.append("bucket")
        else:
            kinds.append("version" if tlp.len_dw == 1 else "object")
    return kinds


def reads_since(tb, mark):
    return [tlp for tlp in tb.fabric.sent[mark:] if tlp.ttype == MRD]


async def cache_counts(tb, names=CACHE_COUNTERS):
    values = await tb.read_stats(["STAT_" + name for name in names])
    return {name[5:]: value for name, value in values.items()}


def rise(after, before):
    return {name: after[name] - before.get(name, 0) for name in after}


async def lone_get(tb, key, table=0, expect=None, allowed=None, limit=30000):
    """One GET with nothing else open: its answer, the kinds of its reads and the rise of the cache counters."""
    mark = len(tb.fabric.sent)
    before = await cache_counts(tb)
    record = get(tb, key, table, expect=expect, allowed=allowed)
    await tb.drain(limit)
    kinds = port_reads(tb, mark)
    after = await cache_counts(tb)
    report_model(tb)
    return record, kinds, rise(after, before)


def check_path(what, kinds, wanted_kinds, counted, wanted):
    seen = {name: counted.get(name, 0) for name in wanted}
    check(kinds == wanted_kinds and seen == wanted,
          f"{what}: reads {kinds}, cache counters rose by {counted}; expected reads {wanted_kinds} and {wanted}")


FILLED = {"CACHE_HITS": 0, "CACHE_STALE": 0, "CACHE_FILLS": 1, "CACHE_FILL_DROPS": 0}
HITTING = {"CACHE_HITS": 1, "CACHE_STALE": 0, "CACHE_FILLS": 0, "CACHE_FILL_DROPS": 0}
STALE_FILLED = {"CACHE_HITS": 0, "CACHE_STALE": 1, "CACHE_FILLS": 1, "CACHE_FILL_DROPS": 0}
NOTHING = {"CACHE_HITS": 0, "CACHE_STALE": 0, "CACHE_FILLS": 0, "CACHE_FILL_DROPS": 0}


async def fill_and_hit(tb, key, table=0, what=""):
    """A miss that fills the key's entry, then a hit of one version read."""
    _, kinds, counted = await lone_get(tb, key, table, expect=expect_current(tb, key, table))
    check_path(f"{what} first GET of {key!r}", kinds, MISS, counted, FILLED)
    _, kinds, counted = await lone_get(tb, key, table, expect=expect_current(tb, key, table))
    check_path(f"{what} second GET of {key!r}", kinds, HIT, counted, HITTING)


def delay_reads(tb, predicate, cycles, limit=None):
    """Serve the engine reads that predicate picks this many cycles late, only the first limit of them when
    limit is given; returns the list of the delayed reads."""
    hits = []

    def hook(tlp, now):
        if limit is not None and len(hits) >= limit:
            return None
        if tlp.ttype == MRD and predicate(tlp, now):
            hits.append((now, tlp))
            return {"delay": cycles}
        return None
    tb.fabric.add_read_hook(hook)
    return hits


def run_host(tb, operation):
    """Start a host operation and return a flag that is set when it has finished."""
    done = {"done": False}

    def wrapped():
        yield from operation
        done["done"] = True
    tb.writers.spawn(wrapped(), tb.now)
    return done


def host_rewrite(tb, entry, value):
    """Host update under the lock: v to v+1, a new value of the same length, release v+2."""
    mem = tb.host.mem
    version = mem.load32(entry.addr)
    mem.cas32(entry.addr, version, version + 1, source="writer")
    mem.store(entry.addr + 40, value, source="writer")
    mem.store32(entry.addr, version + 2, source="writer")
    tb.tables[entry.table].note(entry.key, "update", entry.addr)


class CacheBase(UkvBase):
    geom = 8

    async def cache_table(self, tb, keys, value_len=64, registers=None, table=0, **options):
        image = tb.tables.get(table) or tb.add_table(table, self.geom, 512, cache=True, **options)
        entries = [insert(tb, image, key, value_len) for key in keys]
        if registers is not None:
            await tb.configure(**registers)
        return image, entries


# hits and what is never cached

@pyuvm.test()
class CacheHit(CacheBase):
    """A clean miss fills, the next GET is one 4-byte read answered from the copy; values of 1 to 216 bytes
    in slots of 1 to 4 lines are cached, empty values, longer values and larger slots never, and a table
    without its cache bit never hits. CACHE_CAP, the cache bit and the GET counters of a hit."""

    async def scenario(self, tb):
        k = tb.k
        keys = cache_keys(12)
        image = tb.add_table(0, self.geom, 512, cache=True)
        other = tb.add_table(1, self.geom, 512, req_id=0x0311)
        sizes = [64, 1, 24, 216, 0, 217]
        entries = [insert(tb, image, key, size) for key, size in zip(keys, sizes)]
        wide = insert(tb, image, keys[6], 64, lines=5)
        plain = insert(tb, other, keys[7], 64)
        await tb.configure()
        check(await tb.read_reg(k.REG_CACHE_CAP) == CAP_VALUE, "CACHE_CAP")
        ctrl = await tb.read_reg(table_register(k, 0, "CTRL"))
        check(ctrl >> k.TBL_CTRL_CACHE & 1, f"TBL_CTRL {ctrl:#x} lost the cache bit")
        check(not await tb.read_reg(table_register(k, 1, "CTRL")) >> k.TBL_CTRL_CACHE & 1, "cache bit of table 1")

        # Hits, then the request counters
        before = await tb.read_stats(["STAT_GET_REQUESTS", "STAT_RESP_OK"])
        first = len(tb.fabric.sent)
        for entry in entries[:4]:
            await fill_and_hit(tb, entry.key, what=f"{len(expect_current(tb, entry.key)['value'])}-byte value")
        version_reads = [tlp for tlp in reads_since(tb, first) if tlp.len_dw == 1]
        check(all(tlp.first_be == 0xF and tlp.last_be == 0 and tlp.req_id == 0x0200 for tlp in version_reads),
              "version read format")
        after = await tb.read_stats(["STAT_GET_REQUESTS", "STAT_RESP_OK"])
        check(all(after[name] - before[name] == 8 for name in after), f"GET counters {before} to {after}")

        # Never cached
        for entry, what in ((entries[4], "empty value"), (entries[5], "217-byte value"), (wide, "5-line slot")):
            for _ in range(2):
                _, kinds, counted = await lone_get(tb, entry.key, expect=expect_current(tb, entry.key))
                check(kinds[0] == "bucket" and kinds[-1] == "version" and counted == NOTHING,
                      f"{what}: reads {kinds}, cache counters rose by {counted}; expected an ordinary GET "
                      f"and no fill")
        for _ in range(2):
            _, kinds, counted = await lone_get(tb, plain.key, 1, expect=expect_current(tb, plain.key, 1))
            check_path("table without the cache bit", kinds, MISS, counted, NOTHING)


@pyuvm.test()
class CacheStaleHost(CacheBase):
    """Stale copies after a host write, a host move and a host unlink: one version read, then the bucket read
    at once, and the answer the bucket leads to."""

    async def scenario(self, tb):
        k = tb.k
        keys = cache_keys(3)
        image, entries = await self.cache_table(tb, keys, registers={})
        stats = SeqlockStats()
        for entry in entries:
            await fill_and_hit(tb, entry.key)

        # Host write
        host_rewrite(tb, entries[0], random_bytes(tb.rng, 64))
        _, kinds, counted = await lone_get(tb, keys[0], expect=expect_current(tb, keys[0]))
        check_path("after a host write", kinds, STALE, counted, STALE_FILLED)

        # Host move to a new object
        done = run_host(tb, host_move(tb.host.mem, image, entries[1], tb.rng, 50, stats, lambda: 1 << 24))
        await tb.wait_for(lambda: done["done"], 5000, "host move")
        check(stats.moves == 1, "the host move was skipped")
        mark = len(tb.fabric.sent)
        _, kinds, counted = await lone_get(tb, keys[1], expect=expect_current(tb, keys[1]))
        check_path("after a host move", kinds, STALE, counted, STALE_FILLED)
        check(reads_since(tb, mark)[0].addr == entries[1].addr, "the version read is not at the cached address")

        # Host unlink
        done = run_host(tb, host_delete(tb.host.mem, image, entries[2], tb.rng, 50, stats, lambda: 1 << 24))
        await tb.wait_for(lambda: done["done"], 5000, "host delete")
        _, kinds, counted = await lone_get(tb, keys[2], expect={"status": k.ST_NOT_FOUND})
        check_path("after a host unlink", kinds, ["version", "bucket"], counted,
                   {"CACHE_HITS": 0, "CACHE_STALE": 1, "CACHE_FILLS": 0})


@pyuvm.test()
class CacheDr24DeletedReused(CacheBase):
    """DR-24 with a small LIFETIME: K at A with version 0 is cached, the host deletes K and after LIFETIME
    reuses A for key Q with version 0. A GET of K must not return K's old value; the copy's re-check finds
    the fill older than LIFETIME, so no version read is sent."""

    lifetime = 30000

    async def scenario(self, tb):
        k = tb.k
        key, reused = cache_keys(2)
        image = tb.add_table(0, self.geom, 512, cache=True)
        entry = insert(tb, image, key, 64, version=0)
        await tb.configure(LIFETIME=self.lifetime)
        await fill_and_hit(tb, key)
        stats = SeqlockStats()
        done = run_host(tb, host_delete(tb.host.mem, image, entry, tb.rng, 50, stats, lambda: self.lifetime))
        await tb.wait_for(lambda: done["done"], 5000, "host delete")
        await tb.cycles(self.lifetime + 200)

        # Reuse the memory for another key at version 0
        placed = image.place(reused, random_bytes(tb.rng, 64), 0, addr=entry.addr, source="writer")
        image.link(placed, source="writer")
        check(tb.host.mem.load32(entry.addr) == 0, "reused object not at version 0")
        _, kinds, counted = await lone_get(tb, key, expect={"status": k.ST_NOT_FOUND})
        check_path("GET of the deleted key", kinds, ["bucket"], counted,
                   {"CACHE_HITS": 0, "CACHE_STALE": 1, "CACHE_FILLS": 0})
        await fill_and_hit(tb, reused, what="the key that reuses the memory")


@pyuvm.test()
class CacheHashCollision(CacheBase):
    """Two keys with one CRC-32C share a cache entry. Each turns the other's copy stale by the key check,
    without a version read, even with every version read of the other's object failing and ERROR_BUDGET 0."""

    async def scenario(self, tb):
        first = make_key(40)
        twin = colliding_key(first, self.geom, random.Random(5), same_full_hash=True)
        check(key_hash(first) == key_hash(twin) and first != twin, "no collision")
        image = tb.add_table(0, self.geom, 512, cache=True)
        twin_entry = insert(tb, image, twin)
        first_entry = insert(tb, image, first)
        await tb.configure(**recovery_config(tb, timeout=1500, ERROR_BUDGET=0))
        self.logger.info("keys %r and %r share hash %#010x", first, twin, key_hash(first))

        _, kinds, counted = await lone_get(tb, first, expect=expect_current(tb, first))
        check_path("first key, twin ahead in the bucket", kinds, ["bucket", "object", "object", "version"], counted,
                   FILLED)
        fault = tb.fabric.add_fault(ReadFault("version", persistent=True, where=(first_entry.addr,
                                                                                  first_entry.addr + LINE)))
        _, kinds, counted = await lone_get(tb, twin, expect=expect_current(tb, twin))
        check_path("twin on the first key's copy", kinds, MISS, counted, STALE_FILLED)
        check(not fault.hits, "a version read of the first key's object was sent for the twin")
        fault.active = False
        _, kinds, counted = await lone_get(tb, first, expect=expect_current(tb, first))
        check_path("first key on the twin's copy", kinds, ["bucket", "object", "object", "version"], counted,
                   STALE_FILLED)
        _, kinds, counted = await lone_get(tb, first, expect=expect_current(tb, first))
        check_path("first key again", kinds, HIT, counted, HITTING)
        check(twin_entry.addr != first_entry.addr, "one object")
        await tb.check_errors()


@pyuvm.test()
class CacheDr23ReadFails(CacheBase):
    """DR-23: the version read of a cached attempt fails by status or by timeout. The attempt is stale, is
    charged one error restart and goes on to the bucket read at once; with ERROR_BUDGET 0 the GET answers
    ERROR with no further read, and with ERROR_BUDGET 1 a failed bucket read after it answers ERROR. The same
    with a collision sends no version read at all. Counters, error log and MSI against the error model."""

    async def scenario(self, tb):
        k = tb.k
        keys = cache_keys(5)
        twin = colliding_key(keys[4], self.geom, random.Random(7), same_full_hash=True)
        image = tb.add_table(0, self.geom, 512, cache=True)
        entries = [insert(tb, image, key) for key in keys]
        insert(tb, image, twin)
        await tb.configure(**recovery_config(tb, timeout=1500, backoff=2048))
        for key in keys:
            await fill_and_hit(tb, key)

        def version_fault(entry, **options):
            return tb.fabric.add_fault(ReadFault("version", where=(entry.addr, entry.addr + LINE), **options))

        # Error status, then timeout, each with a restart left
        for entry, options in ((entries[0], {}), (entries[1], {"fault": "timeout"})):
            fault = version_fault(entry, **options)
            mark = len(tb.fabric.sent)
            _, kinds, counted = await lone_get(tb, entry.key, expect=expect_current(tb, entry.key))
            check_path(f"cached version read failing by {options or 'status'}", kinds, STALE, counted,
                       STALE_FILLED)
            check(fault.hits, "fault not placed")
            failure = tb.fabric.failures[-1]
            bucket = reads_since(tb, mark)[1]
            check(bucket.time - failure.detected < 600,
                  f"bucket read {bucket.time - failure.detected} cycles after the failure, not at once")

        # No error restart left
        await tb.write_reg(k.REG_ERROR_BUDGET, 0)
        version_fault(entries[2])
        _, kinds, counted = await lone_get(tb, entries[2].key, expect={"status": k.ST_ERROR})
        check_path("ERROR_BUDGET 0", kinds, ["version"], counted, {"CACHE_STALE": 1, "CACHE_HITS": 0})

        # One restart, spent on the cached attempt
        await tb.write_reg(k.REG_ERROR_BUDGET, 1)
        version_fault(entries[3])
        tb.fabric.add_fault(ReadFault("bucket", where=(entries[3].bucket_addr, entries[3].bucket_addr + LINE)))
        _, kinds, counted = await lone_get(tb, entries[3].key, expect={"status": k.ST_ERROR})
        check_path("ERROR_BUDGET 1", kinds, ["version", "bucket"], counted, {"CACHE_STALE": 1, "CACHE_HITS": 0})

        # Collision: the twin's copy fails the key check, and the failing version reads are never sent
        await tb.write_reg(k.REG_ERROR_BUDGET, 0)
        fault = version_fault(entries[4], persistent=True)
        _, kinds, counted = await lone_get(tb, twin, expect=expect_current(tb, twin))
        check(kinds[0] == "bucket" and counted["CACHE_STALE"] == 1 and not fault.hits,
              f"twin of a cached key: reads {kinds}, counters {counted}, {len(fault.hits)} failed version reads")
        fault.active = False
        await tb.check_errors()


@pyuvm.test()
class CacheDr21EmptyValue(CacheBase):
    """DR-21: K's 16-byte value X is cached; the host replaces K by an object with an empty value and the
    cached version. Each GET of K turns stale and answers the empty value, and no fill is started. Then a
    4-line slot holding a 64-byte value is filled over an entry that held a 4-line value, and hits."""

    async def scenario(self, tb):
        k = tb.k
        key, wide = cache_keys(2)
        narrow = index_mate(wide, 5000)
        image = tb.add_table(0, self.geom, 512, cache=True)
        old = insert(tb, image, key, 16)
        insert(tb, image, wide, 216)
        insert(tb, image, narrow, 64, lines=4)
        await tb.configure()
        await fill_and_hit(tb, key)

        # Replace K under the old object's lock by an empty value with the cached version
        mem = tb.host.mem
        version = mem.load32(old.addr)
        mem.cas32(old.addr, version, version + 1, source="writer")
        slot = image.slot_of(old)
        empty = image.place(key, b"", version, source="writer")
        image.link(empty, source="writer")
        mem.store(old.bucket_addr + 8 * slot, bytes(8), source="writer")
        mem.store(old.addr + 5, bytes([mem.load(old.addr + 5, 1)[0] & ~1]), source="writer")
        mem.store32(old.addr, version + 2, source="writer")
        image.retire(old, 1 << 24, "move")
        for _ in range(2):
            _, kinds, counted = await lone_get(tb, key, expect={"status": k.ST_OK, "value_len": 0,
                                                                "version": version})
            check_path("GET of the empty value", kinds, STALE, counted,
                       {"CACHE_HITS": 0, "CACHE_STALE": 1, "CACHE_FILLS": 0, "CACHE_FILL_DROPS": 0})

        # Two lines copied from a 4-line slot, over an entry that held four
        await fill_and_hit(tb, wide, what="4-line value")
        await fill_and_hit(tb, narrow, what="2-line value in a 4-line slot")


# flushes

FLUSH_CAUSES = ("CACHE", "ENABLE", "BASE_LO", "BASE_HI", "GEOMETRY", "REQ_ID", "LIFETIME")


class FlushBase(CacheBase):
    async def flush(self, tb, cause):
        k = tb.k
        cfg = tb.cfg.engine.tables[0]
        ctrl = ((cfg.enable << k.TBL_CTRL_ENABLE) | (cfg.put << k.TBL_CTRL_PUT) | (cfg.ido << k.TBL_CTRL_IDO)
                | (cfg.delete << k.TBL_CTRL_DELETE) | (1 << k.TBL_CTRL_CACHE))
        if cause == "CACHE":
            await tb.write_reg(table_register(k, 0, "CTRL"), ctrl & ~(1 << k.TBL_CTRL_CACHE))
            await tb.write_reg(table_register(k, 0, "CTRL"), ctrl)
        elif cause == "ENABLE":
            await tb.write_reg(table_register(k, 0, "CTRL"), ctrl & ~(1 << k.TBL_CTRL_ENABLE))
            await tb.write_reg(table_register(k, 0, "CTRL"), ctrl)
        elif cause == "LIFETIME":
            await tb.write_reg(k.REG_LIFETIME, k.LIFETIME_RESET)
        else:
            value = {"BASE_LO": cfg.base & 0xFFFFFFFF, "BASE_HI": cfg.base >> 32, "GEOMETRY": cfg.geom,
                     "REQ_ID": cfg.req_id}[cause]
            await tb.write_reg(table_register(k, 0, cause), value)

        # Read back, so the write has reached the engine
        await tb.read_reg(k.REG_LIFETIME)


@pyuvm.test()
class CacheFlushCauses(FlushBase):
    """Each flush (cache bit cleared, table disabled, BASE_LO, BASE_HI, GEOMETRY, REQ_ID, LIFETIME) written
    while a fill is in flight: the fill is dropped, the filled entry of the table is gone and the next GET of
    either key misses. An entry of another table survives every flush but LIFETIME."""

    async def scenario(self, tb):
        keys = cache_keys(2 * len(FLUSH_CAUSES) + 1)
        image = tb.add_table(0, self.geom, 512, cache=True)
        other = tb.add_table(1, self.geom, 512, req_id=0x0311, cache=True)
        entries = [insert(tb, image, key) for key in keys[:-1]]
        kept = insert(tb, other, keys[-1])
        await tb.configure()
        await fill_and_hit(tb, kept.key, 1)
        for index, cause in enumerate(FLUSH_CAUSES):
            filled, flying = entries[2 * index], entries[2 * index + 1]
            await fill_and_hit(tb, filled.key, what=cause)

            # Flush while the other key's GET has its reads in flight
            before = await cache_counts(tb)
            delay_reads(tb, lambda tlp, now, bucket=flying.bucket_addr: tlp.addr == bucket, 600)
            record = get(tb, flying.key, expect=expect_current(tb, flying.key))
            await tb.wait_for(lambda: record.accepted is not None, 2000, "GET admitted")
            await tb.cycles(100)
            await self.flush(tb, cause)
            check(record.response is None, f"{cause}: the GET was answered before the flush")
            await tb.drain()
            tb.fabric.read_hooks.clear()
            counted = rise(await cache_counts(tb), before)
            check(counted == {"CACHE_HITS": 0, "CACHE_STALE": 0, "CACHE_FILLS": 0, "CACHE_FILL_DROPS": 1},
                  f"{cause}: fill in flight at the flush, counters rose by {counted}")
            for entry in (filled, flying):
                _, kinds, counted = await lone_get(tb, entry.key, expect=expect_current(tb, entry.key))
                check_path(f"{cause}: GET after the flush", kinds, MISS, counted, FILLED)
            _, kinds, counted = await lone_get(tb, kept.key, 1, expect=expect_current(tb, kept.key, 1))
            if cause == "LIFETIME":
                check_path("other table after LIFETIME", kinds, MISS, counted, FILLED)
            else:
                check_path(f"other table after {cause}", kinds, HIT, counted, HITTING)


@pyuvm.test()
class CacheDr25LifetimeDuringFill(FlushBase):
    """DR-25: LIFETIME written after a GET's version re-read has left, so its fill is in flight: the fill is
    dropped, the next GET of the key is not answered from the cache, and the one after it hits."""

    async def scenario(self, tb):
        k = tb.k
        (key,) = cache_keys(1)
        _, (entry,) = await self.cache_table(tb, [key], registers={})
        before = await cache_counts(tb)
        sent = delay_reads(tb, lambda tlp, now: tlp.len_dw == 1 and tlp.addr == entry.addr, 200)
        record = get(tb, key, expect=expect_current(tb, key))
        await tb.wait_for(lambda: sent, 3000, "version re-read sent")
        await tb.write_reg(k.REG_LIFETIME, k.LIFETIME_RESET)
        await tb.drain()
        tb.fabric.read_hooks.clear()
        counted = rise(await cache_counts(tb), before)
        check(record.response.status == k.ST_OK and counted["CACHE_FILLS"] == 0 and counted["CACHE_FILL_DROPS"] == 1,
              f"fill across a LIFETIME write: counters rose by {counted}")
        _, kinds, counted = await lone_get(tb, key, expect=expect_current(tb, key))
        check_path("GET after the LIFETIME write", kinds, MISS, counted, FILLED)
        _, kinds, counted = await lone_get(tb, key, expect=expect_current(tb, key))
        check_path("GET after the refill", kinds, HIT, counted, HITTING)


# the lock record and the lifetime

@pyuvm.test()
class CacheDr22ReadOnlyLock(CacheBase):
    """DR-22: the entry holds (A, 10, X). GET G samples A under a host lock (9) with RETRY_BUDGET 1 and its
    object read completes late, so GET H, admitted while G is still optimistic, uses its hint. G takes its
    read-only lock with CAS 10 to 11 before H's version read, which returns 11. H answers X with version 12,
    and a conditional PUT with 12 is answered OK."""

    async def scenario(self, tb):
        k = tb.k
        (key,) = cache_keys(1)
        image = tb.add_table(0, self.geom, 512, cache=True)
        entry = insert(tb, image, key, 64, version=8)
        await tb.configure(RETRY_BUDGET=1, LEASE=60000, BACKOFF_BASE=4096, BACKOFF_MAX=0)
        value = expect_current(tb, key)["value"]
        mem = tb.host.mem

        # The host holds the lock at 9 while G reads line 0, then releases 10 with the same value
        mem.cas32(entry.addr, 8, 9, source="writer")
        gate = {"g": None, "h": None}

        # G's line 0 comes at once and its second line 4,000 cycles later; H's version read is held back

        def hook(tlp, now):
            if tlp.ttype != MRD or not entry.addr <= tlp.addr < entry.addr + LINE * entry.lines:
                return None
            if tlp.len_dw > 1 and gate["g"] is None:
                gate["g"] = now
                return {"cuts": [64], "piece_delay": 4000}
            if tlp.len_dw == 1 and gate["h"] == "armed":
                gate["h"] = now
                return {"delay": 2500}
            return None
        tb.fabric.add_read_hook(hook)
        g = get(tb, key, expect={"status": k.ST_OK, "value": value, "version": 12})
        await tb.wait_for(lambda: gate["g"] is not None, 3000, "G's object read")
        await tb.cycles(450)
        mem.store32(entry.addr, 10, source="writer")
        image.note(key, "update", entry.addr)

        # F fills (A, 10, X), then H uses the hint while G is still optimistic
        filler = get(tb, key, expect={"status": k.ST_OK, "value": value, "version": 10})
        await tb.wait_for(lambda: filler.response is not None, 5000, "F answered")
        await tb.cycles(100)
        check(g.response is None, "G answered before H was sent")
        gate["h"] = "armed"
        h = get(tb, key, expect={"status": k.ST_OK, "value": value, "version": 12})
        mark = len(tb.fabric.sent)
        await tb.wait_for(lambda: h.response is not None, 20000, "H answered")
        check(g.response is None or g.response.version == 12, "G answered before H")
        await tb.wait_for(lambda: g.response is not None, 20000, "G answered")
        conditional = tb.send(tb.request(OP_PUT, key, 0, random_bytes(tb.rng, 64), flags=FLAG_IF_VERSION,
                                         expected=h.response.version))
        conditional.expect = {"status": k.ST_OK, "version": 14}
        await tb.drain()
        self.logger.info("H answered version %d at %d, G %d at %d; H's version read held from %s",
                         h.response.version, h.answered, g.response.version, g.answered, gate["h"])
        counted = await cache_counts(tb)
        check(counted["CACHE_HITS"] == 1, f"H not answered from the cache: {counted}")
        buckets = [t for t in reads_since(tb, mark) if t.time < h.answered and t.addr == entry.bucket_addr]
        check(not buckets, f"H's window holds bucket reads at {[t.time for t in buckets]}")


@pyuvm.test()
class CacheDr26CachedAttemptLifetime(CacheBase):
    """DR-26: LIFETIME 8,000. A version read completing 8,000 cycles or more after the filling GET's admission
    is stale and the GET answers from its bucket read; one completing past the GET's own limit answers ERROR
    and counts LIFETIME_EXPIRED; one within both answers from the copy."""

    lifetime = 8000

    # The expired case holds its version read for 9,000 cycles, with nothing else open
    def config(self):
        cfg = super().config()
        cfg.progress_window = 2 * self.lifetime
        return cfg

    async def scenario(self, tb):
        k = tb.k
        keys = cache_keys(3)
        _, entries = await self.cache_table(tb, keys, registers={"LIFETIME": self.lifetime,
                                                                     "CPL_TIMEOUT": 20000})
        outcomes = []
        for entry, wait, delay, wanted in ((entries[0], 4000, 3500, "stale"), (entries[1], 200, 9000, "expired"),
                                           (entries[2], 200, 1500, "hit")):
            filler = get(tb, entry.key, expect=expect_current(tb, entry.key))
            await tb.drain()
            filled_at = filler.accepted
            await tb.cycles(wait)
            # Hold back the cached attempt's version read alone, so a stale GET's own re-read comes in time
            delayed = delay_reads(tb, lambda tlp, now, addr=entry.addr: tlp.len_dw == 1 and tlp.addr == addr, delay,
                                  limit=1)
            expect = {"status": k.ST_ERROR} if wanted == "expired" else expect_current(tb, entry.key)
            before = await cache_counts(tb, CACHE_COUNTERS + ("LIFETIME_EXPIRED",))
            mark = len(tb.fabric.sent)
            record = get(tb, entry.key, expect=expect)
            await tb.drain()
            tb.fabric.read_hooks.clear()
            counted = rise(await cache_counts(tb, CACHE_COUNTERS + ("LIFETIME_EXPIRED",)), before)
            kinds = port_reads(tb, mark)
            check(len(delayed) == 1 and delayed[0][1] is reads_since(tb, mark)[0],
                  f"{wanted}: the delay did not hold back the cached attempt's version read")
            returned = reads_since(tb, mark)[0].time + delay + 400
            self.logger.info("%s: version read back about %d cycles after the fill's admission, answered %d "
                             "cycles after its own", wanted, returned - filled_at, record.answered - record.accepted)
            if wanted == "stale":
                check_path("fill older than LIFETIME", kinds, STALE, counted,
                           {"CACHE_HITS": 0, "CACHE_STALE": 1, "LIFETIME_EXPIRED": 0})
            elif wanted == "expired":
                check(kinds == ["version"] and counted["LIFETIME_EXPIRED"] == 1 and counted["CACHE_HITS"] == 0,
                      f"GET past its limit: reads {kinds}, counters {counted}")
            else:
                check_path("within both limits", kinds, HIT, counted, {"CACHE_HITS": 1, "LIFETIME_EXPIRED": 0})
            outcomes.append(wanted)


# engine writers and batches

@pyuvm.test()
class CacheEngineWriters(CacheBase):
    """An engine PUT and DELETE of a cached key: a GET after the answer sees the new version and turns stale;
    a GET that waits behind the PUT reads its bucket when served and does not use its hint; a conditional PUT
    with the version of a hit is answered OK."""

    async def scenario(self, tb):
        k = tb.k
        keys = cache_keys(2)
        image = tb.add_table(0, self.geom, 512, cache=True, delete=True)
        entries = [insert(tb, image, key) for key in keys]
        await tb.configure()
        key = keys[0]
        await fill_and_hit(tb, key)

        # PUT, then a GET after its answer
        value = random_bytes(tb.rng, 64)
        record = put(tb, key, value, expect={"status": k.ST_OK})
        await tb.drain()
        _, kinds, counted = await lone_get(tb, key, expect={"status": k.ST_OK, "value": value,
                                                            "version": record.response.version})
        check_path("GET after an engine PUT", kinds, STALE, counted, STALE_FILLED)

        # A GET behind a PUT waits and does not use its hint
        delay_reads(tb, lambda tlp, now: tlp.addr == entries[0].bucket_addr, 300)
        before = await cache_counts(tb)
        mark = len(tb.fabric.sent)
        second = random_bytes(tb.rng, 64)
        writer = put(tb, key, second, expect={"status": k.ST_OK})
        waiter = get(tb, key, expect={"status": k.ST_OK, "value": second})
        await tb.drain()
        tb.fabric.read_hooks.clear()
        counted = rise(await cache_counts(tb), before)
        release = next(t for t in tb.fabric.sent[mark:] if t.ttype == MWR and t.len_dw == 1 and not t.ro)
        versions = [tlp for tlp in reads_since(tb, mark) if tlp.len_dw == 1 and tlp.time < release.time]
        check(counted["CACHE_HITS"] == 0 and counted["CACHE_STALE"] == 0 and not versions,
              f"GET behind a PUT: counters {counted}, version reads {versions}")
        check(waiter.response.version == writer.response.version, "waiter did not see the PUT")

        # The waiter's clean answer filled the entry: a hit, then a conditional PUT with its version
        hit_record, kinds, counted = await lone_get(tb, key, expect=expect_current(tb, key))
        check_path("GET after the waiter's fill", kinds, HIT, counted, HITTING)
        conditional = tb.send(tb.request(OP_PUT, key, 0, random_bytes(tb.rng, 64), flags=FLAG_IF_VERSION,
                                         expected=hit_record.response.version))
        conditional.expect = {"status": k.ST_OK, "version": (hit_record.response.version + 2) & 0xFFFFFFFF}
        await tb.drain()

        # DELETE, then a GET after its answer
        await fill_and_hit(tb, keys[1], what="before the DELETE")
        tb.send(tb.request(OP_DELETE, keys[1], 0)).expect = {"status": k.ST_OK}
        await tb.drain()
        _, kinds, counted = await lone_get(tb, keys[1], expect={"status": k.ST_NOT_FOUND})
        check_path("GET after an engine DELETE", kinds, ["version", "bucket"], counted,
                   {"CACHE_HITS": 0, "CACHE_STALE": 1, "CACHE_FILLS": 0})


@pyuvm.test()
class CacheBatchHints(CacheBase):
    """MULTI_GET keys with hints inside groups. In one bucket a cached key takes no part in sharing: the group
    reads its bucket once for its leader, the hinted key sends only its version read, and BUCKET_SHARED counts
    the followers alone. A hinted key whose copy turns stale reads its own bucket, and a group of hinted keys
    alone has no leader and reads no bucket."""

    geom = 3

    async def scenario(self, tb):
        keys = bucket_mates(8, self.geom)
        image = tb.add_table(0, self.geom, 512, cache=True)
        entries = [insert(tb, image, key) for key in keys]
        bucket = entries[0].bucket_addr
        await tb.configure()
        cached, stale, also = keys[1], keys[4], keys[5]
        for key in (cached, stale, also):
            await fill_and_hit(tb, key)
        host_rewrite(tb, entries[4], random_bytes(tb.rng, 64))

        async def batch(keys, what):
            before = await tb.read_stats(["STAT_BUCKET_SHARED", "STAT_CACHE_HITS", "STAT_CACHE_STALE"])
            mark = len(tb.fabric.sent)
            records = multi_get(tb, keys, expect=[expect_current(tb, key) for key in keys])
            await tb.drain()
            report_model(tb)
            after = await tb.read_stats(["STAT_BUCKET_SHARED", "STAT_CACHE_HITS", "STAT_CACHE_STALE"])
            reads = reads_since(tb, mark)
            buckets = [t.time for t in reads if t.addr == bucket]
            self.logger.info("%s: bucket reads at %s, counters rose by %s", what, buckets,
                             {name: after[name] - before[name] for name in after})
            return records, len(buckets), {name[5:]: after[name] - before[name] for name in after}, reads

        # Leader, hinted key, two followers
        _, buckets, counted, reads = await batch([keys[0], cached, keys[2], keys[3]], "hit inside a group")
        check(buckets == 1 and counted == {"BUCKET_SHARED": 2, "CACHE_HITS": 1, "CACHE_STALE": 0},
              f"group with a hit: {buckets} bucket reads, counters {counted}")
        check(not [t for t in reads if t.addr == entries[1].addr and t.len_dw > 1], "the hinted key read its object")

        # A hinted key whose copy turns stale reads its own bucket
        _, buckets, counted, _ = await batch([keys[6], stale, keys[7]], "stale inside a group")
        check(buckets == 2 and counted == {"BUCKET_SHARED": 1, "CACHE_HITS": 0, "CACHE_STALE": 1},
              f"group with a stale key: {buckets} bucket reads, counters {counted}")

        # Hinted keys alone
        _, buckets, counted, _ = await batch([cached, also], "hinted keys alone")
        check(buckets == 0 and counted == {"BUCKET_SHARED": 0, "CACHE_HITS": 2, "CACHE_STALE": 0},
              f"group of hinted keys: {buckets} bucket reads, counters {counted}")


# races between copies, fills and replacements

class CacheWatch:
    """Cycles of the admissions, the cache hints and the first line of every fill, from the engine's own
    interfaces."""

    def __init__(self, tb):
        top = cocotb.top.u_top
        try:
            self.admit = top.admit_bus.admit_valid
            self.hint = top.hint_bus.valid
            self.fill_valid = top.fill_bus.valid
            self.fill_first = top.fill_bus.first
            int(self.hint.value)
        except (AttributeError, ValueError) as error:
            raise AssertionError(f"cache interfaces not visible in the simulation: {error}") from error
        self.admissions, self.hints, self.fills = [], [], []
        tb.cycle_hooks.append(self.sample)

    def sample(self, now):
        if int(self.admit.value):
            self.admissions.append(now)
        if int(self.hint.value):
            self.hints.append(now)
        if int(self.fill_valid.value) and int(self.fill_first.value):
            self.fills.append(now)

    def since(self, cycle):
        return tuple([t for t in events if t >= cycle] for events in (self.admissions, self.hints, self.fills))


@pyuvm.test()
class CacheReplacementRace(CacheBase):
    """A GET of A, whose entry is valid, is admitted at 76 offsets around the answer of a GET of B that fills
    the same entry. Each GET of A hits when its copy ran before the fill, turns stale when the fill replaced
    the entry between its hint and its copy, or misses when the fill began before its admission, and always
    answers A's value. The sweep must show all three."""

    def config(self):
        cfg = super().config()
        cfg.mac_rx_gap = 0.0
        cfg.mac_tx_ready = 1.0
        cfg.fabric.read_jitter = 0
        cfg.fabric.split_probability = 1.0
        return cfg

    async def scenario(self, tb):
        (key,) = cache_keys(1)
        mate = index_mate(key, 5000)
        image = tb.add_table(0, self.geom, 512, cache=True)
        insert(tb, image, key)
        insert(tb, image, mate)
        await tb.configure()
        watch = CacheWatch(tb)

        # Time a GET of B from its first beat to its answer
        record, _, _ = await lone_get(tb, mate, expect=expect_current(tb, mate))
        span = record.first_response_beat - record.accepted
        outcomes, margins = {}, {}
        for offset in range(-70, 6):
            await lone_get(tb, key, expect=expect_current(tb, key))
            before = await cache_counts(tb)
            start = tb.now + 20
            get(tb, mate, expect=expect_current(tb, mate), not_before=start)
            get(tb, key, expect=expect_current(tb, key), not_before=start + span + offset)
            await tb.drain()
            counted = rise(await cache_counts(tb), before)
            outcome = "hit" if counted["CACHE_HITS"] else "stale" if counted["CACHE_STALE"] else "miss"
            outcomes.setdefault(outcome, []).append(offset)
            check(counted["CACHE_HITS"] + counted["CACHE_STALE"] <= 1, f"offset {offset}: counters {counted}")

            # B is admitted first, only A can be hinted, and B's fill is the first one of the pair
            admissions, hints, fills = watch.since(start)
            check(len(admissions) == 2 and len(hints) <= 1 and fills,
                  f"offset {offset}: admissions at {admissions}, hints at {hints}, fills from {fills}")
            check(bool(hints) == (outcome != "miss"),
                  f"offset {offset}: {outcome} with hints at {hints}; a hinted GET must make its cached attempt")
            margin = fills[0] - admissions[1]
            margins.setdefault(outcome, []).append(margin)
            self.logger.info("offset %d: %s, B's fill began %d cycles after A's admission, hint %s", offset, outcome,
                             margin, f"{hints[0] - admissions[1]} cycles after it" if hints else "none")

            # The cache may take a line a cycle after the fill interface offers it, so a lookup in that cycle
            # can still find A; a later admission must not be hinted
            if hints:
                check(margin >= -1, f"offset {offset}: {outcome} of a GET admitted {-margin} cycles after B's fill "
                                    f"began")
            report_model(tb)
        self.logger.info("GET of A after B's answer by offset: %s", outcomes)
        self.logger.info("cycles from A's admission to the first line of B's fill: %s", margins)
        check(all(outcome in outcomes for outcome in ("hit", "stale", "miss")),
              f"the sweep did not cross the fill of B from hits through stale copies to misses: {outcomes}")


@pyuvm.test()
class CacheFillMeetsCopy(CacheBase):
    """A fill of B arrives while a copy of A, in the same entry, runs: at 32 offsets a GET of A that hits is
    admitted around B's answer. A fill that meets the pinned entry or the busy data port is dropped whole and
    counted in CACHE_FILL_DROPS, and the GET after it is consistent with the entry it left."""

    def config(self):
        cfg = super().config()
        cfg.mac_rx_gap = 0.0
        cfg.mac_tx_ready = 1.0
        cfg.fabric.read_jitter = 0
        cfg.fabric.split_probability = 1.0
        return cfg

    async def scenario(self, tb):
        (key,) = cache_keys(1)
        mate = index_mate(key, 5000)
        image = tb.add_table(0, self.geom, 512, cache=True)
        insert(tb, image, key, 216)
        insert(tb, image, mate, 216)
        await tb.configure()
        record, _, _ = await lone_get(tb, mate, expect=expect_current(tb, mate))
        span = record.first_response_beat - record.accepted
        hit_record, _, _ = await lone_get(tb, key, expect=expect_current(tb, key))
        _, _, _ = await lone_get(tb, key, expect=expect_current(tb, key))
        copy_span = hit_record.first_response_beat - hit_record.accepted
        outcomes = {}
        for offset in range(-40, 8, 2):
            # A is in the entry, so B misses and its fill lines come while A's copy may run
            before = await cache_counts(tb)
            start = tb.now + 20
            get(tb, mate, expect=expect_current(tb, mate), not_before=start)
            get(tb, key, expect=expect_current(tb, key), not_before=start + span + offset)
            await tb.drain()
            counted = rise(await cache_counts(tb), before)
            _, _, after = await lone_get(tb, key, expect=expect_current(tb, key))
            fate = "dropped" if counted["CACHE_FILL_DROPS"] else "committed" if counted["CACHE_FILLS"] else "none"
            outcomes.setdefault(fate, []).append(offset)
            if fate == "committed" and counted["CACHE_FILLS"] == 1:
                check(after["CACHE_HITS"] == 0, f"offset {offset}: A hit after B's fill replaced its entry")
            report_model(tb)
        self.logger.info("B's fill by offset of A's hit (copy span %d): %s", copy_span, outcomes)
        check("committed" in outcomes, f"no fill of B committed in the sweep: {outcomes}")


# resets and the cache bit under traffic

@pyuvm.test()
class CacheResets(CacheBase):
    """Reset a few cycles after a hinted GET is admitted (in its copy) and in the first beat of a filling
    GET's answer (in its fill). After each reset the first GET misses, fills, and the next one hits with the
    right value."""

    async def scenario(self, tb):
        keys = cache_keys(4)
        _, entries = await self.cache_table(tb, keys, registers={})
        for entry in entries[:2]:
            await fill_and_hit(tb, entry.key)

        # In a copy
        for wait in (2, 6):
            record = get(tb, keys[0])
            await tb.wait_for(lambda: record.sent is not None, 2000, "hinted GET received")
            await tb.cycles(wait)
            await tb.reset()
            tb.expect_no_response_for_lost()
            first = get(tb, keys[0], expect=expect_current(tb, keys[0]))
            await tb.configure()
            await tb.wait_for(lambda: first.response is not None, 5000, "first GET after reset")
            await tb.drain()
            counted = await cache_counts(tb)
            check(counted == FILLED, f"first GET after a reset in a copy: counters {counted}")
            _, kinds, counted = await lone_get(tb, keys[0], expect=expect_current(tb, keys[0]))
            check_path("second GET after a reset", kinds, HIT, counted, HITTING)

        # In a fill
        record = get(tb, keys[2])
        await tb.wait_for(lambda: record.accepted is not None, 2000, "filling GET received")
        await tb.wait_for(lambda: int(tb.dut.mac_tx_tvalid.value), 5000, "answer started")
        await tb.reset()
        tb.expect_no_response_for_lost()
        await tb.configure()
        for key in (keys[2], keys[0]):
            await fill_and_hit(tb, key, what="after a reset in a fill")


@pyuvm.test()
class CacheBitUnderTraffic(CacheBase):
    """GETs over 24 keys with the cache bit cleared and set again under traffic: while it is clear no GET
    admitted after the clear is answered from the cache, and after it is set the hits return."""

    async def scenario(self, tb):
        k = tb.k
        keys = cache_keys(24)
        await self.cache_table(tb, keys, registers={})
        cfg = tb.cfg.engine.tables[0]
        ctrl = (1 << k.TBL_CTRL_ENABLE) | (cfg.put << k.TBL_CTRL_PUT)
        records = []

        async def traffic(count):
            for _ in range(count):
                key = tb.rng.choice(keys)
                records.append(get(tb, key, expect=expect_current(tb, key)))
                await tb.cycles(tb.rng.randint(10, 60))
        await traffic(200)
        await tb.drain()
        warm = await cache_counts(tb)
        check(warm["CACHE_HITS"] > 50, f"too few hits before the clear: {warm}")

        runner = cocotb.start_soon(traffic(200))
        await tb.cycles(2000)
        await tb.write_reg(table_register(k, 0, "CTRL"), ctrl)
        await tb.read_reg(table_register(k, 0, "CTRL"))
        cleared = tb.now
        at_clear = await cache_counts(tb)
        open_then = [r for r in records if r.response is None]
        await runner
        await tb.drain()
        after = await cache_counts(tb)
        check(after["CACHE_HITS"] - at_clear["CACHE_HITS"] <= len(open_then),
              f"{after['CACHE_HITS'] - at_clear['CACHE_HITS']} hits after the clear at {cleared}, only "
              f"{len(open_then)} GETs were open then")
        await tb.write_reg(table_register(k, 0, "CTRL"), ctrl | 1 << k.TBL_CTRL_CACHE)
        await traffic(150)
        await tb.drain()
        final = await cache_counts(tb)
        check(final["CACHE_HITS"] - after["CACHE_HITS"] > 30, f"hits did not return: {after} to {final}")


# builds

@pyuvm.test()
class CacheInBuild(CacheBase):
    """Fill, hit, a stale copy after a host write and a flush in every build."""

    async def scenario(self, tb):
        keys = cache_keys(2)
        _, entries = await self.cache_table(tb, keys, registers={}, put=False)
        check(await tb.read_reg(tb.k.REG_CACHE_CAP) == CAP_VALUE, "CACHE_CAP")
        for key in keys:
            await fill_and_hit(tb, key)
        host_rewrite(tb, entries[0], random_bytes(tb.rng, 64))
        _, kinds, counted = await lone_get(tb, keys[0], expect=expect_current(tb, keys[0]))
        check_path("after a host write", kinds, STALE, counted, STALE_FILLED)
        await tb.write_reg(tb.k.REG_LIFETIME, tb.k.LIFETIME_RESET)
        await tb.read_reg(tb.k.REG_LIFETIME)
        _, kinds, counted = await lone_get(tb, keys[1], expect=expect_current(tb, keys[1]))
        check_path("after a flush", kinds, MISS, counted, FILLED)
