# Target measurements of the object cache

import random
import statistics

import pyuvm

from dv.common.hostmem import LINE
from dv.common.tlp import MRD
from dv.top.tb_base import check, expect_current, get
from dv.top.tb_cache import cache_keys, insert
from dv.top.tb_targets import (TargetBase, TargetBatchThroughput, TargetContentionPerGet, TargetLatencyDr9,
                               TargetThroughput)

HOT_KEYS = 64


class HotSetBase(TargetBase):
    """64 hot keys with their own cache entries, 16-byte keys and 64-byte values, all filled."""

    async def hot_set(self, tb):
        image = tb.add_table(0, 12, 4096, cache=True)
        keys = cache_keys(HOT_KEYS, geom=12)
        entries = [insert(tb, image, key, 64) for key in keys]
        original = tb.fabric.delivered

        def delivered(tlp, read, now):
            if read is not None:
                read.tlp.delivered = now
            original(tlp, read, now)
        tb.fabric.delivered = delivered
        await tb.configure()

        # Fill every entry, one GET at a time per key
        for index, entry in enumerate(entries):
            get(tb, entry.key, expect=expect_current(tb, entry.key), not_before=tb.now + 20 + 26 * index)
        await tb.drain(40000)
        fills = await tb.read_stat(tb.k.STAT_CACHE_FILLS)
        check(fills == HOT_KEYS, f"{fills} fills for the {HOT_KEYS} hot keys")
        return image, entries

    def order(self, entries, count):
        """Each key once per round, in a shuffled order, so one key's GETs are a round apart."""
        rng = random.Random(self.seed)
        picks = []
        while len(picks) < count:
            round_ = list(entries)
            rng.shuffle(round_)
            picks += round_
        return picks[:count]


def hit_latencies(tb, records, mark):
    """Engine latency of each hit beyond its one round trip, and the problems found: a GET not answered OK,
    a GET not given exactly one version read of its object within its time, or any other read since mark."""
    image = tb.tables[0]
    table_end = image.base + (LINE << image.geom)
    objects = {image.entries[record.request.key].addr for record in records}
    versions, problems = {}, []
    for tlp in tb.fabric.sent[mark:]:
        if tlp.ttype != MRD:
            continue
        if tlp.addr in objects and tlp.len_dw == 1:
            versions.setdefault(tlp.addr, []).append(tlp)
        else:
            kind = "bucket" if image.base <= tlp.addr < table_end else "object"
            problems.append((None, f"{kind} read at {tlp.addr:#x}, cycle {tlp.time}"))

    # A hit sends one version read, so the n-th read of an object is the n-th GET of its key to be accepted
    by_object = {}
    for record in sorted(records, key=lambda r: r.accepted if r.accepted is not None else float("inf")):
        by_object.setdefault(image.entries[record.request.key].addr, []).append(record)
    results = []
    for addr, gets in by_object.items():
        reads = versions.get(addr, [])
        if len(reads) != len(gets):
            problems.append((None, f"{len(reads)} version reads of {addr:#x} for {len(gets)} GETs"))
        for record, tlp in zip(gets, reads):
            request = record.request.request_id
            if record.response is None or record.response.status != tb.k.ST_OK:
                problems.append((request, "not answered OK"))
                continue
            window = (record.accepted, record.first_response_beat)
            if not window[0] <= tlp.time <= window[1] or getattr(tlp, "delivered", None) is None:
                problems.append((request, f"its version read at {tlp.time} lies outside {window} or never "
                                          f"completed"))
                continue
            results.append(window[1] - window[0] - (tlp.delivered - tlp.time))
    return results, problems


@pyuvm.test()
class TargetCacheHitLatency(HotSetBase):
    """Hit latency: one GET per 26 cycles over the filled hot set with no writers, each answered from the cache
    with one version read; engine latency beyond that round trip at most 120 cycles at the median and the
    99th percentile."""

    count = 2000

    async def scenario(self, tb):
        image, entries = await self.hot_set(tb)
        hits_before = await tb.read_stat(tb.k.STAT_CACHE_HITS)
        mark = len(tb.fabric.sent)
        start = tb.now + 20
        records = [get(tb, entry.key, expect=expect_current(tb, entry.key), not_before=start + 26 * index)
                   for index, entry in enumerate(self.order(entries, self.count))]

        # The MAC queue holds the GETs until their times, 52,000 cycles for the long run
        await tb.drain(26 * self.count + 40000)
        hits = await tb.read_stat(tb.k.STAT_CACHE_HITS) - hits_before
        latencies, problems = hit_latencies(tb, records, mark)
        check(not problems, f"{len(problems)} faults of the one version read per GET (request, fault): "
                            f"{problems[:8]}")
        check(len(latencies) == self.count, f"{len(latencies)} hit latencies for {self.count} GETs")
        check(hits == self.count, f"CACHE_HITS rose by {hits} for {self.count} GETs of filled keys")
        latencies.sort()
        median = statistics.median(latencies)
        p99 = latencies[int(0.99 * (len(latencies) - 1))]
        self.logger.info("TARGET cache hit latency (%s): median %.1f, 99th percentile %d cycles beyond one round "
                         "trip, target 120, %d hits", type(self).__name__, median, p99, len(latencies))
        check(median <= 120 and p99 <= 120, f"hit latency median {median} p99 {p99} misses the target of 120")


@pyuvm.test()
class TargetCacheHitLatencyShort(TargetCacheHitLatency):
    count = 400


@pyuvm.test()
class TargetCacheHitRate(HotSetBase):
    """Hit rate: the filled hot set sustains one GET every 8 cycles. GETs are offered at that rate, and the
    slower of the accept and answer rates after the first 150 must be within one cycle over the window."""

    count = 1200

    async def scenario(self, tb):
        image, entries = await self.hot_set(tb)
        hits_before = await tb.read_stat(tb.k.STAT_CACHE_HITS)
        start = tb.now + 20
        records = [get(tb, entry.key, expect=expect_current(tb, entry.key), not_before=start + 8 * index)
                   for index, entry in enumerate(self.order(entries, self.count))]
        await tb.drain(40000)
        hits = await tb.read_stat(tb.k.STAT_CACHE_HITS) - hits_before
        accepted = sorted(r.accepted for r in records)
        answered = sorted(r.answered for r in records)
        skip = 150
        intervals = len(records) - 1 - skip
        inject = (accepted[-1] - accepted[skip]) / intervals
        respond = (answered[-1] - answered[skip]) / intervals
        resolution = 1 / intervals
        self.logger.info("TARGET cache hit rate (%s): %.3f cycles per GET accepted, %.3f answered, target 8.0 with "
                         "a resolution of %.4f, %d of %d GETs answered from the cache", type(self).__name__, inject,
                         respond, resolution, hits, len(records))
        check(hits == self.count, f"CACHE_HITS rose by {hits} for {self.count} GETs of filled keys")
        check(max(inject, respond) <= 8.0 + resolution,
              f"hit rate {max(inject, respond):.3f} cycles per GET misses the target of 8")


@pyuvm.test()
class TargetThroughputCache(TargetThroughput):
    """Target 1 of release 1.2 with the cache enabled on the table."""

    cache = True


@pyuvm.test()
class TargetBatchThroughputCache(TargetBatchThroughput):
    """Target 1 of release 1.2 with batches of eight keys and the cache enabled on the table."""

    cache = True


@pyuvm.test()
class TargetLatencyCache(TargetLatencyDr9):
    """Target 2 of release 1.2 with the cache enabled on the table; every key is read once, so every GET
    misses and fills."""

    cache = True


class TargetCacheContention(TargetContentionPerGet):
    """The contention target per GET with the cache enabled: no GET beyond one cached attempt, the retry
    budget and one locked path, and at most 3% of GETs on the locked path."""

    cache = True


@pyuvm.test()
class TargetCacheContentionShort(TargetCacheContention):
    seed = 64
    count = 1500


@pyuvm.test()
class TargetCacheContentionSeed1(TargetCacheContention):
    seed = 65


@pyuvm.test()
class TargetCacheContentionSeed2(TargetCacheContention):
    seed = 66
