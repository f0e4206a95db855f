# Attempts of each GET from the engine's PCIe traffic

import struct
from dataclasses import dataclass, field
from pathlib import Path

from dv.common.tlp import CAS, MRD, MWR

ADMIT, DONE, SEND, ANSWER = range(4)

# Steps whose shortest latency is measured: admission to bucket read, bucket completion to object read,
# object completion to version read, version completion to response
STEPS = ("admit", "bucket", "object", "version")


@dataclass
class GetTrace:
    """What the engine did for one GET, as far as its TLPs show."""

    record: object
    key: bytes
    bucket: int
    obj: int
    ready: int
    phase: str = "idle"
    attempts: int = 0
    failed: int = 0
    locked: int = 0
    cas: list = field(default_factory=list)
    first_version: int = None
    reread_version: int = None
    released: int = 0
    restarts: int = 0
    swapped: int = 0
    start: int = None
    object_sent: int = None
    skipped_rereads: int = 0
    attempt_start: int = None
    before: tuple = None
    troubled: bool = False
    object_done: int = None
    version_sent: int = None
    certain: bool = True
    restarting: bool = False
    cached: int = 0
    hit: bool = False


# Phases after which the response may be sent; cached_done is a cached attempt whose version read returned
ANSWERABLE = ("passed", "maybe", "released", "cached_done")

# Phases of a restart on the locked path, from its bucket read to its next CAS
RESTART = ("restart_bucket", "restart_line", "restart_read")

# Phases of an optimistic attempt, from its bucket read to its outcome
OPTIMISTIC = ("bucket", "need_object", "object", "need_version", "odd", "version", "passed", "maybe", "failed")

# Phases that end an attempt which may have failed; odd is an object read whose first version was odd,
# after which the engine may fail the attempt without its version re-read
OPEN_OUTCOME = ("maybe", "odd")


class AttemptTracer:
    """Attributes bucket, object and version reads, CAS requests and releases to single GETs.

    A TLP goes to a GET on the key whose bucket or object it addresses and whose previous step completed
    at least the shortest latency of that step before, the oldest such GET first. Each attempt is judged
    from the versions the host returned: the first version in line 0 of the object read and the version
    re-read after it. A response names its GET, so when the GET answered cannot end yet, its attempt,
    re-read or locked path is exchanged with that of another GET on the key that could have sent it.
    Events that still fit no GET are listed in problems and mark the GETs they may concern.

    A trace stays certain only while every TLP given to it had no other GET to go to and no other GET
    open on its bucket or object had become uncertain, and it was never exchanged or troubled. The
    counts of an uncertain trace may hold another GET's attempts, CAS or release, so they are a guess
    and decide nothing.
    """

    def __init__(self, budget, backoff_base, backoff_max):
        self.budget = budget
        self.backoff_base = backoff_base
        self.backoff_max = backoff_max
        self.events = []
        self.traces = []
        self.by_bucket = {}
        self.by_object = {}
        self.owner = {}
        self.cas_old = {}
        self.versions = {}
        self.delivered = {}
        self.grants = {}
        self.problems = []
        self.violations = []
        self.swaps = 0
        self.early_retries = 0
        self.sequence = 0
        self.floors = {step: 1 for step in STEPS}

    # inputs
    def add_get(self, record, key, bucket, obj):
        self.events.append((record.sent, ADMIT, self._next(), (record, key, bucket, obj)))

    def engine_tlp(self, tlp, now):
        if tlp.ttype in (MRD, CAS) or (tlp.ttype == MWR and tlp.len_dw == 1):
            self.events.append((now, SEND, self._next(), tlp))

    def completion(self, request, cpl, now):
        """One completion piece of an engine read or CAS, as the engine took it."""
        if request.ttype == CAS:
            self.cas_old[id(request)] = struct.unpack("<I", cpl.payload[:4])[0] if cpl.payload else None
            self.events.append((now, DONE, self._next(), request))
            return
        if cpl.addr == request.addr and cpl.payload:
            self.versions[id(request)] = struct.unpack("<I", cpl.payload[:4])[0]
        total = self.delivered.get(id(request), 0) + len(cpl.payload)
        self.delivered[id(request)] = total
        if total >= 4 * request.len_dw or cpl.cpl_status:
            self.events.append((now, DONE, self._next(), request))

    def answer(self, record, now):
        self.events.append((now, ANSWER, self._next(), record))

    def _next(self):
        self.sequence += 1
        return self.sequence

    # replay
    def calibrate(self, least=5):
        """Shortest latency of each step, from stretches in which one GET alone is open on its object.

        The engine may always take longer than these, never less, so they only narrow the GETs a TLP can
        belong to. A step with fewer than least samples keeps a floor of one cycle.
        """
        self.events.sort(key=lambda event: (event[0], event[1], event[2]))
        objects = {}
        for now, kind, _, item in self.events:
            if kind == ADMIT:
                record, _, bucket, obj = item
                objects[id(record)] = obj
        bucket_objects = {}
        for now, kind, _, item in self.events:
            if kind == ADMIT:
                bucket_objects.setdefault(item[2], set()).add(item[3])
        samples = {step: [] for step in STEPS}
        state = {}
        for now, kind, _, item in self.events:
            if kind in (ADMIT, ANSWER):
                obj = item[3] if kind == ADMIT else objects.get(id(item))
                entry = state.setdefault(obj, {"open": 0, "last": {}})
                entry["open"] += 1 if kind == ADMIT else -1
                if kind == ADMIT:
                    entry["last"] = {"admit": now} if entry["open"] == 1 else {}
                elif entry["open"] == 0 and "version" in entry["last"]:
                    samples["version"].append(now - entry["last"]["version"])
                continue
            tlp = item
            if tlp.ttype != MRD:
                continue
            if tlp.len_dw == 16 and tlp.addr in bucket_objects:
                objs, step = bucket_objects[tlp.addr], "bucket"
            elif tlp.len_dw == 1:
                objs, step = {tlp.addr}, "version"
            else:
                objs, step = {tlp.addr}, "object"
            for obj in objs:
                entry = state.get(obj)
                if entry is None or entry["open"] != 1:
                    continue
                last = entry["last"]
                if kind == DONE:
                    last[step] = now
                    continue
                previous = {"bucket": "admit", "object": "bucket", "version": "object"}[step]
                if previous in last and (step != "bucket" or "version" not in last):
                    samples[previous].append(now - last[previous])
                last.pop(previous, None)
        for step, values in samples.items():
            if len(values) >= least:
                self.floors[step] = max(1, min(values))
        return samples

    def run(self):
        self.calibrate()
        self.events.sort(key=lambda event: (event[0], event[1], event[2]))
        records = {}
        for now, kind, _, item in self.events:
            if kind == ADMIT:
                record, key, bucket, obj = item
                trace = GetTrace(record, key, bucket, obj, ready=now)
                self.traces.append(trace)
                records[id(record)] = trace
                self.by_bucket.setdefault(bucket, []).append(trace)
                self.by_object.setdefault(obj, []).append(trace)
            elif kind == SEND:
                self._send(item, now)
            elif kind == DONE:
                self._done(item, now)
            else:
                trace = records.get(id(item))
                if trace is not None:
                    self._answer(trace, now)
        for trace in self.traces:
            if trace.phase != "answered":
                self._trouble([trace], f"request {trace.record.request.request_id}: trace ends in phase {trace.phase}")
        return self.traces

    def _trouble(self, traces, text):
        """Note an event that fits no GET; every GET open on the key may have been attributed wrongly."""
        self.problems.append(text)
        for trace in traces:
            trace.troubled = True
            trace.certain = False

    def _open(self, traces):
        return [t for t in traces if t.phase != "answered"]

    def _pick(self, candidates):
        return min(candidates, key=lambda t: (t.ready, t.record.sent)) if candidates else None

    def _attribute(self, trace, pool, traces):
        """Mark the GETs a TLP could have gone to as uncertain when there was more than one, and the
        chosen one when an uncertain GET open on the key might have sent it instead."""
        if trace is None:
            return
        pool = {id(t): t for t in pool}
        if len(pool) > 1:
            for each in pool.values():
                each.certain = False
        if any(not t.certain for t in traces if t is not trace):
            trace.certain = False

    def _failed(self, trace):
        """Failed attempts, counting an open outcome as failed, as a retry or CAS after it shows."""
        return trace.failed + (trace.phase in OPEN_OUTCOME)

    def _close_attempt(self, trace):
        if trace.phase in OPEN_OUTCOME:
            trace.failed += 1
        if trace.phase == "odd":
            trace.skipped_rereads += 1

    def _backoff(self, failed):
        return self.backoff_base << min(max(failed, 1) - 1, self.backoff_max)

    def _send(self, tlp, now):
        if tlp.ttype == MRD and tlp.len_dw == 16 and tlp.addr in self.by_bucket and tlp.addr not in self.by_object:
            self._bucket_read(tlp, now)
        elif tlp.addr in self.by_object:
            traces = self._open(self.by_object[tlp.addr])
            if tlp.ttype == CAS:
                self._cas(tlp, traces, now)
            elif tlp.ttype == MWR:
                pool = [t for t in traces if t.phase == "locked_read_done" and t.ready < now]
                trace = self._pick(pool)
                self._attribute(trace, pool, traces)
                if trace is None:
                    self._trouble([t for t in traces if t.locked], f"{now}: release {tlp!r} matches no GET "
                                                                   f"holding the lock")
                    return
                trace.phase = "released"
                trace.released += 1
                trace.ready = now
                self.grants[tlp.addr][-1][1] = now
            elif tlp.len_dw == 1:
                floor = self.floors["object"]
                waiting = [t for t in traces if t.phase == "need_version" and now >= t.ready + floor]
                odd = [t for t in traces if t.phase == "odd" and now >= t.ready + floor]

                # A GET that has sent nothing yet may begin with the version read of a cached attempt
                cached = [t for t in traces if t.phase == "idle" and not t.cached]
                trace = self._pick(waiting) or self._pick(odd) or self._pick(cached)
                self._attribute(trace, waiting + odd + cached, traces)
                if trace is None:
                    self._trouble([t for t in traces if t.phase in ("object", "need_version", "odd", "version")],
                                  f"{now}: version read {tlp!r} matches no GET")
                    return
                if trace.phase == "idle":
                    trace.cached += 1
                    trace.phase = "cached"
                else:
                    trace.phase = "version"
                trace.version_sent = now
                self.owner[id(tlp)] = trace
            else:
                candidates = [t for t in traces if (t.phase == "need_object" and now >= t.ready + self.floors["bucket"])
                              or (t.phase == "granted" and t.ready < now)
                              or (t.phase == "restart_line" and now >= t.ready + self.floors["bucket"])]
                trace = self._pick(candidates)
                self._attribute(trace, candidates, traces)
                if trace is None:
                    self._trouble([t for t in traces if t.phase in ("bucket", "need_object", "object", "granted")
                                   + RESTART], f"{now}: object read {tlp!r} matches no GET")
                    return
                trace.phase = {"granted": "locked_read", "restart_line": "restart_read"}.get(trace.phase, "object")
                trace.object_sent = now
                self.owner[id(tlp)] = trace

    def _bucket_read(self, tlp, now):
        candidates = []
        early = []
        restarts = []
        for trace in self._open(self.by_bucket[tlp.addr]):
            if trace.phase == "idle" and now >= trace.ready + self.floors["admit"]:
                candidates.append(trace)
            elif trace.phase == "cached_done" and trace.ready < now:
                # A stale cached attempt goes on to its bucket read at once, and fails no attempt
                candidates.append(trace)
            elif trace.phase == "released" and trace.ready < now:
                restarts.append(trace)
            elif trace.phase in ("failed",) + OPEN_OUTCOME and self._failed(trace) < self.budget \
                    and trace.ready < now:
                if now >= trace.ready + self.floors["object"] + self._backoff(self._failed(trace)):
                    candidates.append(trace)
                else:
                    early.append(trace)
        trace = self._pick(candidates)
        if trace is None and early:
            trace = min(early, key=lambda t: (self._failed(t), t.ready, t.record.sent))
            self.early_retries += 1
        if trace is None:
            # A failed check under the lock restarts at the bucket read, which is rare
            trace = self._pick(restarts)
        self._attribute(trace, candidates + early + restarts, self._open(self.by_bucket[tlp.addr]))
        if trace is None:
            self._trouble([t for t in self._open(self.by_bucket[tlp.addr])
                           if t.phase in ("idle", "released", "failed") + OPEN_OUTCOME],
                          f"{now}: bucket read {tlp!r} matches no GET")
            return
        before_phase, before_ready = trace.phase, trace.ready
        if trace.phase == "released":
            # A restart stays on the locked path: it reads the bucket and line 0, then sends its next CAS
            # without a version re-read, and neither fails an attempt nor enters the locked path again
            trace.restarts += 1
            trace.phase = "restart_bucket"
            self.owner[id(tlp)] = trace
            return
        self._close_attempt(trace)
        trace.attempts += 1
        if trace.start is None:
            trace.start = now
        trace.before = (before_phase, before_ready, trace.failed)
        trace.attempt_start = now
        trace.phase = "bucket"
        self.owner[id(tlp)] = trace

    def _cas(self, tlp, traces, now):
        compare = struct.unpack("<I", tlp.payload[:4])[0]
        retry = [t for t in traces if t.phase == "cas_failed" and t.ready < now]
        entry = [t for t in traces if t.phase in ("failed",) + OPEN_OUTCOME and t.ready < now]
        due = [t for t in entry if self._failed(t) >= self.budget]
        restart = [t for t in traces if t.phase == "restart_read_done" and t.ready < now]
        trace = self._pick(retry) or self._pick(restart) or self._pick(due) or self._pick(entry)
        self._attribute(trace, retry + restart + entry, traces)
        if trace is None:
            self._trouble([t for t in traces if t.phase in ("failed", "cas", "cas_failed") + OPEN_OUTCOME + RESTART],
                          f"{now}: CAS {tlp!r} matches no GET")
            return
        if trace.phase in ("failed",) + OPEN_OUTCOME:
            trace.locked += 1
        self._close_attempt(trace)
        if trace.phase == "cas_failed":
            _, previous = trace.cas[-1]
            wanted = previous if previous % 2 == 0 else (previous + 1) & 0xFFFFFFFF
            if compare != wanted:
                self.violations.append(f"{now}: request {trace.record.request.request_id} retried its CAS with "
                                     f"{compare:#x} after reading {previous:#x}, expected {wanted:#x}")
        trace.cas.append((compare, None))
        trace.phase = "cas"
        self.owner[id(tlp)] = trace

    def _done(self, request, now):
        trace = self.owner.pop(id(request), None)
        if trace is None:
            return
        trace.ready = now
        if trace.phase == "bucket":
            trace.phase = "need_object"
        elif trace.phase == "restart_bucket":
            trace.phase = "restart_line"
        elif trace.phase == "restart_read":
            trace.phase = "restart_read_done"
        elif trace.phase == "object":
            trace.first_version = self.versions.get(id(request))
            trace.object_done = now
            odd = trace.first_version is None or trace.first_version % 2
            trace.phase = "odd" if odd else "need_version"
        elif trace.phase == "cached":
            trace.reread_version = self.versions.get(id(request))
            trace.phase = "cached_done"
        elif trace.phase == "version":
            trace.reread_version = self.versions.get(id(request))
            trace.phase = self._judge(trace)
            trace.failed += trace.phase == "failed"
        elif trace.phase == "cas":
            old = self.cas_old.get(id(request))
            compare, _ = trace.cas[-1]
            trace.cas[-1] = (compare, old)
            trace.phase = "granted" if old == compare else "cas_failed"
            if old == compare:
                self.grants.setdefault(trace.obj, []).append([compare, None])
        elif trace.phase == "locked_read":
            trace.phase = "locked_read_done"

    def _judge(self, trace):
        first, second = trace.first_version, trace.reread_version
        if first is not None and first == second and first % 2 == 0:
            return "passed"
        if self._under_own_lock(trace, first, second):
            return "maybe"
        return "failed"

    def _swap_rereads(self, trace, other):
        """Pair the version re-reads of two GETs the other way round, when each re-read was sent after the
        other GET's object read completed. The engine need not send re-reads in completion order."""
        if trace.phase not in ("version", "passed", "maybe", "failed") or other.phase not in ("passed", "maybe"):
            return False
        if trace.locked or other.locked or trace.before is None or other.before is None:
            return False
        if None in (trace.object_done, other.object_done, trace.version_sent, other.version_sent):
            return False
        floor = self.floors["object"]
        if trace.version_sent < other.object_done + floor or other.version_sent < trace.object_done + floor:
            return False
        pending = trace.phase == "version"
        for name in ("version_sent", "reread_version", "ready"):
            a, b = getattr(trace, name), getattr(other, name)
            setattr(trace, name, b)
            setattr(other, name, a)
        trace.phase = self._judge(trace)
        other.phase = "version" if pending else self._judge(other)
        for each in (trace, other):
            each.failed = each.before[2] + (each.phase == "failed")
            each.certain = False
        if pending:
            for tag, owner in list(self.owner.items()):
                if owner is trace:
                    self.owner[tag] = other
        return True

    def _under_own_lock(self, trace, first, second):
        """An attempt whose first version was sampled before the release of the engine's own read-only
        lock may treat v, v+1 and v+2 as unchanged, so its outcome is open."""
        if first is None or second is None:
            return False
        for version, released in self.grants.get(trace.obj, []):
            allowed = {version, (version + 1) & 0xFFFFFFFF, (version + 2) & 0xFFFFFFFF}
            if first in allowed and second in allowed and (released is None or trace.object_sent < released):
                return True
        return False

    def _eligible(self, trace, start):
        """Whether the GET could have begun an attempt at this cycle, from its state before its attempt."""
        if trace.before is None:
            return trace.phase == "idle" and start >= trace.ready + self.floors["admit"]
        phase, ready, failed = trace.before
        if phase == "idle":
            return start >= ready + self.floors["admit"]
        if phase == "released":
            return start > ready
        return failed < self.budget and start > ready

    def _take_attempt(self, trace, other):
        """Give trace the current optimistic attempt of other, and other that of trace, when each could
        have begun the other's attempt."""
        if trace.locked or other.locked or other.phase not in ("passed", "maybe"):
            return False
        if trace.phase == "idle":
            if not (other.attempt_start >= trace.ready + self.floors["admit"] and other.before is not None):
                return False
            phase, ready, failed = other.before
            trace.before, trace.attempt_start = ("idle", trace.ready, 0), other.attempt_start
            trace.phase, trace.ready = other.phase, other.ready
            trace.first_version, trace.reread_version = other.first_version, other.reread_version
            trace.object_sent, trace.object_done = other.object_sent, other.object_done
            trace.version_sent = other.version_sent
            trace.attempts += 1
            trace.start = trace.attempt_start
            trace.certain = other.certain = False
            other.attempts -= 1
            other.phase = "failed" if phase in OPEN_OUTCOME else phase
            other.ready, other.failed = ready, failed
            other.before, other.attempt_start = None, None
            if phase == "idle":
                other.start = None
            return True
        if trace.phase not in OPTIMISTIC or trace.before is None:
            return False
        mine, theirs = trace.attempt_start, other.attempt_start
        trace.attempt_start, other.attempt_start = theirs, mine
        if not (self._eligible(trace, theirs) and self._eligible(other, mine)):
            trace.attempt_start, other.attempt_start = mine, theirs
            return False
        for name in ("phase", "ready", "first_version", "reread_version", "object_sent", "object_done",
                     "version_sent"):
            a, b = getattr(trace, name), getattr(other, name)
            setattr(trace, name, b)
            setattr(other, name, a)
        for each in (trace, other):
            each.failed = each.before[2] + (each.phase == "failed")
            each.certain = False
        for tag, owner in list(self.owner.items()):
            if owner is trace:
                self.owner[tag] = other
            elif owner is other:
                self.owner[tag] = trace
        return True

    def _answerable(self, trace, now):
        if trace.phase == "released":
            return True
        if trace.phase == "cached_done":
            return True
        return trace.phase in ("passed", "maybe") and now >= trace.ready + self.floors["version"]

    def _take_locked(self, trace, other):
        """Give trace the locked path of other when trace had ended its optimistic attempts."""
        if other.phase != "released" or trace.locked or trace.phase not in ("failed",) + OPEN_OUTCOME:
            return False
        if self._failed(trace) < self.budget or other.before is None:
            return False
        mine = (trace.phase, trace.ready)
        for name in ("phase", "ready", "locked", "cas", "released", "restarts"):
            a, b = getattr(trace, name), getattr(other, name)
            setattr(trace, name, b)
            setattr(other, name, a)
        trace.failed = self.budget
        trace.certain = other.certain = False
        other.phase, other.ready = mine
        other.failed = other.before[2] + (other.phase == "failed")
        if other.phase in OPEN_OUTCOME:
            other.phase = "failed"
            other.failed = self.budget
        return True

    def _answer(self, trace, now):
        if not self._answerable(trace, now):
            for other in [t for t in self._open(self.by_object[trace.obj]) if t is not trace and t.phase == "released"]:
                if self._take_locked(trace, other):
                    self.swaps += 1
                    break
        if not self._answerable(trace, now):
            others = [t for t in self._open(self.by_object[trace.obj]) if t is not trace and self._answerable(t, now)]
            for other in sorted(others, key=lambda t: -t.ready):
                if self._swap_rereads(trace, other):
                    if self._answerable(trace, now):
                        trace.swapped += 1
                        other.swapped += 1
                        self.swaps += 1
                        break
                    self._swap_rereads(other, trace) if other.phase != "version" else None
        if not self._answerable(trace, now):
            others = [t for t in self._open(self.by_object[trace.obj]) if t is not trace and self._answerable(t, now)]
            for other in sorted(others, key=lambda t: -t.ready):
                if self._take_attempt(trace, other):
                    trace.swapped += 1
                    other.swapped += 1
                    self.swaps += 1
                    break
        if not self._answerable(trace, now):
            others = [t for t in self._open(self.by_object[trace.obj]) if t is not trace and self._answerable(t, now)]
            for other in sorted(others, key=lambda t: t.record.sent):
                starts = [s for s in (trace.start, other.start) if s is not None]
                if not starts or max(trace.record.sent, other.record.sent) < min(starts):
                    self._exchange(trace, other)
                    self.swaps += 1
                    break
        if not self._answerable(trace, now):
            self._trouble([trace] + [t for t in self._open(self.by_object[trace.obj]) if t.phase in ANSWERABLE],
                          f"{now}: request {trace.record.request.request_id} answered in phase {trace.phase}")
        trace.hit = trace.phase == "cached_done"
        trace.phase = "answered"

    def _exchange(self, first, second):
        """Swap everything the PCIe stream showed between two GETs."""
        names = ("ready", "phase", "attempts", "failed", "locked", "cas", "first_version", "reread_version",
                 "released", "restarts", "start", "object_sent", "skipped_rereads", "attempt_start", "before",
                 "object_done", "version_sent")
        for name in names:
            a, b = getattr(first, name), getattr(second, name)
            setattr(first, name, b)
            setattr(second, name, a)
        for tag, owner in list(self.owner.items()):
            if owner is first:
                self.owner[tag] = second
            elif owner is second:
                self.owner[tag] = first
        first.swapped += 1
        second.swapped += 1
        first.certain = second.certain = False


def odd_intervals(history):
    """Cycles [locked, released] over which an object's version was odd, from its memory history."""
    intervals = []
    opened = None
    for time, state in zip(history.times, history.states):
        odd = struct.unpack("<I", state[:4])[0] % 2
        if odd and opened is None:
            opened = time
        elif not odd and opened is not None:
            intervals.append((opened, time))
            opened = None
    if opened is not None:
        intervals.append((opened, None))
    return intervals


def failure_bound(intervals, start, end, gap, first=0):
    """Most failed attempts a GET open over [start, end] can have had.

    An attempt fails only when its object read sees an odd version, or the version changes between its
    object read and its re-read, so its sampling window meets an odd interval. The first window of a
    GET opens at least first cycles after it arrives, and each later one at least gap cycles after the
    previous one closed. Windows are placed greedily at the earliest odd cycle they can meet, which
    gives the largest count.
    """
    count = 0
    earliest = start + first
    for opened, closed in sorted(intervals, key=lambda interval: interval[0]):
        if closed is None:
            if opened <= end:
                return None
            continue
        hit = max(earliest, opened)
        while hit <= min(closed, end):
            count += 1
            earliest = hit + gap
            hit = earliest
    return count


@dataclass
class ContextRecord:
    """One request as the context checker saw it when its context was freed."""

    cycle: int
    ctx: int
    request: int
    put: int
    status: int
    failed: int
    locked: int
    restarts: int


def read_context_records(path):
    """Records of the context checker by request ID, and the IDs that have more than one record."""
    records = {}
    repeated = []
    for number, line in enumerate(Path(path).read_text().splitlines(), 1):
        fields = line.split()
        if len(fields) != 8 or not all(field.isdigit() for field in fields):
            raise ValueError(f"{path}:{number}: cannot parse context record '{line}'")
        record = ContextRecord(*(int(field) for field in fields))
        if record.request in records:
            repeated.append(record.request)
        records[record.request] = record
    return records, repeated


def locked_sessions(sent, objects):
    """Locked sessions of the engine on each object, from the first CAS after the previous release to
    the next release, and the objects whose last CAS has no release."""
    sessions = {obj: [] for obj in objects}
    first = {}
    for tlp in sent:
        if tlp.addr not in sessions:
            continue
        if tlp.ttype == CAS:
            first.setdefault(tlp.addr, tlp.time)
        elif tlp.ttype == MWR and tlp.len_dw == 1 and not tlp.ro:
            sessions[tlp.addr].append((first.pop(tlp.addr, None), tlp.time))
    return sessions, sorted(first)


def match_sessions(sessions, owners):
    """Give each locked session of one object its own owner, open from before the first CAS until after
    the release. owners are (request, accepted, answered). Sessions are taken in time order and each
    goes to the eligible owner that answers first, which finds a full matching when one exists,
    because the sessions of one owner form a run. Returns the sessions and owners left over."""
    free = sorted(owners, key=lambda owner: owner[2])
    left = []
    for start, end in sorted(sessions, key=lambda session: session[1]):
        owner = next((o for o in free if start is not None and o[1] <= start and end <= o[2]), None)
        if owner is None:
            left.append((start, end))
        else:
            free.remove(owner)
    return left, free


@dataclass
class Judgement:
    """Each GET checked by the port-level evidence and by the context checker's records."""

    bounded: int = 0
    attributed: int = 0
    checker_only: int = 0
    over: list = field(default_factory=list)
    disagree: list = field(default_factory=list)
    missing: list = field(default_factory=list)
    guessed_over: int = 0


def judge_gets(traces, records, bounds, budget):
    """Check every GET on both sources of evidence.

    bounds holds, per request, the most failed attempts the odd intervals of its object allow, or
    None. A bound below the budget decides both counts at the ports, because such a GET can never
    reach the locked path. Otherwise a certain trace decides them, and the GETs left are decided by
    the checker's record alone. A GET fails when either source shows more than budget failed attempts
    or more than one locked-path entry, or when the sources disagree: a record beyond its bound, a
    certain trace that differs from the record, or a record whose locked path does not follow exactly
    budget failed attempts.
    """
    verdict = Judgement()
    for trace in traces:
        request = trace.record.request.request_id
        record = records.get(request)
        if record is None:
            verdict.missing.append(request)
            continue
        bound = bounds.get(request)
        if record.failed > budget or record.locked > 1:
            verdict.over.append((request, "checker", record.failed, record.locked))
        if (record.locked == 1) != (record.failed == budget):
            verdict.disagree.append((request, "locked path after other than the budget", record.failed,
                                     record.locked))
        if bound is not None and record.failed > bound:
            verdict.disagree.append((request, f"checker beyond the bound {bound}", record.failed, record.locked))
        if trace.certain:
            if trace.failed > budget or trace.locked > 1:
                verdict.over.append((request, "attribution", trace.failed, trace.locked))
            if (trace.failed, trace.locked) != (record.failed, record.locked):
                verdict.disagree.append((request, f"attribution {trace.failed} and {trace.locked}",
                                         record.failed, record.locked))
        elif trace.failed > budget or trace.locked > 1:
            verdict.guessed_over += 1
        if bound is not None and bound < budget:
            verdict.bounded += 1
            if record.locked:
                verdict.disagree.append((request, f"locked path within the bound {bound}", record.failed,
                                         record.locked))
        elif trace.certain:
            verdict.attributed += 1
        else:
            verdict.checker_only += 1
    return verdict
