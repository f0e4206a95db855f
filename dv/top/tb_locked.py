# Top-level tests of the locked path of a GET

import struct

import pyuvm

from dv.common.hostmem import FLAG_LIVE, decode_object
from dv.common.tlp import CAS, MRD
from dv.top.tb_base import (UkvBase, build_options, check, distinct_buckets, get, hold_lock, populate,
                            random_bytes, release_lock, report_model)
from dv.top.tb_counters import ENGINE_ALLOWANCE

MASK = 0xFFFFFFFF
LEASE = 200000


def plus(version, count):
    return (version + count) & MASK


def backoff_window(base, most, count):
    """Cycles from the count-th odd CAS result to the next CAS: the backoff of failed attempt n = count, whose
    jitter adds up to B - 1, and the engine's own latency."""
    low = base << min(count - 1, most)
    return low, 2 * low - 1 + ENGINE_ALLOWANCE


class PortLog:
    """CAS requests, CAS results and first read pieces of the engine, as the PCIe ports carry them."""

    def __init__(self, tb):
        self.tb = tb
        self.cas = []
        self.results = []
        self.pieces = []
        tb.fabric.add_read_hook(self.on_send)
        tb.delivery_hooks.append(self.on_delivered)

    def on_send(self, tlp, now):
        if tlp.ttype == CAS:
            self.cas.append((now, tlp.addr, struct.unpack("<I", tlp.payload[:4])[0]))
        return None

    def on_delivered(self, tlp, read, now):
        if read is None or not tlp.payload:
            return
        if read.tlp.ttype == CAS:
            self.results.append((now, read.tlp.addr, struct.unpack("<I", tlp.payload[:4])[0]))
        elif read.tlp.ttype == MRD and tlp.addr == read.tlp.addr:
            self.pieces.append((now, read.tlp.addr, read.tlp.len_dw, bytes(tlp.payload[:64])))

    def cas_on(self, addr):
        return [(time, compare) for time, at, compare in self.cas if at == addr]

    def results_on(self, addr):
        return [(time, old) for time, at, old in self.results if at == addr]


def move_in_slot(tb, image, entry, version, state, name, held=None, lock_copy=False, gap=15):
    """Host thread that moves the key of entry to a copy at another address, linked in the same slot.

    The old object is locked (unless the host holds it at version held already), the copy is written live at
    version (and locked by another host thread when lock_copy is set) and linked by one 8-byte store over the
    old slot, the old object is marked not live and then released. A live object links the key at every
    instant.
    """
    mem = tb.host.mem

    # Lock the old object
    if held is None:
        held = mem.load32(entry.addr)
        if held % 2 or mem.cas32(entry.addr, held, held + 1, source="writer") != held:
            tb.problem(tb.now, f"host move of {entry.key!r}: object at {entry.addr:#x} was locked")
        yield gap

    # Copy and link in the old slot
    value = decode_object(mem.load(entry.addr, 64 * entry.lines))["value"]
    copy = image.place(entry.key, value, version, entry.lines, source="writer")
    state[name + " copy"] = copy
    if lock_copy:
        state[name + " copy held"] = hold_lock(tb, copy)
    yield gap
    image.link(copy, slot=entry.slot, source="writer")
    yield gap

    # Mark the old object not live and release it
    flags = mem.load(entry.addr + 5, 1)[0] & ~FLAG_LIVE & 0xFF
    mem.store(entry.addr + 5, bytes([flags]), source="writer")
    yield gap
    release_lock(tb, entry, held)
    image.retire(entry, tb.k.LIFETIME_RESET, "move")
    state[name] = tb.now
    tb.log.info("host moved %r from %#x to %#x (version %#x) at cycle %d", entry.key, entry.addr, copy.addr,
                version, tb.now)


def model_problems(tb):
    return "; ".join(tb.model.problems[:4]) or "none"


class LockedBase(UkvBase):
    # Keep the transmit port ready and every credit prompt, so a gap at the ports is the engine's own
    def config(self):
        cfg = super().config()
        cfg.pcie_tx_ready = 1.0
        cfg.fabric.credit_withhold_probability = 0.0
        cfg.progress_window = 20000
        return cfg

    def table(self, tb, count=12):
        image = tb.add_table(0, self.geom, 64)
        entries = distinct_buckets(populate(tb, image, count, value_len=64), 3)
        return image, entries


# a key moved twice during a locked GET

@pyuvm.test()
class LockedGetKeyMovedTwice(LockedBase):
    """Key K is linked to object A under a host lock, so a GET with RETRY_BUDGET 1 takes the locked path. While
    its CAS on A waits at the host, the host moves K from A to N in A's slot. The CAS takes A, the check under
    the lock fails, and the restart reads the bucket and the first line of N. That read is held at the host
    until the host has moved K from N to P, so it returns N's line 0 with the live bit clear. A live linked
    object held K throughout: the GET must answer OK with P's value, or BUSY only after its lease."""

    seed = 4401
    build_put = 1

    async def scenario(self, tb):
        k = tb.k
        put_built, _, _ = build_options()
        check(put_built == self.build_put, f"{type(self).__name__} runs in the build with PUT_EN {self.build_put}")
        latency = tb.cfg.fabric.read_latency
        hold = 600
        image, entries = self.table(tb)
        first = entries[0]
        value = image.read_object(first.key)["value"]
        await tb.configure(LEASE=LEASE, RETRY_BUDGET=1, BACKOFF_BASE=64, BACKOFF_MAX=2)
        ports = PortLog(tb)
        state = {}
        held = hold_lock(tb, first)
        middle_version, last_version = plus(held, 0x1000), plus(held, 0x2000)

        # Move A to N while the first CAS waits at the host
        def on_send(tlp, now):
            if tlp.ttype == CAS and tlp.addr == first.addr and "cas" not in state:
                state["cas"] = now
                tb.writers.spawn(move_in_slot(tb, image, first, middle_version, state, "first move", held=held),
                                 now, 5)
                return None

            # Hold the first read of N until the host has moved N to P
            middle = state.get("first move copy")
            if tlp.ttype == MRD and middle is not None and tlp.addr == middle.addr and "line" not in state:
                state["line"] = now
                tb.writers.spawn(move_in_slot(tb, image, middle, last_version, state, "second move"), now, 5)
                return {"delay": hold}
            return None
        tb.fabric.add_read_hook(on_send)

        self.logger.info("GET of %r with A at %#x locked by the host at %#x", first.key, first.addr, held)
        record = get(tb, first.key)
        await tb.wait_for(lambda: record.response is not None, 40000, "answer to the GET")
        await tb.drain()

        # Check that the stimulus happened as planned
        middle, last = state.get("first move copy"), state.get("second move copy")
        check("first move" in state and state["first move"] < state["cas"] + latency,
              "the first move did not finish while the CAS on A waited at the host")
        results = ports.results_on(first.addr)
        check(results and results[0][1] == plus(held, 2) and ports.cas_on(first.addr)[0][1] == plus(held, 2),
              f"the first CAS on A did not take the lock at {plus(held, 2):#x}: CAS {ports.cas_on(first.addr)}, "
              f"results {results}")
        check("line" in state and "second move" in state and state["second move"] < state["line"] + hold + latency,
              "the second move did not finish while the restart's read of N was held")
        line = [piece for _, addr, _, piece in ports.pieces if addr == middle.addr]
        header = decode_object(line[0]) if line else None
        check(header is not None and not header["live"] and header["key"] == first.key,
              f"the held read of N returned {header}, not line 0 of K with the live bit clear")
        self.logger.info("CAS took A at %d, restart read of N sent at %d and held %d cycles, second move done at %d",
                         results[0][0], state["line"], hold, state["second move"])

        # Judge the answer: OK with P's value, or BUSY only once the lease has run out
        response = record.response
        seen = (f"status {response.status}, version {response.version:#x}, value {response.value[:8].hex()}... "
                f"(model: {model_problems(tb)})")
        expected = f"OK with P's value at version {last_version:#x} or {plus(last_version, 2):#x}"
        if response.status == k.ST_BUSY:
            check(record.answered - state["cas"] >= LEASE, f"GET answered BUSY within its lease; expected "
                                                           f"{expected}; seen {seen}")
        else:
            check(response.status == k.ST_OK and response.value == value
                  and response.version in (last_version, plus(last_version, 2)),
                  f"K moved A -> N -> P with a live object linked throughout: expected {expected}, seen {seen}")
        cas_on_last = ports.cas_on(last.addr)
        self.logger.info("GET answered status %d version %#x, CAS on P %s", response.status, response.version,
                         [hex(compare) for _, compare in cas_on_last])
        report_model(tb)


@pyuvm.test()
class NoPutBuildKeyMovedTwice(LockedGetKeyMovedTwice):
    seed = 4402
    build_put = 0


# the compare value of the first CAS after a version re-read

@pyuvm.test()
class LockedFirstCasAfterReread(LockedBase):
    """RETRY_BUDGET 1. The GET's object read samples an even version v, and a host thread takes the lock as the
    version re-read leaves, so the re-read returns v+1 and the attempt fails. The first CAS must compare v+2,
    one more than the odd version it saw last. The host writes a new value and releases v+2 as that CAS leaves,
    so the CAS takes the lock at once."""

    seed = 4403

    async def scenario(self, tb):
        k = tb.k
        image, entries = self.table(tb)
        entry = entries[0]
        version = tb.host.mem.load32(entry.addr)
        new = random_bytes(tb.rng, 64)
        await tb.configure(LEASE=LEASE, RETRY_BUDGET=1, BACKOFF_BASE=64, BACKOFF_MAX=2)
        ports = PortLog(tb)
        state = {}

        # Lock as the re-read leaves, write and release as the first CAS leaves
        def on_send(tlp, now):
            if tlp.addr != entry.addr:
                return None
            if tlp.ttype == MRD and tlp.len_dw == 1 and "reread" not in state:
                state["reread"] = now
                state["held"] = hold_lock(tb, entry)
            elif tlp.ttype == CAS and "held" in state and "released" not in state:
                tb.host.mem.store(entry.addr + 40, new, source="writer")
                release_lock(tb, entry, state["held"])
                state["released"] = now
            return None
        tb.fabric.add_read_hook(on_send)

        self.logger.info("GET of %r at version %#x", entry.key, version)
        record = get(tb, entry.key, expect={"status": k.ST_OK, "value": new})
        await tb.wait_for(lambda: record.response is not None, 40000, "answer to the GET")
        await tb.drain()

        # Check that the attempt sampled v and then v+1
        samples = [(length, struct.unpack("<I", piece[:4])[0]) for _, addr, length, piece in ports.pieces
                   if addr == entry.addr]
        check(state.get("held") == version and [(n > 1, v) for n, v in samples[:2]]
              == [(True, version), (False, plus(version, 1))],
              f"expected an object read of version {version:#x} and a re-read of {plus(version, 1):#x}, seen "
              f"(length, version) {[(n, hex(v)) for n, v in samples]}")
        compares = ports.cas_on(entry.addr)
        self.logger.info("object read %#x, re-read %#x, CAS compares %s, answer version %#x", version,
                         plus(version, 1), [hex(c) for _, c in compares], record.response.version)
        check(compares and compares[0][1] == plus(version, 2),
              f"first CAS compares {compares[0][1]:#x}, expected {plus(version, 2):#x} (the re-read version "
              f"{plus(version, 1):#x}, odd, plus one)" if compares else "no CAS sent")
        check(len(compares) == 1, f"{len(compares)} CAS sent, expected one that takes the host's release "
                                  f"{plus(version, 2):#x}")
        check(record.response.version == plus(version, 4),
              f"answered version {record.response.version:#x}, expected {plus(version, 4):#x}")
        report_model(tb)


# the backoff between CAS on a held lock

@pyuvm.test()
class LockedBackoffPastSixteen(LockedBase):
    """BACKOFF_BASE 16, BACKOFF_MAX 4, RETRY_BUDGET 1. A host thread holds the lock while a locked GET gets 20 odd
    CAS results. After the k-th, the next CAS must follow within the backoff of failed attempt n = k, so from
    the fifth on B stays at 256, also after the seventeenth."""

    seed = 4404
    base, most, odd = 16, 4, 20

    async def scenario(self, tb):
        k = tb.k
        image, entries = self.table(tb)
        entry = entries[0]
        await tb.configure(LEASE=LEASE, RETRY_BUDGET=1, BACKOFF_BASE=self.base, BACKOFF_MAX=self.most)
        ports = PortLog(tb)
        held = hold_lock(tb, entry)

        # Release as the CAS after the last odd result leaves, so that CAS takes the lock
        def on_send(tlp, now):
            if tlp.ttype == CAS and tlp.addr == entry.addr and len(ports.cas_on(entry.addr)) == self.odd + 1:
                release_lock(tb, entry, held)
            return None
        tb.fabric.add_read_hook(on_send)
        value = image.read_object(entry.key)["value"]
        record = get(tb, entry.key, expect={"status": k.ST_OK, "value": value, "version": plus(held, 4)})
        for count in (5, 10, 15, self.odd):
            await tb.wait_for(lambda: len(ports.results_on(entry.addr)) >= count, 40000, f"{count} CAS results")
            self.logger.info("%d odd CAS results so far", count)
        await tb.wait_for(lambda: record.response is not None, 40000, "answer to the GET")
        await tb.drain()

        # Time each odd result at the receive port to the next CAS at the transmit port
        sent = ports.cas_on(entry.addr)
        results = ports.results_on(entry.addr)
        check(len(sent) == self.odd + 1 and [old for _, old in results[:self.odd]] == [plus(held, 1)] * self.odd,
              f"expected {self.odd} odd results and one CAS after them, seen {len(sent)} CAS and results "
              f"{[hex(old) for _, old in results]}")
        problems = []
        for count in range(1, self.odd + 1):
            gap = sent[count][0] - results[count - 1][0]
            low, high = backoff_window(self.base, self.most, count)
            self.logger.info("CAS after odd result %d: %d cycles, window [%d, %d]", count, gap, low, high)
            if not low <= gap <= high:
                problems.append(f"after odd result {count}: {gap} cycles, expected {low} to {high}")
        check(not problems, "; ".join(problems))
        report_model(tb)


@pyuvm.test()
class LockedBackoffNewCandidate(LockedBase):
    """BACKOFF_BASE 128, BACKOFF_MAX 4, RETRY_BUDGET 1. A host thread holds A's lock and the GET gets three odd
    results on A. As its fourth CAS leaves, the host moves the key to N, which a host thread holds locked, in A's
    slot and releases A. The CAS takes A, the check fails, the GET releases, reads the bucket and N's first line,
    and its first CAS on N returns odd. That is the first odd result on the new candidate, so the next CAS must
    follow within the backoff of k = 1."""

    seed = 4405
    base, most, odd = 128, 4, 3

    async def scenario(self, tb):
        k = tb.k
        mem = tb.host.mem
        image, entries = self.table(tb)
        first = entries[0]
        value = image.read_object(first.key)["value"]
        await tb.configure(LEASE=LEASE, RETRY_BUDGET=1, BACKOFF_BASE=self.base, BACKOFF_MAX=self.most)
        ports = PortLog(tb)
        state = {}
        held = hold_lock(tb, first)
        moved_version = plus(held, 0x1000)

        # Move as the CAS after the last odd result on A leaves, and release N as the second CAS on N leaves
        def on_send(tlp, now):
            if tlp.ttype != CAS:
                return None
            if tlp.addr == first.addr and len(ports.cas_on(first.addr)) == self.odd + 1:
                tb.writers.spawn(move_in_slot(tb, image, first, moved_version, state, "move", held=held,
                                              lock_copy=True), now, 5)
            copy = state.get("move copy")
            if copy is not None and tlp.addr == copy.addr and len(ports.cas_on(copy.addr)) == 2:
                release_lock(tb, copy, state["move copy held"])
                state["copy released"] = now
            return None
        tb.fabric.add_read_hook(on_send)

        record = get(tb, first.key, expect={"status": k.ST_OK, "value": value, "version": plus(moved_version, 4)})
        await tb.wait_for(lambda: "move" in state, 40000, "the host move")
        self.logger.info("key moved to N at %#x, locked by the host at %#x", state["move copy"].addr,
                         state["move copy held"])
        await tb.wait_for(lambda: record.response is not None, 40000, "answer to the GET")
        await tb.drain()

        # Check that the stimulus happened as planned
        copy = state["move copy"]
        on_first, results_first = ports.cas_on(first.addr), ports.results_on(first.addr)
        check(len(on_first) == self.odd + 1 and [old for _, old in results_first] == [plus(held, 1)] * self.odd
              + [plus(held, 2)] and on_first[-1][1] == plus(held, 2),
              f"expected {self.odd} odd results on A and a CAS that takes it at {plus(held, 2):#x}, seen CAS "
              f"{[hex(c) for _, c in on_first]} and results {[hex(old) for _, old in results_first]}")
        check(state["move"] < on_first[-1][0] + tb.cfg.fabric.read_latency,
              "the move did not finish while the CAS that takes A waited at the host")
        line = [(time, piece) for time, addr, _, piece in ports.pieces if addr == copy.addr]
        check(line and decode_object(line[0][1])["version"] == plus(moved_version, 1),
              f"the first read of N did not see its host lock at {plus(moved_version, 1):#x}")
        on_copy, results_copy = ports.cas_on(copy.addr), ports.results_on(copy.addr)
        check(len(on_copy) == 2 and results_copy[0][1] == plus(moved_version, 1),
              f"expected one odd result on N and a CAS that takes it, seen CAS {[hex(c) for _, c in on_copy]} "
              f"and results {[hex(old) for _, old in results_copy]}")

        # Time each odd result to the next CAS, counting from the first CAS on its candidate
        problems = []
        gaps = [(f"A, odd result {count}", on_first[count][0] - results_first[count - 1][0], count)
                for count in range(1, self.odd + 1)]
        gaps.append(("N, odd result 1", on_copy[1][0] - results_copy[0][0], 1))
        for name, gap, count in gaps:
            low, high = backoff_window(self.base, self.most, count)
            self.logger.info("CAS after %s: %d cycles, window [%d, %d]", name, gap, low, high)
            if not low <= gap <= high:
                problems.append(f"after {name}: {gap} cycles, expected {low} to {high}")
        check(not problems, "; ".join(problems))
        final = {addr: mem.load32(addr) for addr in (first.addr, copy.addr)}
        check(final == {first.addr: plus(held, 4), copy.addr: plus(moved_version, 4)},
              f"versions {[hex(v) for v in final.values()]}, expected {plus(held, 4):#x} on A (host release, CAS, "
              f"restart release) and {plus(moved_version, 4):#x} on N")
        report_model(tb)

