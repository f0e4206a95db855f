# Reference model of the engine

import bisect
import struct
from dataclasses import dataclass, field

from dv.common import pkg
from dv.common.crc32c import key_hash
from dv.common.frames import (BATCH_MAX, FLAG_IF_VERSION, OP_DELETE, OP_GET, OP_MULTI_GET, OP_PUT, ip_to_int,
                              mac_to_bytes)
from dv.common.hostmem import FLAG_DELETED, LINE, OBJ_HEADER, decode_object, lines_for, put_image

MIN_REQUEST = 90
VALUE_MAX = 472
MASK = 0xFFFFFFFF
OP_NAMES = {OP_GET: "GET", OP_PUT: "PUT", OP_DELETE: "DELETE", OP_MULTI_GET: "MULTI_GET"}
BATCH_HEADER = 16
BATCH_KEY_FIELD = 32


@dataclass
class TableConfig:
    base: int = 0
    geom: int = 0
    req_id: int = 0
    enable: bool = False
    put: bool = False
    ido: bool = False
    delete: bool = False
    cache: bool = False


@dataclass
class EngineConfig:
    mac: str = "02:00:00:00:00:01"
    ip: str = "10.0.0.1"
    port: int = 7000
    put_built: bool = True
    ido_built: bool = True
    tables_built: int = 8
    tables: dict = field(default_factory=dict)

    def table(self, index):
        return self.tables.get(index, TableConfig())


def classify(frame, tuser, cfg):
    """Fate of a received frame: ('drop', stat), ('answer', status) or ('serve', None)."""
    k = pkg.load()
    frame = bytes(frame)
    length = len(frame)
    total_length = struct.unpack(">H", frame[16:18])[0] if length >= 18 else 0
    if length < MIN_REQUEST or length < total_length + 14:
        return "drop", k.STAT_DROP_RUNT
    if tuser:
        return "drop", k.STAT_DROP_MAC_ERROR
    if frame[12:14] != b"\x08\x00":
        return "drop", k.STAT_DROP_ETHERTYPE
    if frame[14] != 0x45:
        return "drop", k.STAT_DROP_IP_HEADER
    flags_frag = struct.unpack(">H", frame[20:22])[0]
    if flags_frag & 0x2000 or flags_frag & 0x1FFF:
        return "drop", k.STAT_DROP_FRAGMENT
    if frame[0:6] != mac_to_bytes(cfg.mac):
        return "drop", k.STAT_DROP_DST_MAC
    if int.from_bytes(frame[30:34], "big") != ip_to_int(cfg.ip):
        return "drop", k.STAT_DROP_DST_IP
    if frame[23] != 17:
        return "drop", k.STAT_DROP_PROTOCOL
    if struct.unpack(">H", frame[36:38])[0] != cfg.port:
        return "drop", k.STAT_DROP_UDP_PORT
    if _ones_sum(frame[14:34]) != 0xFFFF:
        return "drop", k.STAT_DROP_IP_CSUM
    udp_length = struct.unpack(">H", frame[38:40])[0]
    udp_csum = struct.unpack(">H", frame[40:42])[0]
    if udp_csum != 0:
        segment = frame[34:34 + udp_length]
        pseudo = frame[26:34] + struct.pack(">BBH", 0, 17, udp_length)
        if len(segment) != udp_length or _ones_sum(pseudo + segment) != 0xFFFF:
            return "drop", k.STAT_DROP_UDP_CSUM
    opcode = frame[44]
    value_len = struct.unpack(">H", frame[52:54])[0]
    if length > total_length + 14 or udp_length != total_length - 20:
        return "drop", k.STAT_DROP_LENGTH
    if opcode in (OP_GET, OP_DELETE) and udp_length != 56:
        return "drop", k.STAT_DROP_LENGTH
    if opcode == OP_PUT and udp_length != 56 + value_len:
        return "drop", k.STAT_DROP_LENGTH
    if opcode == OP_MULTI_GET and batch_size(udp_length) is None:
        return "drop", k.STAT_DROP_LENGTH
    if udp_length < 56:
        return "drop", k.STAT_DROP_LENGTH
    if frame[42:44] != b"\x55\x4b":
        return "drop", k.STAT_DROP_MAGIC
    if opcode == OP_MULTI_GET:
        count = batch_size(udp_length)
        lengths = frame[50:50 + BATCH_MAX]
        if any(not 1 <= length <= 32 for length in lengths[:count]) or any(lengths[count:]):
            return "drop", k.STAT_DROP_KEY_LEN
    elif frame[50] == 0 or frame[50] > 32:
        return "drop", k.STAT_DROP_KEY_LEN

    table = frame[45]
    table_cfg = cfg.table(table) if table < cfg.tables_built else TableConfig()
    if opcode not in (OP_GET, OP_PUT, OP_DELETE, OP_MULTI_GET):
        return "answer", k.ST_UNSUPPORTED
    if opcode == OP_PUT and (not cfg.put_built or not table_cfg.put):
        return "answer", k.ST_UNSUPPORTED
    if opcode == OP_DELETE and (not cfg.put_built or not table_cfg.delete):
        return "answer", k.ST_UNSUPPORTED
    if opcode == OP_PUT and value_len > VALUE_MAX:
        return "answer", k.ST_TOO_LARGE
    conditional, expected = frame_condition(frame)
    if conditional and expected % 2:
        return "answer", k.ST_MISMATCH
    if table >= cfg.tables_built or not table_cfg.enable:
        return "answer", k.ST_BAD_TABLE
    return "serve", None


def batch_size(udp_length):
    """Keys of a MULTI_GET with this UDP length, or None when no K from 1 to 8 fits."""
    count, rest = divmod(udp_length - 8 - BATCH_HEADER, BATCH_KEY_FIELD)
    return count if rest == 0 and 1 <= count <= BATCH_MAX else None


def batch_keys(frame):
    """Keys of a MULTI_GET frame as the engine sees them: each field cut to its length."""
    count = batch_size(struct.unpack(">H", frame[38:40])[0])
    keys = []
    for index in range(count):
        start = 42 + BATCH_HEADER + BATCH_KEY_FIELD * index
        keys.append(bytes(frame[start:start + frame[50 + index]]))
    return keys


def frame_condition(frame):
    """(conditional, expected version) of a request frame. IF_VERSION counts on a PUT or a DELETE only."""
    if len(frame) < 58:
        return False, 0
    conditional = frame[44] in (OP_PUT, OP_DELETE) and bool(frame[51] & FLAG_IF_VERSION)
    return conditional, struct.unpack(">I", frame[54:58])[0]


def _ones_sum(data):
    data = bytes(data)
    if len(data) % 2:
        data += b"\x00"
    total = sum((data[i] << 8) | data[i + 1] for i in range(0, len(data), 2))
    while total >> 16:
        total = (total & 0xFFFF) + (total >> 16)
    return total


@dataclass
class BatchKey:
    """One key of a MULTI_GET, served and judged as a GET."""

    batch: object
    index: int
    key: bytes
    opcode: int = OP_GET

    @property
    def table(self):
        return self.batch.table

    @property
    def request_id(self):
        return self.batch.request_id

    @property
    def client(self):
        return self.batch.client


class Batch(list):
    """Key records of one MULTI_GET frame, in index order. Arrival times and the fate set on the batch reach
    every key record, so the MAC driver treats it as one record."""

    SHARED = ("accepted", "sent", "fate")

    def __init__(self, request, frame, tuser, fate, detail, records, groups):
        super().__init__(records)
        self.request = request
        self.frame = bytes(frame)
        self.tuser = tuser
        self.detail = detail
        self.groups = groups
        self.accepted = None
        self.sent = None
        self.fate = fate
        for record in records:
            record.batch = self

    def __setattr__(self, name, value):
        super().__setattr__(name, value)
        if name in self.SHARED:
            for record in self:
                setattr(record, name, value)

    # Compare by identity. Records compare their fields, batch among them, so list equality would recurse.
    def __eq__(self, other):
        return self is other

    def __hash__(self):
        return id(self)

    def members(self, group):
        return [index for index, each in enumerate(self.groups) if each == group]


@dataclass
class Record:
    """One request frame on its way through the engine."""

    request: object
    frame: bytes
    tuser: bool
    fate: str
    detail: int
    sent: int = None
    accepted: int = None
    response: object = None
    answered: int = None
    allowed: set = None
    expect: dict = None
    verdict: str = None
    lifetime: object = False
    index: int = None
    batch: object = None

    @property
    def start(self):
        """First cycle of the window a GET answer is judged in: the first beat of a request, the last beat of a
        batch, because no key of a batch can be looked up before the whole frame is checked."""
        if self.index is not None and self.sent is not None:
            return self.sent
        return self.accepted

    @property
    def opcode(self):
        return self.frame[44] if len(self.frame) > 44 else self.request.opcode

    @property
    def condition(self):
        """(conditional, expected version) as the frame carries them."""
        return frame_condition(self.frame)


@dataclass
class EngineLock:
    """One lock the engine took by CAS on an object, as the testbench saw it at the ports."""

    addr: int
    version: int
    granted: int
    release_sent: int = None
    landed: int = None
    wrote: bool = False


class LockLog:
    """Engine locks by object, fed from the CAS completions and the engine's writes."""

    def __init__(self):
        self.locks = {}

    def grant(self, addr, version, now):
        lock = EngineLock(addr, version & MASK, now)
        self.locks.setdefault(addr, []).append(lock)
        return lock

    def _open(self, addr):
        for lock in reversed(self.locks.get(addr, [])):
            if lock.release_sent is None:
                return lock
        return None

    def wrote(self, addr):
        lock = self._open(addr)
        if lock is not None:
            lock.wrote = True

    def released(self, addr, now):
        lock = self._open(addr)
        if lock is not None:
            lock.release_sent = now

    def landed(self, addr, now):
        for lock in self.locks.get(addr, []):
            if lock.release_sent is not None and lock.landed is None:
                lock.landed = now
                return

    def read_only(self, addr, version, granted):
        """True when the engine's lock on version, granted at that cycle, changed no data; None while the lock
        is still held, so its writes are not all known; False when there was no such lock or it wrote."""
        for lock in self.locks.get(addr, []):
            if lock.granted == granted and lock.version == version & MASK:
                if lock.release_sent is None:
                    return None
                return not lock.wrote
        return False


class KvsModel:
    """Checks every response against the specification and the memory history."""

    def __init__(self, cfg, mem, tables):
        self.k = pkg.load()
        self.cfg = cfg
        self.mem = mem
        self.tables = tables
        self.records = {}
        self.problems = []
        self.deferred = []
        self.deferred_deletes = []
        self.deferred_gets = []
        self.responses = 0
        self.lost = {}
        self.open = {}
        self.verdict = None
        self.busy_after_restart = None
        self.locks = LockLog()
        self.frames = []
        self.batches = {}

    @staticmethod
    def ident(client_ip, client_port, request_id):
        return (client_ip, client_port, request_id)

    def submit(self, request, frame, tuser=False, allowed=None):
        fate, detail = classify(frame, tuser, self.cfg)
        if hasattr(request, "keys"):
            batch = self._submit_batch(request, frame, tuser, fate, detail, allowed)
            self.frames.append(batch)
            return batch
        record = Record(request, bytes(frame), tuser, fate, detail, allowed=allowed)
        self.frames.append(record)
        if fate != "drop":
            ident = self.ident(request.client.ip, request.client.port, request.request_id)
            if ident in self.records:
                raise ValueError(f"request id {request.request_id} used twice")
            self.records[ident] = record
            self.open[ident] = record
        return record

    def _submit_batch(self, request, frame, tuser, fate, detail, allowed):
        """One record per key of a MULTI_GET, matched to its answer by request ID and index."""
        keys = list(request.keys) if fate == "drop" else batch_keys(frame)
        records = []
        for index, key in enumerate(keys):
            each = allowed[index] if isinstance(allowed, (list, tuple)) else allowed
            records.append(Record(BatchKey(request, index, bytes(key)), bytes(frame), tuser, fate, detail,
                                  allowed=each, index=index))
        batch = Batch(request, frame, tuser, fate, detail, records, self.groups(request.table, keys))
        if fate == "drop":
            return batch
        ident = self.ident(request.client.ip, request.client.port, request.request_id)
        if ident in self.records or ident in self.batches:
            raise ValueError(f"request id {request.request_id} used twice")
        self.batches[ident] = batch
        for record in records:
            self.records[ident + (record.index,)] = record
            self.open[ident + (record.index,)] = record
        return batch

    def groups(self, table, keys):
        """Group of each key of a batch: the first index whose key has the same bucket under the geometry
        the model holds for the table."""
        image = self.tables.get(table)
        geom = image.geom if image is not None else self.cfg.table(table).geom
        buckets = [key_hash(key) & ((1 << geom) - 1) for key in keys]
        return [buckets.index(bucket) for bucket in buckets]

    def predicted_counters(self, since=0, shared_exact=True):
        """Counters the frames given to the model predict, for frames whose first beat came at or after since.

        BUCKET_SHARED assumes that every follower takes its leader's line, which holds only when no key of a
        batch waits in a conflict chain and no leader's bucket read fails. Without shared_exact it is None.
        """
        k = self.k
        counts = {name: 0 for name in ("STAT_RX_FRAMES", "STAT_GET_REQUESTS", "STAT_PUT_REQUESTS",
                                       "STAT_DELETE_REQUESTS", "STAT_MGET_FRAMES", "STAT_MGET_KEYS",
                                       "STAT_BUCKET_SHARED", "STAT_TX_FRAMES")}
        for reason in k.STAT_NAMES.values():
            if reason.startswith("STAT_DROP_"):
                counts[reason] = 0
        for frame in self.frames:
            if frame.accepted is None or frame.accepted < since or frame.fate == "lost":
                continue
            counts["STAT_RX_FRAMES"] += 1
            if frame.fate == "drop":
                counts[k.STAT_NAMES[frame.detail]] += 1
                continue
            if isinstance(frame, Batch):
                counts["STAT_MGET_FRAMES"] += 1
                counts["STAT_MGET_KEYS"] += len(frame)
                counts["STAT_GET_REQUESTS"] += len(frame)
                if frame.fate == "serve":
                    counts["STAT_BUCKET_SHARED"] += len(frame) - len(set(frame.groups))
                continue
            name = {OP_GET: "STAT_GET_REQUESTS", OP_PUT: "STAT_PUT_REQUESTS",
                    OP_DELETE: "STAT_DELETE_REQUESTS"}.get(frame.opcode)
            if name is not None:
                counts[name] += 1
        counts["STAT_TX_FRAMES"] = sum(1 for record in self.records.values()
                                       if record.answered is not None and record.accepted >= since)
        if not shared_exact:
            counts["STAT_BUCKET_SHARED"] = None
        return counts

    def entry(self, table, key):
        image = self.tables.get(table)
        return image.entries.get(bytes(key)) if image else None

    def objects_of(self, table, key):
        """Every object that has held the key in the table, the current one last."""
        image = self.tables.get(table)
        if image is None:
            return []
        found = {}
        for entry in getattr(image, "placed", {}).get(bytes(key), []):
            found[entry.addr] = entry
        current = image.entries.get(bytes(key))
        if current is not None:
            found.pop(current.addr, None)
            found[current.addr] = current
        return list(found.values())

    def check_response(self, response, now):
        """Check one decoded response frame; returns its record."""
        k = self.k
        self.responses += 1
        ident = self.ident(response.dst_ip, response.dst_port, response.request_id)
        batch = self.batches.get(ident)
        if batch is not None:
            ident += (response.index,)
            if response.index >= len(batch):
                self.problems.append(f"{now}: answer with index {response.index} to MULTI_GET request "
                                     f"{response.request_id} of {len(batch)} keys (status {response.status})")
                return None
        record = self.records.get(ident)
        if record is None:
            if ident in self.lost:
                lost, reset_end = self.lost[ident]
                self.problems.append(f"{now}: response (status {response.status}) to request {response.request_id}, "
                                     f"which was in flight at the reset ending at {reset_end} (first beat accepted "
                                     f"at {lost.accepted}, last at {lost.sent})")
            else:
                self.problems.append(f"{now}: response to unknown request {ident} status {response.status}")
            return None
        if record.response is not None:
            self.problems.append(f"{now}: second response to {self.where(record)}")
            return record
        record.response = response
        self.open.pop(ident, None)
        record.answered = now
        request = record.request
        opcode = record.opcode
        where = self.where(record)
        problems = [f"{where}: {p}" for p in response.problems]
        if record.fate == "lost":
            problems.append(f"{where}: answered although it was in flight at a reset")
        for name, value in (record.expect or {}).items():
            if getattr(response, name) != value:
                problems.append(f"{where}: {name} {getattr(response, name)!r:.80}, expected {value!r:.80}")
        if response.opcode != (opcode | 0x80):
            problems.append(f"{where}: opcode {response.opcode:#x}")
        if response.table != request.table:
            problems.append(f"{where}: table {response.table}")
        if response.dst_mac != request.client.mac.lower():
            problems.append(f"{where}: destination MAC {response.dst_mac}")
        status = response.status
        if response.value_len and not (status == k.ST_OK and opcode in (OP_GET, OP_MULTI_GET)):
            problems.append(f"{where}: status {status} with value length {response.value_len}, expected 0")
        if status not in (k.ST_OK, k.ST_MISMATCH) and response.version:
            problems.append(f"{where}: status {status} with version {response.version}, expected 0")
        if record.fate == "answer" and status == k.ST_MISMATCH and response.version:
            problems.append(f"{where}: VERSION_MISMATCH answered at once with version {response.version}, "
                            f"expected 0")

        if record.fate == "serve" and self.verdict is not None:
            record.verdict = self.verdict(record, now)
        if record.fate == "answer":
            if status != record.detail:
                problems.append(f"{where}: status {status}, expected {record.detail}")
        elif record.verdict == "error":
            if status != k.ST_ERROR:
                problems.append(f"{where}: status {status}, expected ERROR because a failed read left it no "
                                f"error restart, or its CAS failed")
        elif record.verdict == "expired":
            problems.append(f"{where}: status {status} {now - record.accepted} cycles after its first beat, "
                            f"expected ERROR because its lifetime limit had passed")
        elif record.verdict == "lifetime":
            pass
        elif opcode in (OP_GET, OP_MULTI_GET):
            problems += self._check_get(record, where)
        elif opcode == OP_DELETE:
            problems += self._check_delete(record, where)
        else:
            problems += self._check_put(record, where)
        if record.verdict == "recover" and status == k.ST_ERROR:
            problems.append(f"{where}: ERROR although every failed read had an error restart left")
        self.problems += [f"{now}: {p}" for p in problems]
        return record

    def where(self, record):
        request = record.request
        conditional, expected = record.condition
        name = OP_NAMES.get(record.opcode, f"opcode {record.opcode:#x}")
        if record.index is not None:
            return f"request {request.request_id} key {record.index} (MULTI_GET key {request.key!r})"
        return (f"request {request.request_id} ({'conditional ' if conditional else ''}{name} key {request.key!r}"
                f"{f' expected {expected}' if conditional else ''})")

    def _allowed(self, record, status):
        if record.expect and record.expect.get("status") == status:
            return True
        # A refused read is recovered like a failed read that nobody saw
        if status == self.k.ST_ERROR and record.verdict == "refused":
            return True
        if status == self.k.ST_BUSY and self.busy_after_restart is not None and self.busy_after_restart(record):
            return True
        return record.allowed is not None and status in record.allowed

    # object and bucket states
    def _window(self, history, start, end):
        """Indices of the states a history held at some instant in [start, end]."""
        first = max(bisect.bisect_right(history.times, start) - 1, 0)
        last = max(bisect.bisect_right(history.times, end), first + 1)
        return range(first, last)

    @staticmethod
    def _holds_key(obj, key):
        return obj["live"] and obj["key_len"] == len(key) and obj["key"][:len(key)] == key

    @staticmethod
    def _sane(obj, entry):
        slot_bytes = LINE * (entry.size or entry.lines)
        return obj["value_len"] <= VALUE_MAX and OBJ_HEADER + obj["value_len"] <= slot_bytes

    def _get_match(self, record, final=False):
        """'yes', 'no' or 'open' for a GET answered OK.

        The value must be one the key held at some instant of the request with the version answered, or with
        the version two below it when the engine's own read-only lock on that version was held within the
        request's lifetime. That lock changes no data and ends in the release of the version plus 2.
        """
        response = record.response
        request = record.request
        wanted = response.version
        pending = False
        for entry in self.objects_of(request.table, request.key):
            history = self.mem.history.get(entry.addr)
            if history is None:
                continue

            def fits(state):
                obj = decode_object(state)
                return (self._holds_key(obj, request.key) and self._sane(obj, entry)
                        and obj["value_len"] == response.value_len and obj["value"] == response.value)
            for index in self._window(history, record.start, record.answered):
                state = history.states[index]
                version = struct.unpack("<I", state[:4])[0]
                if version == wanted and fits(state):
                    return "yes"
                if version != (wanted - 1) & MASK or index == 0:
                    continue
                before = history.states[index - 1]
                if before[4:] != state[4:] or struct.unpack("<I", before[:4])[0] != (wanted - 2) & MASK \
                        or not fits(before):
                    continue
                read_only = self.locks.read_only(entry.addr, (wanted - 2) & MASK, history.times[index])
                if read_only:
                    return "yes"
                if read_only is None and not final:
                    pending = True
        return "open" if pending else "no"

    def _get_ok_problem(self, record, where):
        response = record.response
        states = []
        for entry in self.objects_of(record.request.table, record.request.key):
            history = self.mem.history.get(entry.addr)
            if history is not None:
                states += [(decode_object(s)["version"], decode_object(s)["value"][:8].hex())
                           for s in history.between(record.start, record.answered)]
        return (f"{where}: value/version {response.version} ({response.value[:8].hex()}...) was never held "
                f"in [{record.start}, {record.answered}], nor under a read-only lock of the engine on version "
                f"{(response.version - 2) & MASK}; last states (version, value) {states[-6:]}")

    def bucket_history(self, bucket):
        history = self.mem.history.get(bucket)
        return history if history is not None and history.size == LINE and history.addr == bucket else None

    def bucket_states(self, bucket, start, end):
        """(cycle, bytes) of every state the bucket held at some instant in [start, end]."""
        history = self.bucket_history(bucket)
        if history is None:
            return self._logged_bucket_states(bucket, start, end)
        first = history.times[0]
        if start >= first:
            return [(history.times[i], history.states[i]) for i in self._window(history, start, end)]

        # Take the states before the history from the write log. A bucket is watched only from the first link
        # of one of its slots, and before that it held what the table image wrote, not nothing.
        earlier = self._logged_bucket_states(bucket, start, min(end, first - 1))
        if end < first:
            return earlier
        return earlier + [(history.times[i], history.states[i])
                          for i in range(bisect.bisect_right(history.times, end))]

    def _logged_bucket_states(self, bucket, start, end):
        state = bytearray(LINE)
        states = [(0, bytes(state))]
        for time, addr, data, _ in self.mem.write_log:
            if addr >= bucket + LINE or addr + len(data) <= bucket:
                continue
            low, high = max(addr, bucket), min(addr + len(data), bucket + LINE)
            state[low - bucket:high - bucket] = data[low - addr:high - addr]
            if time == states[-1][0]:
                states[-1] = (time, bytes(state))
            else:
                states.append((time, bytes(state)))
        held = [item for item in states if item[0] <= start][-1:]
        return held + [item for item in states if start < item[0] <= end]

    def _candidates(self, bucket_state, time, key, live=False):
        """Slots of a bucket state whose signature and size make a candidate and whose object holds the key."""
        signature = key_hash(key) >> 16
        found = []
        for slot in struct.unpack("<8Q", bucket_state):
            size = slot >> 16 & 0xF
            if slot & 0xFFFF != signature or not 1 <= size <= 8:
                continue
            addr = (slot >> 20) << 6
            history = self.mem.history.get(addr)
            if history is not None:
                header = history.at(time)
            elif self.mem.contains(addr, LINE):
                header = self.mem.load(addr, LINE)
            else:
                continue
            obj = decode_object(header)
            if obj["key_len"] == len(key) and obj["key"] == key and (obj["live"] or not live):
                found.append(addr)
        return found

    def absent_within(self, table, key, start, end):
        """Whether at some instant in [start, end] no slot of the key's bucket linked a live object with the key."""
        image = self.tables.get(table)
        if image is None:
            return True
        bucket = image.bucket_addr(key)
        times = {start}
        times.update(time for time, _ in self.bucket_states(bucket, start, end) if time > start)
        for entry in self.objects_of(table, key):
            history = self.mem.history.get(entry.addr)
            if history is not None:
                times.update(history.times[i] for i in self._window(history, start, end) if history.times[i] > start)
        for time in sorted(times):
            states = [state for moment, state in self.bucket_states(bucket, time, time) if moment <= time]
            if not self._candidates(states[-1], time, key, live=True):
                return True
        return False

    def _states_with(self, record, version, live_key=True):
        """Objects of the key whose state held the version, with the key live, within the request's lifetime."""
        request = record.request
        found = []
        for entry in self.objects_of(request.table, request.key):
            history = self.mem.history.get(entry.addr)
            if history is None:
                continue
            for index in self._window(history, record.accepted, record.answered):
                obj = decode_object(history.states[index])
                if obj["version"] == version and (not live_key or self._holds_key(obj, request.key)):
                    found.append((entry, index))
        return found

    def _not_live_within(self, record):
        request = record.request
        for entry in self.objects_of(request.table, request.key):
            history = self.mem.history.get(entry.addr)
            if history is not None and any(not decode_object(s)["live"]
                                           for s in history.between(record.start, record.answered)):
                return True
        return False

    def _no_candidate_within(self, record):
        request = record.request
        bucket = self.tables[request.table].bucket_addr(request.key)
        return any(not self._candidates(state, time, request.key)
                   for time, state in self.bucket_states(bucket, record.accepted, record.answered))

    def _other_version_within(self, record, expected):
        """Whether an object of the key held an even version other than expected within the request's lifetime."""
        request = record.request
        for entry in self.objects_of(request.table, request.key):
            history = self.mem.history.get(entry.addr)
            if history is None:
                continue
            for state in history.between(record.accepted, record.answered):
                version = struct.unpack("<I", state[:4])[0]
                if version % 2 == 0 and version != expected:
                    return True
        return False

    # GET
    def _check_get(self, record, where):
        k = self.k
        response = record.response
        request = record.request
        status = response.status
        if status == k.ST_OK:
            if not self.objects_of(request.table, request.key):
                return [f"{where}: OK for a key that is not in the table"]
            if response.version % 2:
                return [f"{where}: GET answered with odd version {response.version}"]
            match = self._get_match(record)
            if match == "yes":
                return []
            if match == "open":
                self.deferred_gets.append((record, where))
                return []
            return [self._get_ok_problem(record, where)]
        if status == k.ST_NOT_FOUND:
            # A host move leaves the old object not live while a live copy links the key, so only an absent
            # instant allows NOT_FOUND
            if not self.objects_of(request.table, request.key):
                return []
            if self.absent_within(request.table, request.key, record.start, record.answered):
                return []
            return [f"{where}: NOT_FOUND for a key present throughout"]
        if status == k.ST_MISMATCH:
            return [f"{where}: VERSION_MISMATCH to a GET"]
        if self._allowed(record, status):
            return []
        return [f"{where}: status {status} not expected"]

    # PUT and DELETE
    def _check_mismatch(self, record, where):
        response = record.response
        conditional, expected = record.condition
        if not conditional:
            return [f"{where}: VERSION_MISMATCH to a request without IF_VERSION"]
        found = response.version
        if found % 2 or found == expected:
            return [f"{where}: VERSION_MISMATCH with version {found}, which is odd or the expected one"]
        if self._states_with(record, found):
            return []
        return [f"{where}: VERSION_MISMATCH with version {found}, which no live object of the key held in "
                f"[{record.accepted}, {record.answered}]"]

    def _check_writer_common(self, record, where):
        """Statuses shared by PUT and DELETE, or None when the caller decides."""
        k = self.k
        response = record.response
        request = record.request
        status = response.status
        conditional, expected = record.condition
        if status == k.ST_OK:
            if not self.objects_of(request.table, request.key):
                return [f"{where}: OK for a key that is not in the table"]
            if response.version % 2:
                return [f"{where}: answered OK with odd version {response.version}"]
            if conditional and response.version != (expected + 2) & MASK:
                return [f"{where}: OK with version {response.version}, expected the release of the expected "
                        f"version, {(expected + 2) & MASK}"]
            return None
        if status == k.ST_MISMATCH:
            return self._check_mismatch(record, where)
        if status == k.ST_NOT_FOUND:
            if not self.objects_of(request.table, request.key) or self._no_candidate_within(record):
                return []
            bucket = self.tables[request.table].bucket_addr(request.key)
            return [f"{where}: NOT_FOUND although every state of bucket {bucket:#x} in "
                    f"[{record.accepted}, {record.answered}] links a candidate whose key matches"]
        if status == k.ST_BUSY and self.objects_of(request.table, request.key):
            # A matching object that is not live, or a conditional CAS that found another even version, is a
            # failed attempt, and BUSY follows the retry budget
            if self._not_live_within(record) or (conditional and self._other_version_within(record, expected)):
                return []
        return None

    def _check_put(self, record, where):
        k = self.k
        response = record.response
        request = record.request
        status = response.status
        common = self._check_writer_common(record, where)
        if common is not None:
            return common
        entries = self.objects_of(request.table, request.key)
        if status == k.ST_OK:
            if entries and all(lines_for(len(request.value)) > entry.lines for entry in entries):
                return [f"{where}: OK although the value needs more lines than the slot has"]
            self.deferred.append((record, entries[-1] if entries else None))
            return []
        if status == k.ST_TOO_LARGE:
            if any(lines_for(len(request.value)) > entry.lines for entry in entries):
                return []
            return [f"{where}: TOO_LARGE although the value fits"]
        if self._allowed(record, status):
            return []
        return [f"{where}: status {status} not expected"]

    def _check_delete(self, record, where):
        k = self.k
        status = record.response.status
        common = self._check_writer_common(record, where)
        if common is not None:
            return common
        if status == k.ST_OK:
            self.deferred_deletes.append(record)
            return []
        if status == k.ST_TOO_LARGE:
            return [f"{where}: TOO_LARGE to a DELETE"]
        if self._allowed(record, status):
            return []
        return [f"{where}: status {status} not expected"]

    def _delete_done(self, record, now):
        """Problem text, or None when an object of the key went from version v to v + 2 under the DELETE's lock
        with only its flags byte changed to 0x02, and no slot of its bucket linked it once the release landed."""
        request = record.request
        released = record.response.version
        taken = (released - 2) & MASK
        image = self.tables[request.table]
        seen = []
        for entry in self.objects_of(request.table, request.key):
            history = self.mem.history.get(entry.addr)
            if history is None:
                continue
            for index in self._window(history, record.accepted, now):
                state = history.states[index]
                obj = decode_object(state)
                if obj["version"] != released or index == 0:
                    continue
                seen.append((entry.addr, obj["flags"]))
                lock = index - 1
                while lock > 0 and struct.unpack("<I", history.states[lock][:4])[0] == (taken + 1) & MASK:
                    lock -= 1
                before = history.states[lock]
                if struct.unpack("<I", before[:4])[0] != taken:
                    continue
                if not record.accepted <= history.times[lock + 1] <= record.answered:
                    continue
                if not self._holds_key(decode_object(before), request.key):
                    continue
                expected = bytearray(before)
                expected[0:4] = struct.pack("<I", released)
                expected[5] = FLAG_DELETED
                if bytes(expected) != state:
                    seen[-1] = (entry.addr, "changed beyond the flags byte")
                    continue
                bucket = [s for t, s in self.bucket_states(image.bucket_addr(request.key), history.times[index],
                                                           history.times[index]) if t <= history.times[index]][-1]
                if any(word and word >> 20 == entry.addr >> 6 for word in struct.unpack("<8Q", bucket)):
                    seen[-1] = (entry.addr, "still linked at the release")
                    continue
                return None
        return (f"DELETE request {request.request_id} of key {request.key!r}: no object went from version "
                f"{taken} to {released} with flags 0x02, unlinked, under a lock taken in "
                f"[{record.accepted}, {record.answered}]; versions {released} seen at {seen}")

    def lose_unreleased(self):
        """Drop the deferred checks of PUTs and DELETEs answered OK whose writes a reset cut off.

        Such a request's release never left the engine, so its object still holds the odd version of its lock,
        one below the version answered. Returns the records whose writes are lost.
        """
        def cut_off(record, entries):
            locked = (record.response.version - 1) & MASK
            return any(self.mem.load32(entry.addr) == locked for entry in entries)

        lost = []
        kept = []
        for record, entry in self.deferred:
            entries = self.objects_of(record.request.table, record.request.key) or ([entry] if entry else [])
            if cut_off(record, entries):
                lost.append(record)
            else:
                kept.append((record, entry))
        self.deferred = kept
        deletes = []
        for record in self.deferred_deletes:
            if cut_off(record, self.objects_of(record.request.table, record.request.key)):
                lost.append(record)
            else:
                deletes.append(record)
        self.deferred_deletes = deletes
        return lost

    def final_checks(self, now):
        """Deferred PUT, DELETE and GET checks and one response for every request."""
        problems = []
        for record, entry in self.deferred:
            request = record.request
            image = put_image(request.key, request.value, lines_for(len(request.value)))
            found = False
            for each in self.objects_of(request.table, request.key) or ([entry] if entry else []):
                history = self.mem.history.get(each.addr)
                if history is None:
                    continue
                states = history.between(record.accepted, now)
                if any(struct.unpack("<I", s[:4])[0] == record.response.version and s[4:4 + len(image)] == image
                       for s in states):
                    found = True
                    break
            if not found:
                problems.append(f"PUT request {request.request_id}: object never held the new image at version "
                                f"{record.response.version}")
        for record in self.deferred_deletes:
            problem = self._delete_done(record, now)
            if problem is not None:
                problems.append(problem)
        for record, where in self.deferred_gets:
            if self._get_match(record, final=True) != "yes":
                problems.append(self._get_ok_problem(record, where))
        for record in self.records.values():
            if record.response is None and record.fate != "lost":
                name = self.where(record) if record.index is not None else f"request {record.request.request_id}"
                problems.append(f"{name} ({record.fate}) got no response by cycle {now}")
        self.problems += problems
        return problems

    def outstanding(self):
        return list(self.open.values())
