# Host writer coroutines

import heapq
import itertools
import math
import struct

from dv.common.hostmem import FLAG_LIVE, LINE, decode_object, object_bytes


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
        self.inserts = 0
        self.deletes = 0
        self.moves = 0
        self.reclaims = 0
        self.skipped = 0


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


# Host table operations under host rules 1 to 7
def _lock_live(mem, entry, rng, stats, retry_wait=(4, 24), tries=400):
    """Take an object's lock by CAS of its even version. Returns the version, or None when the object is no
    longer live, so that an unlinked or deleted object is never written again."""
    for _ in range(tries):
        header = decode_object(mem.load(entry.addr, LINE))
        if not header["live"]:
            return None
        version = header["version"]
        if version % 2 == 0 and mem.cas32(entry.addr, version, version + 1, source="writer") == version:
            return version
        stats.cas_failures += 1
        yield rng.randint(*retry_wait)
    return None


def _hold(rng, hold, stats):
    held = rng.randint(*hold) if isinstance(hold, tuple) else hold
    stats.max_hold = max(stats.max_hold, held)
    return held


def _mark_dead(mem, entry):
    flags = mem.load(entry.addr + 5, 1)[0] & ~FLAG_LIVE & 0xFF
    mem.store(entry.addr + 5, bytes([flags]), source="writer")


def host_update(mem, image, entry, rng, hold, new_value, stats):
    """Seqlock update of a live object: lock, write a new value of the same length, release."""
    if entry.key in image.busy:
        stats.skipped += 1
        return
    image.busy.add(entry.key)
    try:
        version = yield from _lock_live(mem, entry, rng, stats)
        if version is None:
            stats.skipped += 1
            return
        stats.holding.add(entry.addr)
        yield _hold(rng, hold, stats)
        value = new_value(entry)
        if value is not None:
            mem.store(entry.addr + 40, value, source="writer")
        mem.store32(entry.addr, version + 2, source="writer")
        stats.holding.discard(entry.addr)
        stats.updates += 1
        image.note(entry.key, "update", entry.addr)
    finally:
        image.busy.discard(entry.key)


def host_insert(mem, image, key, value, rng, stats, version=None, gap=(10, 60)):
    """Write a new live object of the key, then link it into an empty slot, which may be filled at any time."""
    lines = -(-(40 + len(value)) // LINE)
    if key in image.busy or key in image.entries or not image.has_room(lines):
        stats.skipped += 1
        return
    image.busy.add(key)
    try:
        if image.free_slot(image.bucket_addr(key)) is None:
            stats.skipped += 1
            return
        version = rng.randrange(0, 1 << 31) * 2 if version is None else version
        entry = image.place(key, value, version, lines, source="writer")
        image.note(key, "place", entry.addr)
        yield rng.randint(*gap)
        if image.free_slot(entry.bucket_addr) is None:
            # Another key took the last slot: the object was never linked, so it is simply given up
            _mark_dead(mem, entry)
            image.retire(entry, 0, "abandon")
            stats.skipped += 1
            return
        image.link(entry, source="writer")
        stats.inserts += 1
    finally:
        image.busy.discard(key)


def host_delete(mem, image, entry, rng, hold, stats, lifetime, gap=(10, 60)):
    """Lock, clear the slot that links the object, mark it not live, release, and keep its memory out of use
    for the lifetime."""
    if entry.key in image.busy:
        stats.skipped += 1
        return
    image.busy.add(entry.key)
    try:
        version = yield from _lock_live(mem, entry, rng, stats)
        if version is None:
            stats.skipped += 1
            return
        yield _hold(rng, hold, stats)
        slot = image.slot_of(entry)
        if slot is not None:
            mem.store(entry.bucket_addr + 8 * slot, bytes(8), source="writer")
        yield rng.randint(*gap)
        _mark_dead(mem, entry)
        yield rng.randint(*gap)
        mem.store32(entry.addr, version + 2, source="writer")
        image.retire(entry, lifetime(), "delete")
        stats.deletes += 1
    finally:
        image.busy.discard(entry.key)


def host_move(mem, image, entry, rng, hold, stats, lifetime, gap=(10, 60), keep_version=True):
    """Move an object under its lock: copy it, link the copy into an empty slot, clear the old slot, mark the
    old object not live and release it. The copy takes the version the release writes, or a new even one."""
    if entry.key in image.busy or not image.has_room(entry.lines):
        stats.skipped += 1
        return
    image.busy.add(entry.key)
    try:
        version = yield from _lock_live(mem, entry, rng, stats)
        if version is None:
            stats.skipped += 1
            return
        yield _hold(rng, hold, stats)
        old = decode_object(mem.load(entry.addr, entry.lines * LINE))
        copy_version = (version + 2) if keep_version else rng.randrange(0, 1 << 31) * 2
        if image.free_slot(entry.bucket_addr) is None or not image.has_room(entry.lines):
            mem.store32(entry.addr, version + 2, source="writer")
            stats.skipped += 1
            return
        slot = image.slot_of(entry)
        moved = image.place(entry.key, old["value"], copy_version, entry.lines, source="writer")
        image.link(moved, source="writer")
        yield rng.randint(*gap)
        if slot is not None:
            mem.store(entry.bucket_addr + 8 * slot, bytes(8), source="writer")
        yield rng.randint(*gap)
        _mark_dead(mem, entry)
        yield rng.randint(*gap)
        mem.store32(entry.addr, version + 2, source="writer")
        image.retire(entry, lifetime(), "move")
        stats.moves += 1
    finally:
        image.busy.discard(entry.key)


def reclaim_deleted(mem, image, stats, lifetime):
    """Retire the objects that a DELETE of the engine left unlinked with the deleted bit set and even version.
    Returns the keys that are absent now."""
    gone = []
    for key, entry in list(image.entries.items()):
        if key in image.busy:
            continue
        header = decode_object(mem.load(entry.addr, LINE))
        if header["deleted"] and not header["live"] and header["version"] % 2 == 0 and image.slot_of(entry) is None:
            image.retire(entry, lifetime(), "engine delete")
            stats.reclaims += 1
            gone.append(key)
    return gone


def slot_words(mem, bucket):
    return struct.unpack("<8Q", mem.load(bucket, LINE))
