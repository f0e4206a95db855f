# Target measurements of the object cache

import random
import statistics

import pyuvm

from dv.common.tlp import MRD
from dv.top.tb_base import check, expect_current, get
from dv.top.tb_cache import cache_keys, insert
from dv.top.tb_targets import TargetBase, TargetContentionPerGet, TargetLatencyDr9, TargetThroughput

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


def hit_latencies(tb, records, entries):
    """Engine latency of each hit beyond its one round trip, and the GETs not matched to exactly one version
    read of their object and nothing else."""
    reads = [tlp for tlp in tb.fabric.sent if tlp.ttype == MRD]
    by_object = {}
    for tlp in reads:
        by_object.setdefault(tlp.addr, []).append(tlp)
    results, unmatched = [], []
    for record in records:
        entry = tb.tables[0].entries[record.request.key]
        window = (record.accepted, record.first_response_beat)
        if record.response is None or record.response.status != tb.k.ST_OK:
            unmatched.append((record.request.request_id, "not answered OK"))
            continue
        own = [t for t in by_object.get(entry.addr, []) if window[0] <= t.time <= window[1]]
        bucket = [t for t in by_object.get(entry.bucket_addr, []) if window[0] <= t.time <= window[1]]
        if len(own) != 1 or own[0].len_dw != 1 or bucket or not getattr(own[0], "delivered", None):
            unmatched.append((record.request.request_id, f"{len(own)} object and {len(bucket)} bucket reads"))
            continue
        results.append(window[1] - window[0] - (own[0].delivered - own[0].time))
    return results, unmatched


@pyuvm.test()
class TargetCacheHitLatency(HotSetBase):
    """Hit latency: one GET per 26 cycles over the filled hot set with no writers, each answered from the cache
    with one version read; engine latency beyond that round trip at most 120 cycles at the median and the
    99th percentile."""

    count = 2000

    async def scenario(self, tb):
        image, entries = await self.hot_set(tb)
        hits_before = await tb.read_stat(tb.k.STAT_CACHE_HITS)
        start = tb.now + 20
        records = [get(tb, entry.key, expect=expect_current(tb, entry.key), not_before=start + 26 * index)
                   for index, entry in enumerate(self.order(entries, self.count))]
        await tb.drain(40000)
        hits = await tb.read_stat(tb.k.STAT_CACHE_HITS) - hits_before
        latencies, unmatched = hit_latencies(tb, records, entries)
        check(not unmatched, f"{len(unmatched)} GETs not answered by one version read alone (request, reason): "
                             f"{unmatched[:8]}")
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
