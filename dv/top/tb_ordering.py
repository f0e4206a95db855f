# Top-level tests of ordering

import random
import struct

import cocotb
import pyuvm

from dv.common.crc32c import colliding_key, key_hash
from dv.common.hostmem import Entry, decode_object, object_bytes, slot_word
from dv.common.tlp import CA, CAS, CPL, CPLD, MRD, MWR
from dv.common.pkg import CLASS_CPL, CLASS_P
from dv.common.writers import seqlock_writer
from dv.top.env import COMPLETER_ID, HOST_BASE
from dv.top.tb_base import (UkvBase, build_options, check, expect_current, get, locked_config, make_key, populate, put,
                            random_bytes, release_lock)


@pyuvm.test()
class PostedStarvationAndIdo(UkvBase):
    """Posted credits at zero under a PUT flood; reads and IDO completions wait behind the stuck writes."""

    def config(self):
        cfg = super().config()
        cfg.fabric.credits = dict(cfg.fabric.credits, ph=4, pd=64)
        return cfg

    async def scenario(self, tb):
        k = tb.k
        _, ido_built, _ = build_options()
        image = tb.add_table(0, self.geom, 256, req_id=COMPLETER_ID, ido=True)
        entries = populate(tb, image, 40, value_len=20)
        tb.msi_address = HOST_BASE + 0x8000
        await tb.configure(MSI_ADDR_LO=tb.msi_address & 0xFFFFFFFF, MSI_ADDR_HI=tb.msi_address >> 32,
                           MSI_DATA=0x5A5A0001, MSI_CTRL=1)
        link = tb.env.pcie
        departures = []
        original = tb.checker.on_engine_tlp

        def record(tlp, now):
            departures.append((now, tlp))
            original(tlp, now)
        tb.checker.on_engine_tlp = record

        self.logger.info("PUT flood with posted credits withheld")
        link.held_classes = {"ph", "pd"}
        for entry in entries[:12]:
            put(tb, entry.key, random_bytes(tb.rng, 20), expect={"status": k.ST_OK})
        await tb.cycles(2500)
        stuck = [addr for addr, grant in tb.checker.grants.items()
                 if grant["images"] == 0 and tb.now - grant["granted"] > 300]
        check(stuck, "no PUT is holding a lock with its image unsent: the flood did not stall posted writes")
        block = tb.now
        late = entries[20:24]
        for entry in late:
            get(tb, entry.key, expect=expect_current(tb, entry.key))
        reads = [cocotb.start_soon(tb.mmio_read(k.REG_ID, ido=ido)) for ido in (1, 0)]
        await tb.cycles(2000)
        buckets = {tb.tables[0].bucket_addr(e.key) for e in late}
        early = [t for when, t in departures if when > block and t.ttype in (MRD, CAS) and t.addr in buckets]
        early += [t for when, t in departures if when > block + 200 and t.ttype in (CPL, CPLD)]
        check(not early, f"{len(early)} reads or completions passed stuck posted writes: {early[:3]}")
        link.held_classes = set()
        for task in reads:
            check(await task == (k.ID_VALUE, 0), "MMIO read after the stall")
        await tb.drain()

        self.logger.info("MSI stuck behind withheld credits; an IDO completion must wait for it")
        base = k.REG_TABLE_BASE
        await tb.write_reg(base + k.REG_TBL_REQ_ID, 0x0200)
        tb.cfg.engine.tables[0].req_id = 0x0200
        target = entries[30]
        tb.fabric.add_read_hook(lambda tlp, now: {"error_piece": 0, "status": CA, "delay": 2000}
                                if tlp.ttype == MRD and tlp.addr == target.addr else None)
        get(tb, target.key, allowed={k.ST_ERROR})
        await tb.wait_for(lambda: any(t.ttype == MRD and t.addr == target.addr for _, t in departures), 3000,
                          "object read of the erroring GET")
        link.held_classes = {"ph", "pd"}
        for entry in entries[24:30]:
            put(tb, entry.key, random_bytes(tb.rng, 20), expect={"status": k.ST_OK})
        await tb.cycles(3500)
        check(not tb.checker.msi, "MSI left although posted credits are withheld")
        check(await tb.read_reg(k.REG_ERR_STATUS, ro=1) & 1, "error not captured while credits were withheld")
        mark = len(departures)
        read = cocotb.start_soon(tb.mmio_read(k.REG_ID, ido=1))
        await tb.cycles(1500)
        link.held_classes = set()
        check(await read == (k.ID_VALUE, 0), "IDO MMIO read")
        await tb.drain()
        after = departures[mark:]
        kinds = [("msi" if t.ttype == MWR and t.addr == tb.msi_address else t.name) for _, t in after]
        check("msi" in kinds, "no MSI was sent for the captured error")
        check(kinds.index("msi") < kinds.index("CplD"), f"IDO completion passed the MSI: {kinds}")
        check(tb.host.mem.load32(tb.msi_address) == 0x5A5A0001, "MSI data not written to its address")


def record_departures(tb, hook=None):
    """Log every engine TLP as it leaves, with an optional hook called on each."""
    departures = []
    original = tb.checker.on_engine_tlp

    def record(tlp, now):
        departures.append((now, tlp))
        original(tlp, now)
        if hook:
            hook(tlp, now)
    tb.checker.on_engine_tlp = record
    return departures


@pyuvm.test()
class CompletionBehindPostedWrites(UkvBase):
    """Host reads need completions that wait behind posted writes stuck without credits. A completion
    leaves only as the ordering table allows: plain ones wait, RO ones and IDO ones of another ID pass."""

    def config(self):
        cfg = super().config()
        cfg.fabric.credits = dict(cfg.fabric.credits, ph=4, pd=64)
        return cfg

    async def scenario(self, tb):
        k = tb.k
        _, ido_built, _ = build_options()
        writer_id = 0x0200
        image = tb.add_table(0, self.geom, 256, req_id=writer_id)
        entries = populate(tb, image, 24, value_len=20)
        await tb.configure()
        link = tb.env.pcie
        departures = record_departures(tb)

        # Stall the PUT image writes on posted credits
        link.held_classes = {"ph", "pd"}
        for entry in entries[:10]:
            put(tb, entry.key, random_bytes(tb.rng, 20), expect={"status": k.ST_OK})
        await tb.cycles(2500)
        stuck = [addr for addr, grant in tb.checker.grants.items()
                 if grant["images"] == 0 and tb.now - grant["granted"] > 300]
        check(stuck, "no PUT holds a lock with its image unsent, so no posted write is stuck")
        held_since = tb.now

        # Issue host reads in turn. A completion that waits also holds every later one, because
        # completions keep their order among themselves.
        variants = {"RO": dict(ro=1, ido=0), "IDO": dict(ro=0, ido=1), "plain": dict(ro=0, ido=0)}
        reads = {}
        blocked = False
        for name, attrs in variants.items():
            reads[name] = cocotb.start_soon(tb.mmio_read(k.REG_ID, **attrs))
            await tb.cycles(1500)
            waits = blocked or k.must_wait(CLASS_CPL, attrs["ro"], attrs["ido"], COMPLETER_ID, CLASS_P, writer_id,
                                           ido_built=bool(ido_built))
            done = reads[name].done()
            self.logger.info("%s MMIO read with posted credits held: %s (expected %s)", name,
                             "answered" if done else "waiting", "wait" if waits else "pass")
            check(done != waits, f"{name} MMIO completion {'left' if done else 'stayed'} against the table, "
                                 f"which says {'wait' if waits else 'pass'}")
            blocked = waits

        # Return the credits and expect the waiting completion behind a posted write
        link.held_classes = set()
        for name, task in reads.items():
            check(await task == (k.ID_VALUE, 0), f"{name} MMIO read value")
        await tb.drain()
        after = [(when, t) for when, t in departures if when > held_since]
        kinds = [t.ttype for _, t in after]
        first_write = kinds.index(MWR)
        completions = [index for index, kind in enumerate(kinds) if kind in (CPL, CPLD)]
        waited = [index for index in completions if index > first_write]
        check(waited, "no completion left after the stuck posted writes")


@pyuvm.test()
class ReleasePassesStuckReads(UkvBase):
    """Non-posted credits sit at zero while GET reads wait and a PUT holds its lock. The PUT's image
    writes and release pass the stuck reads, and the PUT answers before any of those reads leaves."""

    def config(self):
        cfg = super().config()
        cfg.fabric.credits = dict(cfg.fabric.credits, nph=4, npd=4)
        cfg.fabric.credit_withhold_probability = 0.0
        return cfg

    async def scenario(self, tb):
        k = tb.k
        image = tb.add_table(0, self.geom, 128)
        entries = populate(tb, image, 16, value_len=40)
        await tb.configure(**locked_config(tb, lease=16384))
        link = tb.env.pcie
        target = entries[0]
        state = {}

        # Hold non-posted credits once the PUT has sent its read under the lock
        def hold_np(tlp, now):
            grant = tb.checker.grants.get(target.addr)
            if "held" not in state and grant and tlp.ttype == MRD and tlp.addr == target.addr:
                link.held_classes = {"nph", "npd"}
                state["held"] = now
        departures = record_departures(tb, hold_np)
        value = random_bytes(tb.rng, 40)
        old = tb.tables[0].read_object(target.key)
        record = put(tb, target.key, value, expect={"status": k.ST_OK, "version": (old["version"] + 2) & 0xFFFFFFFF})
        await tb.wait_for(lambda: "held" in state, 20000, "read of the PUT under its lock")

        # Send GETs whose reads must wait for non-posted credits
        for entry in entries[4:12]:
            get(tb, entry.key, expect=expect_current(tb, entry.key))
        await tb.wait_for(lambda: record.response is not None, 20000, "PUT answer with non-posted credits held")
        answered = tb.now
        await tb.cycles(200)
        buckets = {tb.tables[0].bucket_addr(e.key) for e in entries[4:12]}
        sent_reads = {t.addr for when, t in departures if when > state["held"] and t.ttype == MRD}
        stuck = buckets - sent_reads
        releases = [when for when, t in tb.checker.releases if t.addr == target.addr]
        self.logger.info("PUT answered at %d with %d of %d GET bucket reads still waiting", answered, len(stuck),
                         len(buckets))
        check(stuck, "every GET read left, so non-posted credits never reached zero")
        check(releases and releases[-1] > state["held"], "release did not leave while reads were stuck")

        # Return the credits and expect the stuck reads after the release
        link.held_classes = set()
        await tb.drain()
        late = [when for when, t in departures if t.ttype == MRD and t.addr in stuck]
        check(min(late) > releases[-1], "a stuck read left before the release")


@pyuvm.test()
class CaseReleaseRo(UkvBase):
    """Protocol model case model_release_ro: the fabric holds a PUT's data writes and offers the release
    first. The release has RO clear, so it lands after both data writes and a GET returns the PUT value."""

    def config(self):
        cfg = super().config()
        cfg.fabric.ro_extra_delay = (300, 300)
        return cfg

    async def scenario(self, tb):
        k = tb.k
        image = tb.add_table(0, self.geom, 64)
        value_v1 = random_bytes(tb.rng, 80)
        target = image.insert(make_key(1), value_v1, version=0)
        check(target.lines == 2, "object of the case must have two lines")
        await tb.configure()
        departures = record_departures(tb)
        value = random_bytes(tb.rng, 80)
        record = put(tb, target.key, value, expect={"status": k.ST_OK, "version": 2})
        await tb.wait_for(lambda: record.response is not None, 20000, "PUT answer")
        await tb.wait_for(lambda: tb.host.mem.load32(target.addr) == 2, 20000, "release in memory")
        await tb.drain()

        writes = [t for _, t in departures if t.ttype == MWR and target.addr <= t.addr < target.addr + 128]
        data = [t for t in writes if t.addr != target.addr]
        release = [t for t in writes if t.addr == target.addr]
        check(len(release) == 1 and not release[0].ro, f"release {release} must be one write with RO clear")
        check(data and all(t.ro for t in data), "data writes must carry RO")
        landed = [(when, t) for when, t in tb.fabric.landed if target.addr <= t.addr < target.addr + 128]
        release_land = [when for when, t in landed if t.addr == target.addr][0]
        data_land = [when for when, t in landed if t.addr != target.addr]
        check(max(data_land) < release_land, f"release landed at {release_land} before data at {data_land}")
        self.logger.info("data writes landed at %s, release at %d", data_land, release_land)
        got = get(tb, target.key, expect={"status": k.ST_OK, "value": value, "version": 2})
        await tb.drain()
        check(got.response is not None, "GET after the PUT not answered")


@pyuvm.test()
class CaseLeaseRelease(UkvBase):
    """Protocol model case model_lease_release: a PUT holds its confirmed lock while its image writes
    cannot leave and the lease expires. The PUT keeps the lock, writes both lines, then releases, and
    answers OK."""

    def config(self):
        cfg = super().config()
        cfg.fabric.credit_withhold_probability = 0.0
        return cfg

    async def scenario(self, tb):
        k = tb.k
        lease = 1500
        image = tb.add_table(0, self.geom, 64)
        target = image.insert(make_key(1), random_bytes(tb.rng, 80), version=0)
        check(target.lines == 2, "object of the case must have two lines")
        await tb.configure(**locked_config(tb, lease=lease))
        link = tb.env.pcie
        state = {}

        # Note the read under the lock, whose completion starts the image writes
        def watch(tlp, now):
            if "check" not in state and tlp.ttype == MRD and tlp.addr == target.addr and \
                    target.addr in tb.checker.grants:
                state["check"] = now
        departures = record_departures(tb, watch)
        value = random_bytes(tb.rng, 80)
        record = put(tb, target.key, value, expect={"status": k.ST_OK, "version": 2})

        # Stop the transmit stream before the image writes can leave, past the lease
        await tb.wait_for(lambda: "check" in state, 20000, "read of the PUT under its lock")
        await tb.wait_for(lambda: tb.now >= state["check"] + tb.cfg.fabric.read_latency - 20, 2000,
                          "completion time of the read under the lock")
        link.tx_ready_override = 0
        await tb.cycles(2 * lease)
        link.tx_ready_override = None

        # Wait for the release itself, because the PUT may answer while its writes are still queued
        await tb.wait_for(lambda: record.response is not None, 20000, "PUT answer")
        await tb.wait_for(lambda: any(t.addr == target.addr for _, t in tb.checker.releases), 20000,
                          "release of the PUT")
        await tb.drain()

        # Check both lines written before the one release
        writes = [t for _, t in departures if t.ttype == MWR and target.addr <= t.addr < target.addr + 128]
        release = [index for index, t in enumerate(writes) if t.addr == target.addr]
        check(release == [len(writes) - 1], f"release is not the last and only one of {writes}")
        covered = set()
        for tlp in writes[:-1]:
            covered |= {(addr - target.addr) // 64 for addr in range(tlp.addr, tlp.addr + 4 * tlp.len_dw)}
        self.logger.info("%d image writes cover lines %s before the release", len(writes) - 1, sorted(covered))
        check(covered == {0, 1}, f"image writes before the release cover lines {sorted(covered)}")
        version = tb.host.mem.load32(target.addr)
        check(version == 2, f"object version {version} after the PUT, expected 2")
        get(tb, target.key, expect={"status": k.ST_OK, "value": value, "version": 2})
        await tb.drain()
        stats = await tb.read_stats(["STAT_RESP_OK", "STAT_RESP_BUSY", "STAT_LEASE_EXPIRED"])
        check(stats["STAT_RESP_OK"] == 2 and stats["STAT_RESP_BUSY"] == 0, f"statistics {stats}")


@pyuvm.test()
class CaseMoveLocked(UkvBase):
    """Protocol model case model_move_unlocked: the host moves an object under its lock while a PUT's
    CAS is in flight. The CAS finds the lock held, the PUT later finds the old object not live, restarts
    and writes its value into the new object, and a GET after it returns that value."""

    async def scenario(self, tb):
        k = tb.k
        image = tb.add_table(0, self.geom, 64)
        key = make_key(1)
        value_v1 = random_bytes(tb.rng, 20)
        object_a = image.insert(key, value_v1, version=0)
        mem = tb.host.mem
        b_addr = image._allocate(object_a.lines)
        mem.store(b_addr, object_bytes(key, b"", 0, object_a.lines, live=False), source="init")
        mem.watch(b_addr, object_a.lines * 64)
        await tb.configure(**locked_config(tb, lease=16384))
        state = {}

        # Lock object A as the PUT's CAS leaves, copy it to B, then move the slot after the CAS is served
        def move(tlp, now):
            if tlp.ttype != CAS or tlp.addr != object_a.addr or state:
                return None
            state["cas"] = now
            mem.cas32(object_a.addr, 0, 1, source="writer")
            mem.store(b_addr, object_bytes(key, value_v1, 0, object_a.lines), source="writer")
            finish = now + tb.cfg.fabric.read_latency + tb.cfg.fabric.read_jitter + 200

            def finish_move(cycle):
                if cycle < finish or "moved" in state:
                    return
                state["moved"] = cycle
                word = slot_word(key_hash(key) >> 16, object_a.lines, b_addr)
                mem.store(object_a.bucket_addr + 8 * object_a.slot, struct.pack("<Q", word), source="writer")
                # Keep A known to the stream checker under another name, since the PUT still locks it
                image.entries[key] = Entry(key, b_addr, object_a.lines, 0, object_a.bucket_addr, object_a.slot)
                image.entries[key + b"/moved"] = object_a
                flags = mem.load(object_a.addr + 5, 1)[0] & 0xFE
                mem.store(object_a.addr + 5, bytes([flags]), source="writer")
                release_lock(tb, object_a, 0)
            tb.cycle_hooks.append(finish_move)
            return None
        tb.fabric.add_read_hook(move)
        value = random_bytes(tb.rng, 24)
        record = put(tb, key, value, expect={"status": k.ST_OK})
        await tb.wait_for(lambda: record.response is not None, 40000, "PUT answer")
        await tb.wait_for(lambda: mem.load32(b_addr) % 2 == 0 and mem.load32(b_addr) != 0, 20000,
                          "release of B in memory")
        await tb.drain()
        check("moved" in state, "the host move never ran")
        cas_a = [tlp for tlp in tb.fabric.sent if tlp.ttype == CAS and tlp.addr == object_a.addr]
        cas_b = [tlp for tlp in tb.fabric.sent if tlp.ttype == CAS and tlp.addr == b_addr]
        check(len(cas_a) >= 2 and cas_b, f"{len(cas_a)} CAS on A and {len(cas_b)} on B, expected a retry on A "
                                         f"and then the lock of B")

        # Check the PUT value in B and the old value in A, not live
        new = decode_object(mem.load(b_addr, 64 * object_a.lines))
        old = decode_object(mem.load(object_a.addr, 64 * object_a.lines))
        self.logger.info("after the PUT: A version %d live %s, B version %d live %s", old["version"], old["live"],
                         new["version"], new["live"])
        check(new["live"] and new["value"] == value and new["version"] % 2 == 0, f"object B {new}")
        check(not old["live"] and old["value"] == value_v1 and old["version"] % 2 == 0, f"object A {old}")
        get(tb, key, expect={"status": k.ST_OK, "value": value, "version": new["version"]})
        await tb.drain()


@pyuvm.test()
class CaseReuseEarly(UkvBase):
    """Protocol model case model_reuse_early: the host deletes an object while a PUT's CAS is in flight,
    the retried CAS takes the lock after the lease and its release waits on a stopped transmit stream.
    The PUT answers BUSY, and the host reuses the object only after that release has reached memory."""

    def config(self):
        cfg = super().config()
        cfg.fabric.credit_withhold_probability = 0.0
        return cfg

    async def scenario(self, tb):
        k = tb.k
        lease = 2000
        image = tb.add_table(0, self.geom, 64)
        key = make_key(1)
        target = image.insert(key, random_bytes(tb.rng, 20), version=0)
        mem = tb.host.mem
        await tb.configure(**locked_config(tb, lease=lease))
        link = tb.env.pcie
        cas = []
        state = {}

        # Delete under the host lock before the first CAS is served, then hold the retry past the lease
        def on_cas(tlp, now):
            if tlp.ttype != CAS or tlp.addr != target.addr:
                return None
            cas.append(now)
            if len(cas) == 1:
                mem.cas32(target.addr, 0, 1, source="writer")
                mem.store(target.bucket_addr + 8 * target.slot, bytes(8), source="writer")
                flags = mem.load(target.addr + 5, 1)[0] & 0xFE
                mem.store(target.addr + 5, bytes([flags]), source="writer")
                release_lock(tb, target, 0)
                return None
            if len(cas) == 2:
                state["served"] = now + lease + 300
                return {"delay": lease + 300 - tb.cfg.fabric.read_latency}
            return None
        tb.fabric.add_read_hook(on_cas)
        record = put(tb, key, random_bytes(tb.rng, 20), expect={"status": k.ST_BUSY})

        # Stop the transmit stream just before the retried CAS is served, so the release waits
        await tb.wait_for(lambda: "served" in state, 20000, "retried CAS")
        await tb.wait_for(lambda: tb.now >= state["served"] - 20, 5000, "serve time of the retried CAS")
        link.tx_ready_override = 0
        await tb.wait_for(lambda: record.response is not None, 5000, "BUSY answer")
        answered = tb.now
        await tb.cycles(300)
        check(mem.load32(target.addr) == 3, f"version {mem.load32(target.addr)} while the release waits, "
                                            f"expected 3 from the retried CAS")

        # Reuse the object only after the release has landed
        link.tx_ready_override = None
        await tb.wait_for(lambda: mem.load32(target.addr) == 4, 5000, "release of 4 in memory")
        landed = tb.now
        check(len(cas) == 2, f"{len(cas)} CAS sent, expected the first and its retry")
        mem.cas32(target.addr, 4, 5, source="writer")
        value = random_bytes(tb.rng, 20)
        mem.store(target.addr, object_bytes(key, value, 5, target.lines), source="writer")
        word = slot_word(key_hash(key) >> 16, target.lines, target.addr)
        mem.store(target.bucket_addr + 8 * target.slot, struct.pack("<Q", word), source="writer")
        release_lock(tb, target, 4)
        self.logger.info("BUSY at %d, release landed at %d, object reused after it", answered, landed)
        await tb.cycles(500)
        final = decode_object(mem.load(target.addr, 64 * target.lines))
        check(final["version"] == 6 and final["live"] and final["value"] == value, f"reused object {final}")
        get(tb, key, expect={"status": k.ST_OK, "value": value, "version": 6})
        await tb.drain()


@pyuvm.test()
class CaseRecordReuse(UkvBase):
    """Protocol model case model_record_reuse: a locked GET leaves a read-only lock record on an object
    that the host deletes and later reuses at the record's version. A GET that waited behind it samples
    line 0 under a new host lock and line 1 before the host writes it, and must not return the mix."""

    async def scenario(self, tb):
        k = tb.k
        image = tb.add_table(0, self.geom, 64)
        key = make_key(1)
        value_v1, value_v2, value_v3 = (random_bytes(tb.rng, 80) for _ in range(3))
        target = image.insert(key, value_v1, version=0)
        check(target.lines == 2, "object of the case must have two lines")
        mem = tb.host.mem
        lines = 64 * target.lines
        latest = tb.cfg.fabric.read_latency + tb.cfg.fabric.read_jitter
        await tb.configure(**locked_config(tb, lease=16384, budget=1))
        state = {}
        slot = target.bucket_addr + 8 * target.slot

        def at(cycle, action):
            def hook(now):
                if now >= cycle and action not in state.setdefault("done", []):
                    state["done"].append(action)
                    action()
            tb.cycle_hooks.append(hook)

        # Delete the object while the first GET reads it
        def delete():
            mem.store(slot, bytes(8), source="writer")
            flags = mem.load(target.addr + 5, 1)[0] & 0xFE
            mem.store(target.addr + 5, bytes([flags]), source="writer")
            release_lock(tb, target, 0)

        # Write line 1 of the new value and release
        def finish_line1():
            mem.store(target.addr, object_bytes(key, value_v3, 3, target.lines), source="writer")
            release_lock(tb, target, 2)

        # Lock the object as each GET reads it, writing line 0 of a new value for the second
        def on_read(tlp, now):
            if tlp.ttype != MRD or tlp.addr != target.addr or tlp.len_dw < 32:
                return None
            if "first" not in state:
                state["first"] = now
                mem.cas32(target.addr, 0, 1, source="writer")
                at(now + latest + 100, delete)
            elif "reused" in state and "second" not in state:
                state["second"] = now
                mem.cas32(target.addr, 2, 3, source="writer")
                new = object_bytes(key, value_v3, 3, target.lines)
                mem.store(target.addr + 4, new[4:64], source="writer")
                at(now + latest + 300, finish_line1)
            return None
        tb.fabric.add_read_hook(on_read)

        g1 = get(tb, key, expect={"status": k.ST_NOT_FOUND})
        await tb.wait_for(lambda: target.addr in tb.checker.grants, 30000, "lock of the first GET")
        g2 = get(tb, key, expect={"status": k.ST_OK})

        # Reuse at the record's version once the first GET has answered and its last write has landed
        def reuse(now):
            if "reused" in state or g1.response is None or mem.load32(target.addr) != 4:
                return
            state["reused"] = now
            mem.store(target.addr, object_bytes(key, value_v2, 2, target.lines), source="writer")
            mem.store(slot, struct.pack("<Q", slot_word(key_hash(key) >> 16, target.lines, target.addr)),
                      source="writer")
        tb.cycle_hooks.append(reuse)
        await tb.wait_for(lambda: g2.response is not None, 60000, "answer of the second GET")
        await tb.drain()
        check("second" in state, "the second GET never read the reused object")
        reads = [tlp.time for tlp in tb.fabric.sent if tlp.ttype == MRD and tlp.addr == target.addr and
                 tlp.time >= state["second"]]
        locks = [tlp.time for tlp in tb.fabric.sent if tlp.ttype == CAS and tlp.addr == target.addr and
                 tlp.time < state["reused"]]
        self.logger.info("lock CAS of the first GET at %s, reads of the reused object at %s", locks, reads)
        check(locks, "the first GET never locked the object, so no lock record was made")
        check(len(reads) >= 2, "the second GET did not read the reused object again after the mixed sample")
        got = g2.response.value
        self.logger.info("first GET %d, second GET returned %s", g1.response.status,
                         "V2" if got == value_v2 else "V3" if got == value_v3 else "neither value")
        check(got in (value_v2, value_v3), "second GET returned neither V2 nor V3 whole")


@pyuvm.test()
class Dr6SignatureCollision(UkvBase):
    """GETs of key A while a host writer hammers key B, which shares A's bucket and signature."""

    async def scenario(self, tb):
        k = tb.k
        image = tb.add_table(0, 6, 64)
        key_a = make_key(1)
        key_b = colliding_key(key_a, 6, random.Random(5))
        check(key_hash(key_b) != key_hash(key_a), "collision solver returned the same hash")
        entry_b = image.insert(key_b, random_bytes(tb.rng, 64), version=100)
        entry_a = image.insert(key_a, random_bytes(tb.rng, 64), version=200)
        check(entry_b.slot < entry_a.slot and entry_a.bucket_addr == entry_b.bucket_addr, "layout of the pair")
        await tb.configure(**locked_config(tb, lease=16384, budget=4))
        stats = tb.new_writer_stats()
        until = tb.now + 8000
        tb.writers.spawn(seqlock_writer(tb.host.mem, lambda: entry_b, tb.rng, (20, 200), (5, 30),
                                        lambda e: random_bytes(tb.rng, 64), stats, until, lambda: tb.now), tb.now)
        for index in range(80):
            get(tb, key_a, expect=expect_current(tb, key_a), not_before=tb.now + index * 80)
        await tb.drain()
        cas_on_b = tb.checker.counts["CAS"]
        check(cas_on_b == 0, f"{cas_on_b} CAS sent for GETs of A")
        counted = await tb.read_stats(["STAT_KEY_MISMATCH", "STAT_ATTEMPT_FAIL", "STAT_LOCKED_PATH", "STAT_RESP_OK"])
        check(counted["STAT_KEY_MISMATCH"] >= 80 and counted["STAT_ATTEMPT_FAIL"] == 0
              and counted["STAT_LOCKED_PATH"] == 0 and counted["STAT_RESP_OK"] == 80, f"statistics {counted}")
        self.logger.info("writer updated B %d times; A answered 80 times without a failed attempt", stats.updates)


@pyuvm.test()
class Dr10TagValues(UkvBase):
    """Every transmitted read tag has bits 9:8 of 01 or 10 and every lock tag 11."""

    async def scenario(self, tb):
        k = tb.k
        image = tb.add_table(0, self.geom, 256)
        entries = populate(tb, image, 60, value_len=lambda i: [64, 300][i % 2])
        await tb.configure(**locked_config(tb, lease=8000, budget=1))
        stats = tb.new_writer_stats()
        until = tb.now + 6000
        tb.writers.spawn(seqlock_writer(tb.host.mem, lambda: tb.rng.choice(entries[:4]), tb.rng, (20, 200), (5, 40),
                                        lambda e: None, stats, until, lambda: tb.now), tb.now)
        for index in range(300):
            entry = entries[index % len(entries)]
            if index % 10 == 5:
                put(tb, entry.key, random_bytes(tb.rng, 20), allowed={k.ST_BUSY})
            else:
                get(tb, entry.key, allowed={k.ST_BUSY})
        await tb.drain(40000)
        reads = sum(n for tag, n in tb.checker.tags.items() if tag >> 8 != 3)
        locks = sum(n for tag, n in tb.checker.tags.items() if tag >> 8 == 3)
        self.logger.info("%d read tags and %d lock tags checked, %d distinct", reads, locks, len(tb.checker.tags))
        check(reads > 600 and locks > 0, f"too few tags seen ({reads} read, {locks} lock)")
