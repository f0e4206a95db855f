# Top-level replays of the release 1.1 protocol cases

import struct

import pyuvm

from dv.common.frames import OP_DELETE
from dv.common.hostmem import object_bytes
from dv.common.tlp import CAS, MRD, MWR
from dv.top.tb_base import check, get, hold_lock, locked_config, make_key, random_bytes, release_lock
from dv.top.tb_conditional import (ConditionalBase, answered, check_counters, check_deleted, read_counters, send,
                                   settle, snapshot, word)
from dv.top.tb_features import delete_object, run_steps

CASE_COUNTERS = ["GET_REQUESTS", "DELETE_REQUESTS", "RESP_OK", "RESP_NOT_FOUND", "RESP_BUSY", "RESP_MISMATCH",
                 "ATTEMPT_FAIL", "CAS_ISSUED", "CAS_FAILED", "LEASE_EXPIRED", "LOCKED_PATH"]


def steps_of(tb, regions, since):
    """The engine's reads, CAS and writes from cycle since, named by region, in the order they left."""
    steps, stray = [], []
    for tlp in tb.fabric.sent:
        if tlp.time < since or tlp.ttype not in (MRD, CAS, MWR):
            continue
        name = next((name for name, (start, size) in regions.items() if start <= tlp.addr < start + size), None)
        offset = tlp.addr - regions[name][0] if name else None
        if name is None:
            stray.append(tlp)
        elif tlp.ttype == MRD:
            steps.append(f"{name} read")
        elif tlp.ttype == CAS:
            steps.append(f"{name} CAS {word(tlp)}")
        elif name == "bucket":
            steps.append(f"bucket slot {offset // 8} = {struct.unpack('<Q', tlp.payload[:8])[0]:#x}")
        elif offset == 0:
            steps.append(f"{name} release {word(tlp)}")
        elif offset == 4:
            steps.append(f"{name} flags {tlp.payload[1]:#04x}")
        else:
            steps.append(f"{name} write at {offset}")
    check(not stray, f"TLPs outside the case's bucket and objects: {stray[:3]}")
    return steps


def served_cas(tb, log):
    """Note every CAS as the fabric applies it, with the value it returned."""
    def hook(tlp, old, now):
        log.append((tlp.addr, old, now))
    tb.host.cas_hooks.append(hook)


@pyuvm.test()
class CaseCasEvenMismatch(ConditionalBase):
    """Protocol model case model_cas_even_mismatch: a conditional DELETE with e = 0 sends CAS 0 to 1, and the host
    deletes the key before the CAS is served, so it returns 2. After the backoff the DELETE reads the bucket again,
    finds it empty and answers NOT_FOUND, with no second CAS and no write."""

    async def body(self, tb):
        k = tb.k
        mem = tb.host.mem
        image = tb.add_table(0, self.geom, 64, delete=True)
        key = make_key(1)
        value = random_bytes(tb.rng, 20)
        object_a = image.insert(key, value, version=0)
        backoff = 256
        await tb.configure(**locked_config(tb, lease=16384, budget=2, backoff=backoff))
        regions = {"bucket": (object_a.bucket_addr, 64), "A": (object_a.addr, 64 * object_a.lines)}
        state = {}
        served = []
        served_cas(tb, served)

        # Delete the key as the CAS leaves, finishing well before it is served
        def on_request(tlp, now):
            if tlp.ttype == CAS and tlp.addr == object_a.addr and "cas" not in state:
                state["cas"] = now
                self.logger.info("%d: CAS of A leaves, host deletes the key", now)
                delete_object(tb, object_a, now + 5, state)
            return None
        tb.fabric.add_read_hook(on_request)

        start = await read_counters(tb, CASE_COUNTERS)
        mark = tb.now
        self.logger.info("conditional DELETE of K with e = 0")
        delete = send(tb, OP_DELETE, key, expected=0, expect={"status": k.ST_NOT_FOUND, "version": 0})
        await answered(tb, [delete])
        await settle(tb)
        what = "conditional DELETE e = 0, key deleted by the host during its CAS"

        # Check the race as the case places it
        check("deleted" in state, f"{what}: the host delete never ran")
        check([(addr, old) for addr, old, _ in served] == [(object_a.addr, 2)],
              f"{what}: CAS served {[(hex(a), o) for a, o, _ in served]}, expected one on A returning 2")
        check(state["deleted"] < served[0][2], f"{what}: host delete done at {state['deleted']}, after the CAS was "
                                                f"served at {served[0][2]}")

        # Check the engine's traffic
        steps = steps_of(tb, regions, mark)
        self.logger.info("engine steps: %s", steps)
        check(steps == ["bucket read", "A read", "A CAS 0", "bucket read"],
              f"{what}: engine sent {steps}, expected the bucket, A's first line, CAS 0 and the bucket again")
        bucket_reads = [t.time for t in tb.fabric.sent if t.ttype == MRD and t.addr == object_a.bucket_addr
                        and t.time >= mark]
        check(bucket_reads[-1] >= served[0][2] + backoff,
              f"{what}: bucket read again at {bucket_reads[-1]}, less than the backoff of {backoff} after the CAS "
              f"was served at {served[0][2]}")

        # Check host memory
        check(mem.load(object_a.bucket_addr, 64) == bytes(64), f"{what}: the bucket is not empty")
        wanted = object_bytes(key, value, 2, object_a.lines, live=False)
        check(mem.load(object_a.addr, 64 * object_a.lines) == wanted,
              f"{what}: A differs from the host's delete at version 2")

        self.logger.info("GET of K after the DELETE answered")
        get(tb, key, expect={"status": k.ST_NOT_FOUND})
        await settle(tb)
        await check_counters(tb, start, {"GET_REQUESTS": 1, "DELETE_REQUESTS": 1, "RESP_OK": 0, "RESP_NOT_FOUND": 2,
                                         "RESP_BUSY": 0, "RESP_MISMATCH": 0, "ATTEMPT_FAIL": 1, "CAS_ISSUED": 1,
                                         "CAS_FAILED": 1, "LEASE_EXPIRED": 0, "LOCKED_PATH": 0}, what)


@pyuvm.test()
class CaseSearchStoredLine(ConditionalBase):
    """Protocol model case model_search_stored_line: a DELETE samples A under a host lock taken for a move and
    sends CAS 2 to 3. The host moves the key into B in the same slot and releases A with 2, so the CAS takes A.
    The bucket read under the lock finds no slot linking A, so the DELETE releases A with 4, restarts, locks B
    and deletes it: OK with version 2."""

    async def body(self, tb):
        k = tb.k
        mem = tb.host.mem
        image = tb.add_table(0, self.geom, 64, delete=True)
        key = make_key(1)
        value = random_bytes(tb.rng, 20)
        object_a = image.insert(key, value, version=0)
        object_b = image.place(key, b"", version=0, lines=object_a.lines, live=False)
        lines = object_a.lines
        await tb.configure(**locked_config(tb, lease=16384, backoff=64))
        regions = {"bucket": (object_a.bucket_addr, 64), "A": (object_a.addr, 64 * lines),
                   "B": (object_b.addr, 64 * lines)}
        state = {}
        served = []
        served_cas(tb, served)

        # Move steps of the host, 15 cycles apart
        def copy():
            mem.store(object_b.addr, object_bytes(key, value, 0, lines), source="writer")

        def relink():
            image.link(object_b, slot=object_a.slot, source="writer")
            image.entries[key + b"/moved"] = object_a

        def mark_dead():
            flags = mem.load(object_a.addr + 5, 1)[0] & 0xFE
            mem.store(object_a.addr + 5, bytes([flags]), source="writer")

        def unlock():
            release_lock(tb, object_a, 0)
            state["moved"] = tb.now
            state["before"] = snapshot(tb, object_b)
            self.logger.info("%d: host move done, A released with 2", tb.now)

        # Lock A as the first-line read leaves, and move the key as the CAS leaves
        def on_request(tlp, now):
            if tlp.addr != object_a.addr:
                return None
            if tlp.ttype == MRD and "locked" not in state:
                state["locked"] = now
                hold_lock(tb, object_a)
                self.logger.info("%d: first-line read of A leaves, host locks A (0 to 1)", now)
            elif tlp.ttype == CAS and "cas" not in state:
                state["cas"] = now
                run_steps(tb, [copy, relink, mark_dead, unlock], now + 5)
            return None
        tb.fabric.add_read_hook(on_request)

        start = await read_counters(tb, CASE_COUNTERS)
        mark = tb.now
        self.logger.info("DELETE of K")
        delete = send(tb, OP_DELETE, key, expect={"status": k.ST_OK, "version": 2})
        await answered(tb, [delete])
        await settle(tb)
        what = "DELETE whose CAS takes A after the host moved K into B"

        # Check the race as the case places it
        check("moved" in state, f"{what}: the host move never ran")
        check([(addr, old) for addr, old, _ in served] == [(object_a.addr, 2), (object_b.addr, 0)],
              f"{what}: CAS served {[(hex(a), o) for a, o, _ in served]}, expected A returning 2, then B returning 0")
        check(state["moved"] < served[0][2], f"{what}: host move done at {state['moved']}, after the CAS was served "
                                              f"at {served[0][2]}")

        # Check the engine's traffic
        steps = steps_of(tb, regions, mark)
        self.logger.info("engine steps: %s", steps)
        wanted = ["bucket read", "A read", "A CAS 2", "bucket read", "A release 4",
                  "bucket read", "B read", "B CAS 0", "bucket read", f"bucket slot {object_a.slot} = 0x0",
                  "B flags 0x02", "B release 2"]
        check(steps == wanted, f"{what}: engine sent {steps}, expected {wanted}")
        release_a = [t for t in tb.fabric.sent if t.ttype == MWR and t.addr == object_a.addr and t.time >= mark]
        check(not release_a[0].ro, f"{what}: release of A sent with RO")

        # Check host memory
        check_deleted(tb, object_b, state["before"], 0, mark, what)
        check(mem.load(object_a.bucket_addr, 64) == bytes(64), f"{what}: the bucket is not empty")
        old = object_bytes(key, value, 4, lines, live=False)
        check(mem.load(object_a.addr, 64 * lines) == old, f"{what}: A differs from the host's unlink at version 4")

        self.logger.info("GET of K after the DELETE answered")
        get(tb, key, expect={"status": k.ST_NOT_FOUND})
        await settle(tb)
        await check_counters(tb, start, {"GET_REQUESTS": 1, "DELETE_REQUESTS": 1, "RESP_OK": 1, "RESP_NOT_FOUND": 1,
                                         "RESP_BUSY": 0, "RESP_MISMATCH": 0, "CAS_ISSUED": 2, "CAS_FAILED": 0,
                                         "LEASE_EXPIRED": 0, "LOCKED_PATH": 0}, what)
