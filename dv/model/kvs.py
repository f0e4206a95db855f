# Reference model of the engine

import bisect
import struct
from dataclasses import dataclass, field

from dv.common import pkg
from dv.common.crc32c import key_hash
from dv.common.frames import OP_GET, OP_PUT, ip_to_int, mac_to_bytes
from dv.common.hostmem import LINE, OBJ_HEADER, decode_object, lines_for, put_image

MIN_REQUEST = 90
VALUE_MAX = 472


@dataclass
class TableConfig:
    base: int = 0
    geom: int = 0
    req_id: int = 0
    enable: bool = False
    put: bool = False
    ido: bool = False
    delete: bool = False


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
    if opcode == OP_GET and udp_length != 56:
        return "drop", k.STAT_DROP_LENGTH
    if opcode == OP_PUT and udp_length != 56 + value_len:
        return "drop", k.STAT_DROP_LENGTH
    if udp_length < 56:
        return "drop", k.STAT_DROP_LENGTH
    if frame[42:44] != b"\x55\x4b":
        return "drop", k.STAT_DROP_MAGIC
    key_len = frame[50]
    if key_len == 0 or key_len > 32:
        return "drop", k.STAT_DROP_KEY_LEN

    table = frame[45]
    table_cfg = cfg.table(table) if table < cfg.tables_built else TableConfig()
    if opcode not in (OP_GET, OP_PUT):
        return "answer", k.ST_UNSUPPORTED
    if opcode == OP_PUT and (not cfg.put_built or not table_cfg.put):
        return "answer", k.ST_UNSUPPORTED
    if opcode == OP_PUT and value_len > VALUE_MAX:
        return "answer", k.ST_TOO_LARGE
    if table >= cfg.tables_built or not table_cfg.enable:
        return "answer", k.ST_BAD_TABLE
    return "serve", None


def _ones_sum(data):
    data = bytes(data)
    if len(data) % 2:
        data += b"\x00"
    total = sum((data[i] << 8) | data[i + 1] for i in range(0, len(data), 2))
    while total >> 16:
        total = (total & 0xFFFF) + (total >> 16)
    return total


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
        self.responses = 0
        self.lost = {}
        self.open = {}
        self.verdict = None
        self.busy_after_restart = None

    @staticmethod
    def ident(client_ip, client_port, request_id):
        return (client_ip, client_port, request_id)

    def submit(self, request, frame, tuser=False, allowed=None):
        fate, detail = classify(frame, tuser, self.cfg)
        record = Record(request, bytes(frame), tuser, fate, detail, allowed=allowed)
        if fate != "drop":
            ident = self.ident(request.client.ip, request.client.port, request.request_id)
            if ident in self.records:
                raise ValueError(f"request id {request.request_id} used twice")
            self.records[ident] = record
            self.open[ident] = record
        return record

    def entry(self, table, key):
        image = self.tables.get(table)
        return image.entries.get(bytes(key)) if image else None

    def check_response(self, response, now):
        """Check one decoded response frame; returns its record."""
        k = self.k
        self.responses += 1
        ident = self.ident(response.dst_ip, response.dst_port, response.request_id)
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
            self.problems.append(f"{now}: second response to request {response.request_id}")
            return record
        record.response = response
        self.open.pop(ident, None)
        record.answered = now
        request = record.request
        where = f"request {request.request_id} ({'GET' if request.opcode == OP_GET else 'PUT'} key {request.key!r})"
        problems = [f"{where}: {p}" for p in response.problems]
        if record.fate == "lost":
            problems.append(f"{where}: answered although it was in flight at a reset")
        for name, value in (record.expect or {}).items():
            if getattr(response, name) != value:
                problems.append(f"{where}: {name} {getattr(response, name)!r:.80}, expected {value!r:.80}")
        opcode = record.frame[44] if len(record.frame) > 44 else request.opcode
        if response.opcode != (opcode | 0x80):
            problems.append(f"{where}: opcode {response.opcode:#x}")
        if response.table != request.table:
            problems.append(f"{where}: table {response.table}")
        if response.dst_mac != request.client.mac.lower():
            problems.append(f"{where}: destination MAC {response.dst_mac}")
        status = response.status
        if response.value_len and not (status == k.ST_OK and opcode == OP_GET):
            problems.append(f"{where}: status {status} with value length {response.value_len}, expected 0")
        if status != k.ST_OK and response.version:
            problems.append(f"{where}: status {status} with version {response.version}, expected 0")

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
        elif request.opcode == OP_GET:
            problems += self._check_get(record, where)
        else:
            problems += self._check_put(record, where)
        if record.verdict == "recover" and status == k.ST_ERROR:
            problems.append(f"{where}: ERROR although every failed read had an error restart left")
        self.problems += [f"{now}: {p}" for p in problems]
        return record

    def _allowed(self, record, status):
        if record.expect and record.expect.get("status") == status:
            return True
        # A refused read is recovered like a failed read that nobody saw
        if status == self.k.ST_ERROR and record.verdict == "refused":
            return True
        if status == self.k.ST_BUSY and self.busy_after_restart is not None and self.busy_after_restart(record):
            return True
        return record.allowed is not None and status in record.allowed

    def _check_get(self, record, where):
        k = self.k
        response = record.response
        request = record.request
        entry = self.entry(request.table, request.key)
        status = response.status
        if status == k.ST_OK:
            if entry is None:
                return [f"{where}: OK for a key that is not in the table"]
            history = self.mem.history[entry.addr]
            states = history.between(record.accepted, record.answered)
            # The reported version is even. Under the engine's own read-only lock the object shows
            # the next, odd version over unchanged bytes, so such a state matches when the state
            # before it held the reported version with the same bytes.
            if response.version % 2:
                return [f"{where}: GET answered with odd version {response.version}"]
            first = max(bisect.bisect_right(history.times, record.accepted) - 1, 0)
            last = max(bisect.bisect_right(history.times, record.answered), first + 1)
            slot_bytes = LINE * (entry.size or entry.lines)
            for index in range(first, last):
                state = history.states[index]
                obj = decode_object(state)
                if obj["value_len"] > VALUE_MAX or OBJ_HEADER + obj["value_len"] > slot_bytes:
                    continue
                held = (obj["version"] - response.version) & 0xFFFFFFFF
                if held == 1:
                    before = history.states[index - 1] if index else None
                    if before is None or before[4:] != state[4:] or \
                            decode_object(before)["version"] != response.version:
                        continue
                if (held in (0, 1) and obj["live"]
                        and obj["key_len"] == len(request.key) and obj["key"][:len(request.key)] == request.key
                        and obj["value_len"] == response.value_len and obj["value"] == response.value):
                    return []
            seen = [(decode_object(s)["version"], decode_object(s)["value"][:8].hex()) for s in states][-6:]
            return [f"{where}: value/version {response.version} ({response.value[:8].hex()}...) was never held "
                    f"in [{record.accepted}, {record.answered}]; last states (version, value) {seen}"]
        if status == k.ST_NOT_FOUND:
            if entry is None:
                return []
            history = self.mem.history[entry.addr]
            if any(not decode_object(s)["live"] for s in history.between(record.accepted, record.answered)):
                return []
            return [f"{where}: NOT_FOUND for a key present throughout"]
        if self._allowed(record, status):
            return []
        return [f"{where}: status {status} not expected"]

    def _check_put(self, record, where):
        k = self.k
        response = record.response
        request = record.request
        entry = self.entry(request.table, request.key)
        status = response.status
        if status == k.ST_OK:
            if entry is None:
                return [f"{where}: OK for a key that is not in the table"]
            if response.version % 2:
                return [f"{where}: PUT answered with odd version {response.version}"]
            if lines_for(len(request.value)) > entry.lines:
                return [f"{where}: OK although the value needs more lines than the slot has"]
            self.deferred.append((record, entry))
            return []
        if status == k.ST_TOO_LARGE:
            if entry is not None and lines_for(len(request.value)) > entry.lines:
                return []
            return [f"{where}: TOO_LARGE although the value fits"]
        if status == k.ST_NOT_FOUND:
            if entry is None:
                return []
            bucket = self.tables[request.table].bucket_addr(request.key)
            if any(not self._candidates(state, time, request.key)
                   for time, state in self.bucket_states(bucket, record.accepted, record.answered)):
                return []
            return [f"{where}: NOT_FOUND although every state of bucket {bucket:#x} in "
                    f"[{record.accepted}, {record.answered}] links a candidate whose key matches"]
        if status == k.ST_BUSY and entry is not None:
            # A matching object that is not live is a failed attempt, and BUSY follows the retry budget
            history = self.mem.history[entry.addr]
            if any(not decode_object(s)["live"] for s in history.between(record.accepted, record.answered)):
                return []
        if self._allowed(record, status):
            return []
        return [f"{where}: status {status} not expected"]

    def bucket_states(self, bucket, start, end):
        """(cycle, bytes) of every state the bucket held at some instant in [start, end], from the store log."""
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

    def _candidates(self, bucket_state, time, key):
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
            if obj["key_len"] == len(key) and obj["key"] == key:
                found.append(addr)
        return found

    def final_checks(self, now):
        """Deferred PUT checks and one response for every request."""
        problems = []
        for record, entry in self.deferred:
            request = record.request
            image = put_image(request.key, request.value, lines_for(len(request.value)))
            history = self.mem.history[entry.addr]
            states = history.between(record.accepted, now)
            if not any(struct.unpack("<I", s[:4])[0] == record.response.version and s[4:4 + len(image)] == image
                       for s in states):
                problems.append(f"PUT request {request.request_id}: object never held the new image at version "
                                f"{record.response.version}")
        for record in self.records.values():
            if record.response is None and record.fate != "lost":
                problems.append(f"request {record.request.request_id} ({record.fate}) got no response by cycle {now}")
        self.problems += problems
        return problems

    def outstanding(self):
        return list(self.open.values())
