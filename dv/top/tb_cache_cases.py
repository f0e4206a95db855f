# Top-level replays of the protocol model's cache cases

import struct

import pyuvm

from dv.common.frames import FLAG_IF_VERSION, OP_PUT
from dv.common.tlp import CAS, MRD, MWR
from dv.top.tb_base import check, expect_current, get, random_bytes
from dv.top.tb_cache import (FILLED, HIT, HITTING, MISS, NOTHING, STALE, CacheBase, cache_counts, cache_keys,
                             check_path, fill_and_hit, host_rewrite, insert, lone_get, port_reads, reads_since, rise)
from dv.top.tb_features import run_steps

STALE_ONLY = {"CACHE_HITS": 0, "CACHE_STALE": 1, "CACHE_FILLS": 0, "CACHE_FILL_DROPS": 0}


def hold_once(tb, predicate, action):
    """Apply action (a fabric action, or a function of the cycle giving one) to the first engine read that
    predicate picks; returns the list that receives the cycle it left."""
    fired = []

    def hook(tlp, now):
        if fired or tlp.ttype != MRD or not predicate(tlp):
            return None
        fired.append(now)
        return action(now) if callable(action) else action
    tb.fabric.add_read_hook(hook)
    return fired


def version_returns(tb, entry):
    """Cycle and value of every 4-byte read of the object's version as the engine takes it."""
    seen = []

    def hook(tlp, read, now):
        if read is not None and read.tlp.ttype == MRD and read.tlp.len_dw == 1 and read.tlp.addr == entry.addr \
                and len(tlp.payload) >= 4:
            seen.append((now, struct.unpack("<I", tlp.payload[:4])[0]))
    tb.delivery_hooks.append(hook)
    return seen


class CaseBase(CacheBase):
    lifetime = 8000

    def config(self):
        cfg = super().config()
        # Reads held for most of a LIFETIME leave the engine idle that long
        cfg.progress_window = 2 * self.lifetime
        return cfg

    async def start(self, tb, registers, fill=True):
        """K at A with version 0 and a 64-byte value, Q for the reuse, and f's fill of the entry."""
        key, other = cache_keys(2)
        image = tb.add_table(0, self.geom, 512, cache=True)
        entry = insert(tb, image, key, 64, version=0)
        await tb.configure(**registers)
        self.value = expect_current(tb, key)["value"]
        self.filled_at = None
        if fill:
            record, kinds, counted = await lone_get(tb, key, expect=expect_current(tb, key))
            check_path("f, the GET that fills", kinds, MISS, counted, FILLED)
            self.filled_at = record.accepted
        return image, entry, other

    def unlink(self, tb, image, entry, state):
        """Host lock of A (0 to 1) and the empty slot, both at once."""
        mem = tb.host.mem
        check(mem.cas32(entry.addr, 0, 1, source="writer") == 0, "A was not at version 0")
        mem.store(entry.bucket_addr + 8 * entry.slot, bytes(8), source="writer")
        image.retire(entry, self.lifetime, "delete")
        state["unlinked"] = tb.now
        self.logger.info("%d: host locks A and empties the slot of K", tb.now)

    def finish_delete(self, tb, entry, state):
        """Mark A not live and release it with 2."""
        mem = tb.host.mem

        def mark_dead():
            mem.store(entry.addr + 5, bytes([mem.load(entry.addr + 5, 1)[0] & 0xFE]), source="writer")

        def release():
            mem.store32(entry.addr, 2, source="writer")
            state["released"] = tb.now
        run_steps(tb, [mark_dead, release], tb.now)

    def reuse_later(self, tb, image, entry, other, state):
        """Reuse A for Q at version 0 once the old LIFETIME has passed since the unlink."""
        def reuse():
            placed = image.place(other, random_bytes(tb.rng, 64), 0, addr=entry.addr, source="writer")
            image.link(placed, source="writer")
            state["reused"] = tb.now
            self.logger.info("%d: host reuses A for Q at version 0", tb.now)
        at = state["unlinked"] + self.lifetime + 20
        run_steps(tb, [reuse], at)
        return at

    async def after_reuse(self, tb, other, state):
        """The key that reuses A misses, fills and hits."""
        check("reused" in state, "the host never reused A")
        tb.fabric.read_hooks.clear()
        await fill_and_hit(tb, other, what="Q, the key that reuses A")


@pyuvm.test()
class CaseCacheLifetimeRaise(CaseBase):
    """Protocol model case model_cache_lifetime_raise: g copies the entry of K after the host locked A and
    emptied K's slot. LIFETIME is raised while g's version read is in flight, and A is reused for Q at version
    0 once the old LIFETIME has passed since the unlink. The read returns 0, but the table was flushed since
    g's admission, so the attempt is stale and g answers NOT_FOUND from its bucket read. A copy of Q re-read
    past the old LIFETIME, with no flush since its admission, then hits."""

    async def scenario(self, tb):
        k = tb.k
        image, entry, other = await self.start(tb, {"LIFETIME": self.lifetime})
        state = {}
        self.unlink(tb, image, entry, state)
        await tb.cycles(1500)

        # g copies and its version read is held past the reuse
        serve_at = state["unlinked"] + self.lifetime + 150
        left = hold_once(tb, lambda tlp: tlp.len_dw == 1 and tlp.addr == entry.addr, {"serve_at": serve_at})
        returns = version_returns(tb, entry)
        before = await cache_counts(tb)
        mark = len(tb.fabric.sent)
        record = get(tb, entry.key, expect={"status": k.ST_NOT_FOUND})
        await tb.wait_for(lambda: left, 3000, "version read of g")

        # Raise LIFETIME, then finish the delete and reuse A under the old limit
        await tb.write_reg(k.REG_LIFETIME, k.LIFETIME_RESET)
        check(await tb.read_reg(k.REG_LIFETIME) == k.LIFETIME_RESET, "LIFETIME not raised")
        raised = tb.now
        self.finish_delete(tb, entry, state)
        self.reuse_later(tb, image, entry, other, state)
        await tb.drain()
        counted = rise(await cache_counts(tb), before)
        kinds = port_reads(tb, mark)
        what = "g, copied before a LIFETIME raise and re-read after the reuse"
        self.logger.info("fill at %d, unlink at %d, g admitted at %d, version read left at %d, LIFETIME raised by "
                         "%d, A reused at %d, version read returned %s, g answered %s at %d", self.filled_at,
                         state["unlinked"], record.accepted, left[0], raised, state.get("reused", -1), returns,
                         record.response.status, record.answered)

        # Check the race as the case places it
        check(left[0] < raised < serve_at, f"{what}: LIFETIME raised at {raised}, outside the flight of the version "
                                           f"read ({left[0]} to {serve_at})")
        check(len(returns) == 1 and returns[0][1] == 0 and returns[0][0] > state["reused"],
              f"{what}: version reads returned {returns}, expected one returning 0 after the reuse at "
              f"{state['reused']}")
        check(returns[0][0] - self.filled_at >= self.lifetime,
              f"{what}: the version read came back {returns[0][0] - self.filled_at} cycles after f's admission, "
              f"under the old LIFETIME, so the raise does not matter")

        # Check the outcome
        check(record.response.status == k.ST_NOT_FOUND, f"{what}: answered status {record.response.status}")
        check_path(what, kinds, ["version", "bucket"], counted, STALE_ONLY)

        # Q fills, and a copy of it re-read past the old LIFETIME hits, so only the flush made g stale
        check("reused" in state, "the host never reused A")
        tb.fabric.read_hooks.clear()
        filler, kinds, counted = await lone_get(tb, other, expect=expect_current(tb, other))
        check_path("Q, the key that reuses A", kinds, MISS, counted, FILLED)
        serve_at = filler.accepted + self.lifetime + 500
        hold_once(tb, lambda tlp: tlp.len_dw == 1 and tlp.addr == entry.addr, {"serve_at": serve_at})
        _, kinds, counted = await lone_get(tb, other, expect=expect_current(tb, other))
        check_path("Q re-read past the old LIFETIME with no flush since its admission", kinds, HIT, counted,
                   HITTING)


@pyuvm.test()
class CaseCacheHitNoCompare(CaseBase):
    """Protocol model case model_cache_hit_no_compare: g copies (A, 0, X), and a host write makes A version 2
    with value Y before g's version read is served. The read returns 2, so the attempt is stale and g answers
    Y with version 2 from its bucket read; the GET after it hits on g's fill."""

    async def scenario(self, tb):
        k = tb.k
        image, entry, _ = await self.start(tb, {})
        _, kinds, counted = await lone_get(tb, entry.key, expect=expect_current(tb, entry.key))
        check_path("GET after f", kinds, HIT, counted, HITTING)

        # Host write as g's version read leaves
        written = random_bytes(tb.rng, 64)

        def write(now):
            host_rewrite(tb, entry, written)
            self.logger.info("%d: g's version read leaves, host writes Y and releases A with 2", now)
            return None
        left = hold_once(tb, lambda tlp: tlp.len_dw == 1 and tlp.addr == entry.addr, write)
        returns = version_returns(tb, entry)
        record, kinds, counted = await lone_get(tb, entry.key, expect={"status": k.ST_OK, "value": written,
                                                                       "version": 2})
        what = "g, a host write between its copy and its version read"
        check(left and returns and returns[0][1] == 2,
              f"{what}: the host write was not placed (version reads returned {returns})")
        check(record.response.status == k.ST_OK and record.response.version == 2,
              f"{what}: answered status {record.response.status} version {record.response.version}")
        check_path(what, kinds, STALE, counted, {"CACHE_HITS": 0, "CACHE_STALE": 1, "CACHE_FILLS": 1,
                                                 "CACHE_FILL_DROPS": 0})
        tb.fabric.read_hooks.clear()
        record, kinds, counted = await lone_get(tb, entry.key, expect={"status": k.ST_OK, "value": written,
                                                                       "version": 2})
        check_path("h, after g's fill", kinds, HIT, counted, HITTING)


@pyuvm.test()
class CaseCacheHitNoLifetime(CaseBase):
    """Protocol model case model_cache_hit_no_lifetime: g copies the entry of K after the host locked A and
    emptied K's slot, and its version read is served after A has been reused for Q at version 0. The read
    returns 0, past LIFETIME from f's admission, so the attempt is stale and g answers NOT_FOUND."""

    async def scenario(self, tb):
        k = tb.k
        image, entry, other = await self.start(tb, {"LIFETIME": self.lifetime})
        state = {}
        self.unlink(tb, image, entry, state)
        await tb.cycles(1500)

        # g copies, the host finishes the delete and reuses A before the version read is served
        serve_at = state["unlinked"] + self.lifetime + 150

        def hold(now):
            self.finish_delete(tb, entry, state)
            return {"serve_at": serve_at}
        left = hold_once(tb, lambda tlp: tlp.len_dw == 1 and tlp.addr == entry.addr, hold)
        returns = version_returns(tb, entry)
        before = await cache_counts(tb)
        mark = len(tb.fabric.sent)
        record = get(tb, entry.key, expect={"status": k.ST_NOT_FOUND})
        await tb.wait_for(lambda: left, 3000, "version read of g")
        self.reuse_later(tb, image, entry, other, state)
        await tb.drain()
        counted = rise(await cache_counts(tb), before)
        kinds = port_reads(tb, mark)
        what = "g, re-read of A after its reuse"
        self.logger.info("fill at %d, unlink at %d, g admitted at %d, A reused at %d, version read returned %s, "
                         "g answered %s at %d", self.filled_at, state["unlinked"], record.accepted,
                         state.get("reused", -1), returns, record.response.status, record.answered)
        check(len(returns) == 1 and returns[0][1] == 0 and returns[0][0] > state["reused"],
              f"{what}: version reads returned {returns}, expected one returning 0 after the reuse at "
              f"{state['reused']}")
        check(record.answered - record.accepted < self.lifetime,
              f"{what}: g answered {record.answered - record.accepted} cycles after its admission, past its own "
              f"limit")
        check(record.response.status == k.ST_NOT_FOUND, f"{what}: answered status {record.response.status}")
        check_path(what, kinds, ["version", "bucket"], counted, STALE_ONLY)
        await self.after_reuse(tb, other, state)


@pyuvm.test()
class CaseCacheHitLocked(CaseBase):
    """Protocol model case model_cache_hit_locked (DR-22): g2 fails its attempt on a host write and backs off
    towards the locked path, g3 answers Y at version 2 and fills (A, 2, Y), and g1, admitted while g2 still
    backs off, copies it. g2's CAS 2 to 3 takes the lock before g1's version read is served, which returns 3.
    The read-only lock record excuses it, so g1 answers Y with version 4, as g2 does, and a conditional PUT on
    4 is answered OK."""

    async def scenario(self, tb):
        k = tb.k
        image, entry, _ = await self.start(tb, {"RETRY_BUDGET": 1, "LEASE": 60000, "BACKOFF_BASE": 64,
                                                "BACKOFF_MAX": 0}, fill=False)
        mem = tb.host.mem
        key = entry.key
        written = random_bytes(tb.rng, 64)
        state = {}
        cas = []
        tb.host.cas_hooks.append(lambda tlp, old, now: cas.append((now, tlp.addr, old)))
        returns = version_returns(tb, entry)
        before = await cache_counts(tb)

        # The host locks A as g2's object read leaves, then writes Y and releases 2. Line 1 of that read comes
        # 6,000 cycles after line 0, which keeps g2 optimistic, so g3 and g1 do not wait behind it.
        def lock(now):
            mem.cas32(entry.addr, 0, 1, source="writer")
            self.logger.info("%d: g2's object read leaves, host locks A", now)

            def write():
                mem.store(entry.addr + 40, written, source="writer")

            def release():
                mem.store32(entry.addr, 2, source="writer")
                image.note(key, "update", entry.addr)
                state["released"] = tb.now
            run_steps(tb, [write, release], now + 600)
            return {"cuts": [64], "piece_delay": 6000}
        hold_once(tb, lambda tlp: tlp.len_dw > 1 and tlp.addr == entry.addr, lock)
        g2 = get(tb, key, expect={"status": k.ST_OK, "value": written, "version": 4})
        await tb.wait_for(lambda: "released" in state, 5000, "host release of 2")

        # g3 fills (A, 2, Y)
        await tb.cycles(100)
        g3 = get(tb, key, expect={"status": k.ST_OK, "value": written, "version": 2})
        await tb.wait_for(lambda: g3.response is not None, 5000, "answer of g3")
        await tb.cycles(100)
        filled = rise(await cache_counts(tb), before)
        check(filled["CACHE_FILLS"] == 1, f"g3 did not fill: counters rose by {filled}")
        check(g2.response is None and not cas, "g2 ended its attempt before g1 was sent")

        # g1 copies; its version read is held for 6,000 cycles and g2's read under the lock for 9,000
        mark = len(tb.fabric.sent)
        armed = len(returns)
        g1_read = hold_once(tb, lambda tlp: tlp.len_dw == 1 and tlp.addr == entry.addr, {"delay": 6000})
        locked_read = hold_once(tb, lambda tlp: tlp.len_dw > 1 and tlp.addr == entry.addr, {"delay": 9000})
        g1 = get(tb, key, expect={"status": k.ST_OK, "value": written, "version": 4})
        await tb.wait_for(lambda: g1.response is not None and g2.response is not None, 30000, "answers of g1, g2")
        await tb.drain()
        counted = rise(await cache_counts(tb), before)
        what = "g1, copy of (A, 2, Y) re-read under g2's read-only lock"
        release = [t.time for t in tb.fabric.sent[mark:] if t.ttype == MWR and t.addr == entry.addr]
        self.logger.info("g1 admitted at %d, its version read left at %s and returned %s; CAS served %s; g2's read "
                         "under the lock left at %s, its release at %s; g1 answered %d at %d, g2 %d at %d",
                         g1.accepted, g1_read, returns[armed:], cas, locked_read, release, g1.response.version,
                         g1.answered, g2.response.version, g2.answered)

        # Check the race as the case places it
        check(cas and cas[0][1:] == (entry.addr, 2) and g1.accepted < cas[0][0],
              f"{what}: CAS served {cas}, expected g2's CAS returning 2 after g1's admission at {g1.accepted}")
        check(returns[armed:] and returns[armed][1] == 3 and returns[armed][0] > cas[0][0],
              f"{what}: g1's version read returned {returns[armed:]}, expected 3 after the CAS at {cas[0][0]}")
        check(locked_read and release and release[0] > returns[armed][0],
              f"{what}: g2's release at {release}, not after g1's version read returned")

        # Check the answers and the reads of g1's window
        check(g1.response.version == 4 and g2.response.version == 4 and g3.response.version == 2,
              f"{what}: versions g1 {g1.response.version}, g2 {g2.response.version}, g3 {g3.response.version}")
        buckets = [t for t in reads_since(tb, mark) if t.addr == entry.bucket_addr and t.time < g1.answered]
        check(not buckets, f"{what}: bucket reads at {[t.time for t in buckets]} before g1 answered")
        check(counted == {"CACHE_HITS": 1, "CACHE_STALE": 0, "CACHE_FILLS": 1, "CACHE_FILL_DROPS": 0},
              f"{what}: cache counters rose by {counted}")
        check([t.addr for t in tb.fabric.sent if t.ttype == CAS] == [entry.addr], "g2 sent more than one CAS")

        # A conditional PUT on the version of g1's answer
        tb.fabric.read_hooks.clear()
        conditional = tb.send(tb.request(OP_PUT, key, 0, random_bytes(tb.rng, 64), flags=FLAG_IF_VERSION,
                                         expected=g1.response.version))
        conditional.expect = {"status": k.ST_OK, "version": 6}
        await tb.drain()
        check(conditional.response.status == k.ST_OK, f"conditional PUT on 4: status {conditional.response.status}")


@pyuvm.test()
class CaseCacheStaleObjectRead(CaseBase):
    """Protocol model case model_cache_stale_object_read: g copies the entry of K after the host locked A and
    emptied K's slot, and its version read returns 1. The stale attempt goes to its bucket read, held past the
    reuse of A for Q at version 0, and g answers NOT_FOUND without reading A's object."""

    async def scenario(self, tb):
        k = tb.k
        image, entry, other = await self.start(tb, {"LIFETIME": self.lifetime})
        state = {}
        self.unlink(tb, image, entry, state)
        await tb.cycles(1500)

        # The version read returns 1, then the host finishes the delete
        def served(now):
            run_steps(tb, [lambda: self.finish_delete(tb, entry, state)], now + 320)
            return {"serve_at": now + 300}
        left = hold_once(tb, lambda tlp: tlp.len_dw == 1 and tlp.addr == entry.addr, served)
        bucket_read = hold_once(tb, lambda tlp: tlp.addr == entry.bucket_addr,
                                {"serve_at": state["unlinked"] + self.lifetime + 150})
        returns = version_returns(tb, entry)
        before = await cache_counts(tb)
        mark = len(tb.fabric.sent)
        record = get(tb, entry.key, expect={"status": k.ST_NOT_FOUND})
        await tb.wait_for(lambda: left, 3000, "version read of g")
        self.reuse_later(tb, image, entry, other, state)
        await tb.drain()
        counted = rise(await cache_counts(tb), before)
        kinds = port_reads(tb, mark)
        what = "g, stale on a locked A that is reused while its bucket read is in flight"
        self.logger.info("g admitted at %d, version read returned %s, bucket read left at %s, A released at %s "
                         "and reused at %s, g answered %s at %d", record.accepted, returns, bucket_read,
                         state.get("released"), state.get("reused"), record.response.status, record.answered)
        check(returns and returns[0][1] == 1, f"{what}: version reads returned {returns}, expected 1")
        check(bucket_read and "released" in state and state["released"] > left[0] + 300,
              f"{what}: the host released A at {state.get('released')}, before g's version read was served")
        check(record.answered - record.accepted < self.lifetime,
              f"{what}: g answered {record.answered - record.accepted} cycles after its admission, past its own "
              f"limit")
        check(record.response.status == k.ST_NOT_FOUND, f"{what}: answered status {record.response.status}")
        check_path(what, kinds, ["version", "bucket"], counted, STALE_ONLY)
        await self.after_reuse(tb, other, state)


@pyuvm.test()
class CaseCacheFillAcrossFlush(CaseBase):
    """Protocol model case model_cache_fill_across_flush: f misses and answers X at version 0, and LIFETIME is
    raised while its fill is in flight, which the host follows by locking A and emptying K's slot. The fill is
    dropped, so g, whose first read is held past the reuse of A for Q at version 0, reads its bucket and answers
    NOT_FOUND."""

    async def scenario(self, tb):
        k = tb.k
        image, entry, other = await self.start(tb, {"LIFETIME": self.lifetime}, fill=False)
        state = {}

        # f's re-read is served 300 cycles after it leaves, and the host unlinks A after that
        def served(now):
            run_steps(tb, [lambda: self.unlink(tb, image, entry, state)], now + 320)
            return {"serve_at": now + 300}
        reread = hold_once(tb, lambda tlp: tlp.len_dw == 1 and tlp.addr == entry.addr, served)
        before = await cache_counts(tb)
        mark = len(tb.fabric.sent)
        f = get(tb, entry.key, expect={"status": k.ST_OK, "value": self.value, "version": 0})
        await tb.wait_for(lambda: reread, 3000, "version re-read of f")
        await tb.write_reg(k.REG_LIFETIME, k.LIFETIME_RESET)
        check(await tb.read_reg(k.REG_LIFETIME) == k.LIFETIME_RESET, "LIFETIME not raised")
        raised = tb.now
        await tb.wait_for(lambda: f.response is not None and "unlinked" in state, 5000, "answer of f and the unlink")
        await tb.cycles(200)
        counted = rise(await cache_counts(tb), before)
        kinds = port_reads(tb, mark)
        what = "f, fill in flight at a LIFETIME write"
        self.logger.info("f admitted at %d, re-read left at %d, LIFETIME raised by %d, A unlinked at %d, f answered "
                         "at %d", f.accepted, reread[0], raised, state["unlinked"], f.answered)
        check(raised < reread[0] + 300, f"{what}: LIFETIME raised at {raised}, after f's re-read was served")
        check(f.response.status == k.ST_OK and f.response.version == 0,
              f"{what}: answered status {f.response.status} version {f.response.version}")
        check_path(what, kinds, MISS, counted, {"CACHE_HITS": 0, "CACHE_STALE": 0, "CACHE_FILLS": 0,
                                                "CACHE_FILL_DROPS": 1})

        # The host finishes the delete, and g's first read is held past the reuse
        self.finish_delete(tb, entry, state)
        hold_once(tb, lambda tlp: True, {"serve_at": state["unlinked"] + self.lifetime + 150})
        before = await cache_counts(tb)
        mark = len(tb.fabric.sent)
        g = get(tb, entry.key, expect={"status": k.ST_NOT_FOUND})
        self.reuse_later(tb, image, entry, other, state)
        await tb.drain()
        counted = rise(await cache_counts(tb), before)
        kinds = port_reads(tb, mark)
        what = "g, after the dropped fill and the reuse of A"
        self.logger.info("g admitted at %d, A reused at %s, g answered %s at %d", g.accepted, state.get("reused"),
                         g.response.status, g.answered)
        check(g.response.status == k.ST_NOT_FOUND, f"{what}: answered status {g.response.status}")
        first = reads_since(tb, mark)
        check(first and first[0].addr == entry.bucket_addr,
              f"{what}: first read {first[0] if first else None}, not of K's bucket")
        check_path(what, kinds, ["bucket"], counted, NOTHING)
        await self.after_reuse(tb, other, state)
