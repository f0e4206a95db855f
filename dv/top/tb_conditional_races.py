# Top-level tests of conditional PUT and DELETE against host threads and resets

import statistics
import struct

import pyuvm

from dv.common.crc32c import key_hash
from dv.common.frames import OP_DELETE, OP_PUT
from dv.common.hostmem import Entry, decode_object, object_bytes, slot_word
from dv.common.tlp import CAS, MRD, MWR
from dv.top.tb_base import (check, distinct_buckets, expect_current, get, hold_lock, locked_config, make_key,
                            populate, random_bytes, release_lock, report_model)
from dv.top.tb_conditional import (COUNTERS, DELETED_FLAGS, ConditionalBase, SpecChecks, answered, bucket_traffic,
                                   cas_compares, check_counters, check_deleted, check_put_stored, locked_get,
                                   object_traffic, plus, read_counters, releases, send, settle, snapshot, version_of,
                                   word)
from dv.top.tb_features import delete_object, move_object, spare_object
from dv.top.tb_targets import TargetBase


def unlink(tb, entry):
    """Clear the object's slot and its live bit; the caller holds the lock."""
    mem = tb.host.mem
    mem.store(entry.bucket_addr + 8 * entry.slot, bytes(8), source="writer")
    flags = mem.load(entry.addr + 5, 1)[0] & 0xFE
    mem.store(entry.addr + 5, bytes([flags]), source="writer")


# DR-11: the version a GET reports after the engine's own read-only lock

@pyuvm.test()
class Dr11LockedGetVersion(ConditionalBase):
    """A GET forced onto the locked path takes the lock at w+2 and answers w+4, the version its release wrote. A
    second GET, admitted before the first reached the locked path, reads the object while that lock is held and
    is excused by its record, so it answers w+4 as well. A conditional PUT with the reported version applies."""

    async def body(self, tb):
        k = tb.k
        image, entries = self.table(tb)
        await tb.configure(**locked_config(tb, lease=16384, budget=1, backoff=64))
        entry = entries[0]
        value = image.read_object(entry.key)["value"]
        base = hold_lock(tb, entry)
        state = {"buckets": 0}

        # Release the host lock as the first CAS leaves, so that CAS takes the lock at base + 2
        def on_request(tlp, now):
            if tlp.ttype == CAS and tlp.addr == entry.addr and "cas" not in state:
                state["cas"] = now
                release_lock(tb, entry, base)
                return None
            grant = tb.checker.grants.get(entry.addr)
            if tlp.ttype == MRD and tlp.addr == entry.addr and tlp.len_dw > 1 and grant is not None \
                    and not grant["released"] and "locked read" not in state:
                state["locked read"] = now
                return {"delay": 3000}
            if tlp.ttype == MRD and tlp.addr == entry.bucket_addr:
                state["buckets"] += 1
                if state["buckets"] == 2:
                    return {"delay": 1500}
            return None
        tb.fabric.add_read_hook(on_request)
        reported = plus(base, 4)
        first = locked_get(tb, entry.key, {"status": k.ST_OK, "version": reported, "value": value})
        await tb.wait_for(lambda: first.accepted is not None, 2000, "first GET accepted")
        second = locked_get(tb, entry.key, {"status": k.ST_OK, "version": reported, "value": value},
                            not_before=first.accepted + 100)
        await answered(tb, [first, second])
        await settle(tb)

        # Check that the second GET read the object while the first held the lock
        grant_time = min(t for t, addr, _, source in tb.host.mem.write_log
                         if addr == entry.addr and source.startswith("engine-cas"))
        release = releases(tb, entry)
        reads = [t for t in object_traffic(tb, entry, state["cas"], (MRD,)) if t.time != state.get("locked read")]
        self.logger.info("lock taken at %d, locked read at %s, release at %s, reads of the second GET at %s",
                         grant_time, state.get("locked read"), [t.time for t in release], [t.time for t in reads])
        check(release and reads and grant_time < reads[0].time and reads[-1].time < release[0].time,
              "the second GET did not read the object inside the first GET's lock")
        check(cas_compares(tb, entry) == [plus(base, 2)], f"CAS compares {cas_compares(tb, entry)}")

        self.logger.info("conditional PUT with the reported version %#x", reported)
        new = random_bytes(tb.rng, 40)
        record = send(tb, OP_PUT, entry.key, new, expected=reported,
                      expect={"status": k.ST_OK, "version": plus(reported, 2)})
        await answered(tb, [record])
        await settle(tb)
        check_put_stored(tb, entry, new, plus(reported, 2), "conditional PUT with the version a locked GET reported")


# DR-12: host delete and host move during the conditional CAS

@pyuvm.test()
class Dr12HostDeleteDuringCas(ConditionalBase):
    """The host deletes the key while a conditional CAS is in flight. The CAS finds the even version of the
    delete (or first the odd one, then the even one on its retry with the same e), the request reads the
    bucket again and answers NOT_FOUND, never VERSION_MISMATCH."""

    async def body(self, tb):
        k = tb.k
        mem = tb.host.mem
        image, entries = self.table(tb)
        await tb.configure(**locked_config(tb, lease=16384, backoff=64))
        fast, slow = entries[0], entries[1]
        state = {}

        # Delete fast while its CAS is in flight; lock slow as its CAS leaves and release after it was served
        def on_cas(tlp, now):
            if tlp.ttype != CAS:
                return None
            if tlp.addr == fast.addr and "fast" not in state:
                state["fast"] = now
                delete_object(tb, fast, now + 5, state)
            if tlp.addr == slow.addr and "slow" not in state:
                state["slow"] = now
                state["slow base"] = hold_lock(tb, slow)
                unlink(tb, slow)
            return None

        def on_served(tlp, old, now):
            if tlp.addr == slow.addr and "slow released" not in state:
                state["slow released"] = (now, old)
                release_lock(tb, slow, state["slow base"])
        tb.fabric.add_read_hook(on_cas)
        tb.host.cas_hooks.append(on_served)
        start = await read_counters(tb, COUNTERS)
        versions = {entry.key: version_of(tb, entry) for entry in (fast, slow)}
        mark = tb.now
        records = [send(tb, OP_DELETE, fast.key, expected=versions[fast.key], expect={"status": k.ST_NOT_FOUND}),
                   send(tb, OP_PUT, slow.key, b"never", expected=versions[slow.key],
                        expect={"status": k.ST_NOT_FOUND})]
        await answered(tb, records)
        await settle(tb)
        for entry, name in ((fast, "conditional DELETE, host delete done before the CAS"),
                            (slow, "conditional PUT, host delete holding the lock over the first CAS")):
            expected = versions[entry.key]
            compares = cas_compares(tb, entry, mark)
            wanted = 1 if entry is fast else 2
            check(compares == [expected] * wanted, f"{name}: CAS compares {[hex(c) for c in compares]}, expected "
                                                   f"{wanted} compare of e = {expected:#x}")
            writes = object_traffic(tb, entry, mark, (MWR,)) + bucket_traffic(tb, entry, mark, (MWR,))
            check(not writes, f"{name}: the engine wrote {writes[:2]}")
            last_cas = object_traffic(tb, entry, mark, (CAS,))[-1].time
            check(bucket_traffic(tb, entry, last_cas, (MRD,)), f"{name}: no bucket read after the CAS")
            obj = decode_object(mem.load(entry.addr, 64))
            check(obj["version"] == plus(expected, 2) and not obj["live"],
                  f"{name}: object at {obj['version']:#x}, live {obj['live']}, expected the host's delete")
        check(state["slow released"][1] == plus(versions[slow.key], 1), "first CAS of the PUT did not find the host "
                                                                         "lock")
        await check_counters(tb, start, {"RESP_NOT_FOUND": 2, "RESP_MISMATCH": 0, "CAS_ISSUED": 3,
                                         "ATTEMPT_FAIL": 2}, "host deletes during conditional CAS")


@pyuvm.test()
class Dr12HostMoveDuringCas(ConditionalBase):
    """The host moves the key to a new object with the same version while a conditional PUT's CAS is in flight.
    The CAS finds the even version of the old object's release, the request reads the bucket again, finds the
    new object at e and applies there: no false VERSION_MISMATCH."""

    async def body(self, tb):
        k = tb.k
        mem = tb.host.mem
        image, entries = self.table(tb)
        await tb.configure(**locked_config(tb, lease=16384, backoff=64))
        entry = entries[0]
        new_addr = spare_object(tb, image, entry.lines)
        expected = version_of(tb, entry)
        old_before = mem.load(entry.addr, 64 * entry.lines)
        state = {}

        def on_cas(tlp, now):
            if tlp.ttype == CAS and tlp.addr == entry.addr and "cas" not in state:
                state["cas"] = now
                move_object(tb, image, entry, new_addr, expected, now + 5, state)
            return None
        tb.fabric.add_read_hook(on_cas)
        value = random_bytes(tb.rng, 70)
        record = send(tb, OP_PUT, entry.key, value, expected=expected,
                      expect={"status": k.ST_OK, "version": plus(expected, 2)})
        await answered(tb, [record])
        await settle(tb)
        what = f"conditional PUT e = {expected:#x}, key moved to {new_addr:#x} at the same version during its CAS"
        check("moved" in state and state["moved"] < state["cas"] + tb.cfg.fabric.read_latency,
              f"{what}: the move did not finish before the CAS was served")
        locks = [(t.addr, word(t)) for t in tb.fabric.sent if t.ttype == CAS]
        check(locks == [(entry.addr, expected), (new_addr, expected)],
              f"{what}: CAS {[(hex(a), hex(v)) for a, v in locks]}, expected e on the old then the new object")
        moved = image.entries[entry.key]
        check_put_stored(tb, moved, value, plus(expected, 2), what)
        old_now = mem.load(entry.addr, 64 * entry.lines)
        check(old_now[4:5] == old_before[4:5] and old_now[6:] == old_before[6:] and not old_now[5] & 1
              and struct.unpack("<I", old_now[:4])[0] == plus(expected, 2),
              f"{what}: the old object was changed beyond the host's move")
        check(not object_traffic(tb, entry, kinds=(MWR,)), f"{what}: the engine wrote the old object")
        get(tb, entry.key, expect={"status": k.ST_OK, "value": value, "version": plus(expected, 2)})
        await settle(tb)


# DR-13 and DR-14: the slot search under a DELETE's lock

def bucket_mates(image, count, limit=20000):
    """count keys of one bucket, each alone with its signature there."""
    groups = {}
    for index in range(limit):
        key = make_key(index)
        bucket = image.bucket_addr(key)
        group = groups.setdefault(bucket, [])
        if all(key_hash(key) >> 16 != key_hash(other) >> 16 for other in group):
            group.append(key)
        if len(group) == count:
            return group
    raise AssertionError(f"no bucket holds {count} keys among the first {limit}")


@pyuvm.test()
class Dr13DeleteSlotRefilled(ConditionalBase):
    """DR-13: a DELETE reads X in slot 2, the host deletes X's key and inserts W into slot 2, and the DELETE's
    retried CAS takes X's lock. The slot search finds no slot linking X, so the DELETE releases X, restarts and
    answers NOT_FOUND, and W's slot is untouched. DR-14: a conditional DELETE whose CAS takes the lock of an
    object the host unlinked and released at e restarts after its own release of e+2 and answers NOT_FOUND,
    not VERSION_MISMATCH on the version it wrote."""

    async def body(self, tb):
        k = tb.k
        mem = tb.host.mem
        image = tb.add_table(0, self.geom, 128, delete=True)
        mates = bucket_mates(image, 4)
        fillers, key, newcomer = mates[:2], mates[2], mates[3]
        for filler in fillers:
            image.insert(filler, random_bytes(tb.rng, 60), version=20)
        target = image.insert(key, random_bytes(tb.rng, 60), version=40)
        check(target.slot == 2, f"X landed in slot {target.slot}")
        others = distinct_buckets([e for e in populate(tb, image, 16, start=50000)
                                   if e.bucket_addr != target.bucket_addr], 2)
        w_addr = spare_object(tb, image, 2)
        await tb.configure(**locked_config(tb, lease=16384, backoff=64))
        state = {}

        def insert_newcomer():
            mem.store(w_addr, object_bytes(newcomer, b"newcomer", 0, 2), source="writer")
            word_w = slot_word(key_hash(newcomer) >> 16, 2, w_addr)
            mem.store(target.bucket_addr + 16, struct.pack("<Q", word_w), source="writer")
            image.entries[newcomer] = Entry(newcomer, w_addr, 2, 0, target.bucket_addr, 2, 2)
            state["inserted"] = (tb.now, word_w)

        def on_cas(tlp, now):
            if tlp.ttype == CAS and tlp.addr == target.addr and "cas" not in state:
                state["cas"] = now
                delete_object(tb, target, now + 5, state)
                tb.cycle_hooks.append(lambda cycle: cycle == now + 100 and insert_newcomer())
            return None
        tb.fabric.add_read_hook(on_cas)
        version = version_of(tb, target)
        mark = tb.now
        record = send(tb, OP_DELETE, key, expect={"status": k.ST_NOT_FOUND})
        await answered(tb, [record])
        await settle(tb)
        what = "DR-13: DELETE of X in slot 2 while the host deletes X's key and inserts W into slot 2"
        check("inserted" in state and state["inserted"][0] < state["cas"] + tb.cfg.fabric.read_latency,
              f"{what}: W not inserted before the CAS was served")
        compares = cas_compares(tb, target, mark)
        check(compares == [version, plus(version, 2)], f"{what}: CAS compares {[hex(c) for c in compares]}, "
                                                       f"expected {version:#x} then {plus(version, 2):#x}")
        check(not bucket_traffic(tb, target, mark, (MWR,)), f"{what}: the engine wrote the bucket")
        bucket = struct.unpack("<8Q", mem.load(target.bucket_addr, 64))
        check(bucket[2] == state["inserted"][1], f"{what}: slot 2 holds {bucket[2]:#x}, expected W's link")
        writes = object_traffic(tb, target, mark, (MWR,))
        check([(t.addr, t.ro, word(t)) for t in writes] == [(target.addr, 0, plus(version, 4))],
              f"{what}: writes to X {writes}, expected only the restart release of {plus(version, 4):#x}")
        flags = mem.load(target.addr + 5, 1)[0]
        check(flags & (1 | DELETED_FLAGS) == 0, f"{what}: X's flags {flags:#04x} changed by the engine")
        release_time = writes[0].time if writes else tb.now
        check(bucket_traffic(tb, target, release_time, (MRD,)), f"{what}: no bucket read after the restart")
        check(not object_traffic(tb, target, release_time + 1), f"{what}: TLP to X after the restart release")
        get(tb, newcomer, expect=expect_current(tb, newcomer))
        await settle(tb)

        self.logger.info("DR-14: conditional DELETE takes the lock of an object unlinked and released at e")
        entry = others[0]
        base = hold_lock(tb, entry)
        expected = plus(base, 2)

        def unlink_and_release(tlp, now):
            if tlp.ttype == CAS and tlp.addr == entry.addr and "dr14" not in state:
                state["dr14"] = now
                unlink(tb, entry)
                release_lock(tb, entry, base)
            return None
        tb.fabric.add_read_hook(unlink_and_release)
        mark = tb.now
        record = send(tb, OP_DELETE, entry.key, expected=expected, expect={"status": k.ST_NOT_FOUND})
        await answered(tb, [record])
        await settle(tb)
        what = f"DR-14: conditional DELETE e = {expected:#x} on an object the host unlinked and released at e"
        check(cas_compares(tb, entry, mark) == [expected], f"{what}: CAS compares {cas_compares(tb, entry, mark)}")
        writes = object_traffic(tb, entry, mark, (MWR,))
        check([(t.addr, word(t)) for t in writes] == [(entry.addr, plus(expected, 2))],
              f"{what}: writes {writes}, expected the release of {plus(expected, 2):#x} alone")
        check(not bucket_traffic(tb, entry, mark, (MWR,)), f"{what}: slot clear sent")
        check(not object_traffic(tb, entry, writes[0].time + 1 if writes else tb.now),
              f"{what}: TLP to the object after the restart release")


# DR-15: requests chained behind a DELETE

@pyuvm.test()
class Dr15ChainedBehindDelete(ConditionalBase):
    """A plain GET, a locked GET and a PUT of one key wait behind a DELETE that owns the key. Woken by its final
    release, each reads the bucket, finds the key gone and answers NOT_FOUND. No TLP reaches the deleted object
    after the DELETE's release."""

    async def body(self, tb):
        k = tb.k
        image, entries = self.table(tb)
        await tb.configure(**locked_config(tb, lease=16384, budget=1, backoff=64))
        entry = entries[0]
        start = await read_counters(tb, COUNTERS)
        before = snapshot(tb, entry)
        base = hold_lock(tb, entry)
        mark = tb.now

        # The GET reaches the locked path after the DELETE has taken the key's entry
        locked = get(tb, entry.key, expect={"status": k.ST_NOT_FOUND})
        await tb.wait_for(lambda: locked.accepted is not None, 2000, "GET accepted")
        delete = send(tb, OP_DELETE, entry.key, expect={"status": k.ST_OK, "version": plus(base, 4)},
                      not_before=locked.accepted + 100)
        plain = get(tb, entry.key, expect={"status": k.ST_NOT_FOUND}, not_before=locked.accepted + 200)
        await tb.wait_for(lambda: tb.now > locked.accepted + 2500, 4000, "locked GET chained")
        writer = send(tb, OP_PUT, entry.key, b"never", expect={"status": k.ST_NOT_FOUND})
        await tb.cycles(300)
        release_lock(tb, entry, base)
        await answered(tb, [locked, delete, plain, writer], 40000)
        await settle(tb)

        what = "GETs and a PUT chained behind a DELETE"
        held = bytearray(before[1])
        held[0:4] = struct.pack("<I", plus(base, 1))
        check_deleted(tb, entry, (before[0], bytes(held)), plus(base, 2), mark, what)
        release = releases(tb, entry, mark)[-1]
        late = object_traffic(tb, entry, release.time + 1)
        check(not late, f"{what}: TLPs to the deleted object after its release at {release.time}: {late[:3]}")
        buckets = bucket_traffic(tb, entry, release.time, (MRD,))
        check(len(buckets) == 3, f"{what}: {len(buckets)} bucket reads after the release, expected one per waiter")
        await check_counters(tb, start, {"CONFLICT_WAIT": 3, "LOCKED_PATH": 1, "RESP_NOT_FOUND": 3, "RESP_OK": 1},
                             what)


# DR-16: reset in the middle of a DELETE and the host's repair

def repair(tb, image):
    """Repair procedure of host software after a reset: objects left odd by the engine."""
    mem = tb.host.mem
    done = []
    for entry in {e.addr: e for e in image.entries.values()}.values():
        version = mem.load32(entry.addr)
        if version % 2 == 0:
            continue
        bucket = struct.unpack("<8Q", mem.load(entry.bucket_addr, 64))
        linked = [index for index, slot in enumerate(bucket) if slot and (slot >> 20) << 6 == entry.addr]
        flags = mem.load(entry.addr + 5, 1)[0]
        if linked and not flags & DELETED_FLAGS:
            mem.store32(entry.addr, version + 1, source="writer")
            done.append((entry.addr, "released"))
            continue
        for index in linked:
            mem.store(entry.bucket_addr + 8 * index, bytes(8), source="writer")
        mem.store(entry.addr + 5, bytes([(flags & 0xFE) | DELETED_FLAGS]), source="writer")
        mem.store32(entry.addr, version + 1, source="writer")
        done.append((entry.addr, "deleted"))
    return done


@pyuvm.test()
class Dr16ResetMidDelete(ConditionalBase):
    """Posted credits run out after a DELETE's slot clear, and a reset drops its flags write and release. The
    host repair finishes the DELETE: the key is absent and a GET answers NOT_FOUND. A reset while a DELETE's
    bucket read under the lock is in flight leaves the object linked and odd, and the repair releases it."""

    def config(self):
        cfg = super().config()
        cfg.fabric.credits = dict(cfg.fabric.credits, ph=1, pd=16)
        cfg.fabric.credit_withhold_probability = 0.0
        return cfg

    async def body(self, tb):
        k = tb.k
        mem = tb.host.mem
        link = tb.env.pcie
        image, entries = self.table(tb)
        registers = locked_config(tb, lease=16384, backoff=64)
        await tb.configure(**registers)

        # Keep the one posted credit announced at reset and withhold every credit returned
        link.held_classes = {"ph", "pd"}
        entry, linked_entry = entries[0], entries[1]
        version = version_of(tb, entry)
        mark = tb.now
        record = send(tb, OP_DELETE, entry.key, expect={"status": k.ST_OK, "version": plus(version, 2)})
        await tb.wait_for(lambda: bucket_traffic(tb, entry, mark, (MWR,)) or record.response is not None, 8000,
                          "slot clear sent")
        report_model(tb)
        # The answer may leave once the release is in the transmit queue, ahead of the writes
        check(record.response is None or record.response.status == k.ST_OK,
              f"DELETE answered {record.response and record.response.status} while its writes waited for credits")
        await tb.cycles(400)
        posted = [t for t in tb.fabric.sent if t.ttype == MWR and t.time >= mark]
        check(len(posted) == 1 and posted[0].addr == entry.bucket_addr + 8 * entry.slot,
              f"one posted credit: expected the slot clear alone on the stream, seen {posted}")
        await tb.reset()
        tb.expect_no_response_for_lost()
        link.held_classes = set()
        await tb.configure(**registers)
        obj = decode_object(mem.load(entry.addr, 64))
        slot = struct.unpack("<Q", mem.load(entry.bucket_addr + 8 * entry.slot, 8))[0]
        self.logger.info("after the reset: version %#x, live %s, slot %#x", obj["version"], obj["live"], slot)
        check(obj["version"] == plus(version, 1) and obj["live"] and slot == 0,
              f"reset after the slot clear: expected the object odd, live and unlinked, seen {obj['version']:#x}, "
              f"live {obj['live']}, slot {slot:#x}")
        check(record.response is None or (record.response.status == k.ST_OK
                                          and record.response.version == plus(version, 2)),
              f"DELETE in flight at the reset answered {record.response and record.response.status}")

        self.logger.info("reset while the bucket read under a DELETE's lock is in flight")
        second = linked_entry
        second_version = version_of(tb, second)
        mark = tb.now
        send(tb, OP_DELETE, second.key, expect={"status": k.ST_OK, "version": plus(second_version, 2)})
        await tb.wait_for(lambda: second.addr in tb.checker.grants and bucket_traffic(tb, second, tb.checker.grants[
            second.addr]["granted"], (MRD,)), 8000, "bucket read under the lock")
        await tb.reset()
        tb.expect_no_response_for_lost()
        await tb.configure(**registers)
        check(version_of(tb, second) == plus(second_version, 1), "second object not left odd by the reset")

        repaired = repair(tb, image)
        self.logger.info("repair: %s", [(hex(addr), how) for addr, how in repaired])
        check(sorted(repaired) == sorted([(entry.addr, "deleted"), (second.addr, "released")]),
              f"repair found {repaired}, expected the first object deleted and the second released")
        obj = mem.load(entry.addr, 64)
        check(obj[5] == DELETED_FLAGS and struct.unpack("<I", obj[:4])[0] == plus(version, 2),
              "repaired object not marked deleted at v+2")
        get(tb, entry.key, expect={"status": k.ST_NOT_FOUND})
        send(tb, OP_DELETE, entry.key, expect={"status": k.ST_NOT_FOUND})
        get(tb, second.key, expect=expect_current(tb, second.key))
        await settle(tb)


# latency of DELETE and conditional PUT

@pyuvm.test()
class DeleteConditionalLatency(TargetBase):
    """Engine latency of uncontended DELETEs and conditional PUTs beyond their four host round trips: the bucket,
    the first line, the CAS, and under the lock the bucket again (DELETE) or the first line again (PUT)."""

    count = 200
    gap = 100

    async def scenario(self, tb):
        k = tb.k
        tb.spec11 = SpecChecks(tb, self.logger)
        image = tb.add_table(0, 12, 4096, delete=True)
        entries = distinct_buckets(populate(tb, image, 1024, value_len=64), 2 * self.count)
        original = tb.fabric.delivered

        def delivered(tlp, read, now):
            if read is not None:
                read.tlp.delivered = now
            original(tlp, read, now)
        tb.fabric.delivered = delivered
        await tb.configure()
        start = tb.now + 20
        records = []
        for index, entry in enumerate(entries):
            version = version_of(tb, entry)
            expect = {"status": k.ST_OK, "version": plus(version, 2)}
            if index % 2:
                records.append(("conditional PUT", entry, send(tb, OP_PUT, entry.key, random_bytes(tb.rng, 64),
                                                               expected=version, expect=expect,
                                                               not_before=start + self.gap * index)))
            else:
                records.append(("DELETE", entry, send(tb, OP_DELETE, entry.key, expect=expect,
                                                      not_before=start + self.gap * index)))
        await tb.drain(60000)

        latencies = {"DELETE": [], "conditional PUT": []}
        trips = {"DELETE": 4, "conditional PUT": 4}
        problems = []
        for name, entry, record in records:
            response = record.response
            if response is None or response.status != k.ST_OK:
                problems.append(f"{name} {record.request.request_id}: {response and response.status}")
                continue
            window = (record.accepted, record.first_response_beat)
            reads = [t for t in bucket_traffic(tb, entry, kinds=(MRD,)) + object_traffic(tb, entry, kinds=(MRD, CAS))]
            inside = [t for t in reads if window[0] <= t.time <= window[1] and getattr(t, "delivered", None)
                      and t.delivered <= window[1]]
            if len(inside) != trips[name] or len(reads) != trips[name]:
                problems.append(f"{name} {record.request.request_id}: {len(inside)} of {len(reads)} round trips in "
                                f"its window, expected {trips[name]}")
                continue
            latencies[name].append(window[1] - window[0] - sum(t.delivered - t.time for t in inside))
        for name, values in latencies.items():
            if not values:
                continue
            values.sort()
            self.logger.info("LATENCY %s: median %.1f, 99th percentile %d cycles beyond %d round trips, %d requests "
                             "one per %d cycles", name, statistics.median(values),
                             values[int(0.99 * (len(values) - 1))], trips[name], len(values), 2 * self.gap)
        check(not problems, f"{len(problems)} requests not answered OK or not matched to their round trips: "
                            f"{problems[:6]}")
        report_model(tb)
        check(all(len(values) == self.count for values in latencies.values()),
              f"latencies measured: { {name: len(values) for name, values in latencies.items()} }")
