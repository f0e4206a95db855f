# Completion errors, error restarts and the error log

import bisect
from dataclasses import dataclass

from dv.common import pkg
from dv.common.crc32c import key_hash
from dv.common.frames import OP_DELETE, OP_GET
from dv.common.hostmem import objects_revision
from dv.common.tlp import CAS, MRD, MWR

LINE = 64
BUCKET_READ_DW = 16
# The engine may see a completion or a timeout a few cycles after the fabric does
DETECT_SLACK = 4
# A lease this close to its end may or may not have expired when a read fails
LEASE_GUARD = 64
# The engine acts on a timeout up to this many cycles after it expires
TIMEOUT_ACTION = 260
# The engine admits a request within this many cycles of the last beat of its frame
ADMIT_SLACK = 100
# A GET's response leaves within this many cycles of its last verdict
RESPONSE_SLACK = 500


@dataclass
class RegisterWrite:
    time: int
    offset: int
    value: int


class RegisterMirror:
    """Register values the testbench wrote, by time, back to reset values at a reset."""

    def __init__(self):
        self.k = pkg.load()
        k = self.k
        self.resets = {k.REG_ERROR_BUDGET: k.ERROR_BUDGET_RESET, k.REG_BACKOFF_BASE: k.BACKOFF_BASE_RESET,
                       k.REG_BACKOFF_MAX: k.BACKOFF_MAX_RESET, k.REG_LEASE: k.LEASE_RESET,
                       k.REG_CPL_TIMEOUT: k.CPL_TIMEOUT_RESET, k.REG_MSI_CTRL: 0, k.REG_MSI_DATA: 0,
                       k.REG_MSI_ADDR_LO: 0, k.REG_MSI_ADDR_HI: 0, k.REG_RETRY_BUDGET: k.RETRY_BUDGET_RESET,
                       k.REG_LIFETIME: k.LIFETIME_RESET, k.REG_QUARANTINE_MAX: k.QUARANTINE_MAX_RESET}
        self.masks = {k.REG_ERROR_BUDGET: 0x7, k.REG_BACKOFF_BASE: 0xFFFF, k.REG_BACKOFF_MAX: 0xF,
                      k.REG_MSI_CTRL: 0x1, k.REG_MSI_ADDR_LO: 0xFFFFFFFC, k.REG_RETRY_BUDGET: 0x7,
                      k.REG_QUARANTINE_MAX: 0xFF}
        # A write of 0 stores 1 in these
        self.at_least_one = {k.REG_RETRY_BUDGET, k.REG_QUARANTINE_MAX}
        self.writes = {}
        self.reset_times = [0]

    def write(self, time, offset, value):
        value &= self.masks.get(offset, 0xFFFFFFFF)
        if offset in self.at_least_one and value == 0:
            value = 1
        self.writes.setdefault(offset, []).append(RegisterWrite(time, offset, value))

    def reset(self, time):
        self.reset_times.append(time)

    def at(self, offset, time):
        """Value of a register for a request admitted at time."""
        since = self.reset_times[bisect.bisect_right(self.reset_times, time) - 1]
        value = self.resets.get(offset, 0)
        for write in self.writes.get(offset, []):
            if since <= write.time <= time:
                value = write.value
        return value


class ErrorModel:
    """Predicts the outcome of requests whose reads fail, the error counters and the error log.

    Every failed read or CAS comes from the fabric's list of failures. A
    failure belongs to the open requests whose bucket or object it addresses.
    When exactly one request can own it, the model gives that request's
    status, checks where it restarts, and counts it under ERR_RECOVERED or
    ERR_FAILED. Failed reads of one attempt cost one error restart, so the
    request answers ERROR once its attempts with a failed read exceed the
    error budget, or when the lease has expired before a failed read under
    the lock could be sent again.

    A request answered ERROR past its lifetime limit is a lifetime expiry
    when no failed read decided it, and a GET answered otherwise well past
    its limit is wrong. Refused reads cannot be seen, so while a table may
    have held QUARANTINE_MAX quarantined slots its requests may answer ERROR
    with restarts left.
    """

    def __init__(self, tb):
        self.tb = tb
        self.k = pkg.load()
        self.regs = RegisterMirror()
        self.clears = []
        self.epoch_start = 0
        self.stale_base = 0
        self.table_of_addr = {}
        self.index = {}
        self.index_size = None
        self.alias_keys = {}
        self.alias_revision = None

    # inputs
    def register_written(self, time, offset, value):
        if offset == self.k.REG_ERR_STATUS:
            self.clears.append((time, value & 0x3))
        self.regs.write(time, offset, value)

    def reset(self, time):
        self.regs.reset(time)
        self.clears = []
        self.epoch_start = time
        self.stale_base = self.tb.fabric.stale

    # failures and their owners
    def failures(self, until=None):
        found = [f for f in self.tb.fabric.failures if f.detected >= self.epoch_start]
        if until is not None:
            found = [f for f in found if f.detected <= until]
        return sorted(found, key=lambda f: (f.detected, f.sent))

    def _footprint(self, record):
        """Bucket address and object range of a request's key."""
        request = record.request
        image = self.tb.tables.get(request.table)
        if image is None:
            return None, None
        entry = image.entries.get(bytes(request.key))
        return image.bucket_addr(request.key), entry

    def _objects(self, record):
        """Every object that has held the request's key, so that a moved or deleted key keeps its failures, and
        every object of a key with the same hash, whose cache entry the request may copy and re-read."""
        request = record.request
        objects = self.tb.model.objects_of(request.table, request.key) if hasattr(self.tb.model, "objects_of") \
            else []
        _, entry = self._footprint(record)
        objects = objects or ([entry] if entry is not None else [])
        return objects + self._aliases(record)

    def _aliases(self, record):
        """Objects of the other keys of the table whose full hash equals the request's."""
        request = record.request
        image = self.tb.tables.get(request.table)
        if image is None or not hasattr(self.tb.model, "objects_of"):
            return []
        revision = objects_revision(self.tb.tables)
        if revision != self.alias_revision:
            self.alias_keys = {}
            for table_id, each in self.tb.tables.items():
                for key in set(getattr(each, "placed", {})) | set(each.entries):
                    self.alias_keys.setdefault((table_id, key_hash(key)), set()).add(bytes(key))
            self.alias_revision = revision
        twins = self.alias_keys.get((request.table, key_hash(request.key)), set()) - {bytes(request.key)}
        return [entry for key in sorted(twins) for entry in self.tb.model.objects_of(request.table, key)]

    def _touches(self, record, failure):
        bucket, entry = self._footprint(record)
        if bucket is None:
            return False
        if failure.kind == "bucket":
            return failure.addr == bucket
        return any(each.addr <= failure.addr < each.addr + each.lines * LINE for each in self._objects(record))

    def _open(self, record, time):
        return (record.fate == "serve" and record.accepted is not None and record.accepted <= time
                and (record.answered is None or record.answered >= time))

    def _by_address(self):
        """Records by bucket address and by object line, rebuilt when the records or the table entries change."""
        size = (len(self.tb.model.records), objects_revision(self.tb.tables))
        if size != self.index_size:
            index = {}
            for record in self.tb.model.records.values():
                bucket, entry = self._footprint(record)
                if bucket is None:
                    continue
                index.setdefault(bucket, []).append(record)
                for each in self._objects(record):
                    for line in range(each.lines):
                        index.setdefault(each.addr + LINE * line, []).append(record)
            self.index, self.index_size = index, size
        return self.index

    def owners(self, failure):
        near = self._by_address().get(failure.addr & ~(LINE - 1), [])
        return [r for r in near
                if self._open(r, failure.sent) and self._open(r, failure.detected) and self._touches(r, failure)]

    def candidates(self, record):
        """Every failure that record may own, alone or with other requests, across resets."""
        return [f for f in self.tb.fabric.failures if record in self.owners(f)]

    def failures_of(self, record, until=None):
        """(failures owned by record alone, True when another failure might be its own)."""
        own, unsure = [], False
        for failure in self.failures(until):
            owners = self.owners(failure)
            if record in owners:
                if len(owners) == 1:
                    own.append(failure)
                else:
                    unsure = True
        return own, unsure

    # status of one request
    def attempts(self, failures):
        """Failed reads grouped by attempt, or None when the grouping is unclear.

        A read sent before an earlier failure was seen belongs to the same attempt, and one sent after the
        engine has seen it belongs to a restart.
        """
        groups = []
        for failure in sorted(failures, key=lambda f: (f.sent, f.detected)):
            if groups:
                seen = max(f.detected for f in groups[-1])
                if failure.sent < seen:
                    groups[-1].append(failure)
                    continue
                if failure.sent < seen + DETECT_SLACK:
                    return None
            groups.append([failure])
        return groups

    def _lease_expired(self, record, group):
        """True or False when the lease had or had not expired at the resend of a failed locked read."""
        lease = self.regs.at(self.k.REG_LEASE, record.accepted)
        start = self._lease_start(record, group[0])
        if start is None:
            return None
        seen = max(f.detected for f in group)
        fabric = getattr(self.tb.fabric, "cfg", None)
        # The resend waits for the other reads of the attempt and for the engine to act on a timeout
        wait = TIMEOUT_ACTION + (fabric.read_latency + fabric.read_jitter + 16 * fabric.line_gap[1]
                                 if fabric is not None else 0)
        if seen >= start + lease + LEASE_GUARD:
            return True
        if seen + wait < start + lease - LEASE_GUARD:
            return False
        return None

    def verdict(self, record, now):
        """Outcome the model requires of an answered request.

        'error' and 'expired' require ERROR, 'recover' forbids it, 'lifetime'
        accepts an ERROR past the lifetime limit, 'refused' also accepts ERROR,
        and None leaves the status to the other checks.
        """
        verdict = self._read_verdict(record, now)
        record.lifetime = False
        window = self.lifetime_window(record)
        response = record.response
        if window is None or response is None:
            return verdict
        earliest, latest = window
        if response.status == self.k.ST_ERROR and now >= earliest:
            own, unsure = self.failures_of(record, now)
            alone = not own and not unsure and verdict is None
            record.lifetime = True if verdict == "recover" or alone else None
            return "lifetime"
        if response.status != self.k.ST_ERROR and record.request.opcode == OP_GET and now > latest + RESPONSE_SLACK:
            return "expired"
        return verdict

    def _read_verdict(self, record, now):
        own, unsure = self.failures_of(record, now)
        refused = self.refusals_possible(record, now)
        if unsure or not own:
            return "refused" if refused else None
        if any(f.kind == "cas" for f in own):
            return "error"
        groups = self.attempts(own)
        if groups is None:
            return None
        budget = self.regs.at(self.k.REG_ERROR_BUDGET, record.accepted)
        for index, group in enumerate(groups):
            if index >= budget:
                return "error"
            if any(self.under_lock(record, f) for f in group):
                expired = self._lease_expired(record, group)
                if expired is None:
                    return None
                if expired:
                    return "error"
        return "refused" if refused else "recover"

    # request lifetime
    def lifetime_window(self, record):
        """Earliest and latest cycle at which the lifetime limit of a request passes."""
        if record.accepted is None:
            return None
        limit = self.regs.at(self.k.REG_LIFETIME, record.accepted)
        last_beat = record.sent if record.sent is not None else record.accepted
        return record.accepted + limit, last_beat + limit + ADMIT_SLACK

    def _lifetime_events(self, now):
        """Error log entries of the lifetime expiries answered by now, with the window each falls in."""
        events = []
        for record in self.tb.model.records.values():
            if getattr(record, "lifetime", False) is False or record.answered is None:
                continue
            if not self.epoch_start <= record.answered <= now:
                continue
            _, entry = self._footprint(record)
            addresses = {0, entry.addr} if entry is not None else {0}
            earliest, _ = self.lifetime_window(record)
            events.append({"start": min(earliest, record.answered), "end": record.answered,
                           "code": {self.k.ERR_LIFETIME}, "addr": addresses, "info": {0},
                           "certain": record.lifetime is True})
        return events

    # quarantine bound
    def _quarantines(self, failure):
        codes = (self.k.ERR_CPL_MALFORMED, self.k.ERR_CPL_TIMEOUT)
        return failure.kind != "cas" and (failure.malformed or failure.code in codes)

    def _table_of(self, addr):
        tables = self.table_of_addr
        if addr not in tables:
            tables[addr] = None
            for table_id, image in self.tb.tables.items():
                if image.base <= addr < image.base + (LINE << image.geom) or \
                        any(e.addr <= addr < e.addr + e.lines * LINE for e in image.entries.values()):
                    tables[addr] = table_id
                    break
        return tables[addr]

    def refusals_possible(self, record, now=None):
        """True when the request's table may have reached QUARANTINE_MAX quarantined read slots while it was
        open. A slot is counted from the failure that quarantined it for twice the timeout."""
        if record.accepted is None:
            return False
        bound = self.regs.at(self.k.REG_QUARANTINE_MAX, record.accepted)
        quarantined = [f for f in self.failures() if self._quarantines(f)]
        if len(quarantined) < bound:
            return False
        timeout = self.regs.at(self.k.REG_CPL_TIMEOUT, record.accepted)
        end = record.answered if record.answered is not None else now if now is not None else self.tb.now
        near = [f for f in quarantined if record.accepted - 2 * timeout <= f.detected <= end]
        if len(near) < bound:
            return False
        return sum(1 for f in near if self._table_of(f.addr) == record.request.table) >= bound

    def _refusals_anywhere(self, now):
        """True when some table may have reached its quarantine bound by now."""
        quarantined = sorted(f.detected for f in self.failures(now) if self._quarantines(f))
        bound = self.regs.at(self.k.REG_QUARANTINE_MAX, now)
        timeout = self.regs.at(self.k.REG_CPL_TIMEOUT, now)
        for index in range(len(quarantined) - bound + 1):
            if quarantined[index + bound - 1] - quarantined[index] <= 2 * timeout:
                return True
        return False

    def busy_after_restart(self, record):
        """True when an error restart on the locked path may have fallen due after the lease expired."""
        own, _ = self.failures_of(record, record.answered)
        lease = self.regs.at(self.k.REG_LEASE, record.accepted)
        for failure in own:
            if failure.kind == "cas" or self.under_lock(record, failure):
                continue
            start = self._lease_start(record, failure)
            if start is not None and record.answered >= start + lease - LEASE_GUARD:
                return True
        return False

    def under_lock(self, record, failure):
        """Whether a failed read was sent under the request's own lock: an object read of kind locked, or a
        DELETE's bucket read while the engine held the lock on an object of its key."""
        if failure.kind == "locked":
            return True
        if failure.kind != "bucket" or record.frame[44:45] != bytes([OP_DELETE]):
            return False
        locks = getattr(self.tb.model, "locks", None)
        if locks is None:
            return False

        # Requests on one key are serialized, so an engine lock on the key's object is the DELETE's own
        for each in self._objects(record):
            for lock in locks.locks.get(each.addr, []):
                if lock.granted <= failure.sent and (lock.release_sent is None or failure.sent < lock.release_sent):
                    return True
        return False

    def _lease_start(self, record, failure):
        for tlp in self.tb.fabric.sent:
            if tlp.ttype == CAS and record.accepted <= tlp.time <= failure.detected:
                _, entry = self._footprint(record)
                if entry is not None and tlp.addr == entry.addr:
                    return tlp.time
        return None

    # counters
    def expected_counters(self, now):
        """Counter values since the last reset; None where the model cannot tell."""
        k = self.k
        names = {"STAT_CPL_ERROR": 0, "STAT_CPL_TIMEOUT": 0, "STAT_CPL_MALFORMED": 0,
                 "STAT_ERR_RECOVERED": 0, "STAT_ERR_FAILED": 0}
        for failure in self.failures(now):
            if failure.malformed or failure.code == k.ERR_CPL_MALFORMED:
                names["STAT_CPL_MALFORMED"] += 1
            elif failure.code in (k.ERR_CPL_STATUS, k.ERR_CAS_STATUS):
                names["STAT_CPL_ERROR"] += 1
            elif failure.code in (k.ERR_CPL_TIMEOUT, k.ERR_CAS_TIMEOUT):
                names["STAT_CPL_TIMEOUT"] += 1
        names["STAT_CPL_STALE"] = self.tb.fabric.stale - self.stale_base
        names["STAT_LIFETIME_EXPIRED"] = 0
        if not self._refusals_anywhere(now):
            names["STAT_READ_REFUSED"] = 0
        for record in self.tb.model.records.values():
            if record.response is None or record.answered is None or record.answered < self.epoch_start:
                continue
            lifetime = getattr(record, "lifetime", False)
            if lifetime is None:
                names["STAT_LIFETIME_EXPIRED"] = None
            elif lifetime and names["STAT_LIFETIME_EXPIRED"] is not None:
                names["STAT_LIFETIME_EXPIRED"] += 1
            # A request that answers ERROR at its lifetime limit counts in neither
            if lifetime is not False:
                if lifetime is None and names["STAT_ERR_FAILED"] is not None:
                    names["STAT_ERR_RECOVERED"] = names["STAT_ERR_FAILED"] = None
                continue
            if names["STAT_ERR_FAILED"] is None:
                continue
            # A refused read cannot be seen, so the cause of such an ERROR is unknown
            if record.response.status == k.ST_ERROR and self.refusals_possible(record):
                names["STAT_ERR_RECOVERED"] = names["STAT_ERR_FAILED"] = None
                continue
            own, unsure = self.failures_of(record, record.answered)
            reads = [f for f in own if f.kind != "cas"]
            if unsure:
                names["STAT_ERR_RECOVERED"] = names["STAT_ERR_FAILED"] = None
                continue
            # A request that answers ERROR because of its CAS counts in neither
            if not reads or len(reads) < len(own) and record.response.status == k.ST_ERROR:
                continue
            name = "STAT_ERR_FAILED" if record.response.status == k.ST_ERROR else "STAT_ERR_RECOVERED"
            names[name] += 1
        return names

    # error log and MSI
    def expected_log(self, now):
        """Error log registers and the MSI writes due, from failures, lifetime expiries and ERR_STATUS clears.

        A lifetime expiry is logged at some cycle between its limit and its answer, so while another entry
        falls in that window either may be captured, and the captured fields are given as sets of values.
        """
        events = [{"start": f.detected, "end": f.detected, "code": {f.code}, "addr": {f.addr}, "info": {f.info},
                   "certain": True} for f in self.failures(now)]
        events += self._lifetime_events(now)
        events += [{"start": time, "end": time, "clear": value} for time, value in self.clears if time <= now]
        events.sort(key=lambda e: (e["start"], "clear" not in e))
        valid = overflow = False
        captured = None
        count = 0
        certain = True
        msis = []
        for index, event in enumerate(events):
            if "clear" in event:
                valid = valid and not event["clear"] & 1
                overflow = overflow and not event["clear"] & 2
                continue
            count += 1
            certain = certain and event["certain"]
            if valid:
                overflow = True
                continue
            valid = True
            rivals = [event] + [e for e in events[index + 1:] if "clear" not in e and e["start"] <= event["end"]
                                and (e["end"] > e["start"] or event["end"] > event["start"])]
            captured = {name: set().union(*(e[name] for e in rivals)) for name in ("code", "addr", "info")}
            if self.regs.at(self.k.REG_MSI_CTRL, event["start"]) & 1:
                msis.append((event["start"], self.regs.at(self.k.REG_MSI_DATA, event["start"])))
        log = {"ERR_STATUS": int(valid) | int(overflow) << 1}
        if certain:
            log["ERR_COUNT"] = count
        if captured is not None:
            for name, field in (("ERR_CODE", "code"), ("ERR_ADDR", "addr"), ("ERR_INFO", "info")):
                values = captured[field]
                log[name] = next(iter(values)) if len(values) == 1 else frozenset(values)
        return log, msis

    # restart points
    def restart_problems(self):
        problems = []
        for record in self.tb.model.records.values():
            if record.response is None or record.fate != "serve":
                continue
            own, unsure = self.failures_of(record, record.answered)
            if unsure or not own or not self._alone(record):
                continue
            # A lifetime limit or a refused read cuts the restarts short where no read shows it
            if getattr(record, "lifetime", False) is not False or self.refusals_possible(record):
                continue
            problems += self._check_restarts(record, own)
        return problems

    def _alone(self, record):
        bucket, _ = self._footprint(record)
        for other in self.tb.model.records.values():
            if other is record or other.fate != "serve" or other.accepted is None:
                continue
            end = other.answered if other.answered is not None else float("inf")
            if other.accepted <= record.answered and end >= record.accepted and self._footprint(other)[0] == bucket:
                return False
        return True

    def _check_restarts(self, record, own):
        k = self.k
        request = record.request
        # The locked read of a DELETE is a bucket read, which the restart rules below do not describe
        if record.frame[44:45] == bytes([OP_DELETE]):
            return []
        bucket, entry = self._footprint(record)
        where = f"request {request.request_id} ({'GET' if request.opcode == OP_GET else 'PUT'} key {request.key!r})"

        def mine(tlp):
            if not record.accepted <= tlp.time <= record.answered:
                return False
            if bucket <= tlp.addr < bucket + LINE:
                return True
            return entry is not None and entry.addr <= tlp.addr < entry.addr + entry.lines * LINE

        traffic = [t for t in self.tb.fabric.sent if t.ttype in (MRD, CAS, MWR) and mine(t)]
        reads = [t for t in traffic if t.ttype == MRD]
        base = self.regs.at(k.REG_BACKOFF_BASE, record.accepted)
        budget = self.regs.at(k.REG_ERROR_BUDGET, record.accepted)
        verdict = getattr(record, "verdict", None)
        groups = self.attempts([f for f in own if f.kind != "cas"]) or []
        put = request.opcode != OP_GET
        first = 16 if put else min(entry.lines, 4) * 16 if entry is not None else 0
        problems = []
        for index, group in enumerate(groups):
            failure = group[0]
            seen = max(f.detected for f in group)
            what = f"{where}: after the failed {failure.kind} read {failure.tlp!r} at {failure.detected}"
            locked = failure.kind == "locked"
            # A later chunk or version read that the attempt had queued may still leave after the failure.
            # Skip such reads while no restart can be due yet (the backoff, or under the lock the return of
            # the reads still in flight).
            window = seen + (self._read_latency() if locked else base - DETECT_SLACK)
            after = [t for t in reads if t.time > seen and not (t.time < window and self._continues(t, entry))]
            if verdict == "error" and (index >= budget or locked and self._lease_expired(record, group)):
                if after:
                    problems.append(f"{what} with no error restart left, read {after[0]!r} at {after[0].time}")
                break
            targets = {"cached" if self._cached_read(record, f) else self._restart_target(f, put) for f in group}
            if len(targets) > 1:
                continue
            if not after:
                problems.append(f"{what}, no read followed")
                continue
            following = after[0]
            target = targets.pop()
            if target in ("bucket", "cached"):
                good = following.addr == bucket and following.len_dw == BUCKET_READ_DW
                wanted = f"the bucket read at {bucket:#x}"
            elif target == "locked":
                between = [t for t in traffic if seen < t.time < following.time
                           and (t.ttype == CAS or (t.ttype == MWR and t.addr == entry.addr))]
                good = following.addr == entry.addr and following.len_dw == first and not between
                wanted = (f"the whole locked read at {entry.addr:#x} of {first} DW again, without a CAS or release "
                          f"between ({between[:2]})")
            elif target == "line":
                good = following.addr == entry.addr and following.len_dw == 16
                wanted = f"the first-line read at {entry.addr:#x}"
            else:
                good = following.addr == entry.addr and following.len_dw == first
                wanted = f"the object read at {entry.addr:#x} of {first} DW"
            if not good:
                problems.append(f"{what}, the next read was {following!r} at {following.time}, expected {wanted}")
            elif target not in ("locked", "cached") and following.time < seen + base - DETECT_SLACK:
                problems.append(f"{what}, the restart read left at {following.time}, before the backoff of at "
                                f"least {base} cycles")
        return problems

    def _cached_read(self, record, failure):
        """Whether a failed version read was the re-read of a cached attempt: no object read of the request
        came before it at that address, so its line 0 came from a cache copy. The request then goes on to its
        bucket read at once, without a backoff."""
        if failure.kind != "version":
            return False
        return not any(t.ttype == MRD and t.len_dw > 1 and t.addr == failure.addr
                       and record.accepted <= t.time < failure.sent for t in self.tb.fabric.sent)

    def _read_latency(self):
        fabric = getattr(self.tb.fabric, "cfg", None)
        return fabric.read_latency if fabric is not None else 0

    @staticmethod
    def _continues(tlp, entry):
        """True for a read that only continues an attempt (a later chunk or the version re-read)."""
        if entry is None or not entry.addr <= tlp.addr < entry.addr + entry.lines * LINE:
            return False
        return tlp.addr != entry.addr or tlp.len_dw == 1

    @staticmethod
    def _restart_target(failure, put):
        """Where the attempt restarts after a failed read of this kind."""
        if failure.kind == "locked":
            return "locked"
        if failure.kind == "bucket" or put:
            return "bucket"
        if failure.kind == "line":
            return "line"
        return "object"


def failure_name(code):
    return pkg.load().ERR_CODE_NAMES.get(code, str(code))

