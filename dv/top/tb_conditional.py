# Top-level tests of conditional PUT and DELETE

import struct

import pyuvm

from dv.common.fabric import ReadFault
from dv.common.frames import FLAG_IF_VERSION, OP_DELETE, OP_GET, OP_PUT, Request, build_frame
from dv.common.hostmem import lines_for, put_image
from dv.common.tlp import CA, CAS, MRD, MWR
from dv.model.kvs import VALUE_MAX, EngineConfig, TableConfig, classify
from dv.top.env import HOST_BASE
from dv.top.tb_base import (UkvBase, build_options, check, distinct_buckets, expect_current, get, hold_lock,
                            locked_config, make_key, populate, random_bytes, recovery_config, release_lock,
                            report_model, table_register)

MASK = 0xFFFFFFFF
DELETED_FLAGS = 0x02


def plus(version, count):
    return (version + count) & MASK


def version_of(tb, entry):
    return tb.host.mem.load32(entry.addr)


# release 1.1 answers

def spec_fate(tb, frame):
    """Fate of a frame under the rules of release 1.1: ('drop', stat), ('answer', status) or ('serve', None)."""
    k = tb.k
    cfg = tb.cfg.engine
    fate, detail = classify(frame, False, cfg)
    opcode = frame[44]
    udp_length = struct.unpack(">H", frame[38:40])[0]
    if fate == "drop" and detail <= k.STAT_DROP_LENGTH:
        return fate, detail
    if opcode == OP_DELETE and udp_length != 56:
        return "drop", k.STAT_DROP_LENGTH
    if fate == "drop":
        return fate, detail
    table = frame[45]
    table_cfg = cfg.table(table) if table < cfg.tables_built else TableConfig()
    value_len = struct.unpack(">H", frame[52:54])[0]
    expected = struct.unpack(">I", frame[54:58])[0]
    conditional = opcode in (OP_PUT, OP_DELETE) and frame[51] & FLAG_IF_VERSION
    if opcode not in (OP_GET, OP_PUT, OP_DELETE):
        return "answer", k.ST_UNSUPPORTED
    if opcode == OP_PUT and (not cfg.put_built or not table_cfg.put):
        return "answer", k.ST_UNSUPPORTED
    if opcode == OP_DELETE and (not cfg.put_built or not table_cfg.delete):
        return "answer", k.ST_UNSUPPORTED
    if opcode == OP_PUT and value_len > VALUE_MAX:
        return "answer", k.ST_TOO_LARGE
    if conditional and expected % 2:
        return "answer", k.ST_MISMATCH
    if table >= cfg.tables_built or not table_cfg.enable:
        return "answer", k.ST_BAD_TABLE
    return "serve", None


def model_knows_release11(tb):
    """True when the reference model classifies a DELETE and an odd expected version as release 1.1 does."""
    engine = tb.cfg.engine
    cfg = EngineConfig(mac=engine.mac, ip=engine.ip, port=engine.port,
                       tables={0: TableConfig(HOST_BASE, 4, 0x200, True, True, False, True)})
    client = tb.clients[0]
    delete = Request(OP_DELETE, 0, 1, b"probe", b"", client)
    odd = Request(OP_PUT, 0, 2, b"probe", b"v", client, flags=FLAG_IF_VERSION, expected=1)
    try:
        return (classify(build_frame(delete, tb.engine_endpoint, client), False, cfg) == ("serve", None)
                and classify(build_frame(odd, tb.engine_endpoint, client), False, cfg) == ("answer", tb.k.ST_MISMATCH))
    except Exception:
        return False


class SpecChecks:
    """Checks the answers to DELETE, conditional requests and GETs whose version report changed in release 1.1.

    While the reference model predates release 1.1 these requests are taken out of its hands: each carries the
    outcome the test derived from the specification, and every response to one is checked against it here. When
    the model knows release 1.1 it checks them as any other request, and its classification must agree.
    """

    def __init__(self, tb, log):
        self.tb = tb
        self.dropped = {}
        self.model_knows = model_knows_release11(tb)
        if self.model_knows:
            log.info("reference model knows release 1.1; DELETE and conditional answers checked by it as well")
        else:
            log.warning("reference model predates release 1.1; DELETE, conditional requests and locked-GET "
                        "versions are checked only against the expectations of the test")
            original = tb.model.check_response
            tb.model.check_response = lambda response, now: self.check_response(response, now, original)

    def adopt(self, record):
        tb = self.tb
        model = tb.model
        fate, detail = spec_fate(tb, record.frame)
        record.spec11 = True
        request = record.request
        if self.model_knows:
            check((record.fate, record.detail) == (fate, detail),
                  f"request {request.request_id}: model gives {record.fate}/{record.detail}, the specification "
                  f"{fate}/{detail}")
            return
        ident = model.ident(request.client.ip, request.client.port, request.request_id)
        if fate == "drop":
            model.records.pop(ident, None)
            model.open.pop(ident, None)
            self.dropped[ident] = record
        elif ident not in model.records:
            model.records[ident] = record
            model.open[ident] = record
        record.fate = "directed" if fate == "serve" else fate
        record.detail = detail

    def check_response(self, response, now, original):
        tb = self.tb
        k = tb.k
        model = tb.model
        ident = model.ident(response.dst_ip, response.dst_port, response.request_id)
        record = model.records.get(ident)
        if record is None and ident in self.dropped:
            model.responses += 1
            reason = tb.k.STAT_NAMES.get(self.dropped[ident].detail)
            model.problems.append(f"{now}: request {response.request_id} answered with status {response.status}, "
                                  f"although its frame is dropped ({reason})")
            return None
        if record is None or not getattr(record, "spec11", False):
            return original(response, now)
        model.responses += 1
        request = record.request
        names = {OP_GET: "GET", OP_PUT: "PUT", OP_DELETE: "DELETE"}
        where = f"request {request.request_id} ({names.get(request.opcode, request.opcode)} key {request.key!r})"
        if record.response is not None:
            model.problems.append(f"{now}: {where}: second response")
            return record
        record.response = response
        record.answered = now
        model.open.pop(ident, None)
        problems = [f"{where}: {p}" for p in response.problems]
        if record.fate == "lost":
            problems.append(f"{where}: answered although it was in flight at a reset")
        if response.opcode != (record.frame[44] | 0x80):
            problems.append(f"{where}: opcode {response.opcode:#x}")
        if response.table != request.table or response.dst_mac != request.client.mac.lower():
            problems.append(f"{where}: table {response.table} or destination MAC {response.dst_mac}")
        status = response.status
        if response.value_len and not (status == k.ST_OK and request.opcode == OP_GET):
            problems.append(f"{where}: status {status} with value length {response.value_len}")
        if response.version and status not in (k.ST_OK, k.ST_MISMATCH):
            problems.append(f"{where}: status {status} with version {response.version:#x}, expected 0")
        if response.version % 2:
            problems.append(f"{where}: odd version {response.version:#x}")
        if record.fate == "answer":
            if status != record.detail or response.version:
                problems.append(f"{where}: status {status} version {response.version:#x}, expected status "
                                f"{record.detail} at once with version 0")
        elif not record.expect:
            problems.append(f"{where}: the test gave no expected outcome")
        for name, value in (record.expect or {}).items():
            if getattr(response, name) != value:
                seen = getattr(response, name)
                problems.append(f"{where}: {name} {seen:#x}, expected {value:#x}" if isinstance(value, int) else
                                f"{where}: {name} {seen!r:.60}, expected {value!r:.60}")
        model.problems += [f"{now}: {p}" for p in problems]
        return record


def send(tb, opcode, key, value=b"", expected=None, table=0, expect=None, faults=None, not_before=0, flags=None,
         **fields):
    """Send a request of release 1.1 (conditional when expected is given) with the outcome the test expects."""
    if flags is None:
        flags = FLAG_IF_VERSION if expected is not None else 0
    request = tb.request(opcode, key, table, value, flags=flags, expected=expected or 0, **fields)
    record = tb.send(request, faults=faults, not_before=not_before)
    record.expect = expect
    tb.spec11.adopt(record)
    return record


def locked_get(tb, key, expect, table=0, not_before=0):
    """A GET whose reported version follows release 1.1 (v+2 after the engine's own read-only lock)."""
    return send(tb, OP_GET, key, table=table, expect=expect, not_before=not_before)


# host memory and the stream

def snapshot(tb, entry):
    mem = tb.host.mem
    return mem.load(entry.bucket_addr, 64), mem.load(entry.addr, 64 * entry.lines)


def traffic(tb, start, end, since=0, kinds=(MRD, CAS, MWR)):
    return [t for t in tb.fabric.sent if t.ttype in kinds and start <= t.addr < end and t.time >= since]


def object_traffic(tb, entry, since=0, kinds=(MRD, CAS, MWR)):
    return traffic(tb, entry.addr, entry.addr + 64 * entry.lines, since, kinds)


def bucket_traffic(tb, entry, since=0, kinds=(MRD, CAS, MWR)):
    return traffic(tb, entry.bucket_addr, entry.bucket_addr + 64, since, kinds)


def word(tlp):
    return struct.unpack("<I", tlp.payload[:4])[0]


def cas_compares(tb, entry, since=0):
    return [word(t) for t in object_traffic(tb, entry, since, (CAS,))]


def releases(tb, entry, since=0):
    return [t for t in object_traffic(tb, entry, since, (MWR,)) if t.addr == entry.addr]


def deleted_image(before, version):
    image = bytearray(before)
    image[0:4] = struct.pack("<I", version)
    image[5] = DELETED_FLAGS
    return bytes(image)


def check_deleted(tb, entry, before, version, since, what):
    """The DELETE's three writes on the stream and the bucket and object they leave in host memory."""
    bucket_before, object_before = before
    slot = entry.slot
    released = plus(version, 2)
    bucket_writes = bucket_traffic(tb, entry, since, (MWR,))
    object_writes = object_traffic(tb, entry, since, (MWR,))
    problems = []
    if len(bucket_writes) != 1:
        problems.append(f"{len(bucket_writes)} writes to the bucket, expected one slot clear")
    else:
        clear = bucket_writes[0]
        if (clear.addr, clear.len_dw, clear.first_be, clear.last_be, clear.ro) != \
                (entry.bucket_addr + 8 * slot, 2, 0xF, 0xF, 1) or any(clear.payload[:8]):
            problems.append(f"slot clear {clear!r} be {clear.first_be:#x}/{clear.last_be:#x} payload "
                            f"{clear.payload[:8].hex()}, expected 8 zero bytes at slot {slot} with RO")
    shapes = [(t.addr - entry.addr, t.len_dw, t.first_be, t.last_be, t.ro) for t in object_writes]
    if shapes != [(4, 1, 0x2, 0, 1), (0, 1, 0xF, 0, 0)]:
        problems.append(f"object writes (offset, len, first_be, last_be, RO) {shapes}, expected the flags write "
                        f"(4, 1, 0x2, 0, 1) then the release (0, 1, 0xf, 0, 0)")
    else:
        flags, release = object_writes
        if flags.payload[1] != DELETED_FLAGS:
            problems.append(f"flags write sets byte 5 to {flags.payload[1]:#04x}, expected {DELETED_FLAGS:#04x}")
        if word(release) != released:
            problems.append(f"release writes {word(release):#x}, expected {released:#x}")
        if bucket_writes and not bucket_writes[0].time <= flags.time <= release.time:
            problems.append(f"writes at {bucket_writes[0].time}, {flags.time}, {release.time}: expected the slot "
                            f"clear, the flags write and the release in that order")
    bucket_wanted = bytearray(bucket_before)
    bucket_wanted[8 * slot:8 * slot + 8] = bytes(8)
    bucket_now, object_now = snapshot(tb, entry)
    if bucket_now != bytes(bucket_wanted):
        problems.append(f"bucket holds {bucket_now.hex()}, expected {bytes(bucket_wanted).hex()}")
    wanted = deleted_image(object_before, released)
    if object_now != wanted:
        offset = next(i for i in range(len(wanted)) if object_now[i] != wanted[i])
        problems.append(f"object differs from byte {offset}: {object_now[offset:offset + 8].hex()}, expected "
                        f"{wanted[offset:offset + 8].hex()}")
    check(not problems, f"{what}: " + "; ".join(problems))


def check_untouched(tb, entry, before, since, what, kinds=(MRD, CAS, MWR)):
    """No TLP of the given kinds on the object or its bucket, and both unchanged in host memory."""
    sent = object_traffic(tb, entry, since, kinds) + bucket_traffic(tb, entry, since, kinds)
    check(not sent, f"{what}: expected no {'write' if kinds == (MWR,) else 'TLP'} on the object or its bucket, "
                    f"seen {sent[:3]}")
    check(snapshot(tb, entry) == before, f"{what}: object or bucket changed in host memory")


def check_put_stored(tb, entry, value, version, what):
    written = lines_for(len(value))
    stored = tb.host.mem.load(entry.addr, 64 * written)
    wanted = struct.pack("<I", version) + put_image(entry.key, value, written)
    check(stored == wanted, f"{what}: object holds version {struct.unpack('<I', stored[:4])[0]:#x} and "
                            f"{'the image' if stored[4:] == wanted[4:] else 'other bytes'}, expected the PUT image "
                            f"at version {version:#x}")


async def read_counters(tb, names):
    values = await tb.read_stats(["STAT_" + name for name in names])
    return {name[5:]: value for name, value in values.items()}


async def check_counters(tb, before, wanted, what):
    now = await read_counters(tb, list(wanted))
    seen = {name: now[name] - before.get(name, 0) for name in wanted}
    check(seen == wanted, f"{what}: counters rose by {seen}, expected {wanted}")


async def answered(tb, records, limit=30000):
    """Wait for the answers, then stop on the first that differs from its expected outcome."""
    await tb.wait_for(lambda: all(r.response is not None for r in records), limit, "answers")
    report_model(tb)


async def settle(tb, limit=30000):
    """Drain, then stop on the first answer that differs from its expected outcome."""
    await tb.drain(limit)
    report_model(tb)


def status_name(tb, record):
    if record.response is None:
        return "no answer"
    return tb.k.STATUS_NAMES.get(record.response.status, str(record.response.status))[3:]


COUNTERS = ["GET_REQUESTS", "PUT_REQUESTS", "DELETE_REQUESTS", "RESP_OK", "RESP_NOT_FOUND", "RESP_BUSY",
            "RESP_ERROR", "RESP_TOO_LARGE", "RESP_UNSUPP", "RESP_BAD_TABLE", "RESP_MISMATCH", "ATTEMPT_FAIL",
            "CAS_ISSUED", "CAS_FAILED", "LEASE_EXPIRED", "DROP_LENGTH", "CONFLICT_WAIT", "LOCKED_PATH"]


class ConditionalBase(UkvBase):
    geom = 8

    async def scenario(self, tb):
        tb.spec11 = SpecChecks(tb, self.logger)
        await self.body(tb)

    async def body(self, tb):
        raise NotImplementedError

    def table(self, tb, count=16, value_len=100, keep=4, **options):
        image = tb.add_table(0, self.geom, 128, delete=True, **options)
        return image, distinct_buckets(populate(tb, image, count, value_len=value_len), keep)


# matching and mismatching requests

@pyuvm.test()
class ConditionalMatch(ConditionalBase):
    """A conditional PUT and a conditional DELETE whose expected version is the object's apply."""

    async def body(self, tb):
        k = tb.k
        image, entries = self.table(tb)
        await tb.configure(**locked_config(tb, lease=16384, backoff=64))
        put_entry, delete_entry = entries[0], entries[1]
        start = await read_counters(tb, COUNTERS)

        self.logger.info("conditional PUT with the object's version")
        expected = version_of(tb, put_entry)
        value = random_bytes(tb.rng, 80)
        record = send(tb, OP_PUT, put_entry.key, value, expected=expected,
                      expect={"status": k.ST_OK, "version": plus(expected, 2)})
        await answered(tb, [record])
        await settle(tb)
        what = f"conditional PUT with e = {expected:#x} on an object at {expected:#x}"
        check_put_stored(tb, put_entry, value, plus(expected, 2), what)
        check(cas_compares(tb, put_entry) == [expected], f"{what}: CAS compares {cas_compares(tb, put_entry)}")
        check([word(t) for t in releases(tb, put_entry)] == [plus(expected, 2)], f"{what}: releases wrong")

        self.logger.info("conditional DELETE with the object's version")
        expected = version_of(tb, delete_entry)
        before = snapshot(tb, delete_entry)
        mark = tb.now
        record = send(tb, OP_DELETE, delete_entry.key, expected=expected,
                      expect={"status": k.ST_OK, "version": plus(expected, 2)})
        await answered(tb, [record])
        await settle(tb)
        what = f"conditional DELETE with e = {expected:#x} on an object at {expected:#x}"
        check_deleted(tb, delete_entry, before, expected, mark, what)
        check(cas_compares(tb, delete_entry) == [expected], f"{what}: CAS compares {cas_compares(tb, delete_entry)}")
        bucket_reads = bucket_traffic(tb, delete_entry, mark, (MRD,))
        check(len(bucket_reads) == 2, f"{what}: {len(bucket_reads)} bucket reads, expected one before the lock and "
                                      f"one under it")

        self.logger.info("GETs after both")
        get(tb, delete_entry.key, expect={"status": k.ST_NOT_FOUND})
        get(tb, put_entry.key, expect={"status": k.ST_OK, "value": value, "version": version_of(tb, put_entry)})
        await settle(tb)
        await check_counters(tb, start, {"PUT_REQUESTS": 1, "DELETE_REQUESTS": 1, "GET_REQUESTS": 2, "RESP_OK": 3,
                                         "RESP_NOT_FOUND": 1, "RESP_MISMATCH": 0, "CAS_ISSUED": 2,
                                         "ATTEMPT_FAIL": 0}, "conditional PUT and DELETE that apply")


@pyuvm.test()
class ConditionalMismatch(ConditionalBase):
    """An even first-line version other than e answers VERSION_MISMATCH with it, without a CAS."""

    async def body(self, tb):
        k = tb.k
        image, entries = self.table(tb)
        await tb.configure(**locked_config(tb, lease=16384, backoff=64))
        start = await read_counters(tb, COUNTERS)
        cases = [(OP_PUT, entries[0], 4, b"never"), (OP_DELETE, entries[1], -2, b""),
                 (OP_PUT, entries[2], 0x80000000, b"never")]
        befores = [snapshot(tb, entry) for _, entry, _, _ in cases]
        mark = tb.now
        records = []
        for opcode, entry, offset, value in cases:
            found = version_of(tb, entry)
            records.append(send(tb, opcode, entry.key, value, expected=plus(found, offset),
                                expect={"status": k.ST_MISMATCH, "version": found}))
        await answered(tb, records)
        await settle(tb)
        for (opcode, entry, offset, _), before in zip(cases, befores):
            what = f"{'PUT' if opcode == OP_PUT else 'DELETE'} with e = s {offset:+#x}"
            check(snapshot(tb, entry) == before, f"{what}: object or bucket changed")
            sent = object_traffic(tb, entry, mark) + bucket_traffic(tb, entry, mark)
            shapes = sorted((t.ttype, t.addr, t.len_dw) for t in sent)
            wanted = sorted([(MRD, entry.bucket_addr, 16), (MRD, entry.addr, 16)])
            check(shapes == wanted, f"{what}: expected the bucket read and one first-line read, seen {sent}")
        await check_counters(tb, start, {"RESP_MISMATCH": 3, "CAS_ISSUED": 0, "ATTEMPT_FAIL": 0,
                                         "DELETE_REQUESTS": 1, "PUT_REQUESTS": 2}, "three mismatches")


@pyuvm.test()
class ConditionalOddFirstLine(ConditionalBase):
    """A host writer holds the lock at the first-line read, so the CAS compares e. The host releases to e: the
    retry after the odd result still compares e and applies. In the other case the host releases to e and writes
    again before the CAS arrives: the CAS finds another even version, the request reads the bucket again and
    answers VERSION_MISMATCH with the new version."""

    async def body(self, tb):
        k = tb.k
        mem = tb.host.mem
        image, entries = self.table(tb)
        await tb.configure(**locked_config(tb, lease=16384, backoff=64))
        applied, changed = entries[0], entries[1]
        state = {}

        self.logger.info("host releases to e after the first CAS")
        base = hold_lock(tb, applied)
        expected = plus(base, 2)

        def release_after_first(tlp, old, now):
            if tlp.addr == applied.addr and "released" not in state:
                state["released"] = (now, old)
                mem.store(applied.addr + 40, random_bytes(tb.rng, 16), source="writer")
                release_lock(tb, applied, base)
        tb.host.cas_hooks.append(release_after_first)
        value = random_bytes(tb.rng, 60)
        record = send(tb, OP_PUT, applied.key, value, expected=expected,
                      expect={"status": k.ST_OK, "version": plus(expected, 2)})
        await answered(tb, [record])
        await settle(tb)
        what = f"conditional PUT e = {expected:#x}, first line {base + 1:#x} held by the host"
        check("released" in state and state["released"][1] == plus(base, 1),
              f"{what}: first CAS found {state.get('released')}, expected the host lock {plus(base, 1):#x}")
        compares = cas_compares(tb, applied)
        check(len(compares) >= 2 and set(compares) == {expected},
              f"{what}: CAS compares {[hex(c) for c in compares]}, expected e each time and a retry")
        check_put_stored(tb, applied, value, plus(expected, 2), what)

        self.logger.info("host releases to e and writes again before the CAS")
        base = hold_lock(tb, changed)
        expected = plus(base, 2)
        start = await read_counters(tb, COUNTERS)

        def write_twice(tlp, now):
            if tlp.ttype == CAS and tlp.addr == changed.addr and "twice" not in state:
                state["twice"] = now
                release_lock(tb, changed, base)
                hold_lock(tb, changed)
                mem.store(changed.addr + 40, random_bytes(tb.rng, 16), source="writer")
                release_lock(tb, changed, expected)
            return None
        tb.fabric.add_read_hook(write_twice)
        mark = tb.now
        record = send(tb, OP_DELETE, changed.key, expected=expected,
                      expect={"status": k.ST_MISMATCH, "version": plus(expected, 2)})
        await answered(tb, [record])
        await settle(tb)
        what = f"conditional DELETE e = {expected:#x}, host at {plus(expected, 2):#x} when the CAS arrives"
        check(cas_compares(tb, changed, mark) == [expected], f"{what}: CAS compares "
                                                            f"{[hex(c) for c in cas_compares(tb, changed, mark)]}")
        check(not object_traffic(tb, changed, mark, (MWR,)) and not bucket_traffic(tb, changed, mark, (MWR,)),
              f"{what}: the engine wrote")
        cas_time = object_traffic(tb, changed, mark, (CAS,))[0].time
        again = bucket_traffic(tb, changed, cas_time, (MRD,))
        lines = [t for t in object_traffic(tb, changed, cas_time, (MRD,)) if t.len_dw == 16]
        check(len(again) == 1 and len(lines) == 1 and again[0].time >= cas_time + tb.cfg.fabric.read_latency,
              f"{what}: expected one bucket read after the CAS result and one first-line read, seen {again} and "
              f"{lines}")
        check(version_of(tb, changed) == plus(expected, 2), f"{what}: version changed by the engine")
        await check_counters(tb, start, {"RESP_MISMATCH": 1, "CAS_ISSUED": 1, "CAS_FAILED": 1, "ATTEMPT_FAIL": 1},
                             what)


@pyuvm.test()
class ConditionalOddExpected(ConditionalBase):
    """A conditional request with an odd e answers VERSION_MISMATCH with version 0 at once, after the enable and
    size checks and before the table check. A GET ignores the flag and the expected version."""

    async def body(self, tb):
        k = tb.k
        image, entries = self.table(tb)
        tb.add_table(1, self.geom, 64, put=True, delete=False, base=HOST_BASE + 0x400000)
        tb.add_table(2, self.geom, 64, put=True, delete=True, enable=False, base=HOST_BASE + 0x500000)
        await tb.configure(**locked_config(tb, lease=16384, backoff=64))
        start = await read_counters(tb, COUNTERS)
        quiet = entries[:3]
        befores = [snapshot(tb, entry) for entry in quiet]
        mark = tb.now
        odd = plus(version_of(tb, quiet[0]), 1)
        at_once = [
            (OP_PUT, quiet[0], 0, b"value", odd, k.ST_MISMATCH),
            (OP_DELETE, quiet[1], 0, b"", 0xFFFFFFFF, k.ST_MISMATCH),
            (OP_DELETE, quiet[2], 2, b"", 1, k.ST_MISMATCH),
            (OP_PUT, quiet[2], 2, b"value", 3, k.ST_MISMATCH),
            (OP_PUT, quiet[0], 0, bytes(VALUE_MAX + 1), 5, k.ST_TOO_LARGE),
            (OP_DELETE, quiet[0], 1, b"", 7, k.ST_UNSUPPORTED),
        ]
        for opcode, entry, table, value, expected, status in at_once:
            record = send(tb, opcode, entry.key, value, expected=expected, table=table, expect={"status": status})
            check(record.fate == "answer" and record.detail == status,
                  f"request {record.request.request_id}: classified {record.fate}/{record.detail}, expected {status}")
        reader = entries[3]
        record = tb.send(tb.request(OP_GET, reader.key, flags=0xFF, expected=1))
        record.expect = expect_current(tb, reader.key)
        await settle(tb)
        for entry, before in zip(quiet, befores):
            check_untouched(tb, entry, before, mark, f"requests answered at once on {entry.key!r}")
        check(record.response.status == k.ST_OK, f"GET with IF_VERSION and odd e: {status_name(tb, record)}")
        await check_counters(tb, start, {"RESP_MISMATCH": 4, "RESP_TOO_LARGE": 1, "RESP_UNSUPP": 1,
                                         "RESP_BAD_TABLE": 0, "DELETE_REQUESTS": 3, "PUT_REQUESTS": 3,
                                         "GET_REQUESTS": 1, "RESP_OK": 1}, "requests answered at once")


# DELETE outcomes

@pyuvm.test()
class DeleteOutcomes(ConditionalBase):
    """DELETE of a present key, of a missing key, with a value length field, to a table whose DELETE enable is
    clear, and a DELETE frame of the wrong length. A conditional PUT needs only the PUT enable."""

    async def body(self, tb):
        k = tb.k
        image, entries = self.table(tb, keep=5)
        other = tb.add_table(1, self.geom, 64, put=True, delete=False, base=HOST_BASE + 0x400000)
        other_entries = populate(tb, other, 4, start=100)
        await tb.configure(**locked_config(tb, lease=16384, backoff=64))
        start = await read_counters(tb, COUNTERS)
        present, ignored, refused = entries[0], entries[1], entries[2]
        befores = {entry.key: snapshot(tb, entry) for entry in entries}
        versions = {entry.key: version_of(tb, entry) for entry in entries}
        mark = tb.now

        found = send(tb, OP_DELETE, present.key, expect={"status": k.ST_OK, "version": plus(versions[present.key], 2)})
        missing = send(tb, OP_DELETE, make_key(900), expect={"status": k.ST_NOT_FOUND})
        length = send(tb, OP_DELETE, ignored.key, value_len_field=300,
                      expect={"status": k.ST_OK, "version": plus(versions[ignored.key], 2)})
        disabled = send(tb, OP_DELETE, other_entries[0].key, table=1, expect={"status": k.ST_UNSUPPORTED})
        target = other_entries[1]
        target_version = version_of(tb, target)
        value = random_bytes(tb.rng, 30)
        conditional = send(tb, OP_PUT, target.key, value, expected=target_version, table=1,
                           expect={"status": k.ST_OK, "version": plus(target_version, 2)})
        dropped = send(tb, OP_DELETE, refused.key, b"12345678")
        check(dropped.fate == "drop" and dropped.detail == k.STAT_DROP_LENGTH,
              f"DELETE frame with a UDP length of 64: classified {dropped.fate}/{dropped.detail}")
        await settle(tb)

        check_deleted(tb, present, befores[present.key], versions[present.key], mark, "DELETE of a present key")
        check_deleted(tb, ignored, befores[ignored.key], versions[ignored.key], mark,
                      "DELETE with a value length field of 300")
        missing_bucket = image.bucket_addr(make_key(900))
        check(not traffic(tb, missing_bucket, missing_bucket + 64, mark, (CAS, MWR)),
              "DELETE of a missing key wrote its bucket")
        check_untouched(tb, refused, befores[refused.key], mark, "DELETE frame with a UDP length of 64")
        check_put_stored(tb, target, value, plus(target_version, 2), "conditional PUT to a table without DELETE")
        check(dropped.response is None, "dropped DELETE frame was answered")
        del found, missing, length, disabled, conditional

        self.logger.info("requests on the deleted key")
        get(tb, present.key, expect={"status": k.ST_NOT_FOUND})
        send(tb, OP_PUT, present.key, b"again", expect={"status": k.ST_NOT_FOUND})
        send(tb, OP_DELETE, present.key, expect={"status": k.ST_NOT_FOUND})
        await settle(tb)
        await check_counters(tb, start, {"DELETE_REQUESTS": 5, "DROP_LENGTH": 1, "RESP_UNSUPP": 1, "RESP_OK": 3,
                                         "RESP_NOT_FOUND": 4, "PUT_REQUESTS": 2, "GET_REQUESTS": 1},
                             "DELETE outcomes")
        ctrl = [await tb.read_reg(table_register(k, table, "CTRL")) for table in (0, 1)]
        check([value >> k.TBL_CTRL_DELETE & 1 for value in ctrl] == [1, 0],
              f"TBL_CTRL reads {[hex(v) for v in ctrl]}, expected the DELETE enable set on table 0 only")


@pyuvm.test()
class DeleteNoPutBuild(ConditionalBase):
    """Build without the PUT path: DELETE and conditional requests answer UNSUPPORTED, before the odd-e check,
    the DELETE enable reads zero, the DELETE length rule still holds and GETs are served."""

    async def body(self, tb):
        k = tb.k
        put_built, _, _ = build_options()
        check(not put_built, "DeleteNoPutBuild runs in the build without PUT")
        image, entries = self.table(tb)
        await tb.configure(**locked_config(tb, lease=16384, backoff=64))
        start = await read_counters(tb, COUNTERS)
        quiet = entries[:2]
        befores = [snapshot(tb, entry) for entry in quiet]
        mark = tb.now
        send(tb, OP_DELETE, quiet[0].key, expect={"status": k.ST_UNSUPPORTED})
        send(tb, OP_DELETE, quiet[0].key, expected=version_of(tb, quiet[0]), expect={"status": k.ST_UNSUPPORTED})
        send(tb, OP_DELETE, quiet[1].key, expected=1, expect={"status": k.ST_UNSUPPORTED})
        send(tb, OP_PUT, quiet[1].key, b"value", expected=version_of(tb, quiet[1]),
             expect={"status": k.ST_UNSUPPORTED})
        dropped = send(tb, OP_DELETE, quiet[1].key, b"1234")
        check(dropped.fate == "drop", "DELETE frame with a UDP length of 60 not classified as dropped")
        get(tb, entries[2].key, expect=expect_current(tb, entries[2].key))
        await settle(tb)
        for entry, before in zip(quiet, befores):
            check_untouched(tb, entry, before, mark, f"requests on {entry.key!r} in the build without PUT")
        ctrl = await tb.read_reg(table_register(k, 0, "CTRL"))
        check(not ctrl >> k.TBL_CTRL_DELETE & 1, f"TBL_CTRL reads {ctrl:#x} with the DELETE enable written")
        await check_counters(tb, start, {"DELETE_REQUESTS": 3, "PUT_REQUESTS": 1, "RESP_UNSUPP": 4,
                                         "DROP_LENGTH": 1, "RESP_MISMATCH": 0, "RESP_OK": 1},
                             "build without PUT")


# lease, CAS error, locked read error, lifetime

@pyuvm.test()
class ConditionalLeaseExpiry(ConditionalBase):
    """A host writer holds the lock past the lease of a conditional PUT and a conditional DELETE whose e is the
    version before the host lock: every CAS compares e, then BUSY, and the object keeps the host's lock."""

    async def body(self, tb):
        k = tb.k
        image, entries = self.table(tb)
        await tb.configure(**locked_config(tb, lease=3000, backoff=128))
        start = await read_counters(tb, COUNTERS)
        cases = [(OP_PUT, entries[0], b"never"), (OP_DELETE, entries[1], b"")]
        bases = [hold_lock(tb, entry) for _, entry, _ in cases]
        befores = [snapshot(tb, entry) for _, entry, _ in cases]
        mark = tb.now
        records = [send(tb, opcode, entry.key, value, expected=base, expect={"status": k.ST_BUSY})
                   for (opcode, entry, value), base in zip(cases, bases)]
        await answered(tb, records)
        await settle(tb)
        for (opcode, entry, _), base, before in zip(cases, bases, befores):
            what = f"conditional {'PUT' if opcode == OP_PUT else 'DELETE'} with e = {base:#x} behind a host lock"
            compares = cas_compares(tb, entry, mark)
            check(len(compares) >= 2 and set(compares) == {base},
                  f"{what}: CAS compares {[hex(c) for c in compares]}, expected e on every retry")
            check_untouched(tb, entry, before, mark, what, kinds=(MWR,))
        await check_counters(tb, start, {"RESP_BUSY": 2, "LEASE_EXPIRED": 2}, "conditional lease expiry")
        for (_, entry, _), base in zip(cases, bases):
            release_lock(tb, entry, base)
            get(tb, entry.key, expect=expect_current(tb, entry.key))
        await settle(tb)


@pyuvm.test()
class DeleteCasError(ConditionalBase):
    """The CAS of a DELETE completes with an error status: ERROR without a release or a DELETE write, and the
    error log records the object and the version the CAS tried to set."""

    async def body(self, tb):
        k = tb.k
        image, entries = self.table(tb)
        await tb.configure(**recovery_config(tb, timeout=1500, lease=8000, backoff=64))
        entry = entries[0]
        version = version_of(tb, entry)
        before = snapshot(tb, entry)
        fault = tb.fabric.add_fault(ReadFault("cas", "status", status=CA, where=(entry.addr, entry.addr + 8)))
        mark = tb.now
        record = send(tb, OP_DELETE, entry.key, expect={"status": k.ST_ERROR})
        await answered(tb, [record])
        await settle(tb)
        what = "DELETE whose CAS completes with CA"
        check(len(fault.hits) == 1, f"{what}: the fault hit {len(fault.hits)} CAS")
        check_untouched(tb, entry, before, mark, what, kinds=(MWR,))
        log = [await tb.read_reg(k.REG_ERR_CODE),
               await tb.read_reg(k.REG_ERR_ADDR_LO) | await tb.read_reg(k.REG_ERR_ADDR_HI) << 32,
               await tb.read_reg(k.REG_ERR_INFO)]
        check(log == [k.ERR_CAS_STATUS, entry.addr, plus(version, 1)],
              f"{what}: error log {log}, expected CAS_STATUS, {entry.addr:#x}, {plus(version, 1):#x}")
        await tb.check_errors()

        self.logger.info("the key is still present, and another DELETE applies")
        get(tb, entry.key, expect=expect_current(tb, entry.key))
        other = entries[1]
        before = snapshot(tb, other)
        version = version_of(tb, other)
        mark = tb.now
        send(tb, OP_DELETE, other.key, expect={"status": k.ST_OK, "version": plus(version, 2)})
        await settle(tb)
        check_deleted(tb, other, before, version, mark, "DELETE after the CAS error")


@pyuvm.test()
class DeleteLockedBucketError(ConditionalBase):
    """The bucket read of a DELETE under its lock completes with an error status: the same bucket read is sent
    again under the lock, without a CAS, release or backoff between, and the DELETE answers OK."""

    async def body(self, tb):
        k = tb.k
        backoff = 512
        image, entries = self.table(tb)
        await tb.configure(**recovery_config(tb, timeout=1500, lease=16384, backoff=backoff))
        entry = entries[0]
        version = version_of(tb, entry)
        before = snapshot(tb, entry)
        state = {}

        def fail_locked_bucket(tlp, now):
            grant = tb.checker.grants.get(entry.addr)
            if tlp.ttype == MRD and tlp.addr == entry.bucket_addr and grant is not None and not grant["released"] \
                    and "failed" not in state:
                state["failed"] = tlp
                return {"error_piece": 0, "status": CA}
            return None
        tb.fabric.add_read_hook(fail_locked_bucket)
        start = await read_counters(tb, ["CPL_ERROR", "ERR_RECOVERED", "ERR_FAILED"])
        mark = tb.now
        record = send(tb, OP_DELETE, entry.key, expect={"status": k.ST_OK, "version": plus(version, 2)})
        await answered(tb, [record])
        await settle(tb)
        what = "DELETE whose bucket read under the lock fails"
        check("failed" in state, f"{what}: no bucket read under the lock")
        check_deleted(tb, entry, before, version, mark, what)
        failure = [f for f in tb.fabric.failures if f.tlp is state["failed"]]
        check(failure, f"{what}: the fabric lists no failure")
        detected = failure[0].detected
        sent = object_traffic(tb, entry, mark) + bucket_traffic(tb, entry, mark)
        sent.sort(key=lambda t: t.time)
        after = [t for t in sent if t.time > detected]
        check(after and after[0].ttype == MRD and after[0].addr == entry.bucket_addr and after[0].len_dw == 16
              and after[0].time - detected < backoff,
              f"{what}: first TLP after the failure at {detected}: {after[:1]}, expected the bucket read again "
              f"within {backoff} cycles")
        check(len([t for t in sent if t.ttype == CAS]) == 1, f"{what}: more than one CAS")
        await check_counters(tb, start, {"CPL_ERROR": 1, "ERR_RECOVERED": 1, "ERR_FAILED": 0}, what)
        log = [await tb.read_reg(k.REG_ERR_CODE),
               await tb.read_reg(k.REG_ERR_ADDR_LO) | await tb.read_reg(k.REG_ERR_ADDR_HI) << 32,
               await tb.read_reg(k.REG_ERR_INFO)]
        check(log == [k.ERR_CPL_STATUS, entry.bucket_addr, state["failed"].tag],
              f"{what}: error log {log}, expected CPL_STATUS, {entry.bucket_addr:#x}, tag {state['failed'].tag:#x}")
        await tb.check_errors(counters=False)


@pyuvm.test()
class DeleteLifetimeBeforeWrites(ConditionalBase):
    """The bucket read under a DELETE's lock returns after the request's lifetime limit: only the release is
    written, the DELETE answers ERROR and the limit is logged."""

    lifetime = 8192

    def config(self):
        cfg = super().config()
        cfg.progress_window = 4 * self.lifetime
        cfg.lifetime_limit = 4 * self.lifetime
        return cfg

    async def body(self, tb):
        k = tb.k
        image, entries = self.table(tb)
        await tb.configure(**recovery_config(tb, timeout=16384, lease=16384, backoff=64, LIFETIME=self.lifetime))
        entry = entries[0]
        version = version_of(tb, entry)
        before = snapshot(tb, entry)
        state = {}

        def hold_locked_bucket(tlp, now):
            grant = tb.checker.grants.get(entry.addr)
            if tlp.ttype == MRD and tlp.addr == entry.bucket_addr and grant is not None and not grant["released"] \
                    and "held" not in state:
                state["held"] = now
                return {"serve_at": state["record"].accepted + self.lifetime + 1500}
            return None
        tb.fabric.add_read_hook(hold_locked_bucket)
        start = await read_counters(tb, ["LIFETIME_EXPIRED", "RESP_ERROR"])
        mark = tb.now
        record = state["record"] = send(tb, OP_DELETE, entry.key, expect={"status": k.ST_ERROR})
        await answered(tb, [record], 4 * self.lifetime)
        await settle(tb)
        what = f"DELETE whose bucket read under the lock returns after its limit of {self.lifetime} cycles"
        check("held" in state, f"{what}: no bucket read under the lock")
        check(not bucket_traffic(tb, entry, mark, (MWR,)), f"{what}: slot clear sent")
        writes = object_traffic(tb, entry, mark, (MWR,))
        check([(t.addr, t.ro, word(t)) for t in writes] == [(entry.addr, 0, plus(version, 2))],
              f"{what}: object writes {writes}, expected the release of {plus(version, 2):#x} alone")
        bucket_now, object_now = snapshot(tb, entry)
        check(bucket_now == before[0] and object_now == struct.pack("<I", plus(version, 2)) + before[1][4:],
              f"{what}: expected the bucket unchanged and the object released with no other change")
        await check_counters(tb, start, {"LIFETIME_EXPIRED": 1, "RESP_ERROR": 1}, what)
        log = [await tb.read_reg(k.REG_ERR_CODE),
               await tb.read_reg(k.REG_ERR_ADDR_LO) | await tb.read_reg(k.REG_ERR_ADDR_HI) << 32,
               await tb.read_reg(k.REG_ERR_INFO)]
        check(log == [k.ERR_LIFETIME, entry.addr, 0], f"{what}: error log {log}, expected LIFETIME, "
                                                     f"{entry.addr:#x}, 0")
        get(tb, entry.key, expect=expect_current(tb, entry.key))
        await settle(tb)


@pyuvm.test()
class ConditionalVersionWrap(ConditionalBase):
    """e = 0xFFFFFFFE: the conditional PUT releases through zero and answers version 0, then conditional DELETEs
    with e = 0 and with e = 0xFFFFFFFE apply."""

    async def body(self, tb):
        k = tb.k
        image = tb.add_table(0, self.geom, 128, delete=True)
        entries = distinct_buckets(populate(tb, image, 12, value_len=100, version=0xFFFFFFFE), 3)
        await tb.configure(**locked_config(tb, lease=16384, backoff=64))
        first, second = entries[0], entries[1]
        value = random_bytes(tb.rng, 50)
        record = send(tb, OP_PUT, first.key, value, expected=0xFFFFFFFE, expect={"status": k.ST_OK, "version": 0})
        await answered(tb, [record])
        await settle(tb)
        what = "conditional PUT with e = 0xFFFFFFFE"
        check_put_stored(tb, first, value, 0, what)
        check(cas_compares(tb, first) == [0xFFFFFFFE] and [word(t) for t in releases(tb, first)] == [0],
              f"{what}: CAS {cas_compares(tb, first)} and releases {[word(t) for t in releases(tb, first)]}")

        for entry, expected in ((first, 0), (second, 0xFFFFFFFE)):
            before = snapshot(tb, entry)
            mark = tb.now
            send(tb, OP_DELETE, entry.key, expected=expected, expect={"status": k.ST_OK, "version": plus(expected, 2)})
            await settle(tb)
            check_deleted(tb, entry, before, expected, mark, f"conditional DELETE with e = {expected:#x}")
        get(tb, first.key, expect={"status": k.ST_NOT_FOUND})
        get(tb, second.key, expect={"status": k.ST_NOT_FOUND})
        await settle(tb)

