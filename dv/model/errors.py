# Completion errors, error restarts and the error log

import bisect
from dataclasses import dataclass

from dv.common import pkg
from dv.common.frames import OP_GET
from dv.common.tlp import CAS, MRD, MWR

LINE = 64
BUCKET_READ_DW = 16
# The engine may see a completion or a timeout a few cycles after the fabric does
DETECT_SLACK = 4
# A lease this close to its end may or may not have expired when a read fails
LEASE_GUARD = 64
# The engine acts on a timeout up to this many cycles after it expires
TIMEOUT_ACTION = 260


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
                       k.REG_MSI_ADDR_LO: 0, k.REG_MSI_ADDR_HI: 0}
        self.masks = {k.REG_ERROR_BUDGET: 0x7, k.REG_BACKOFF_BASE: 0xFFFF, k.REG_BACKOFF_MAX: 0xF,
                      k.REG_MSI_CTRL: 0x1, k.REG_MSI_ADDR_LO: 0xFFFFFFFC}
        self.writes = {}
        self.reset_times = [0]

    def write(self, time, offset, value):
        self.writes.setdefault(offset, []).append(RegisterWrite(time, offset, value & self.masks.get(offset,
                                                                                                   0xFFFFFFFF)))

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
    """

    def __init__(self, tb):
        self.tb = tb
        self.k = pkg.load()
        self.regs = RegisterMirror()
        self.clears = []
        self.epoch_start = 0
        self.stale_base = 0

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

    def _touches(self, record, failure):
        bucket, entry = self._footprint(record)
        if bucket is None:
            return False
        if failure.kind == "bucket":
            return failure.addr == bucket
        return entry is not None and entry.addr <= failure.addr < entry.addr + entry.lines * LINE

    def _open(self, record, time):
        return (record.fate == "serve" and record.accepted is not None and record.accepted <= time
                and (record.answered is None or record.answered >= time))

    def owners(self, failure):
        return [r for r in self.tb.model.records.values()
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
        """'error', 'recover' or None when either status may follow."""
        own, unsure = self.failures_of(record, now)
        if unsure or not own:
            return None
        if any(f.kind == "cas" for f in own):
            return "error"
        groups = self.attempts(own)
        if groups is None:
            return None
        budget = self.regs.at(self.k.REG_ERROR_BUDGET, record.accepted)
        for index, group in enumerate(groups):
            if index >= budget:
                return "error"
            if any(f.kind == "locked" for f in group):
                expired = self._lease_expired(record, group)
                if expired is None:
                    return None
                if expired:
                    return "error"
        return "recover"

    def busy_after_restart(self, record):
        """True when an error restart on the locked path may have fallen due after the lease expired."""
        own, _ = self.failures_of(record, record.answered)
        lease = self.regs.at(self.k.REG_LEASE, record.accepted)
        for failure in own:
            if failure.kind in ("cas", "locked"):
                continue
            start = self._lease_start(record, failure)
            if start is not None and record.answered >= start + lease - LEASE_GUARD:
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
        for record in self.tb.model.records.values():
            if record.response is None or record.answered is None or record.answered < self.epoch_start:
                continue
            own, unsure = self.failures_of(record, record.answered)
            reads = [f for f in own if f.kind != "cas"]
            if unsure:
                names["STAT_ERR_RECOVERED"] = names["STAT_ERR_FAILED"] = None
                break
            # A request that answers ERROR because of its CAS counts in neither
            if not reads or len(reads) < len(own) and record.response.status == k.ST_ERROR:
                continue
            name = "STAT_ERR_FAILED" if record.response.status == k.ST_ERROR else "STAT_ERR_RECOVERED"
            names[name] += 1
        return names

    # error log and MSI
    def expected_log(self, now):
        """Error log registers and the MSI writes due, from failures and ERR_STATUS clears."""
        events = [(f.detected, 1, f) for f in self.failures(now)]
        events += [(time, 0, value) for time, value in self.clears if time <= now]
        events.sort(key=lambda e: (e[0], e[1]))
        valid = overflow = False
        captured = None
        count = 0
        msis = []
        for time, kind, item in events:
            if kind == 0:
                valid = valid and not item & 1
                overflow = overflow and not item & 2
                continue
            count += 1
            if valid:
                overflow = True
                continue
            valid = True
            captured = item
            if self.regs.at(self.k.REG_MSI_CTRL, time) & 1:
                msis.append((time, self.regs.at(self.k.REG_MSI_DATA, time)))
        log = {"ERR_STATUS": int(valid) | int(overflow) << 1, "ERR_COUNT": count}
        if captured is not None:
            log.update(ERR_CODE=captured.code, ERR_ADDR=captured.addr, ERR_INFO=captured.info)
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
            targets = {self._restart_target(f, put) for f in group}
            if len(targets) > 1:
                continue
            if not after:
                problems.append(f"{what}, no read followed")
                continue
            following = after[0]
            target = targets.pop()
            if target == "bucket":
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
            elif target != "locked" and following.time < seen + base - DETECT_SLACK:
                problems.append(f"{what}, the restart read left at {following.time}, before the backoff of at "
                                f"least {base} cycles")
        return problems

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

