# Host writer coroutines

import heapq
import itertools
import math


class WriterPool:
    """Runs generator coroutines that yield the number of cycles to wait."""

    def __init__(self):
        self.ready = []
        self.order = itertools.count()
        self.active = 0

    def spawn(self, coroutine, now, delay=0):
        self.active += 1
        heapq.heappush(self.ready, (now + delay, next(self.order), coroutine))

    def tick(self, now):
        while self.ready and self.ready[0][0] <= now:
            _, _, coroutine = heapq.heappop(self.ready)
            try:
                wait = next(coroutine)
            except StopIteration:
                self.active -= 1
                continue
            heapq.heappush(self.ready, (now + max(int(wait), 1), next(self.order), coroutine))

    def clear(self):
        self.ready = []
        self.active = 0


class SeqlockStats:
    def __init__(self):
        self.updates = 0
        self.cas_failures = 0
        self.max_hold = 0
        self.holding = set()


def seqlock_update(mem, entry, rng, hold, new_value, stats, retry_wait=(4, 24), before_release=None):
    """Lock one object with CAS v -> v+1, hold it, write a value, release with v+2."""
    while True:
        version = mem.load32(entry.addr)
        if version % 2 == 0 and mem.cas32(entry.addr, version, version + 1, source="writer") == version:
            break
        stats.cas_failures += 1
        yield rng.randint(*retry_wait)
    stats.holding.add(entry.addr)
    held = rng.randint(*hold) if isinstance(hold, tuple) else hold
    stats.max_hold = max(stats.max_hold, held)
    yield held
    value = new_value(entry)
    if value is not None:
        mem.store(entry.addr + 40, value, source="writer")
    if before_release is not None:
        wait = before_release
        yield wait
    mem.store32(entry.addr, version + 2, source="writer")
    stats.holding.discard(entry.addr)
    stats.updates += 1


def seqlock_writer(mem, pick, rng, hold, gap, new_value, stats, until=None, clock=None):
    """Update objects picked by pick() with random gaps, for ever or until a cycle."""
    while until is None or clock() < until:
        yield rng.randint(*gap) if isinstance(gap, tuple) else gap
        entry = pick()
        yield from seqlock_update(mem, entry, rng, hold, new_value, stats)


def poisson_writers(pool, mem, pick, rng, hold, mean_gap, new_value, stats, until, clock):
    """Start one update at exponential intervals, each as its own coroutine."""
    while clock() < until:
        yield max(1, int(rng.expovariate(1.0 / mean_gap)))
        pool.spawn(seqlock_update(mem, pick(), rng, hold, new_value, stats), clock())


def random_value(rng):
    def make(entry_or_len):
        length = entry_or_len if isinstance(entry_or_len, int) else None
        return bytes(rng.getrandbits(8) for _ in range(length))
    return make


class Zipf:
    """Zipf distribution over n items with exponent s."""

    def __init__(self, n, s, rng):
        weights = [1.0 / math.pow(i + 1, s) for i in range(n)]
        total = sum(weights)
        self.cumulative = list(itertools.accumulate(w / total for w in weights))
        self.rng = rng

    def sample(self):
        import bisect
        return min(bisect.bisect_left(self.cumulative, self.rng.random()), len(self.cumulative) - 1)
