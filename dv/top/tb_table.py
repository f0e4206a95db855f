# Top-level tests of the host table layout

import random
import struct

import pyuvm

from dv.common.crc32c import colliding_key, key_field, key_hash
from dv.common.hostmem import Entry, LINE, object_bytes, slot_word
from dv.common.tlp import CAS, MRD, MWR
from dv.top.tb_base import (UkvBase, check, expect_current, get, hold_lock, locked_config, make_key, put,
                            random_bytes, release_lock, report_model, table_register)


def tlps_since(tb, start, kinds=(MRD, CAS, MWR)):
    return [t for t in tb.fabric.sent if t.time >= start and t.ttype in kinds]


def touches(tlp, low, high):
    return tlp.addr < high and low < tlp.addr + max(4 * tlp.len_dw, 4)


def free_slot(tb, bucket):
    words = struct.unpack("<8Q", tb.host.mem.load(bucket, LINE))
    return words.index(0)


def link_slot(tb, bucket, sig, size, addr):
    """Write one slot word by hand, so any size field can be stored."""
    slot = free_slot(tb, bucket)
    tb.host.mem.store(bucket + 8 * slot, struct.pack("<Q", slot_word(sig, size, addr)), source="init")
    return slot


def raw_object(tb, image, bucket, label, key, key_len, value_len, version, lines, sig=None):
    """Link an object whose header the test chooses, filed under a label no request uses."""
    addr = image._allocate(lines)
    body = struct.pack("<IBBH", version, key_len, 1, value_len) + key_field(key)
    body += random_bytes(tb.rng, min(value_len, lines * LINE - len(body)))
    tb.host.mem.store(addr, body + bytes(lines * LINE - len(body)), source="init")
    tb.host.mem.watch(addr, lines * LINE)
    slot = link_slot(tb, bucket, key_hash(key) >> 16 if sig is None else sig, lines, addr)
    entry = Entry(label, addr, lines, image.table_id, bucket, slot, lines)
    image.entries[label] = entry
    return entry


def key_where(predicate, start=0, length=16, limit=200000):
    for index in range(start, start + limit):
        key = make_key(index, length)
        if predicate(key_hash(key)):
            return key
    raise AssertionError("no key found for the predicate")


def apart(image, key, start):
    """A key with its own bucket and conflict entry."""
    hashed = key_hash(key)
    mask = 0xFF & ((1 << image.geom) - 1)
    return key_where(lambda h: (h ^ hashed) & mask, start=start)


async def check_stats(tb, **expected):
    seen = await tb.read_stats(["STAT_" + name for name in expected])
    wrong = {name: seen["STAT_" + name] for name, value in expected.items() if seen["STAT_" + name] != value}
    check(not wrong, f"counters {wrong}, expected {expected}")


def get_reads(tb, start):
    return [(t.addr, t.len_dw) for t in tlps_since(tb, start, (MRD,))]


@pyuvm.test()
class SlotSizeSkip(UkvBase):
    """Slots of the key's signature with size 0, 9 and 15 come before the real object: GET and PUT use only
    the real object and never read the skipped addresses."""

    seed = 430

    async def scenario(self, tb):
        k = tb.k
        image = tb.add_table(0, self.geom, 64)
        key = make_key(7)
        bucket = image.bucket_addr(key)
        sig = key_hash(key) >> 16

        # Link the sized-out decoys ahead of the real object
        decoys = []
        for size in (0, 9, 15):
            addr = image._allocate(1)
            tb.host.mem.store(addr, object_bytes(key, random_bytes(tb.rng, 20), 40, 1), source="init")
            link_slot(tb, bucket, sig, size, addr)
            decoys.append((size, addr))
        entry = image.insert(key, random_bytes(tb.rng, 20), version=60)
        check(entry.slot == 3 and entry.bucket_addr == bucket, "layout of the bucket")
        await tb.configure(**locked_config(tb, lease=8000))

        # Run GET, PUT, GET one at a time
        start = tb.now
        get(tb, key, expect=expect_current(tb, key))
        await tb.drain()
        reads = get_reads(tb, start)
        check(reads == [(bucket, 16), (entry.addr, 16), (entry.addr, 1)],
              f"GET reads {[(hex(a), n) for a, n in reads]}, expected the bucket, the object and its version")
        value = random_bytes(tb.rng, 24)
        put(tb, key, value, expect={"status": k.ST_OK, "version": 62})
        await tb.drain()
        get(tb, key, expect={"status": k.ST_OK, "value": value, "version": 62})
        await tb.drain()
        report_model(tb)

        for size, addr in decoys:
            seen = [t for t in tb.fabric.sent if touches(t, addr, addr + LINE)]
            check(not seen, f"slot of size {size} at {addr:#x} was used: {seen[:3]}")
        await check_stats(tb, RESP_OK=3, KEY_MISMATCH=0, ATTEMPT_FAIL=0, LOCKED_PATH=0, CAS_ISSUED=1)
        self.logger.info("sizes 0, 9 and 15 skipped by two GETs and a PUT")


@pyuvm.test()
class KeyLengthMismatch(UkvBase):
    """Candidates whose header key length is 0, 48 or 80 (the request's 16 in the low bits of the last two)
    are key mismatches ahead of the real object, and a 32-byte key whose only candidate says 33 is NOT_FOUND.
    KEY_MISMATCH counts each exactly once."""

    seed = 431

    async def scenario(self, tb):
        k = tb.k
        image = tb.add_table(0, self.geom, 64)
        key = make_key(11)
        bucket = image.bucket_addr(key)
        for index, length in enumerate((0, 48, 80)):
            raw_object(tb, image, bucket, b"bad-length-%d" % index, key, length, 20, 80, 1)
        entry = image.insert(key, random_bytes(tb.rng, 20), version=90)
        check(entry.slot == 3, "layout of the bucket")
        long_key = key_where(lambda h: True, start=500, length=32)
        long_bucket = image.bucket_addr(long_key)
        check(long_bucket != bucket, "the two keys share a bucket")
        raw_object(tb, image, long_bucket, b"bad-length-33", long_key, 33, 20, 80, 1)
        await tb.configure(**locked_config(tb, lease=8000))

        start = tb.now
        get(tb, key, expect=expect_current(tb, key))
        await tb.drain()
        check(get_reads(tb, start)[-2:] == [(entry.addr, 16), (entry.addr, 1)],
              "the real object was not read last")
        await check_stats(tb, RESP_OK=1, KEY_MISMATCH=3, ATTEMPT_FAIL=0)
        get(tb, long_key, expect={"status": k.ST_NOT_FOUND})
        await tb.drain()
        report_model(tb)
        await check_stats(tb, RESP_OK=1, RESP_NOT_FOUND=1, KEY_MISMATCH=4, ATTEMPT_FAIL=0, LOCKED_PATH=0,
                          CAS_ISSUED=0)


@pyuvm.test()
class InsaneValueLength(UkvBase):
    """A matching key whose value length is over 472, or does not fit its slot, fails every attempt and
    every check under the lock, so the GET answers BUSY at the lease. A PUT then rewrites the header and
    a GET finds the new value."""

    seed = 432

    async def scenario(self, tb):
        k = tb.k
        image = tb.add_table(0, self.geom, 64)
        over_key = make_key(21)
        slot_key = apart(image, over_key, 22)
        over = raw_object(tb, image, image.bucket_addr(over_key), over_key, over_key, 16, 473, 200, 8)
        small = raw_object(tb, image, image.bucket_addr(slot_key), slot_key, slot_key, 16, 25, 300, 1)
        lease = 3000
        await tb.configure(**locked_config(tb, lease=lease, budget=1))
        get(tb, over_key, expect={"status": k.ST_BUSY})
        get(tb, slot_key, expect={"status": k.ST_BUSY})
        await tb.drain()
        report_model(tb)

        # Count the locks taken and check every CAS and release
        total = 0
        for entry, version in ((over, 200), (small, 300)):
            cas = [t for t in tb.fabric.sent if t.ttype == CAS and t.addr == entry.addr]
            releases = [t for t in tb.fabric.sent if t.ttype == MWR and t.addr == entry.addr]
            compares = [struct.unpack("<I", t.payload[:4])[0] for t in cas]
            check(compares == [version + 2 * n for n in range(len(cas))],
                  f"CAS compares {compares} on {entry.addr:#x}, expected each lock from the last release")
            check(len(cas) >= 1 and len(releases) == len(cas),
                  f"{len(cas)} CAS and {len(releases)} releases on {entry.addr:#x}")
            check(tb.host.mem.load32(entry.addr) == version + 2 * len(cas), "final version")
            total += len(cas)
        await check_stats(tb, RESP_BUSY=2, ATTEMPT_FAIL=2, LOCKED_PATH=2, LEASE_EXPIRED=2, KEY_MISMATCH=0,
                          CAS_ISSUED=total, CAS_FAILED=0, RESP_OK=0)

        # Rewrite the short slot's header with a PUT, which checks only the key and live bit
        value = random_bytes(tb.rng, 20)
        version = tb.host.mem.load32(small.addr)
        put(tb, slot_key, value, expect={"status": k.ST_OK, "version": version + 2})
        await tb.drain()
        get(tb, slot_key, expect={"status": k.ST_OK, "value": value, "version": version + 2})
        await tb.drain()
        report_model(tb)
        self.logger.info("%d locks taken before the two leases expired", total)


HIGH_TABLE = (1 << 64) - (1 << 22)
CARRY_TABLE = 0x0000_FFFF_FFE0_0000
TOP_OBJECTS = (1 << 50) - 0x10000
CARRY_OBJECTS = 0x100_FFFF_8000


@pyuvm.test()
class HighAddressTables(UkvBase):
    """Table 0 ends at the top of the 64-bit space, table 1's buckets carry from bit 32 to bit 48, objects lie
    above 2^40 and at the last line below 2^50. Every request reads and writes exactly the addresses the layout
    gives."""

    seed = 433

    async def scenario(self, tb):
        k = tb.k
        geom = 16
        for base in (HIGH_TABLE, CARRY_TABLE):
            tb.host.add_window(base, LINE << geom)
        for base in (TOP_OBJECTS, CARRY_OBJECTS):
            tb.host.add_window(base, 0x10000)
        top = tb.add_table(0, geom, 256, req_id=0x0310, base=HIGH_TABLE, object_base=TOP_OBJECTS, clear=False)
        carry = tb.add_table(1, geom, 256, req_id=0x0311, base=CARRY_TABLE, object_base=CARRY_OBJECTS,
                             clear=False)

        # Pick keys for the top bucket and both sides of the carry
        mask = (1 << geom) - 1
        last = key_where(lambda h: h & mask >= 0xFFF0, start=100)
        plans = [(top, last, (1 << 50) - LINE, 20), (top, make_key(3), None, 300)]
        low = key_where(lambda h: h & mask < 0x8000, start=40)
        high = key_where(lambda h: h & mask >= 0x8000, start=40)
        high2 = key_where(lambda h: h & mask >= 0x8000, start=int.from_bytes(high[:4], "little") + 1)
        plans += [(carry, low, None, 64), (carry, high, None, 150), (carry, high2, None, 472)]
        entries = []
        for image, key, addr, size in plans:
            entries.append(image.insert(key, random_bytes(tb.rng, size), version=2 * tb.rng.randrange(1 << 30),
                                        addr=addr))
        check(top.bucket_addr(last) >= (1 << 64) - 0x400, "top bucket placement")
        check(carry.bucket_addr(low) >> 32 == 0xFFFF and carry.bucket_addr(high) >> 48 == 1,
              "buckets on both sides of the carry")
        await tb.configure(**locked_config(tb, lease=8000))

        # Read back both bases
        for table, base in ((0, HIGH_TABLE), (1, CARRY_TABLE)):
            got = (await tb.read_reg(table_register(k, table, "BASE_HI")) << 32) | \
                await tb.read_reg(table_register(k, table, "BASE_LO"))
            check(got == base, f"table {table} base reads {got:#x}, written {base:#x}")

        # Send each GET alone and check its reads
        for entry in entries:
            start = tb.now
            get(tb, entry.key, table=entry.table, expect=expect_current(tb, entry.key, entry.table))
            await tb.drain()
            expected = [(entry.bucket_addr, 16)]
            expected += [(entry.addr + 256 * n, 16 * min(4, entry.lines - 4 * n)) for n in range((entry.lines + 3) // 4)]
            expected += [(entry.addr, 1)]
            reads = get_reads(tb, start)
            check(reads == expected, f"GET of the object at {entry.addr:#x} read {[(hex(a), n) for a, n in reads]}, "
                                     f"expected {[(hex(a), n) for a, n in expected]}")

        # PUT to the last line below 2^50 and to a bucket past the carry
        for entry in (entries[0], entries[3]):
            start = tb.now
            version = tb.host.mem.load32(entry.addr)
            value = random_bytes(tb.rng, 20)
            put(tb, entry.key, value, table=entry.table, expect={"status": k.ST_OK, "version": version + 2})
            await tb.drain()
            writes = [(t.ttype, t.addr, t.len_dw) for t in tlps_since(tb, start, (CAS, MWR))]
            check(writes == [(CAS, entry.addr, 2), (MWR, entry.addr + 4, 15), (MWR, entry.addr, 1)],
                  f"PUT at {entry.addr:#x} sent {[(n, hex(a), d) for n, a, d in writes]}")
            get(tb, entry.key, table=entry.table, expect={"status": k.ST_OK, "value": value, "version": version + 2})
            await tb.drain()
        report_model(tb)
        await check_stats(tb, RESP_OK=len(entries) + 4, ATTEMPT_FAIL=0, CAS_ISSUED=2)


GEOMETRY_WINDOW = 0x40_0000_0000


@pyuvm.test()
class GeometryLimits(UkvBase):
    """GEOMETRY written 0, 24, 25, 31 and 0xFFFFFFF8: one bucket for 0, and 24 bits of hash for the rest.
    Reads back 0, 24, 24, 24 and 24."""

    seed = 434

    async def scenario(self, tb):
        k = tb.k
        written = {0: 0, 1: 24, 2: 25, 3: 31, 4: 0xFFFF_FFF8}
        acting = {table: 0 if value == 0 else 24 for table, value in written.items()}
        images = {}
        for table, geom in acting.items():
            base = GEOMETRY_WINDOW + (table << 32)
            objects = base + max(LINE << geom, 0x1000)
            tb.host.add_window(base, objects + 0x4000 - base)
            images[table] = tb.add_table(table, geom, 64, req_id=0x0400 + table, base=base, object_base=objects,
                                         clear=False)

        # Keys whose hash bits above 24 would move them under a wider mask
        entries = []
        for table, image in images.items():
            start = 1000 * (table + 1)
            for _ in range(3):
                key = key_where(lambda h: table == 0 or (h >> 24) & 1, start=start)
                start = int.from_bytes(key[:4], "little") + 1
                entries.append(image.insert(key, random_bytes(tb.rng, 40), version=2 * tb.rng.randrange(1 << 20)))
        await tb.configure(**locked_config(tb, lease=8000))
        for table, value in written.items():
            await tb.write_reg(table_register(k, table, "GEOMETRY"), value)
        readback = {table: await tb.read_reg(table_register(k, table, "GEOMETRY")) for table in written}
        self.logger.info("GEOMETRY reads back %s", {t: hex(v) for t, v in readback.items()})
        for table in written:
            check(readback[table] == min(written[table] & 0x1F, 24), f"table {table} GEOMETRY reads {readback[table]:#x}")

        start = tb.now
        for entry in entries:
            get(tb, entry.key, table=entry.table, expect=expect_current(tb, entry.key, entry.table))
        await tb.drain()
        report_model(tb)
        for table, image in images.items():
            reads = sorted(t.addr for t in tlps_since(tb, start, (MRD,))
                           if t.len_dw == 16 and image.base <= t.addr < image.base + (1 << 32))
            expected = sorted(e.bucket_addr for e in entries if e.table == table)
            buckets = [a for a in reads if a not in {e.addr for e in entries}]
            check(buckets == expected, f"table {table} bucket reads {[hex(a) for a in buckets]}, "
                                       f"expected {[hex(a) for a in expected]}")
        await check_stats(tb, RESP_OK=len(entries), ATTEMPT_FAIL=0)


@pyuvm.test()
class Dr6LockedMatchedKey(UkvBase):
    """Key B shares key A's bucket and signature and sits in the slot before it. A is under a host lock, so its
    GET takes the locked path: every CAS goes to A, B is never written, and KEY_MISMATCH counts B once per
    optimistic attempt."""

    seed = 435

    async def scenario(self, tb):
        k = tb.k
        budget = 2
        image = tb.add_table(0, 6, 64)
        key_a = make_key(1)
        key_b = colliding_key(key_a, 6, random.Random(5))
        entry_b = image.insert(key_b, random_bytes(tb.rng, 64), version=100)
        entry_a = image.insert(key_a, random_bytes(tb.rng, 64), version=200)
        check(entry_b.slot < entry_a.slot and entry_a.bucket_addr == entry_b.bucket_addr, "layout of the pair")
        b_before = tb.host.mem.load(entry_b.addr, entry_b.lines * LINE)
        await tb.configure(**locked_config(tb, lease=12000, budget=budget))

        held = hold_lock(tb, entry_a)
        record = get(tb, key_a, expect=dict(expect_current(tb, key_a), version=held + 4))
        await tb.wait_for(lambda: len([t for t in tb.fabric.sent if t.ttype == CAS]) >= 2, 12000,
                          "two CAS while the host holds A")
        release_lock(tb, entry_a, held)
        await tb.drain()
        report_model(tb)

        cas = [t for t in tb.fabric.sent if t.ttype == CAS]
        wrong = [t for t in cas if t.addr != entry_a.addr]
        check(not wrong, f"CAS outside A's object: {wrong}")
        compares = {struct.unpack("<I", t.payload[:4])[0] for t in cas}
        check(compares == {held + 2}, f"CAS compare values {sorted(compares)}, expected only {held + 2}")
        writes = [t for t in tb.fabric.sent if t.ttype == MWR and touches(t, entry_b.addr, entry_b.addr + 128)]
        check(not writes and tb.host.mem.load(entry_b.addr, entry_b.lines * LINE) == b_before, "B was written")
        check(record.response.status == k.ST_OK, "A not answered OK")
        await check_stats(tb, RESP_OK=1, KEY_MISMATCH=budget, ATTEMPT_FAIL=budget, LOCKED_PATH=1,
                          CAS_ISSUED=len(cas), CAS_FAILED=len(cas) - 1)
        self.logger.info("%d CAS on A, none on B", len(cas))


@pyuvm.test()
class VersionWrapStraddle(UkvBase):
    """A GET reads version 0xFFFFFFFE, a PUT locks with CAS to 0xFFFFFFFF and releases 0 before the GET's
    re-read, so that attempt fails and the retry returns the PUT's value at version 0. Then a locked GET
    behind a host lock at 0xFFFFFFFF compares 0 in every CAS, releases 2 and answers 2."""

    seed = 436

    async def scenario(self, tb):
        k = tb.k
        image = tb.add_table(0, self.geom, 64)
        first = make_key(31)
        second = apart(image, first, 32)
        entry = image.insert(first, random_bytes(tb.rng, 64), version=0xFFFF_FFFE)
        locked = image.insert(second, random_bytes(tb.rng, 64), version=0xFFFF_FFFE)
        await tb.configure(**locked_config(tb, lease=12000, budget=2))

        # Hold the GET's first re-read back and send the PUT meanwhile
        delay = 4000
        value = random_bytes(tb.rng, 50)
        state = {}

        def hold_reread(tlp, now):
            if tlp.ttype == MRD and tlp.addr == entry.addr and tlp.len_dw == 1 and "sent" not in state:
                state["sent"] = now
                state["put"] = put(tb, first, value, expect={"status": k.ST_OK, "version": 0})
                return {"delay": delay}
            return None
        tb.fabric.add_read_hook(hold_reread)
        versions = []
        original = tb.fabric.delivered

        def delivered(tlp, read, now):
            if read is not None and read.tlp.addr == entry.addr and tlp.payload and tlp.addr == entry.addr:
                versions.append((read.tlp.len_dw, struct.unpack("<I", tlp.payload[:4])[0]))
            original(tlp, read, now)
        tb.fabric.delivered = delivered
        get(tb, first, expect={"status": k.ST_OK, "value": value, "version": 0})
        await tb.drain(20000)
        report_model(tb)
        check("sent" in state, "the GET sent no version re-read")
        rereads = [v for n, v in versions if n == 1]
        objects = [v for n, v in versions if n > 1]
        check(objects[:1] == [0xFFFF_FFFE] and rereads[:1] == [0],
              f"the GET did not straddle the wrap: object versions {objects}, re-reads {rereads}")
        cas = [t for t in tb.fabric.sent if t.ttype == CAS and t.addr == entry.addr]
        check([struct.unpack("<II", t.payload[:8]) for t in cas] == [(0xFFFF_FFFE, 0xFFFF_FFFF)], f"PUT CAS {cas}")
        check(tb.host.mem.load32(entry.addr) == 0, "version after the PUT")
        await check_stats(tb, RESP_OK=2, ATTEMPT_FAIL=1, LOCKED_PATH=0)

        # Locked GET across the wrap
        held = hold_lock(tb, locked)
        start = tb.now
        get(tb, second, expect=dict(expect_current(tb, second), version=2))
        await tb.wait_for(lambda: len(tlps_since(tb, start, (CAS,))) >= 2, 12000,
                          "two CAS while the host holds the lock")
        release_lock(tb, locked, held)
        await tb.drain()
        report_model(tb)
        cas = [t for t in tlps_since(tb, start, (CAS,))]
        pairs = {struct.unpack("<II", t.payload[:8]) for t in cas}
        check(all(t.addr == locked.addr for t in cas) and pairs == {(0, 1)}, f"CAS {sorted(pairs)} on the wrap")
        releases = [struct.unpack("<I", t.payload[:4])[0] for t in tlps_since(tb, start, (MWR,))]
        check(releases == [2], f"releases {releases}, expected one of 2")
        await check_stats(tb, RESP_OK=3, ATTEMPT_FAIL=3, LOCKED_PATH=1, CAS_ISSUED=1 + len(cas),
                          CAS_FAILED=len(cas) - 1)
        self.logger.info("first versions %s, re-reads %s; %d CAS across the wrap", objects, rereads, len(cas))
