# Top-level tests of the GET and PUT paths

import struct

import pyuvm

from dv.common.frames import OP_GET, OP_PUT, build_frame
from dv.common.hostmem import decode_object, lines_for, put_image
from dv.common.tlp import CA, CAS, MRD, MWR
from dv.common.writers import seqlock_writer
from dv.top.env import HOST_BASE, TestbenchError
from dv.top.tb_base import (UkvBase, build_options, check, expect_current, get, hold_lock, locked_config, make_key,
                            populate, put, random_bytes, release_lock)


# GET path

@pyuvm.test()
class GetBasic(UkvBase):
    """GETs of keys of every length and values of every size, misses and statistics."""

    async def scenario(self, tb):
        k = tb.k
        image = tb.add_table(0, 5, 512)
        sizes = [0, 1, 23, 24, 64, 100, 216, 217, 300, 472]
        entries = populate(tb, image, 40, key_len=lambda i: 1 + i % 32, value_len=lambda i: sizes[i % len(sizes)])
        await tb.configure()
        count = 0
        for round_ in range(2):
            for entry in entries:
                get(tb, entry.key, expect=expect_current(tb, entry.key))
                count += 1
        misses = [make_key(1000 + i, 1 + i % 32) for i in range(12)]
        for key in misses:
            get(tb, key, expect={"status": k.ST_NOT_FOUND})
        self.logger.info("sent %d GETs of present keys and %d misses", count, len(misses))
        await tb.drain()
        stats = await tb.read_stats(["STAT_RX_FRAMES", "STAT_GET_REQUESTS", "STAT_RESP_OK", "STAT_RESP_NOT_FOUND",
                                     "STAT_TX_FRAMES", "STAT_ATTEMPT_FAIL", "STAT_LOCKED_PATH"])
        expected = {"STAT_RX_FRAMES": count + len(misses), "STAT_GET_REQUESTS": count + len(misses),
                    "STAT_RESP_OK": count, "STAT_RESP_NOT_FOUND": len(misses), "STAT_TX_FRAMES": count + len(misses),
                    "STAT_ATTEMPT_FAIL": 0, "STAT_LOCKED_PATH": 0}
        check(stats == expected, f"statistics {stats}, expected {expected}")
        inflight = await tb.read_reg(k.REG_TABLE_BASE + k.REG_TBL_INFLIGHT)
        check(inflight == 0, f"INFLIGHT {inflight} after draining")


@pyuvm.test()
class FrameChecks(UkvBase):
    """One frame per drop reason, and the requests answered at once."""

    async def scenario(self, tb):
        k = tb.k
        put_built, ido_built, tables = build_options()
        image = tb.add_table(0, 6, 64, put=False)
        tb.add_table(1, 6, 64, put=True, base=HOST_BASE + 0x400000)
        tb.cfg.engine.tables[1].enable = True
        entries = populate(tb, image, 8)
        await tb.configure()
        key = entries[0].key
        drops = [
            ("RUNT", {"truncate": 80}), ("RUNT", {"truncate": 89}),
            ("ETHERTYPE", {"ethertype": 0x86DD}), ("IP_HEADER", {"ip_version_ihl": 0x46}),
            ("IP_HEADER", {"ip_version_ihl": 0x65}), ("FRAGMENT", {"ip_flags": 1}), ("FRAGMENT", {"frag": 8}),
            ("DST_MAC", {"dst_mac": "02:00:00:00:00:02"}), ("DST_MAC", {"dst_mac": "ff:ff:ff:ff:ff:ff"}),
            ("DST_IP", {"dst_ip": "10.0.0.2"}), ("PROTOCOL", {"proto": 6}), ("UDP_PORT", {"dport": 7001}),
            ("IP_CSUM", {"bad_ip_csum": True}), ("UDP_CSUM", {"bad_udp_csum": True}),
            ("LENGTH", {"udp_len_delta": -2}), ("MAGIC", {"magic": 0x554C}), ("KEY_LEN", {"key_len": 0}),
            ("KEY_LEN", {"key_len": 33}),
        ]
        counts = {}
        for reason, faults in drops:
            record = tb.send(tb.request(OP_GET, key), faults=faults)
            check(record.fate == "drop" and record.detail == getattr(k, "STAT_DROP_" + reason),
                  f"model classifies {faults} as {record.fate}/{record.detail}, not DROP_{reason}")
            counts[reason] = counts.get(reason, 0) + 1
        tb.send(tb.request(OP_GET, key), tuser=True)
        counts["MAC_ERROR"] = 1
        truncated = tb.request(OP_GET, key)
        frame = build_frame(truncated, tb.engine_endpoint, truncated.client)
        tb.send_raw(frame[:-1])
        counts["RUNT"] += 1

        # accepted with a zero UDP checksum and junk past the key length
        get(tb, key, expect=expect_current(tb, key))
        zero = tb.request(OP_GET, key)
        record = tb.send(zero, faults={"udp_csum_zero": True})
        record.expect = expect_current(tb, key)
        junk = tb.request(OP_GET, key, key_field_bytes=key + b"\xA5" * (32 - len(key)))
        record = tb.send(junk)
        record.expect = expect_current(tb, key)

        answered = [(tb.request(OP_GET, key), {"opcode": 0x03}, k.ST_UNSUPPORTED),
                    (tb.request(OP_PUT, key, 0, b"x" * 8), {}, k.ST_UNSUPPORTED),
                    (tb.request(OP_GET, key, 5), {}, k.ST_BAD_TABLE),
                    (tb.request(OP_GET, key, 7), {}, k.ST_BAD_TABLE)]
        if put_built:
            answered.append((tb.request(OP_PUT, key, 1, b"y" * 473), {}, k.ST_TOO_LARGE))
        for request, faults, status in answered:
            record = tb.send(request, faults=faults)
            check(record.fate == "answer" and record.detail == status,
                  f"model gives {record.fate}/{record.detail} for request {request.request_id}, expected {status}")
        await tb.drain()
        await tb.cycles(200)
        names = ["RUNT", "MAC_ERROR", "ETHERTYPE", "IP_HEADER", "FRAGMENT", "DST_MAC", "DST_IP", "PROTOCOL",
                 "UDP_PORT", "IP_CSUM", "UDP_CSUM", "LENGTH", "MAGIC", "KEY_LEN"]
        for name in names:
            got = await tb.read_stat(getattr(k, "STAT_DROP_" + name))
            check(got == counts.get(name, 0), f"DROP_{name} counted {got}, expected {counts.get(name, 0)}")
        frames = await tb.read_stat(k.STAT_RX_FRAMES)
        total = sum(counts.values()) + 3 + len(answered)
        check(frames == total, f"RX_FRAMES {frames}, expected {total}")
        expected = {"UNSUPP": sum(1 for _, _, s in answered if s == k.ST_UNSUPPORTED),
                    "BAD_TABLE": 2, "TOO_LARGE": int(bool(put_built))}
        for name, value in expected.items():
            got = await tb.read_stat(getattr(k, "STAT_RESP_" + name))
            check(got == value, f"RESP_{name} counted {got}, expected {value}")


# PUT path

@pyuvm.test()
class PutThenGet(UkvBase):
    """PUT stores the object byte for byte and a GET after it returns the new value."""

    async def scenario(self, tb):
        k = tb.k
        image = tb.add_table(0, self.geom, 512)
        entries = populate(tb, image, 24, value_len=lambda i: [10, 60, 100, 200, 300, 440][i % 6])
        dead = image.insert(make_key(500), b"gone" * 4, version=10, live=False)
        await tb.configure()
        expectations = []
        for entry in entries[:18]:
            old = tb.tables[0].read_object(entry.key)
            value = random_bytes(tb.rng, tb.rng.randint(0, 64 * entry.lines - 40))
            version = (old["version"] + 2) & 0xFFFFFFFF
            put(tb, entry.key, value, expect={"status": k.ST_OK, "version": version})
            get(tb, entry.key, expect={"status": k.ST_OK, "value": value, "version": version})
            expectations.append((entry, value, version))
        # two PUTs in a row on one key apply in arrival order
        entry = entries[18]
        old = tb.tables[0].read_object(entry.key)
        first, second = random_bytes(tb.rng, 16), random_bytes(tb.rng, 20)
        put(tb, entry.key, first, expect={"status": k.ST_OK, "version": (old["version"] + 2) & 0xFFFFFFFF})
        put(tb, entry.key, second, expect={"status": k.ST_OK, "version": (old["version"] + 4) & 0xFFFFFFFF})
        get(tb, entry.key, expect={"status": k.ST_OK, "value": second, "version": (old["version"] + 4) & 0xFFFFFFFF})
        expectations.append((entry, second, (old["version"] + 4) & 0xFFFFFFFF))
        # too large, missing, and linked but not live, which fails every attempt
        small = entries[19]
        put(tb, small.key, bytes(64 * small.lines - 39), expect={"status": k.ST_TOO_LARGE})
        put(tb, make_key(900), b"new", expect={"status": k.ST_NOT_FOUND})
        put(tb, dead.key, b"new", expect={"status": k.ST_BUSY})
        await tb.drain()
        for entry, value, version in expectations:
            written = lines_for(len(value))
            stored = tb.host.mem.load(entry.addr, written * 64)
            wanted = struct.pack("<I", version) + put_image(entry.key, value, written)
            if stored != wanted:
                offset = next(i for i in range(len(stored)) if stored[i] != wanted[i])
                raise TestbenchError(f"object of {entry.key!r} ({entry.lines} lines, value {len(value)} bytes) "
                                     f"differs from the PUT image from byte {offset}: stored "
                                     f"{stored[offset:offset + 16].hex()}, expected {wanted[offset:offset + 16].hex()}")
        self.logger.info("%d stored objects match their PUT images byte for byte", len(expectations))
        stats = await tb.read_stats(["STAT_PUT_REQUESTS", "STAT_RESP_TOO_LARGE"])
        check(stats["STAT_PUT_REQUESTS"] == 23 and stats["STAT_RESP_TOO_LARGE"] == 1, f"statistics {stats}")


@pyuvm.test()
class Dr1StagedImageAndVersionReread(UkvBase):
    """PUT images staged while GET version re-reads land late; nothing mixes."""

    async def scenario(self, tb):
        k = tb.k
        image = tb.add_table(0, self.geom, 512)
        entries = populate(tb, image, 48, value_len=lambda i: 472 if i % 2 else 200)
        tb.fabric.add_read_hook(lambda tlp, now: {"delay": 300} if tlp.ttype == MRD and tlp.len_dw == 1 else None)
        await tb.configure()
        readers, writers = entries[:24], entries[24:]
        stored = []
        for index in range(96):
            entry = readers[index % len(readers)]
            get(tb, entry.key, expect=expect_current(tb, entry.key))
            if index % 3 == 0:
                target = writers[(index // 3) % len(writers)]
                if target.key not in [e.key for e, _ in stored]:
                    value = random_bytes(tb.rng, 64 * target.lines - 40)
                    put(tb, target.key, value, expect={"status": k.ST_OK})
                    stored.append((target, value))
        await tb.drain()
        for entry, value in stored:
            obj = decode_object(tb.host.mem.load(entry.addr, entry.lines * 64))
            if obj["value"] != value:
                offset = next((i for i in range(min(len(value), len(obj["value"]))) if obj["value"][i] != value[i]),
                              None)
                raise TestbenchError(f"object {entry.key!r} ({entry.lines} lines) holds a mixed value after its PUT: "
                                     f"value length {obj['value_len']} for {len(value)}, first difference at value "
                                     f"byte {offset}")


# corner cases of the locked path

@pyuvm.test()
class BusyAfterLease(UkvBase):
    """A host writer holds the lock through the retry budget and past the lease: BUSY, not a hang."""

    async def scenario(self, tb):
        k = tb.k
        image = tb.add_table(0, self.geom, 64)
        entries = populate(tb, image, 4)
        await tb.configure(**locked_config(tb, lease=3000))
        entry = entries[0]
        version = hold_lock(tb, entry)
        start = tb.now
        record = get(tb, entry.key, expect={"status": k.ST_BUSY})
        await tb.wait_for(lambda: record.accepted is not None, 2000, "GET accepted")
        await tb.wait_for(lambda: tb.now >= record.accepted + 200, 400, "GET admitted")
        for _ in range(3):
            inflight = await tb.read_reg(k.REG_TABLE_BASE + k.REG_TBL_INFLIGHT)
            check(inflight == 1 or record.response is not None, f"INFLIGHT {inflight} with one GET waiting")
            await tb.cycles(37)
        await tb.wait_for(lambda: record.response is not None, 20000, "BUSY response")
        self.logger.info("BUSY after %d cycles", tb.now - start)
        check(tb.host.mem.load32(entry.addr) == version + 1, "engine changed a version a host writer holds")
        release_lock(tb, entry, version)
        get(tb, entry.key, expect=expect_current(tb, entry.key))
        await tb.drain()
        stats = await tb.read_stats(["STAT_LEASE_EXPIRED", "STAT_RESP_BUSY", "STAT_LOCKED_PATH"])
        check(stats["STAT_LEASE_EXPIRED"] >= 1 and stats["STAT_RESP_BUSY"] == 1 and stats["STAT_LOCKED_PATH"] == 1,
              f"statistics {stats}")


@pyuvm.test()
class Dr3LeaseExpiryWithCasInFlight(UkvBase):
    """The lease ends while a CAS is in flight and the CAS takes the lock: release, then BUSY."""

    async def scenario(self, tb):
        k = tb.k
        lease = 3000
        image = tb.add_table(0, self.geom, 64)
        entries = populate(tb, image, 4)
        await tb.configure(**locked_config(tb, lease=lease))
        entry = entries[0]
        version = hold_lock(tb, entry)
        first_cas = {}

        def cas_hook(tlp, now):
            if tlp.ttype != CAS or tlp.addr != entry.addr:
                return None
            if not first_cas:
                first_cas["time"] = now
                release_at = now + lease - 200

                def release(cycle):
                    if cycle >= release_at and "released" not in first_cas:
                        first_cas["released"] = cycle
                        release_lock(tb, entry, version)
                tb.cycle_hooks.append(release)
                return {"delay": lease + 300 - tb.cfg.fabric.read_latency}
            return None
        tb.fabric.add_read_hook(cas_hook)
        record = get(tb, entry.key, expect={"status": k.ST_BUSY})
        await tb.wait_for(lambda: record.response is not None, 30000, "response")
        await tb.drain()
        final = tb.host.mem.load32(entry.addr)
        check("released" in first_cas, "writer release never happened")
        check(final == version + 4, f"version {final:#x} after the late CAS, expected {version + 4:#x} "
                                    f"(CAS then release by the engine)")
        stats = await tb.read_stats(["STAT_LEASE_EXPIRED", "STAT_RESP_BUSY"])
        check(stats["STAT_LEASE_EXPIRED"] == 1 and stats["STAT_RESP_BUSY"] == 1, f"statistics {stats}")


@pyuvm.test()
class Dr2ExitsWithWaiters(UkvBase):
    """Every final exit of a conflict owner wakes the requests chained behind it."""

    async def scenario(self, tb):
        k = tb.k
        image = tb.add_table(0, self.geom, 128)
        entries = populate(tb, image, 12, value_len=100)
        await tb.configure(**locked_config(tb, lease=2500, budget=2))
        latency = tb.cfg.fabric.read_latency
        waits = [0, len(tb.fabric.sent)]

        # Every request of a phase arrives while its owner waits for a read, so each one joins the chain
        async def check_chain(phase, expected):
            total = await tb.read_stat(k.STAT_CONFLICT_WAIT)
            check(total - waits[0] == expected,
                  f"{phase}: CONFLICT_WAIT rose by {total - waits[0]}, expected {expected} waiters")
            tlps = tb.fabric.sent[waits[1]:]
            waits[0], waits[1] = total, len(tb.fabric.sent)
            return tlps

        # No waiter reads the bucket until the read that decides its owner's exit has returned
        def check_waiters_start(phase, tlps, bucket, decided_by):
            decided = min(t.time for t in tlps if t.ttype == MRD and t.addr == decided_by)
            reads = sorted(t.time for t in tlps if t.ttype == MRD and t.addr == bucket)
            early = [t for t in reads[1:] if t < decided + latency]
            check(len(reads) > 1 and not early, f"{phase}: bucket reads at {reads}, the owner's exit decided by "
                                                f"a read sent at {decided}")

        self.logger.info("PUT owner answering NOT_FOUND")
        missing = make_key(700)
        put(tb, missing, b"v", expect={"status": k.ST_NOT_FOUND})
        for _ in range(3):
            get(tb, missing, expect={"status": k.ST_NOT_FOUND})
        put(tb, missing, b"w", expect={"status": k.ST_NOT_FOUND})
        await tb.drain()
        tlps = await check_chain("NOT_FOUND owner", 4)
        check_waiters_start("NOT_FOUND owner", tlps, image.bucket_addr(missing), image.bucket_addr(missing))

        self.logger.info("PUT owner answering TOO_LARGE")
        entry = entries[0]
        old = expect_current(tb, entry.key)
        put(tb, entry.key, bytes(64 * entry.lines), expect={"status": k.ST_TOO_LARGE})
        # This GET starts beside the PUT that follows it, so it may return the old value or the new one. When
        # the PUT's lock fails both its attempts, it locks the new value behind the PUT and answers old + 4.
        between = get(tb, entry.key)
        value = random_bytes(tb.rng, 30)
        put(tb, entry.key, value, expect={"status": k.ST_OK, "version": old["version"] + 2})
        get(tb, entry.key, expect={"status": k.ST_OK, "value": value, "version": old["version"] + 2},
            not_before=tb.now + 30)
        await tb.drain()
        answer = (between.response.status, between.response.version, between.response.value)
        check(answer in {(k.ST_OK, old["version"], old["value"]), (k.ST_OK, old["version"] + 2, value),
                         (k.ST_OK, old["version"] + 4, value)},
              f"GET behind the TOO_LARGE owner answered {answer[:2]}, expected the old or the new value")
        tlps = await check_chain("TOO_LARGE owner", 3)
        check_waiters_start("TOO_LARGE owner", tlps, entry.bucket_addr, entry.addr)

        self.logger.info("locked GET ending BUSY")
        entry = entries[1]
        version = hold_lock(tb, entry)
        first = get(tb, entry.key, expect={"status": k.ST_BUSY})
        waiters = [get(tb, entry.key, allowed={k.ST_BUSY}) for _ in range(3)]
        later_put = put(tb, entry.key, b"after-busy", allowed={k.ST_BUSY})
        await tb.wait_for(lambda: first.response is not None, 30000, "BUSY response")
        release_lock(tb, entry, version)
        await tb.drain(60000)
        del waiters, later_put
        # The PUT owns the entry from its admission, so all four GETs join the chain at their fallback
        await check_chain("BUSY exits", 4)

        self.logger.info("locked GET ending ERROR")
        entry = entries[2]
        version = hold_lock(tb, entry)
        injected = []

        def cas_error(tlp, now):
            if tlp.ttype == CAS and tlp.addr == entry.addr and not injected:
                injected.append(now)
                release_lock(tb, entry, version)
                return {"status": CA}
            return None
        tb.fabric.add_read_hook(cas_error)
        first = get(tb, entry.key, allowed={k.ST_ERROR})
        waiters = [get(tb, entry.key, allowed={k.ST_ERROR}) for _ in range(2)]
        await tb.drain(60000)
        check(injected, "no CAS reached the host")
        errors = [r for r in [first] + waiters if r.response.status == k.ST_ERROR]
        check(len(errors) == 1, f"{len(errors)} ERROR responses for one CAS error")
        # A GET that falls back does so within a backoff of the owner, long before the owner's CAS returns,
        # so it waits, and once woken takes the lock with one CAS and releases it. Whether the others fall
        # back at all depends on when their reads meet the host's release.
        tlps = tb.fabric.sent[waits[1]:]
        woken = sum(1 for t in tlps if t.ttype == MWR and t.len_dw == 1 and not t.ro and t.addr == entry.addr)
        cas_sent = sum(1 for t in tlps if t.ttype == CAS and t.addr == entry.addr)
        check(cas_sent == woken + 1, f"{cas_sent} CAS and {woken} releases on the object, expected one CAS "
                                     f"more than releases")
        await check_chain("CAS ERROR owner", woken)

        self.logger.info("PUT ending ERROR on its first-line read, no error restart allowed")
        await tb.write_reg(k.REG_ERROR_BUDGET, 0)
        check(await tb.read_reg(k.REG_ERROR_BUDGET) == 0, "ERROR_BUDGET did not take 0")
        entry = entries[3]
        hit = []

        def line0_error(tlp, now):
            if tlp.ttype == MRD and tlp.addr == entry.addr and tlp.len_dw == 16 and not hit:
                hit.append(now)
                return {"error_piece": 0, "status": CA}
            return None
        tb.fabric.add_read_hook(line0_error)
        old = expect_current(tb, entry.key)
        put(tb, entry.key, b"never", expect={"status": k.ST_ERROR})
        get(tb, entry.key, expect=old)
        get(tb, entry.key, expect=old)
        await tb.drain(60000)
        tlps = await check_chain("read ERROR owner", 2)
        check_waiters_start("read ERROR owner", tlps, entry.bucket_addr, entry.addr)


@pyuvm.test()
class VersionWrap(UkvBase):
    """Versions wrap through zero while GETs and PUTs run against host writers."""

    async def scenario(self, tb):
        k = tb.k
        image = tb.add_table(0, self.geom, 64)
        entries = populate(tb, image, 4, value_len=150, version=0xFFFFFFF0)
        await tb.configure(**locked_config(tb, lease=16384))
        stats = tb.new_writer_stats()
        until = tb.now + 9000
        for entry in entries[:2]:
            tb.writers.spawn(seqlock_writer(tb.host.mem, lambda e=entry: e, tb.rng, (20, 100), (300, 600),
                                            lambda e: random_bytes(tb.rng, 150), stats, until, lambda: tb.now), tb.now)
        records = []
        for index in range(80):
            entry = entries[index % 2]
            records.append(get(tb, entry.key, allowed=None, not_before=tb.now + index * 100))
        put(tb, entries[2].key, b"wrap", expect={"status": k.ST_OK, "version": 0xFFFFFFF2})
        await tb.drain(40000)
        versions = [r.response.version for r in records if r.response and r.response.status == k.ST_OK]
        check(any(v < 0x100 for v in versions) and any(v >= 0xFFFFFFF0 for v in versions),
              f"GETs did not see both sides of the wrap: {sorted(set(versions))[:8]}")
        self.logger.info("%d writer updates, %d GETs on both sides of the wrap", stats.updates, len(versions))


@pyuvm.test()
class DeleteDuringLockedPath(UkvBase):
    """The host deletes a key while a PUT waits for its lock: the check under the lock fails and the PUT
    restarts, finds no slot and answers NOT_FOUND."""

    async def scenario(self, tb):
        k = tb.k
        image = tb.add_table(0, self.geom, 64)
        entries = populate(tb, image, 4)
        await tb.configure(**locked_config(tb, lease=16384))
        entry = entries[0]
        version = hold_lock(tb, entry)
        cas_seen = []

        def watch_cas(tlp, now):
            if tlp.ttype == CAS and tlp.addr == entry.addr:
                cas_seen.append(now)
            return None
        tb.fabric.add_read_hook(watch_cas)
        record = put(tb, entry.key, random_bytes(tb.rng, 64), expect={"status": k.ST_NOT_FOUND})
        await tb.wait_for(lambda: len(cas_seen) >= 1, 20000, "first CAS of the PUT")

        # Unlink and mark not live under the host's lock, then release
        mem = tb.host.mem
        mem.store(entry.bucket_addr + 8 * entry.slot, bytes(8), source="writer")
        flags = mem.load(entry.addr + 5, 1)[0] & 0xFE
        mem.store(entry.addr + 5, bytes([flags]), source="writer")
        release_lock(tb, entry, version)
        await tb.wait_for(lambda: record.response is not None, 40000, "response to the PUT")
        await tb.drain()
        check(record.response.status == k.ST_NOT_FOUND, f"status {record.response.status}, expected NOT_FOUND")
        # The PUT's CAS takes v+2 to v+3 and its restart releases with v+4
        final = mem.load32(entry.addr)
        check(final == (version + 4) & 0xFFFFFFFF, f"object version {final:#x}, expected {version + 4:#x}")
        obj = decode_object(mem.load(entry.addr, 64))
        check(not obj["live"], "the engine wrote into a deleted object")
        stats = await tb.read_stats(["STAT_RESP_NOT_FOUND", "STAT_CAS_ISSUED"])
        cas_sent = sum(1 for tlp in tb.fabric.sent if tlp.ttype == CAS)
        check(stats["STAT_RESP_NOT_FOUND"] == 1 and stats["STAT_CAS_ISSUED"] == cas_sent == len(cas_seen),
              f"statistics {stats}, {cas_sent} CAS sent")
        get(tb, entries[1].key, expect=expect_current(tb, entries[1].key))
        await tb.drain()


@pyuvm.test()
class LeaseExpiryDuringPutWrites(UkvBase):
    """Posted credits are withheld and the posted partition of the transmit queue fills, so PUTs that hold
    their locks cannot queue their image writes while their leases end. Each PUT still writes its whole
    image, releases and answers OK."""

    def config(self):
        cfg = super().config()
        cfg.fabric.credits = dict(cfg.fabric.credits, ph=1, pd=16)
        return cfg

    async def scenario(self, tb):
        k = tb.k
        lease = 1500
        image = tb.add_table(0, self.geom, 64)
        entries = populate(tb, image, 10, value_len=300)
        await tb.configure(**locked_config(tb, lease=lease))
        link = tb.env.pcie
        link.held_classes = {"ph", "pd"}
        records = [put(tb, entry.key, random_bytes(tb.rng, 300), expect={"status": k.ST_OK})
                   for entry in entries[:8]]
        await tb.wait_for(lambda: len(tb.checker.grants) >= 6, 20000, "locks granted to the PUTs")
        await tb.cycles(3 * lease)
        held = [addr for addr, grant in tb.checker.grants.items() if not grant["released"]]
        answered = [r for r in records if r.response is not None]
        self.logger.info("%d locks held past the lease with writes waiting, %d PUTs answered", len(held),
                         len(answered))
        check(held and len(answered) < len(records), "no PUT held its lock past the lease with writes waiting")
        link.held_classes = set()
        await tb.wait_for(lambda: all(r.response is not None for r in records), 40000, "every PUT answered")
        await tb.drain()
        statuses = [r.response.status for r in records]
        check(statuses == [k.ST_OK] * len(records), f"statuses {statuses}, expected OK for every PUT")
        for entry in entries[:8]:
            final = tb.host.mem.load32(entry.addr)
            check(final % 2 == 0, f"object {entry.addr:#x} left at odd version {final:#x}")
        stats = await tb.read_stats(["STAT_RESP_OK", "STAT_RESP_BUSY"])
        check(stats == {"STAT_RESP_OK": 8, "STAT_RESP_BUSY": 0}, f"statistics {stats}")
        for entry in entries[:8]:
            get(tb, entry.key, expect=expect_current(tb, entry.key))
        await tb.drain()


@pyuvm.test()
class CasBackoffSpacing(UkvBase):
    """CAS retries on an odd version wait the backoff of the interface specification: after the n-th
    odd result, between B and 2B cycles with B = BACKOFF_BASE << min(n - 1, BACKOFF_MAX)."""

    def config(self):
        cfg = super().config()
        cfg.progress_window = 20000
        return cfg

    async def scenario(self, tb):
        k = tb.k
        base, most = 1024, 3
        slack = 300
        image = tb.add_table(0, self.geom, 64)
        entries = populate(tb, image, 4)
        await tb.configure(LEASE=40000, BACKOFF_BASE=base, BACKOFF_MAX=most)
        entry = entries[0]
        version = hold_lock(tb, entry)
        sends, serves = [], []

        def on_send(tlp, now):
            if tlp.ttype == CAS and tlp.addr == entry.addr:
                sends.append(now)
            return None

        def on_serve(tlp, old, now):
            if tlp.addr == entry.addr:
                serves.append((now, old))
        tb.fabric.add_read_hook(on_send)
        tb.host.cas_hooks.append(on_serve)
        record = put(tb, entry.key, random_bytes(tb.rng, 64), expect={"status": k.ST_OK})
        await tb.wait_for(lambda: len(sends) >= 5, 40000, "five CAS attempts")
        release_lock(tb, entry, version)
        await tb.wait_for(lambda: record.response is not None, 40000, "response to the PUT")
        await tb.drain()
        for attempt in range(1, 4):
            check(serves[attempt - 1][1] % 2 == 1, f"CAS {attempt} did not meet an odd version")
            gap = sends[attempt] - serves[attempt - 1][0]
            low = base << min(attempt - 1, most)
            self.logger.info("retry %d after an odd version: %d cycles, window [%d, %d)", attempt, gap, low,
                             2 * low + slack)
            check(low <= gap < 2 * low + slack, f"retry {attempt} came {gap} cycles after the odd result, "
                                                 f"expected [{low}, {2 * low + slack})")
