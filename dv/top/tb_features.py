# Top-level tests of the lifetime limit, quarantine bound and PUT retry

import statistics
import struct

import pyuvm

from dv.common.crc32c import key_hash
from dv.common.fabric import ReadFault
from dv.common.frames import OP_GET
from dv.common.hostmem import Entry, decode_object, lines_for, object_bytes, put_image, slot_word
from dv.common.tlp import CA, CAS, MRD, MWR
from dv.model.errors import ADMIT_SLACK
from dv.top.env import TestbenchError
from dv.top.tb_base import (UkvBase, check, distinct_buckets, expect_current, expect_model, get, hold_lock,
                            locked_config, make_key, populate, put, random_bytes, recovery_config, release_lock,
                            report_model)
from dv.top.tb_targets import TargetContentionPerGet


def limit_of(record, lifetime):
    """Latest cycle at which the lifetime limit of a request can pass."""
    return record.sent + lifetime + ADMIT_SLACK


def status_of(tb, record):
    """Name of the status a request was answered with."""
    if record.response is None:
        return "no answer"
    return tb.k.STATUS_NAMES.get(record.response.status, str(record.response.status)).replace("ST_", "")


def object_tlps(tb, entry, since=0):
    """CAS requests and writes on an object, in the order they left the engine."""
    end = entry.addr + 64 * entry.lines
    return [t for t in tb.fabric.sent if t.ttype in (CAS, MWR) and entry.addr <= t.addr < end and t.time >= since]


def writes_past_limit(tb, chain, entry, lifetime):
    """CAS and image writes on an object sent after the limit of the request that owned the object then.

    chain lists the PUTs and locked GETs of the key in the order they own its conflict entry, so the owner at a
    cycle is the first of them not yet answered.
    """
    late = []
    for tlp in object_tlps(tb, entry):
        if tlp.ttype == MWR and not tlp.ro:
            continue
        owner = next((r for r in chain if r.answered is None or r.answered >= tlp.time), None)
        if owner is not None and owner.accepted is not None and owner.accepted <= tlp.time \
                and tlp.time > limit_of(owner, lifetime):
            late.append(f"{tlp.name} at {tlp.time} for request {owner.request.request_id} "
                        f"(limit {limit_of(owner, lifetime)})")
    return late


def move_object(tb, image, entry, new_addr, new_version, at, state, held=None):
    """Move an object under its lock as host rule 6 asks, one step every 15 cycles from cycle at.

    The old object is locked (unless the host holds it at version held already), copied to new_addr, the copy
    is linked into a free slot of the bucket, the old slot is cleared, the old object is marked not live and its
    lock is released. The old object stays known to the stream checker under another name, because the engine
    may still lock it.
    """
    mem = tb.host.mem
    key = entry.key
    old = decode_object(mem.load(entry.addr, 64 * entry.lines))
    version = old["version"] if held is None else held
    words = struct.unpack("<8Q", mem.load(entry.bucket_addr, 64))
    free = next(index for index, word in enumerate(words) if word == 0)

    def lock():
        if held is None and mem.cas32(entry.addr, version, version + 1, source="writer") != version:
            tb.problem(tb.now, f"host move of {key!r}: object at {entry.addr:#x} was locked")

    def copy():
        mem.store(new_addr, object_bytes(key, old["value"], new_version, entry.lines), source="writer")

    def link():
        word = slot_word(key_hash(key) >> 16, entry.lines, new_addr)
        mem.store(entry.bucket_addr + 8 * free, struct.pack("<Q", word), source="writer")
        image.entries[key] = Entry(key, new_addr, entry.lines, entry.table, entry.bucket_addr, free)
        image.entries[key + b"/moved"] = entry

    def unlink():
        mem.store(entry.bucket_addr + 8 * entry.slot, bytes(8), source="writer")
        state["unlinked"] = tb.now

    def mark_dead():
        flags = mem.load(entry.addr + 5, 1)[0] & 0xFE
        mem.store(entry.addr + 5, bytes([flags]), source="writer")

    def unlock():
        release_lock(tb, entry, version)
        state["moved"] = tb.now
    run_steps(tb, [lock, copy, link, unlink, mark_dead, unlock], at)


def delete_object(tb, entry, at, state):
    """Delete an object as the host rules ask: lock, clear its slot, mark it not live, release."""
    mem = tb.host.mem
    version = mem.load32(entry.addr)

    def lock():
        if mem.cas32(entry.addr, version, version + 1, source="writer") != version:
            tb.problem(tb.now, f"host delete of {entry.key!r}: object at {entry.addr:#x} was locked")

    def unlink():
        mem.store(entry.bucket_addr + 8 * entry.slot, bytes(8), source="writer")
        state["unlinked"] = tb.now

    def mark_dead():
        flags = mem.load(entry.addr + 5, 1)[0] & 0xFE
        mem.store(entry.addr + 5, bytes([flags]), source="writer")

    def unlock():
        release_lock(tb, entry, version)
        state["deleted"] = tb.now
    run_steps(tb, [lock, unlink, mark_dead, unlock], at)


def run_steps(tb, steps, at, gap=15):
    """Run host steps at cycle at and every gap cycles after it."""
    pending = list(steps)

    def hook(now):
        while pending and now >= at + gap * (len(steps) - len(pending)):
            pending.pop(0)()
        if not pending:
            tb.cycle_hooks.remove(hook)
    tb.cycle_hooks.append(hook)


def spare_object(tb, image, lines):
    """An unlinked object area of the table, watched from the start."""
    addr = image._allocate(lines)
    tb.host.mem.store(addr, bytes(64 * lines), source="init")
    tb.host.mem.watch(addr, 64 * lines)
    return addr


async def check_lock_slots_free(tb, entries, logger):
    """Every lock slot is free: one PUT per host-locked object, and each sends its CAS while none can finish."""
    k = tb.k
    check(len(entries) == k.NUM_LOCK_SLOTS, f"{len(entries)} objects for {k.NUM_LOCK_SLOTS} lock slots")
    held = {entry.addr: hold_lock(tb, entry) for entry in entries}
    mark = len(tb.fabric.sent)
    records = [put(tb, entry.key, random_bytes(tb.rng, 20), expect={"status": k.ST_OK}) for entry in entries]
    deadline = tb.now + 12000
    while tb.now < deadline:
        locked = {t.addr for t in tb.fabric.sent[mark:] if t.ttype == CAS}
        if len(locked) == len(entries):
            break
        await tb.cycles(50)
    locked = {t.addr for t in tb.fabric.sent[mark:] if t.ttype == CAS}
    check(len(locked) == len(entries),
          f"{len(entries)} PUTs on host-locked objects: expected a CAS on each (every lock slot free), seen CAS on "
          f"{len(locked)} objects after 12000 cycles")
    logger.info("all %d lock slots sent a CAS", len(entries))
    for entry in entries:
        release_lock(tb, entry, held[entry.addr])
    await tb.wait_for(lambda: all(r.response is not None for r in records), 20000, "PUTs of the lock slot check")


# request lifetime

@pyuvm.test()
class LifetimeCreditsWithheld(UkvBase):
    """Transmit credits withheld past the lifetime limit of a PUT and of a locked GET, each with requests queued
    behind it on its key. Both answer ERROR, no CAS or image write of either leaves after its limit, the limit is
    logged with an MSI, the waiters are served, and every lock slot comes back."""

    seed = 91
    lifetime = 32768

    def config(self):
        cfg = super().config()
        cfg.fabric.credits = dict(cfg.fabric.credits, ph=1, pd=16, nph=1, npd=1)
        cfg.fabric.credit_withhold_probability = 0.0
        cfg.progress_window = 2 * self.lifetime
        cfg.lifetime_limit = 2 * self.lifetime
        return cfg

    async def scenario(self, tb):
        k = tb.k
        lifetime = self.lifetime
        link = tb.env.pcie
        mem = tb.host.mem

        # Withhold posted credits from the start
        link.held_classes = {"ph", "pd"}
        image = tb.add_table(0, self.geom, 128)
        entries = distinct_buckets(populate(tb, image, 60, value_len=100), 2 + k.NUM_LOCK_SLOTS)
        put_entry, get_entry = entries[0], entries[1]
        await tb.configure(**recovery_config(tb, timeout=1500, lease=16384, backoff=64, RETRY_BUDGET=1,
                                             ERROR_BUDGET=1, LIFETIME=lifetime))
        state = {}

        # Withhold non-posted credits once the PUT's first-line read has left, so both CAS wait in the engine
        def withhold(tlp, now):
            if tlp.ttype == MRD and tlp.addr == put_entry.addr and "held" not in state:
                state["held"] = now
                link.held_classes = {"ph", "pd", "nph", "npd"}
            return None
        tb.fabric.add_read_hook(withhold)

        # Start the locked GET against a host lock, then the PUT
        version = hold_lock(tb, get_entry)
        locked_get = get(tb, get_entry.key, expect={"status": k.ST_ERROR})
        start = tb.now
        owner_put = put(tb, put_entry.key, random_bytes(tb.rng, 60), expect={"status": k.ST_ERROR},
                        not_before=start + 2000)
        # Release the host lock once every CAS sent before the credits stopped has been answered
        await tb.wait_for(lambda: "held" in state, 8000, "first-line read of the PUT")
        await tb.cycles(1000)
        release_lock(tb, get_entry, version)
        self.logger.info("credits withheld from cycle %d; GET admitted at %d, PUT at %d", state["held"],
                         locked_get.sent, owner_put.sent)

        # Queue early waiters, which pass their limits while the credits are withheld, and late ones
        early = {key: [get(tb, entry.key), put(tb, entry.key, random_bytes(tb.rng, 40))]
                 for key, entry in (("put", put_entry), ("get", get_entry))}
        await tb.wait_for(lambda: tb.now >= start + lifetime // 2, lifetime, "half the lifetime")
        late = {key: [get(tb, entry.key, expect={"status": k.ST_OK}),
                      put(tb, entry.key, random_bytes(tb.rng, 40), expect={"status": k.ST_OK})]
                for key, entry in (("put", put_entry), ("get", get_entry))}

        # Give the credits back well after the PUT's limit
        until = limit_of(owner_put, lifetime) + 3000
        await tb.wait_for(lambda: tb.now >= until, 2 * lifetime, "end of the withheld credits")
        answered = {name: r.response is not None for name, r in (("GET", locked_get), ("PUT", owner_put))}
        link.held_classes = set()
        given = tb.now
        self.logger.info("credits given back at cycle %d; answered while withheld: %s", given, answered)
        await tb.drain(40000)

        # Check that no lock was taken while the credits were withheld, so no request reached a final release
        taken = [(time, hex(addr)) for time, addr, _, source in mem.write_log
                 if source.startswith("engine-cas") and addr in (put_entry.addr, get_entry.addr) and time < given]
        check(not taken, f"credits withheld from {state['held']} to {given}: expected no CAS of the engine to take "
                         f"the lock of either object, seen {taken}")

        # Check the stream: no CAS or image write past the limit of its owner
        chains = (("PUT", "put", owner_put, put_entry), ("GET", "get", locked_get, get_entry))
        for name, key, owner, entry in chains:
            chain = [owner, early[key][1], late[key][1]]
            late_writes = writes_past_limit(tb, chain, entry, lifetime)
            check(not late_writes,
                  f"{name} admitted at {owner.sent}, credits withheld past its limit at {limit_of(owner, lifetime)}: "
                  f"expected no CAS or image write after the limit, seen {late_writes[:3]}")
        for name, record in (("GET", locked_get), ("PUT", owner_put)):
            check(record.response.status == k.ST_ERROR,
                  f"locked {name} waiting for credits past its limit: expected ERROR, seen {status_of(tb, record)} "
                  f"at {record.answered} (limit {limit_of(record, lifetime)})")
        waiters = early["put"] + early["get"]
        statuses = [status_of(tb, r) for r in waiters]
        check(statuses == ["ERROR"] * len(waiters),
              f"waiters queued at {waiters[0].sent} and woken after their limits: expected ERROR each, seen {statuses}")
        statuses = [status_of(tb, r) for r in late["put"] + late["get"]]
        check(statuses == ["OK"] * 4, f"waiters queued at half the lifetime: expected OK each, seen {statuses}")
        report_model(tb)

        # Check each object holds the late PUT's value, so no PUT past its limit wrote after it
        for name, key, owner, entry in chains:
            final = decode_object(mem.load(entry.addr, 64 * entry.lines))
            check(final["value"] == late[key][1].request.value,
                  f"{name} chain with one PUT answered OK: expected the object to hold its value, seen "
                  f"{final['value'][:8].hex()}...")

        # Check the counters, the error log and the MSI
        expect_model(tb, LIFETIME_EXPIRED=6, ERR_RECOVERED=0, ERR_FAILED=0)
        counted = await tb.read_stats(["STAT_LIFETIME_EXPIRED", "STAT_RESP_ERROR", "STAT_CAS_ISSUED"])
        check(counted["STAT_LIFETIME_EXPIRED"] == 6 and counted["STAT_RESP_ERROR"] == 6,
              f"two owners and four early waiters past their limits: expected LIFETIME_EXPIRED 6 and RESP_ERROR 6, "
              f"seen {counted}")
        code = await tb.read_reg(k.REG_ERR_CODE)
        addr = await tb.read_reg(k.REG_ERR_ADDR_LO) | await tb.read_reg(k.REG_ERR_ADDR_HI) << 32
        info = await tb.read_reg(k.REG_ERR_INFO)
        check((code, addr, info) == (k.ERR_LIFETIME, get_entry.addr, 0),
              f"locked GET past its limit first: expected log LIFETIME/{get_entry.addr:#x}/0, seen "
              f"{code}/{addr:#x}/{info:#x}")
        await tb.check_errors()

        # Check every lock slot and every context came back
        await tb.cycles(3 * 1500)
        await check_lock_slots_free(tb, entries[2:2 + k.NUM_LOCK_SLOTS], self.logger)
        inflight = await tb.read_reg(k.REG_TABLE_BASE + k.REG_TBL_INFLIGHT)
        check(inflight == 0, f"every request answered: expected INFLIGHT 0, seen {inflight}")
        await tb.drain()


@pyuvm.test()
class LifetimeLockHeldBeforeImage(UkvBase):
    """Posted credits stop after one image write, so the write engine is stuck behind the first PUTs' writes
    while a later PUT holds its lock past its limit. A PUT whose image had not started by its limit releases
    with v+2 and no image, answers ERROR and leaves its object unchanged. A PUT whose image started writes all
    of it, then its release, and answers OK, even when its release enters the transmit queue after the limit."""

    seed = 92
    lifetime = 20480
    locked_read_delay = 1200

    def config(self):
        cfg = super().config()
        cfg.fabric.credits = dict(cfg.fabric.credits, ph=1, pd=16)
        cfg.fabric.credit_withhold_probability = 0.0
        cfg.progress_window = 2 * self.lifetime
        cfg.lifetime_limit = 2 * self.lifetime
        return cfg

    async def scenario(self, tb):
        k = tb.k
        lifetime = self.lifetime
        link = tb.env.pcie
        mem = tb.host.mem
        image = tb.add_table(0, self.geom, 256)
        entries = distinct_buckets(populate(tb, image, 40, value_len=300), 9)
        victim = entries[-1]
        await tb.configure(**recovery_config(tb, timeout=1500, lease=4000, backoff=64, RETRY_BUDGET=1,
                                             ERROR_BUDGET=1, LIFETIME=lifetime))
        before = {entry.addr: mem.load(entry.addr, 64 * entry.lines) for entry in entries}
        state = {}

        # Keep the one posted credit already given, so a single image write leaves before the limits
        link.held_classes = {"ph", "pd"}

        # Answer the last PUT's read under its lock late, so its write command follows every other one.
        # The read itself must leave before the first posted write is stuck, because no read or CAS may pass it.
        def delay_locked_read(tlp, now):
            grant = tb.checker.grants.get(victim.addr)
            if tlp.ttype == MRD and tlp.addr == victim.addr and grant is not None and not grant["released"] \
                    and "locked read" not in state:
                state["locked read"] = (now, now + self.locked_read_delay)
                return {"serve_at": now + self.locked_read_delay}
            return None
        tb.fabric.add_read_hook(delay_locked_read)

        # Queue nine PUTs of six lines, whose images and releases need more than the posted partition
        records = [put(tb, entry.key, random_bytes(tb.rng, 300)) for entry in entries]
        await tb.wait_for(lambda: all(e.addr in tb.checker.grants for e in entries), 8000,
                          "every PUT holding its lock")
        granted = {entry.addr: tb.checker.grants[entry.addr]["granted"] for entry in entries}
        await tb.wait_for(lambda: "locked read" in state, 4000, "read under the lock of the last PUT")
        sent, answered = state["locked read"]
        self.logger.info("last PUT admitted at %d holds its lock from %d, its locked read sent at %d and answered "
                         "at %d, limit at %d", records[-1].accepted, granted[victim.addr], sent, answered,
                         records[-1].accepted + lifetime)
        check(answered < records[-1].accepted + lifetime,
              f"last PUT's read under the lock answered at {answered}: expected before its limit at "
              f"{records[-1].accepted + lifetime}, so that it waits for the write engine")

        # Give the credits back well after the last limit
        until = max(limit_of(record, lifetime) for record in records) + 2000
        await tb.wait_for(lambda: tb.now >= until, 2 * lifetime, "end of the withheld credits")
        link.held_classes = set()
        self.logger.info("credits given back at cycle %d", tb.now)
        await tb.drain(40000)

        # Sort the PUTs by their image writes on the stream
        problems, bare, early, queued = [], [], [], []
        for entry, record in zip(entries, records):
            version = struct.unpack("<I", before[entry.addr][:4])[0]
            release = (version + 2) & 0xFFFFFFFF
            writes = [t for t in object_tlps(tb, entry) if t.ttype == MWR]
            images = [t for t in writes if t.ro]
            releases = [struct.unpack("<I", t.payload[:4])[0] for t in writes if not t.ro]
            stored = mem.load(entry.addr, 64 * entry.lines)
            earliest, latest = record.accepted + lifetime, limit_of(record, lifetime)
            where = (f"PUT {record.request.request_id} holding its lock from {granted[entry.addr]}, limit "
                     f"{earliest} to {latest}")
            status = status_of(tb, record)
            self.logger.info("PUT %d: lock from %d, limit %d to %d, %d image writes from %s, %s at %d",
                             record.request.request_id, granted[entry.addr], earliest, latest, len(images),
                             images[0].time if images else "none", status, record.answered)
            if granted[entry.addr] >= earliest:
                problems.append(f"{where}: lock granted after the limit")
            if not images:
                bare.append(record.request.request_id)
                if releases != [release]:
                    problems.append(f"{where}, no image write: expected one release of {release:#x}, seen "
                                    f"{[hex(value) for value in releases]}")
                if record.response.status != k.ST_ERROR:
                    problems.append(f"{where}, no image write: expected ERROR, seen {status}")
                if stored[4:] != before[entry.addr][4:] or stored[:4] != struct.pack("<I", release):
                    problems.append(f"{where}, no image write: expected the object unchanged at version "
                                    f"{release:#x}, seen version {struct.unpack('<I', stored[:4])[0]:#x}"
                                    f"{'' if stored[4:] == before[entry.addr][4:] else ' and changed bytes'}")
                continue

            # An image write seen after the limit must have started before it, in the transmit queue
            first = images[0].time
            (early if first <= earliest else queued).append(record.request.request_id)
            where += f", first image write at {first}"
            value = record.request.value
            expected = put_image(entry.key, value, lines_for(len(value)))
            if mem.load(entry.addr + 4, len(expected)) != expected:
                problems.append(f"{where}: expected the whole new image in host memory, seen other bytes")
            if releases != [release] or writes[-1].ro:
                problems.append(f"{where}: expected one release of {release:#x} after the last image write, seen "
                                f"{[(t.time, t.ro) for t in writes]}")
            if record.response.status != k.ST_OK:
                problems.append(f"{where}: expected OK, seen {status} at {record.answered}")
        self.logger.info("PUTs with a bare release %s, with an image on the stream before the limit %s, after it "
                         "%s", bare, early, queued)

        # Check that the run produced both cases, then the outcome of each PUT
        check(bare, "no PUT held its lock at its limit before its image started: every PUT wrote an image")
        check(early, "no image write left before its PUT's limit")
        check(not problems, "\n".join(problems))

        # Check the counters and the error log
        expect_model(tb, LIFETIME_EXPIRED=len(bare))
        counted = await tb.read_stats(["STAT_LIFETIME_EXPIRED"])
        check(counted["STAT_LIFETIME_EXPIRED"] == len(bare),
              f"{len(bare)} PUTs answered ERROR at their limits: expected LIFETIME_EXPIRED {len(bare)}, seen "
              f"{counted['STAT_LIFETIME_EXPIRED']}")
        await tb.check_errors()
        for entry in entries:
            get(tb, entry.key, expect=expect_current(tb, entry.key))
        await tb.drain()


# quarantine bound

@pyuvm.test()
class QuarantineBound(UkvBase):
    """Every completion of table 1 malformed with an error budget of 7 while tables 0 and 2 carry a steady GET
    load. Reads of table 1 are refused at the quarantine bound, every request is answered, and no GET of the
    other tables is held up for a timeout waiting for a tag. A slot quarantined after a malformed completion is
    not reused within one timeout of that completion."""

    seed = 93
    timeout = 4000
    span = 20000

    async def scenario(self, tb):
        k = tb.k
        timeout = self.timeout
        serving = {table: tb.add_table(table, 8, 128, req_id=0x0200 + table) for table in (0, 2)}
        failing = tb.add_table(1, 8, 128, req_id=0x0201)
        good = {table: populate(tb, image, 48, start=1000 * table) for table, image in serving.items()}
        bad = distinct_buckets(populate(tb, failing, 120, start=5000), 64)
        await tb.configure(**recovery_config(tb, timeout=timeout, lease=16384, backoff=64, ERROR_BUDGET=7))
        area = (failing.base, failing.object_base + 128 * 256)
        tb.fabric.add_fault(ReadFault("any", fault="malformed", variant="lower_addr", persistent=True, where=area))

        # Offer GETs of tables 0 and 2 every 40 cycles and GETs of table 1 every 60 cycles, in time order
        start = tb.now + 20
        offers = [(40 * index, (0, 2)[index % 2]) for index in range(self.span // 40)]
        offers += [(60 * index, 1) for index in range(self.span // 60)]
        others, failed = [], []
        for offset, table in sorted(offers):
            if table == 1:
                entry = bad[len(failed) % len(bad)]
                failed.append(get(tb, entry.key, table=1, expect={"status": k.ST_ERROR}, not_before=start + offset))
            else:
                entry = tb.rng.choice(good[table])
                others.append(get(tb, entry.key, table=table, expect=expect_current(tb, entry.key, table),
                                  not_before=start + offset))
        stimulus = "table 1 failing every read with ERROR_BUDGET 7 beside GETs of tables 0 and 2"
        stalled = None
        try:
            await tb.wait_for(lambda: tb.env.mac_rx.idle(), 4 * self.span, "every GET received")
            await tb.drain(8 * timeout)
        except TestbenchError as error:
            stalled = str(error)
        waiting = [r for r in others + failed if r.response is None]
        check(stalled is None, f"{stimulus}: expected every GET answered, seen {len(waiting)} open at cycle "
                               f"{tb.now} ({stalled})")

        # Check the latency of the other tables' GETs, from the first request beat to the last response beat
        latencies = sorted(r.answered - r.accepted for r in others)
        self.logger.info("GETs of tables 0 and 2: %d, latency median %d, longest %d cycles, timeout %d",
                         len(latencies), statistics.median(latencies), latencies[-1], timeout)
        slow = sorted(r.answered - r.accepted for r in others if r.answered - r.accepted > timeout)
        check(not slow, f"{stimulus}: expected every GET of tables 0 and 2 answered within the timeout of "
                        f"{timeout}, seen {len(slow)} slower, the slowest in {slow[-1:]} cycles")

        # Check the refused reads: each GET of table 1 makes eight attempts of one bucket read, sent or refused
        sent = [t for t in tb.fabric.sent if t.ttype == MRD and area[0] <= t.addr < area[1]]
        counted = await tb.read_stats(["STAT_READ_REFUSED", "STAT_CPL_MALFORMED", "STAT_RESP_ERROR", "STAT_RESP_OK",
                                       "STAT_ERR_FAILED"])
        attempts = 8 * len(failed)
        self.logger.info("table 1: %d GETs, %d reads sent, counters %s", len(failed), len(sent), counted)
        refused = counted["STAT_READ_REFUSED"]
        check(refused > 0, f"{stimulus}: expected reads refused at the quarantine bound, seen READ_REFUSED 0 and "
                           f"{len(sent)} reads sent for {attempts} attempts")
        check(refused == attempts - len(sent),
              f"{len(failed)} GETs of table 1 with eight attempts each and {len(sent)} reads sent: expected "
              f"READ_REFUSED {attempts - len(sent)}, seen {refused}")
        check(counted["STAT_CPL_MALFORMED"] == len(sent),
              f"{len(sent)} table 1 reads malformed: expected CPL_MALFORMED {len(sent)}, seen "
              f"{counted['STAT_CPL_MALFORMED']}")
        check(counted["STAT_RESP_ERROR"] == len(failed) and counted["STAT_RESP_OK"] == len(others),
              f"expected {len(failed)} ERROR and {len(others)} OK, seen {counted}")
        await tb.check_errors(counters=False)

        # Check that no slot of a malformed read is used again within a timeout of its completion
        early = []
        reads = [t for t in tb.fabric.sent if t.ttype == MRD]
        for failure in tb.errors.failures():
            slot = failure.tlp.tag & 0xFF
            following = next((t for t in reads if t.time > failure.detected and t.tag & 0xFF == slot), None)
            if following is not None and following.time < failure.detected + timeout:
                early.append((slot, failure.detected, following.time))
        check(not early, f"slots quarantined by a malformed completion: expected no reuse within {timeout} cycles, "
                         f"seen {len(early)} early, first (slot, completion, reuse) {early[:3]}")
        self.logger.info("%d malformed completions, no slot reused within a timeout", len(tb.errors.failures()))


# PUT on a key that host software moves or deletes

@pyuvm.test()
class PutMovedKey(UkvBase):
    """The host moves a key under host rule 6 while a PUT reads its old object, so the PUT finds line 0 of the
    old object not live. The attempt fails, the bucket read after the backoff finds the new object, and the PUT
    stores its value there."""

    seed = 94

    async def scenario(self, tb):
        k = tb.k
        mem = tb.host.mem
        image = tb.add_table(0, self.geom, 64)
        entries = distinct_buckets(populate(tb, image, 12, value_len=100), 4)
        entry = entries[0]
        new_addr = spare_object(tb, image, entry.lines)
        old = decode_object(mem.load(entry.addr, 64 * entry.lines))
        await tb.configure(**locked_config(tb, lease=16384, budget=4, backoff=64))
        state = {}

        # Move the key while the PUT's first-line read of the old object is in flight
        def on_read(tlp, now):
            if tlp.ttype == MRD and tlp.addr == entry.addr and tlp.len_dw == 16 and "read" not in state:
                state["read"] = now
                move_object(tb, image, entry, new_addr, 0x100, now + 10, state)
            return None
        tb.fabric.add_read_hook(on_read)
        value = random_bytes(tb.rng, 80)
        record = put(tb, entry.key, value, expect={"status": k.ST_OK, "version": 0x102})
        await tb.wait_for(lambda: record.response is not None, 20000, "answer to the PUT")
        await tb.drain()
        check("moved" in state and state["moved"] < state["read"] + tb.cfg.fabric.read_latency,
              f"host move finished at {state.get('moved')}, after the first-line read was served")
        stimulus = (f"PUT whose first-line read of {entry.addr:#x} left at {state['read']} while the host moved the "
                    f"key to {new_addr:#x}")
        check(record.response.status == k.ST_OK,
              f"{stimulus}: expected OK, seen {status_of(tb, record)}")
        moved = decode_object(mem.load(new_addr, 64 * entry.lines))
        left = decode_object(mem.load(entry.addr, 64 * entry.lines))
        check(moved["live"] and moved["value"] == value and moved["version"] == 0x102,
              f"{stimulus}: expected the new object to hold the PUT's value at version 0x102, seen version "
              f"{moved['version']:#x} and {'the PUT value' if moved['value'] == value else 'another value'}")
        check(not left["live"] and left["value"] == old["value"] and left["version"] == old["version"] + 2,
              f"{stimulus}: expected the old object not live and unchanged, seen {left['version']:#x}")
        locks = [t.addr for t in tb.fabric.sent if t.ttype == CAS]
        check(locks == [new_addr], f"{stimulus}: expected one CAS, on the new object, seen CAS at "
                                   f"{[hex(a) for a in locks]}")
        buckets = [t.time for t in tb.fabric.sent if t.ttype == MRD and t.addr == entry.bucket_addr]
        check(len(buckets) == 2 and buckets[1] > state["moved"],
              f"{stimulus}: expected a second bucket read after the move, seen bucket reads at {buckets}")
        get(tb, entry.key, expect={"status": k.ST_OK, "value": value, "version": 0x102})
        for other in entries[1:]:
            get(tb, other.key, expect=expect_current(tb, other.key))
        await tb.drain()


@pyuvm.test()
class PutDeletedKey(UkvBase):
    """A PUT whose key is deleted while it reads the object answers NOT_FOUND from a bucket read after the
    delete, and a PUT on an object that stays linked but not live answers BUSY after RETRY_BUDGET attempts."""

    seed = 95
    budget = 3

    async def scenario(self, tb):
        k = tb.k
        mem = tb.host.mem
        image = tb.add_table(0, self.geom, 64)
        entries = distinct_buckets(populate(tb, image, 12, value_len=100), 3)
        dead = image.insert(make_key(900), random_bytes(tb.rng, 50), version=8, live=False)
        await tb.configure(**locked_config(tb, lease=16384, budget=self.budget, backoff=64))

        self.logger.info("PUT on a key deleted while its first-line read is in flight")
        entry = entries[0]
        state = {}

        def on_read(tlp, now):
            if tlp.ttype == MRD and tlp.addr == entry.addr and tlp.len_dw == 16 and "read" not in state:
                state["read"] = now
                delete_object(tb, entry, now + 10, state)
            return None
        tb.fabric.add_read_hook(on_read)
        record = put(tb, entry.key, random_bytes(tb.rng, 60), expect={"status": k.ST_NOT_FOUND})
        await tb.wait_for(lambda: record.response is not None, 20000, "answer to the PUT")
        await tb.drain()
        stimulus = f"PUT whose first-line read left at {state['read']} while the host deleted the key"
        check(record.response.status == k.ST_NOT_FOUND,
              f"{stimulus}: expected NOT_FOUND, seen {status_of(tb, record)}")
        buckets = [t.time for t in tb.fabric.sent if t.ttype == MRD and t.addr == entry.bucket_addr]
        check(buckets and buckets[-1] > state["deleted"],
              f"{stimulus}: expected NOT_FOUND from a bucket read after the delete at {state['deleted']}, seen "
              f"bucket reads at {buckets}")
        locks = [t for t in tb.fabric.sent if t.ttype == CAS]
        check(not locks, f"{stimulus}: expected no CAS, seen {len(locks)}")

        self.logger.info("PUT on an object that stays linked but not live")
        mark = len(tb.fabric.sent)
        before = mem.load(dead.addr, 64 * dead.lines)
        record = put(tb, dead.key, random_bytes(tb.rng, 30), expect={"status": k.ST_BUSY})
        await tb.wait_for(lambda: record.response is not None, 20000, "answer to the PUT")
        await tb.drain()
        stimulus = f"PUT on a linked object that is not live, RETRY_BUDGET {self.budget}"
        check(record.response.status == k.ST_BUSY, f"{stimulus}: expected BUSY, seen {status_of(tb, record)}")
        traffic = tb.fabric.sent[mark:]
        buckets = [t for t in traffic if t.ttype == MRD and t.addr == dead.bucket_addr]
        lines = [t for t in traffic if t.ttype == MRD and t.addr == dead.addr]
        locks = [t for t in traffic if t.ttype in (CAS, MWR)]
        check(len(buckets) == self.budget and len(lines) == self.budget and not locks,
              f"{stimulus}: expected {self.budget} attempts of a bucket and a first-line read and no CAS or write, "
              f"seen {len(buckets)} bucket reads, {len(lines)} first-line reads and {len(locks)} CAS or writes")
        check(mem.load(dead.addr, 64 * dead.lines) == before, f"{stimulus}: object changed")
        for other in entries[1:]:
            put(tb, other.key, random_bytes(tb.rng, 20), expect={"status": k.ST_OK})
        await tb.drain()


# locked GETs queued on one hot key

class LockedGetHandoff(UkvBase):
    """Locked GETs queued behind a locked owner on one key. Each GET woken by its owner's final release sends
    its first CAS with the version that release wrote."""

    seed = 96
    count = 5
    writer = False

    async def scenario(self, tb):
        k = tb.k
        mem = tb.host.mem
        base = 64
        image = tb.add_table(0, self.geom, 64)
        entries = populate(tb, image, 8, value_len=64)
        entry = entries[0]
        await tb.configure(**locked_config(tb, lease=16384, budget=1, backoff=base))
        results = {}
        tb.host.cas_hooks.append(lambda tlp, old, now: results.__setitem__(id(tlp), (old, now)))
        state = {}

        # Lock the object after the engine's first release lands, once
        if self.writer:
            def on_landing(tlp, now):
                if tlp.addr == entry.addr and tlp.len_dw == 1 and "landed" not in state and state.get("armed"):
                    state["landed"] = now

            def take_lock(now):
                if "landed" in state and "taken" not in state and now > state["landed"]:
                    version = mem.load32(entry.addr)
                    if mem.cas32(entry.addr, version, version + 1, source="writer") != version:
                        tb.problem(now, "host writer found the object locked after the engine's release")
                    state["taken"] = (now, version)
                if "taken" in state and "done" not in state and now >= state["taken"][0] + 600:
                    version = state["taken"][1]
                    mem.store(entry.addr + 40, random_bytes(tb.rng, 64), source="writer")
                    release_lock(tb, entry, version)
                    state["done"] = now
            tb.host.landing_hooks.append(on_landing)
            tb.cycle_hooks.append(take_lock)

        # Fail every GET's first attempt on a host lock, so each goes to the locked path and queues
        held = hold_lock(tb, entry)
        records = [get(tb, entry.key, expect={"status": k.ST_OK}) for _ in range(self.count)]
        await tb.wait_for(lambda: all(r.sent is not None for r in records), 4000, "GETs received")
        await tb.cycles(2000)
        state["armed"] = True
        release_lock(tb, entry, held)
        await tb.drain(60000)
        report_model(tb)

        # Pair each release of the engine with the first CAS after it
        traffic = object_tlps(tb, entry, since=records[0].accepted)
        releases = [i for i, t in enumerate(traffic) if t.ttype == MWR and not t.ro]
        handoffs = []
        for index in releases:
            following = [t for t in traffic[index + 1:] if t.ttype == CAS]
            if following:
                released = struct.unpack("<I", traffic[index].payload[:4])[0]
                handoffs.append((traffic[index], released, following))
        self.logger.info("%d releases, %d followed by a CAS", len(releases), len(handoffs))
        check(len(releases) == self.count and len(handoffs) == self.count - 1,
              f"{self.count} locked GETs on one key: expected {self.count} releases and {self.count - 1} hand-offs, "
              f"seen {len(releases)} releases and {len(handoffs)} followed by a CAS")
        for release, released, following in handoffs:
            first = following[0]
            compare = struct.unpack("<I", first.payload[:4])[0]
            old, served = results[id(first)]
            self.logger.info("release of %#x at %d, first CAS at %d compares %#x and finds %#x", released,
                             release.time, first.time, compare, old)
            check(compare == released,
                  f"locked GET woken by the release of {released:#x} at {release.time}: expected its first CAS to "
                  f"compare {released:#x}, seen {compare:#x} at {first.time}")
            interfered = self.writer and state.get("taken") and release.time < state["taken"][0] < served
            if not interfered:
                check(old == compare, f"CAS at {first.time} after the release of {released:#x} with no host writer "
                                      f"between: expected the lock, seen {old:#x}")
                continue
            self.check_retry(following, results, base)
        counted = await tb.read_stats(["STAT_LOCKED_PATH", "STAT_RESP_OK"])
        check(counted == {"STAT_LOCKED_PATH": self.count, "STAT_RESP_OK": self.count},
              f"{self.count} GETs with RETRY_BUDGET 1 behind a host lock: expected each on the locked path and OK, "
              f"seen {counted}")
        if self.writer:
            check("done" in state, "the host writer never took the lock between a release and the next CAS")

    def check_retry(self, following, results, base):
        """The CAS after a failed one follows the locked path rule: v = r at once, or r + 1 after a backoff."""
        first, second = following[0], following[1] if len(following) > 1 else None
        old, served = results[id(first)]
        compare = struct.unpack("<I", first.payload[:4])[0]
        check(old != compare, f"host writer held the lock when the CAS at {first.time} was served: expected it "
                              f"to fail, seen {old:#x}")
        wanted = old if old % 2 == 0 else (old + 1) & 0xFFFFFFFF
        check(second is not None, f"first CAS failed with {old:#x}: expected a retry, seen none")
        retry = struct.unpack("<I", second.payload[:4])[0]
        check(retry == wanted, f"first CAS failed with {old:#x}: expected the retry to compare {wanted:#x}, seen "
                               f"{retry:#x}")
        if old % 2:
            check(second.time >= served + base,
                  f"first CAS met the odd {old:#x} at {served}: expected the retry after a backoff of at least "
                  f"{base}, seen it at {second.time}")
        self.logger.info("host writer took the lock: first CAS found %#x, retry compares %#x at %d", old, retry,
                         second.time)


@pyuvm.test()
class LockedGetHandoffClean(LockedGetHandoff):
    seed = 96


@pyuvm.test()
class LockedGetHandoffWriter(LockedGetHandoff):
    """As LockedGetHandoff, with a host writer that takes the lock between the first release and the CAS of
    the GET it wakes, so that CAS fails and is retried by the locked path rule."""

    seed = 97
    writer = True


@pyuvm.test()
class ContentionIntake(TargetContentionPerGet):
    """The per-GET contention load, reporting the locked-path share, the rate at which GETs are taken from the
    MAC and how the first CAS after each release of the engine fares."""

    seed = 63

    async def scenario(self, tb):
        results = {}
        tb.host.cas_hooks.append(lambda tlp, old, now: results.__setitem__(id(tlp), old))
        try:
            await super().scenario(tb)
        finally:
            await self.report(tb, results)

    async def report(self, tb, results):
        gets = sorted(r.accepted for r in tb.model.records.values()
                      if r.request.opcode == OP_GET and r.accepted is not None)
        if len(gets) < 2:
            return
        rate = 1000 * (len(gets) - 1) / (gets[-1] - gets[0])
        counted = await tb.read_stats(["STAT_GET_REQUESTS", "STAT_LOCKED_PATH"])
        share = counted["STAT_LOCKED_PATH"] / max(counted["STAT_GET_REQUESTS"], 1)

        # Pair each engine release with the next CAS on its object
        last_release = {}
        paired = matched = failed = 0
        for tlp in tb.fabric.sent:
            if tlp.ttype == MWR and tlp.len_dw == 1 and not tlp.ro:
                last_release[tlp.addr] = struct.unpack("<I", tlp.payload[:4])[0]
            elif tlp.ttype == CAS and tlp.addr in last_release:
                released = last_release.pop(tlp.addr)
                paired += 1
                matched += struct.unpack("<I", tlp.payload[:4])[0] == released
                failed += results.get(id(tlp)) != struct.unpack("<I", tlp.payload[:4])[0]
        self.logger.info("TARGET intake (%s): %.1f GETs taken from the MAC per 1,000 cycles (offered %.1f), "
                         "%.2f%% of %d GETs on the locked path; first CAS after a release of the engine: %d, of "
                         "which %d compare the released version and %d fail", type(self).__name__, rate, 1000 / 13,
                         100 * share, counted["STAT_GET_REQUESTS"], paired, matched, failed)


# reads that fail on the locked path and odd first versions

class LockedRestartReadError(UkvBase):
    """A locked GET takes the lock on an object the host has just moved away, fails its check, releases and
    restarts at the bucket read. A read between that release and the next CAS fails and is recovered."""

    kind = "bucket"

    async def scenario(self, tb):
        k = tb.k
        mem = tb.host.mem
        backoff = 64
        image = tb.add_table(0, self.geom, 64)
        entries = distinct_buckets(populate(tb, image, 12, value_len=100), 3)
        entry = entries[0]
        new_addr = spare_object(tb, image, entry.lines)
        value = tb.tables[0].read_object(entry.key)["value"]
        await tb.configure(**recovery_config(tb, timeout=1500, lease=16384, backoff=backoff, RETRY_BUDGET=1))
        state = {}

        # Move the key while the GET's first CAS is in flight, so the CAS locks the dead object
        def on_cas(tlp, now):
            if tlp.ttype == CAS and tlp.addr == entry.addr and "cas" not in state:
                state["cas"] = now
                move_object(tb, image, entry, new_addr, 0x200, now + 10, state, held=state["held"])
            return None

        # Fail the first read of the kind after the restart release
        def fail_read(tlp, now):
            if "restart" not in state:
                restart = [t.time for t in tb.fabric.sent if t.ttype == MWR and t.addr == entry.addr]
                if restart:
                    state["restart"] = restart[0]
            if "restart" not in state or "failed" in state or tlp.ttype != MRD:
                return None
            target = entry.bucket_addr if self.kind == "bucket" else new_addr
            if tlp.addr == target and tlp.len_dw == 16:
                state["failed"] = now
                return {"error_piece": 0, "status": CA}
            return None
        tb.fabric.add_read_hook(on_cas)
        tb.fabric.add_read_hook(fail_read)
        held = state["held"] = hold_lock(tb, entry)
        # The GET locks the moved object at 0x200 and answers with its release
        record = get(tb, entry.key, expect={"status": k.ST_OK, "value": value, "version": 0x202})
        await tb.wait_for(lambda: record.response is not None, 30000, "answer to the GET")
        await tb.drain()
        report_model(tb)
        stimulus = (f"locked GET whose check failed on the moved object, restart release at {state.get('restart')}, "
                    f"{self.kind} read failing before the next CAS")
        check("failed" in state, f"{stimulus}: the {self.kind} read never came after the restart release")
        cas = [t for t in tb.fabric.sent if t.ttype == CAS]
        between = [t for t in cas if state["restart"] < t.time < state["failed"]]
        after = [t for t in cas if t.time > state["failed"]]
        self.logger.info("first CAS at %d, restart release at %d, %s read failed at %d, next CAS at %s", state["cas"],
                         state["restart"], self.kind, state["failed"], [(hex(t.addr), t.time) for t in after[:1]])
        check(not between and after and after[0].addr == new_addr,
              f"{stimulus}: expected no CAS between the release and the failed read and then a CAS on the new "
              f"object, seen {len(between)} between and the next at {[hex(t.addr) for t in after[:1]]}")
        check(record.verdict == "recover", f"{stimulus}: model verdict {record.verdict}, expected recover")
        problems = tb.errors.restart_problems()
        check(not problems, f"{stimulus}: restart differs from the model: {problems[:2]}")
        final = {addr: mem.load32(addr) for addr in (entry.addr, new_addr)}
        check(final == {entry.addr: held + 4, new_addr: 0x202},
              f"{stimulus}: expected versions {held + 4:#x} (host move, CAS, restart release) and 0x202, seen "
              f"{ {hex(a): hex(v) for a, v in final.items()} }")
        for other in entries[1:]:
            get(tb, other.key, expect=expect_current(tb, other.key))
        await tb.drain()
        expect_model(tb, CPL_ERROR=1, CPL_TIMEOUT=0, CPL_MALFORMED=0, ERR_RECOVERED=1, ERR_FAILED=0)
        await tb.check_errors()


@pyuvm.test()
class LockedRestartBucketError(LockedRestartReadError):
    seed = 98
    kind = "bucket"


@pyuvm.test()
class LockedRestartLineError(LockedRestartReadError):
    seed = 99
    kind = "line"


@pyuvm.test()
class OddFirstVersionNoReread(UkvBase):
    """GETs whose object reads see an odd first version send no version re-read, for an object of one read
    and one of two reads. Once the host lock is gone the next attempt re-reads and answers OK."""

    seed = 100

    async def scenario(self, tb):
        k = tb.k
        image = tb.add_table(0, self.geom, 64)
        entries = distinct_buckets(populate(tb, image, 12, value_len=lambda i: [100, 472][i % 2]), 4)
        objects = [next(e for e in entries if e.lines == 3), next(e for e in entries if e.lines == 8)]
        await tb.configure(**locked_config(tb, lease=16384, budget=4, backoff=64))
        firsts = {entry.addr: [] for entry in objects}
        original = tb.fabric.delivered

        # Record the first version of every object read
        def delivered(tlp, read, now):
            if read is not None and read.tlp.addr in firsts and read.tlp.len_dw > 1 and tlp.addr == read.tlp.addr \
                    and tlp.payload:
                firsts[read.tlp.addr].append((now, struct.unpack("<I", tlp.payload[:4])[0]))
            original(tlp, read, now)
        tb.fabric.delivered = delivered
        held = {entry.addr: hold_lock(tb, entry) for entry in objects}
        records = [get(tb, entry.key, expect=dict(expect_current(tb, entry.key), version=held[entry.addr] + 2))
                   for entry in objects]
        await tb.wait_for(lambda: all(len(v) >= 2 for v in firsts.values()), 20000, "two odd samples of each")
        for entry in objects:
            release_lock(tb, entry, held[entry.addr])
        await tb.drain()
        report_model(tb)
        for entry, record in zip(objects, records):
            rereads = [t.time for t in tb.fabric.sent if t.ttype == MRD and t.addr == entry.addr and t.len_dw == 1]
            odd = [time for time, version in firsts[entry.addr] if version % 2]
            even = [time for time, version in firsts[entry.addr] if version % 2 == 0]
            self.logger.info("object of %d lines: first versions %s, re-reads at %s", entry.lines,
                             [hex(v) for _, v in firsts[entry.addr]], rereads)
            check(len(odd) >= 2 and len(rereads) == len(even),
                  f"GET of an object of {entry.lines} lines under a host lock for {len(odd)} attempts: expected "
                  f"{len(even)} version re-reads (one per even first version), seen {len(rereads)} at {rereads}")
            check(record.response.status == k.ST_OK, f"GET of an object of {entry.lines} lines after the host "
                                                     f"lock: expected OK, seen {status_of(tb, record)}")


# contention over seeds

class ContentionSeeds(TargetContentionPerGet):
    count = 2000


@pyuvm.test()
class ContentionSeed1(ContentionSeeds):
    seed = 301


@pyuvm.test()
class ContentionSeed2(ContentionSeeds):
    seed = 302


@pyuvm.test()
class ContentionSeed3(ContentionSeeds):
    seed = 303


@pyuvm.test()
class ContentionSeed4(ContentionSeeds):
    seed = 304


@pyuvm.test()
class ContentionSeed5(ContentionSeeds):
    seed = 305
