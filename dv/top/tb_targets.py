# Top-level target measurements

import random
import statistics

import cocotb
import pyuvm

from dv.common import pkg
from dv.common.frames import BATCH_MAX
from dv.common.tlp import CAS, MRD, MWR
from dv.common.writers import Zipf, poisson_writers
from dv.model.attempts import (AttemptTracer, failure_bound, judge_gets, locked_sessions, match_sessions,
                               odd_intervals, read_context_records)
from dv.top.tb_base import (UkvBase, check, distinct_buckets, expect_current, get, multi_get, populate,
                            random_bytes)


def half_load_latencies(tb, records):
    """Engine latency of each GET beyond its three host round trips, and the GETs not matched to exactly
    three reads."""
    sent = {}
    for tlp in tb.fabric.sent:
        if tlp.ttype == MRD:
            sent.setdefault(tlp.addr, []).append(tlp)

    # Give each GET of a bucket its own bucket read, in order of arrival
    by_bucket = {}
    for record in records:
        by_bucket.setdefault(tb.tables[0].entries[record.request.key].bucket_addr, []).append(record)
    bucket_read = {}
    for bucket, group in by_bucket.items():
        reads = sorted(sent.get(bucket, []), key=lambda tlp: tlp.time)
        if len(reads) == len(group):
            for record, tlp in zip(sorted(group, key=lambda r: r.accepted), reads):
                bucket_read[record.request.request_id] = tlp

    results, unmatched = [], []
    for record in records:
        ident = record.request.request_id
        response = record.response
        if response is None or response.status != tb.k.ST_OK:
            unmatched.append((ident, "not answered OK"))
            continue
        entry = tb.tables[0].entries[record.request.key]
        window = (record.accepted, record.first_response_beat)
        reads = [bucket_read[ident]] if ident in bucket_read else []
        reads += sent.get(entry.addr, [])
        inside = [tlp for tlp in reads if window[0] <= tlp.time <= window[1] and getattr(tlp, "delivered", None)]
        if len(inside) != 3 or len(reads) != 3:
            unmatched.append((ident, f"{len(inside)} of {len(reads)} reads in its window"))
            continue
        results.append(window[1] - window[0] - sum(tlp.delivered - tlp.time for tlp in inside))
    return results, unmatched


class TargetBase(UkvBase):
    def config(self):
        cfg = super().config()
        cfg.mac_rx_gap = 0.0
        cfg.mac_tx_ready = 1.0
        cfg.pcie_tx_ready = 1.0
        cfg.pcie_rx_gap = 0.0
        cfg.fabric.read_jitter = 0
        cfg.fabric.credit_withhold_probability = 0.0
        cfg.fabric.credits = {"ph": 32, "pd": 512, "nph": 64, "npd": 64, "cplh": 16, "cpld": 64}
        return cfg


@pyuvm.test()
class TargetThroughput(TargetBase):
    """Target 1: one GET per 13 cycles, 16-byte keys, 64-byte values, uniform keys, 400-cycle host latency."""

    count = 900
    cache = False

    async def scenario(self, tb):
        k = tb.k
        image = tb.add_table(0, 12, 4096, cache=self.cache)
        entries = populate(tb, image, 2048)
        await tb.configure()
        # Offer every GET at once, so the MAC sends them back to back as fast as the engine takes them
        start = tb.now + 20
        records = []
        for index in range(self.count):
            entry = tb.rng.choice(entries)
            records.append(get(tb, entry.key, expect=expect_current(tb, entry.key), not_before=start))
        await tb.drain(40000)
        accepted = sorted(r.accepted for r in records)
        answered = sorted(r.answered for r in records)
        skip = 150
        intervals = len(records) - 1 - skip
        inject = (accepted[-1] - accepted[skip]) / intervals
        respond = (answered[-1] - answered[skip]) / intervals
        achieved = max(inject, respond)

        # Both ends of the window are whole cycles, so its span is known to one cycle
        resolution = 1 / intervals
        self.logger.info("TARGET throughput (%s): %.3f cycles per GET accepted, %.3f answered, "
                         "target 13.0 with a resolution of %.4f, %d GETs offered back to back", type(self).__name__,
                         inject, respond, resolution, len(records))
        check(achieved <= 13.0 + resolution, f"throughput {achieved:.3f} cycles per GET misses the target of 13")

        # With the cache the run must have used it, so the figure is not that of a table without it
        if self.cache:
            counted = await tb.read_stats(["STAT_CACHE_HITS", "STAT_CACHE_FILLS"])
            self.logger.info("cache counters of the run: %s", counted)
            check(counted["STAT_CACHE_FILLS"] > 0 and counted["STAT_CACHE_HITS"] > 0,
                  f"the cache was not used: {counted}")


@pyuvm.test()
class TargetLatencyDr9(TargetBase):
    """Target 2 and DR-9: latency beyond three round trips at half load, objects placed across the table."""

    count = 400
    cache = False

    async def scenario(self, tb):
        image = tb.add_table(0, 12, 4096, cache=self.cache)
        entries = populate(tb, image, 1024, value_len=64)
        deliveries = {}
        original = tb.fabric.delivered

        def delivered(tlp, read, now):
            if read is not None:
                read.tlp.delivered = now
            original(tlp, read, now)
        tb.fabric.delivered = delivered
        await tb.configure()
        start = tb.now + 20
        keys = tb.rng.sample(entries, self.count)
        records = [get(tb, entry.key, expect=expect_current(tb, entry.key), not_before=start + 26 * index)
                   for index, entry in enumerate(keys)]
        await tb.drain(40000)
        latencies, unmatched = half_load_latencies(tb, records)
        latencies.sort()
        del deliveries
        check(not unmatched, f"{len(unmatched)} GETs not matched to their three reads (request, reason): "
                             f"{unmatched[:8]}")
        median = statistics.median(latencies)
        p99 = latencies[int(0.99 * (len(latencies) - 1))]
        offsets = {entry.addr % 256 for entry in keys}
        self.logger.info("TARGET latency (%s): median %.1f, 99th percentile %d cycles beyond three "
                         "round trips, target 120, %d GETs, object offsets %s", type(self).__name__, median, p99,
                         len(latencies), sorted(offsets))
        check(offsets == {0, 64, 128}, f"objects not spread over every offset of their block: {offsets}")
        check(p99 <= 120 and median <= 120, f"latency median {median} p99 {p99} misses the target of 120")

        # Every key is read once, so with the cache each GET misses and its clean answer fills
        if self.cache:
            counted = await tb.read_stats(["STAT_CACHE_HITS", "STAT_CACHE_STALE", "STAT_CACHE_FILLS"])
            self.logger.info("cache counters of the run: %s", counted)
            check(counted == {"STAT_CACHE_HITS": 0, "STAT_CACHE_STALE": 0, "STAT_CACHE_FILLS": self.count},
                  f"cache counters {counted}, expected {self.count} fills and no cached attempt")


@pyuvm.test()
class TargetContentionDr8(TargetBase):
    """Target 3 and DR-8: Zipf 0.99 over 64 hot keys, host writes at one ninth of the GET rate."""

    count = 1200

    async def scenario(self, tb):
        k = tb.k
        image = tb.add_table(0, 10, 256)
        entries = populate(tb, image, 64)
        await tb.configure()
        zipf = Zipf(64, 0.99, random.Random(11))
        order = list(range(64))
        random.Random(12).shuffle(order)
        pick = lambda: entries[order[zipf.sample()]]
        stats = tb.new_writer_stats()
        start = tb.now + 20
        until = start + 13 * self.count
        tb.writers.spawn(poisson_writers(tb.writers, tb.host.mem, pick, tb.rng, (20, 200), 13 * 9,
                                         lambda e: random_bytes(tb.rng, 64), stats, until, lambda: tb.now), tb.now)
        records = [get(tb, pick().key, not_before=start + 13 * index) for index in range(self.count)]
        await tb.drain(60000)
        counted = await tb.read_stats(["STAT_GET_REQUESTS", "STAT_ATTEMPT_FAIL", "STAT_LOCKED_PATH",
                                       "STAT_RESP_BUSY", "STAT_CAS_ISSUED"])
        gets = counted["STAT_GET_REQUESTS"]
        share = counted["STAT_LOCKED_PATH"] / max(gets, 1)
        statuses = {r.response.status for r in records}
        lifetimes = sorted(r.answered - r.accepted for r in records)
        self.logger.info("GET lifetimes at contention: median %d, 99th percentile %d, longest %d cycles",
                         lifetimes[len(lifetimes) // 2], lifetimes[int(0.99 * (len(lifetimes) - 1))], lifetimes[-1])
        self.logger.info("TARGET contention (TargetContentionDr8): %.2f%% of %d GETs took the locked path "
                         "(target at most 3%%), %d failed attempts, %d host writes, BUSY %d",
                         100 * share, gets, counted["STAT_ATTEMPT_FAIL"], stats.updates, counted["STAT_RESP_BUSY"])

        # Show at the ports that the writes met the GETs: every attempt starts with a bucket read, a GET's
        # last failed attempt leads to the locked path instead, and each locked path ends in one release
        buckets = sum(1 for tlp in tb.fabric.sent if tlp.ttype == MRD and tlp.len_dw == 16
                      and image.base <= tlp.addr < image.base + (64 << image.geom))
        cas_sent = sum(1 for tlp in tb.fabric.sent if tlp.ttype == CAS)
        sessions, unreleased = locked_sessions(tb.fabric.sent, [entry.addr for entry in entries])
        locked = sum(len(runs) for runs in sessions.values())
        restarts = buckets - len(records)
        self.logger.info("at the ports: %d bucket reads beyond one per GET, %d CAS in %d locked sessions",
                         restarts, cas_sent, locked)
        check(restarts > 0 or locked > 0, "no failed attempt and no locked session at the ports, so the host "
                                          "writes never met a GET")
        check(gets == len(records), f"GET_REQUESTS {gets} for {len(records)} GETs")
        check(counted["STAT_ATTEMPT_FAIL"] == restarts + counted["STAT_LOCKED_PATH"],
              f"ATTEMPT_FAIL {counted['STAT_ATTEMPT_FAIL']}, expected {restarts + counted['STAT_LOCKED_PATH']} "
              f"from {buckets} bucket reads and LOCKED_PATH {counted['STAT_LOCKED_PATH']}")
        check(not unreleased and locked == counted["STAT_LOCKED_PATH"] and counted["STAT_CAS_ISSUED"] == cas_sent,
              f"{locked} locked sessions and {cas_sent} CAS at the ports, unreleased {unreleased}, counters "
              f"{counted}")
        check(statuses == {k.ST_OK}, f"response statuses {statuses}, expected OK only")
        check(counted["STAT_ATTEMPT_FAIL"] <= 4 * gets, "more than four failed attempts per GET")
        check(share <= 0.03, f"{100 * share:.2f}% of GETs took the locked path, target at most 3%")


class TargetContentionPerGet(TargetBase):
    """Target 3 per GET: each GET's failed attempts and locked-path entries, from the TLPs of its key and from
    the context checker's record of the request."""

    count = 5000
    cache = False

    def config(self):
        cfg = super().config()
        # A GET of a hot key can wait behind a chain of locked GETs, so use the specification's maximum
        # request lifetime instead of the testbench default
        k = pkg.load()
        largest_backoff = 2 * (k.BACKOFF_BASE_RESET << k.BACKOFF_MAX_RESET)
        cfg.lifetime_limit = k.LEASE_RESET + k.RETRY_BUDGET_RESET * (3 * k.CPL_TIMEOUT_RESET + largest_backoff)
        return cfg

    async def scenario(self, tb):
        k = tb.k
        image = tb.add_table(0, 10, 256, cache=self.cache)
        entries = populate(tb, image, 64)
        await tb.configure()
        budget, base, most = k.RETRY_BUDGET_RESET, k.BACKOFF_BASE_RESET, k.BACKOFF_MAX_RESET
        tracer = AttemptTracer(budget, base, most)

        # Feed the tracer from the transmit stream, the completions taken and the responses
        original_tlp = tb.checker.on_engine_tlp

        def on_tlp(tlp, now):
            tracer.engine_tlp(tlp, now)
            original_tlp(tlp, now)
        tb.checker.on_engine_tlp = on_tlp
        original_delivered = tb.fabric.delivered

        def delivered(tlp, read, now):
            if read is not None:
                tracer.completion(read.tlp, tlp, now)
            original_delivered(tlp, read, now)
        tb.fabric.delivered = delivered
        tb.response_listeners.append(lambda record, response: tracer.answer(record, record.first_response_beat))

        zipf = Zipf(64, 0.99, random.Random(self.seed))
        order = list(range(64))
        random.Random(self.seed + 1).shuffle(order)
        pick = lambda: entries[order[zipf.sample()]]
        stats = tb.new_writer_stats()
        start = tb.now + 20
        until = start + 13 * self.count
        tb.writers.spawn(poisson_writers(tb.writers, tb.host.mem, pick, tb.rng, (20, 200), 13 * 9,
                                         lambda e: random_bytes(tb.rng, 64), stats, until, lambda: tb.now), tb.now)
        records = []
        for index in range(self.count):
            entry = pick()
            records.append((get(tb, entry.key, not_before=start + 13 * index), entry))
        await tb.wait_for(lambda: tb.env.mac_rx.idle(), 60 * self.count, "every GET received")
        await tb.drain(60000)
        for record, entry in records:
            tracer.add_get(record, entry.key, entry.bucket_addr, entry.addr)
        traces = tracer.run()

        counted = await tb.read_stats(["STAT_GET_REQUESTS", "STAT_ATTEMPT_FAIL", "STAT_LOCKED_PATH",
                                       "STAT_CAS_ISSUED", "STAT_RESP_OK", "STAT_CACHE_HITS", "STAT_CACHE_STALE"])
        gets = len(traces)
        hits = counted["STAT_CACHE_HITS"]
        locked = sum(1 for t in traces if t.locked)

        # Read the context checker's record of every request
        path = cocotb.plusargs.get("ukv_ctx_records")
        check(path is not None, "no context record file named by +ukv_ctx_records")
        context_records, repeated = read_context_records(path)
        get_records = [r for r in context_records.values() if not r.put]
        check(not repeated and len(get_records) == gets,
              f"{len(get_records)} checker records for {gets} GETs, more than one for {repeated[:6]}")
        share = sum(1 for r in get_records if r.locked) / gets

        # Check the totals without attribution: every optimistic attempt begins with a bucket read, and the
        # last attempt of a GET fails exactly when the GET goes on to the locked path. A GET answered from the
        # cache reads no bucket.
        buckets = sum(1 for tlp in tb.fabric.sent if tlp.ttype == MRD and tlp.len_dw == 16
                      and image.base <= tlp.addr < image.base + (64 << image.geom))
        cas_sent = sum(1 for tlp in tb.fabric.sent if tlp.ttype == CAS)
        releases = sum(1 for tlp in tb.fabric.sent if tlp.ttype == MWR and tlp.len_dw == 1 and not tlp.ro)
        expected_failed = buckets - (gets - hits) + counted["STAT_LOCKED_PATH"]
        traced = {"failed": sum(t.failed for t in traces), "locked": locked, "cas": sum(len(t.cas) for t in traces),
                  "skipped rereads": sum(t.skipped_rereads for t in traces)}

        # Bound each GET's failed attempts by the odd intervals of its object while it was open. Its first
        # object read samples after two read latencies, and each attempt samples at least the smallest
        # backoff and two read latencies after the previous one.
        gap = base + 2 * tb.cfg.fabric.read_latency
        intervals = {entry.addr: odd_intervals(tb.host.mem.history[entry.addr]) for entry in entries}
        bounds = {t.record.request.request_id: failure_bound(intervals[t.obj], t.record.accepted, t.record.answered,
                                                             gap, first=2 * tb.cfg.fabric.read_latency)
                  for t in traces}
        verdict = judge_gets(traces, context_records, bounds, budget)

        # Match the locked sessions at the ports to the GETs the checker saw on the locked path
        sessions, unreleased = locked_sessions(tb.fabric.sent, [entry.addr for entry in entries])
        unmatched = []
        for obj, runs in sessions.items():
            owners = [(t.record.request.request_id, t.record.accepted, t.record.answered) for t in traces
                      if t.obj == obj and t.record.request.request_id in context_records
                      and context_records[t.record.request.request_id].locked]
            left, idle = match_sessions(runs, owners)
            unmatched += [(hex(obj), "session", run) for run in left] + [(hex(obj), "owner", o[0]) for o in idle]
        worst = max(get_records, key=lambda r: (r.failed + r.locked, r.failed))
        certain = [t for t in traces if t.certain]
        self.logger.info("bucket reads %d, CAS %d, traced %s, %d trace exchanges, %d TLPs or answers that fit no "
                         "GET, %d early retries; counters %s", buckets, cas_sent, traced, tracer.swaps,
                         len(tracer.problems), tracer.early_retries, counted)
        self.logger.info("shortest step latencies used for attribution: %s", tracer.floors)
        self.logger.info("GETs decided at the ports: %d by the odd intervals of their object, %d by attribution; "
                         "%d by the checker records alone; %d certain traces in all, %d uncertain traces guessed "
                         "beyond the budget", verdict.bounded, verdict.attributed, verdict.checker_only,
                         len(certain), verdict.guessed_over)
        self.logger.info("checker records: %d GETs, failed attempts %d, locked-path entries %d; %d locked sessions "
                         "at the ports", len(get_records), sum(r.failed for r in get_records),
                         sum(r.locked for r in get_records), sum(len(runs) for runs in sessions.values()))
        waits = sorted(t.start - t.record.sent for t in traces if t.start is not None)
        lifetimes = sorted(t.record.answered - t.record.accepted for t in traces)
        received = sorted(t.record.accepted for t in traces)
        self.logger.info("GETs received over %d cycles for %d offered; admission to first bucket read median %d, "
                         "longest %d cycles; lifetime median %d, longest %d cycles", received[-1] - received[0],
                         13 * (gets - 1), waits[len(waits) // 2], waits[-1], lifetimes[len(lifetimes) // 2],
                         lifetimes[-1])
        self.logger.info("TARGET contention per GET (%s): worst GET %d failed attempts and %d locked-path entries "
                         "by the checker records (limit %d and 1); %.2f%% of %d GETs took the locked path (target at "
                         "most 3%%); %d host writes", type(self).__name__, worst.failed, worst.locked, budget,
                         100 * share, gets, stats.updates)
        for text in tracer.problems[:10]:
            self.logger.info("not attributed: %s", text)
        check(counted["STAT_GET_REQUESTS"] == gets and counted["STAT_RESP_OK"] == gets, f"statistics {counted}")
        check(counted["STAT_ATTEMPT_FAIL"] == expected_failed,
              f"ATTEMPT_FAIL {counted['STAT_ATTEMPT_FAIL']}, expected {expected_failed} from {buckets} bucket reads, "
              f"{gets} GETs and {counted['STAT_LOCKED_PATH']} locked GETs")
        check(counted["STAT_CAS_ISSUED"] == cas_sent, f"CAS_ISSUED {counted['STAT_CAS_ISSUED']}, {cas_sent} sent")
        check(releases == counted["STAT_LOCKED_PATH"],
              f"{releases} releases for LOCKED_PATH {counted['STAT_LOCKED_PATH']}, so a locked GET released twice "
              f"or not at all")
        check(not tracer.violations, f"CAS retries against the locked path rule: {tracer.violations[:4]}")
        check(not verdict.missing, f"no checker record for requests {verdict.missing[:6]}")
        check(sum(r.failed for r in get_records) == counted["STAT_ATTEMPT_FAIL"]
              and sum(r.locked for r in get_records) == counted["STAT_LOCKED_PATH"],
              f"checker records sum to {sum(r.failed for r in get_records)} failed attempts and "
              f"{sum(r.locked for r in get_records)} locked-path entries, counters {counted}")
        check(not unreleased and not unmatched, f"locked sessions at the ports and checker records disagree: "
                                                f"{unmatched[:6]}, no release on {unreleased[:4]}")
        check(not verdict.over, f"{len(verdict.over)} GETs beyond the retry bound (request, evidence, failed, "
                                f"locked): {verdict.over[:6]}")
        check(not verdict.disagree, f"{len(verdict.disagree)} GETs whose evidence disagrees (request, evidence, "
                                    f"checker failed, checker locked): {verdict.disagree[:6]}")
        check(share <= 0.03, f"{100 * share:.2f}% of GETs took the locked path, target at most 3%")
        self.check_cache(tb, traces, counted)

    def check_cache(self, tb, traces, counted):
        """At most one cached attempt per GET, at the ports and in the counters."""
        hits, stale = counted["STAT_CACHE_HITS"], counted["STAT_CACHE_STALE"]
        if not self.cache:
            check(hits == 0 and stale == 0, f"cache counters {hits} and {stale} on a table without the cache")
            return
        twice = [t.record.request.request_id for t in traces if t.cached > 1]
        traced = sum(1 for t in traces if t.cached)
        self.logger.info("TARGET cache under contention (%s): %d hits and %d stale attempts in %d GETs, %d cached "
                         "attempts traced", type(self).__name__, hits, stale, len(traces), traced)
        check(not twice, f"GETs traced with more than one cached attempt: {twice[:6]}")
        check(hits + stale <= len(traces), f"{hits} hits and {stale} stale attempts for {len(traces)} GETs")
        check(hits > 0, "no GET was answered from the cache")


@pyuvm.test()
class TargetContentionPerGetSeed1(TargetContentionPerGet):
    seed = 61


@pyuvm.test()
class TargetContentionPerGetSeed2(TargetContentionPerGet):
    seed = 62


@pyuvm.test()
class TargetContentionPerGetSeed3(TargetContentionPerGet):
    seed = 63


@pyuvm.test()
class TargetContentionPerGetShort(TargetContentionPerGet):
    seed = 63
    count = 1500


# MULTI_GET

def batch_latencies(tb, batches):
    """Latency of each key from its batch's first beat to its first response beat, in total and beyond the
    round trips of its group's bucket read and its own object and version reads, and the keys not matched
    to exactly those three reads."""
    sent = {}
    for tlp in tb.fabric.sent:
        if tlp.ttype == MRD:
            sent.setdefault(tlp.addr, []).append(tlp)
    beyond, total, unmatched = [], [], []
    for batch in batches:
        for record in batch:
            response = record.response
            if response is None or response.status != tb.k.ST_OK:
                unmatched.append((record.request.request_id, record.index, "not answered OK"))
                continue
            entry = tb.tables[0].entries[record.request.key]
            start, end = batch.accepted, record.first_response_beat
            bucket = [t for t in sent.get(entry.bucket_addr, []) if start <= t.time <= end]
            own = [t for t in sent.get(entry.addr, []) if start <= t.time <= end]
            reads = bucket + own
            if len(bucket) != 1 or len(own) != 2 or not all(getattr(t, "delivered", None) for t in reads):
                unmatched.append((record.request.request_id, record.index,
                                  f"{len(bucket)} bucket and {len(own)} object reads in its window"))
                continue
            total.append(end - start)
            beyond.append(end - start - sum(t.delivered - t.time for t in reads))
    return beyond, total, unmatched


@pyuvm.test()
class TargetBatchThroughput(TargetBase):
    """Throughput with batches of eight uniform keys: one key per 13 cycles, 16-byte keys, 64-byte values,
    400-cycle host latency, no writers."""

    count = 120
    cache = False

    async def scenario(self, tb):
        image = tb.add_table(0, 12, 4096, cache=self.cache)
        entries = populate(tb, image, 2048)
        await tb.configure()

        # Offer every batch at once, so the MAC sends them back to back as fast as the engine takes them
        start = tb.now + 20
        batches = []
        for _ in range(self.count):
            keys = [tb.rng.choice(entries).key for _ in range(BATCH_MAX)]
            batches.append(multi_get(tb, keys, expect=[expect_current(tb, key) for key in keys], not_before=start))
        await tb.drain(40000)
        skip = 20
        accepted = sorted(batch.accepted for batch in batches)
        answered = sorted(record.answered for batch in batches for record in batch)
        intervals = BATCH_MAX * (len(batches) - 1 - skip)
        inject = (accepted[-1] - accepted[skip]) / intervals
        respond = (answered[-1] - answered[BATCH_MAX * skip]) / intervals
        achieved = max(inject, respond)
        resolution = 1 / intervals
        self.logger.info("TARGET batch throughput (%s): %.3f cycles per key accepted, %.3f "
                         "answered, target 13.0 with a resolution of %.4f, %d batches of %d keys offered back to "
                         "back", type(self).__name__, inject, respond, resolution, len(batches), BATCH_MAX)
        check(achieved <= 13.0 + resolution,
              f"batch throughput {achieved:.3f} cycles per key misses the target of 13")

        # With the cache the run must have used it, so the figure is not that of a table without it
        if self.cache:
            counted = await tb.read_stats(["STAT_CACHE_HITS", "STAT_CACHE_FILLS"])
            self.logger.info("cache counters of the run: %s", counted)
            check(counted["STAT_CACHE_FILLS"] > 0 and counted["STAT_CACHE_HITS"] > 0,
                  f"the cache was not used: {counted}")


@pyuvm.test()
class TargetBatchLatency(TargetBase):
    """Uncontended latency of a key of a batch of eight at half load, one key per 26 cycles, every key in a
    bucket of its own. Measured and printed, with no target."""

    count = 50

    async def scenario(self, tb):
        image = tb.add_table(0, 12, 4096)
        entries = populate(tb, image, 1024, value_len=64)
        original = tb.fabric.delivered

        def delivered(tlp, read, now):
            if read is not None:
                read.tlp.delivered = now
            original(tlp, read, now)
        tb.fabric.delivered = delivered
        tb.batch_checker.exact = True
        await tb.configure()
        start = tb.now + 20
        chosen = distinct_buckets(tb.rng.sample(entries, len(entries)), BATCH_MAX * self.count)
        batches = []
        for index in range(self.count):
            keys = [entry.key for entry in chosen[BATCH_MAX * index:BATCH_MAX * (index + 1)]]
            batches.append(multi_get(tb, keys, expect=[expect_current(tb, key) for key in keys],
                                     not_before=start + 26 * BATCH_MAX * index))
        await tb.drain(40000)
        beyond, total, unmatched = batch_latencies(tb, batches)
        check(not unmatched, f"{len(unmatched)} keys not matched to their three reads (request, index, reason): "
                             f"{unmatched[:8]}")
        beyond.sort()
        total.sort()
        self.logger.info("TARGET batch latency (TargetBatchLatency): median %.1f, 99th percentile %d cycles beyond "
                         "three round trips; first beat to answer median %.1f, 99th percentile %d; %d keys in %d "
                         "batches of %d, no target", statistics.median(beyond), beyond[int(0.99 * (len(beyond) - 1))],
                         statistics.median(total), total[int(0.99 * (len(total) - 1))], len(beyond), len(batches),
                         BATCH_MAX)
