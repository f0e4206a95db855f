"""Transaction-level model of the context table sequencer."""

from dataclasses import dataclass, field

NUM_CTX = 128
CONFLICT_MASK = 0xFF
STAMP_MASK = 0xFFFF_FFFF

# Read kinds
RD_BUCKET, RD_OBJECT, RD_VERSION, RD_LINE0 = range(4)
RD_NAMES = ["BUCKET", "OBJECT", "VERSION", "LINE0"]

# Verdicts
(VD_CANDIDATE, VD_NOT_FOUND, VD_OBJECT_OK, VD_HIT, VD_RETRY, VD_FALLBACK,
 VD_CHECK_OK, VD_CHECK_FAIL, VD_TOO_LARGE, VD_ERROR, VD_BUSY, VD_MISMATCH) = range(12)

# Lock commands and events
LK_ACQUIRE, LK_RELEASE, LK_RESTART, LK_FINISH = range(4)
LE_GRANTED, LE_RELEASED, LE_BUSY, LE_ERROR, LE_EXPIRED, LE_CHANGED = range(6)

# Response status
(ST_OK, ST_NOT_FOUND, ST_BUSY, ST_ERROR, ST_TOO_LARGE, ST_UNSUPPORTED,
 ST_BAD_TABLE, ST_MISMATCH) = range(8)

# Event sources of the pipeline
SRC_ADMIT, SRC_VERDICT, SRC_LOCK, SRC_DONE, SRC_EXPIRY, SRC_WAKE, SRC_SHARE = range(7)
SRC_NAMES = ["ADMIT", "VERDICT", "LOCK", "DONE", "EXPIRY", "WAKE", "SHARE"]

# Statistics bits
STAT_RESP = {ST_OK: 17, ST_NOT_FOUND: 18, ST_BUSY: 19, ST_ERROR: 20,
             ST_TOO_LARGE: 21, ST_UNSUPPORTED: 22, ST_BAD_TABLE: 23, ST_MISMATCH: 42}
STAT_LOCKED_PATH = 26
STAT_CONFLICT_WAIT = 35
STAT_LIFETIME_EXPIRED = 39

# Retry budget the bench configures, its reset value
RETRY_BUDGET = 4

# Error log code of an answer at the lifetime limit
ERR_LIFETIME = 7

# Jitter source of the unit
LFSR_TAPS = 0x80200003
LFSR_SEED = 0x1D872B41
SPAN_BITS = 22


class Lfsr:
    """Right-shifting Galois LFSR, stepped once per backoff."""

    def __init__(self):
        self.value = LFSR_SEED

    def step(self):
        low = self.value & 1
        self.value >>= 1
        if low:
            self.value ^= LFSR_TAPS


def backoff_delay(attempt, base, max_shift, lfsr_value):
    """Delay of the contract: span + (random AND (span - 1))."""
    attempt = attempt if attempt else 1
    shift = min(attempt - 1, max_shift)
    span = (base << shift) & ((1 << SPAN_BITS) - 1)
    jitter = 0 if span == 0 else (lfsr_value & (span - 1))
    return span + jitter


@dataclass
class Batch:
    """Place of a key in its multi-GET batch; group is the first index with its bucket."""
    last: bool
    index: int
    group: int
    multi: bool = True


@dataclass
class Request:
    is_put: bool
    table: int
    hash: int
    new_lines: int
    status: int
    is_delete: bool = False
    conditional: bool = False
    expected: int = 0
    batch: Batch = None
    # GEOMETRY of a batch key's descriptor snapshot, the table's live one when None
    geom: int = None

    @property
    def writes(self):
        """PUT or DELETE: owns its entry and writes the object under its lock."""
        return self.is_put or self.is_delete


@dataclass
class Context:
    req: Request = None
    geom: int = 0
    phase: str = "IDLE"
    writer: bool = False
    owner: bool = False
    lock_path: bool = False
    held: bool = False
    fresh: bool = False
    final_status: int = ST_OK
    line_addr: int = 0
    lines: int = 0
    version: int = 0
    value_len: int = 0
    deadline: int = 0
    candidate: bool = False
    release: dict = None
    expired: bool = False
    charge: bool = False
    attempt: int = 0


@dataclass
class Entry:
    owner: int = None
    owner_hash: int = 0
    handoff: bool = False
    chain: list = field(default_factory=list)

    @property
    def busy(self):
        return self.owner is not None or self.handoff


@dataclass
class Outcome:
    """Everything the unit emits for one decided event."""
    rd: dict = None
    lock: dict = None
    resp: dict = None
    wake: int = None
    free: bool = False
    backoff: int = None
    stats: set = field(default_factory=set)
    lifetime: bool = False
    err: dict = None
    share: list = field(default_factory=list)
    replays: list = field(default_factory=list)
    copy: dict = None
    fill: dict = None


class SeqModel:
    """Sequencer rules: GET, PUT and locked flows, conflict chains, backoff."""

    def __init__(self, bases, geoms, backoff_base, backoff_max):
        self.bases = bases
        self.geoms = geoms
        self.backoff_base = backoff_base
        self.backoff_max = backoff_max
        self.retry_budget = RETRY_BUDGET
        # Stamp of the cycle in which the unit compares the deadline, set by the bench
        self.now = 0
        self.reset()

    def reset(self):
        self.ctx = [Context() for _ in range(NUM_CTX)]
        self.entries = [Entry() for _ in range(CONFLICT_MASK + 1)]
        self.lfsr = Lfsr()

    def admit(self, ctx, req, deadline=0):
        """Admit a request with the geometry of all its bucket reads.

        A batch key keeps its snapshot's geometry, any other request its table's live one.
        """
        snapshot = req.batch is not None and req.batch.multi and req.geom is not None
        geom = req.geom if snapshot else self.geoms[req.table]
        self.ctx[ctx] = Context(req=req, geom=geom, deadline=deadline & STAMP_MASK)

    def late(self, ctx):
        """Past the deadline: deadline - now is negative in 32 bits."""
        return bool(((self.ctx[ctx].deadline - self.now) & STAMP_MASK) >> 31)

    def entry_of(self, ctx):
        return self.entries[self.ctx[ctx].req.hash & CONFLICT_MASK]

    def bucket_addr(self, state):
        """Live base of the table plus the bucket index under the admission's geometry."""
        req = state.req
        geom = min(state.geom, 24)
        index = req.hash & ((1 << geom) - 1)
        return (self.bases[req.table] & ~0x3F) + (index << 6)

    # Command builders
    def _read(self, out, ctx, kind, locked=False, cached=False):
        state = self.ctx[ctx]
        req = state.req
        fresh = False
        charge = False
        if kind == RD_BUCKET:
            fresh = state.fresh
            charge = state.charge
            state.fresh = False
            state.charge = False
            addr = self.bucket_addr(state)
            state.phase = "CHECK" if locked else "BUCKET"
        else:
            addr = state.line_addr << 6
            state.phase = {RD_OBJECT: "OBJECT", RD_VERSION: "VERSION",
                           RD_LINE0: "LINE0"}[kind]
            if locked:
                state.phase = "CHECK"
        out.rd = dict(ctx=ctx, kind=kind, table=req.table, addr=addr,
                      lines=state.lines if kind == RD_OBJECT else 1,
                      fresh=fresh, locked=locked, is_put=req.writes,
                      new_lines=req.new_lines, charge=charge, cached=cached)

    def _lock(self, out, ctx, op, lines=0, slot=None):
        """Lock command; slot names the bucket slot of a DELETE's writes."""
        state = self.ctx[ctx]
        out.lock = dict(ctx=ctx, op=op, is_put=state.req.writes,
                        table=state.req.table, line_addr=state.line_addr,
                        lines=lines, version=state.version, deadline=state.deadline,
                        conditional=state.req.conditional, delete_writes=slot is not None)
        if slot is not None:
            out.lock.update(bucket_line=self.bucket_addr(state) >> 6, slot=slot)

    def _respond(self, out, ctx, status, value_len=0, version=0):
        out.resp = dict(ctx=ctx, status=status, value_len=value_len,
                        version=version & 0xFFFFFFFF)
        out.stats.add(STAT_RESP[status])
        self.ctx[ctx].phase = "RESPOND"

    def _acquire(self, out, ctx):
        state = self.ctx[ctx]
        state.lock_path = True
        state.phase = "ACQUIRE"
        self._lock(out, ctx, LK_ACQUIRE, lines=state.lines)

    def _append(self, out, ctx):
        self.entry_of(ctx).chain.append(ctx)
        self.ctx[ctx].phase = "WAIT"
        out.stats.add(STAT_CONFLICT_WAIT)

    def _own(self, ctx):
        entry = self.entry_of(ctx)
        assert entry.owner is None, "model: entry already owned"
        entry.owner = ctx
        entry.owner_hash = self.ctx[ctx].req.hash
        entry.handoff = False
        self.ctx[ctx].owner = True

    def _end_owner(self, out, ctx, released_version=None):
        """Hand the entry on, with the version of a final release for a woken locked GET."""
        state = self.ctx[ctx]
        if not state.owner:
            return
        entry = self.entry_of(ctx)
        state.owner = False
        entry.owner = None
        entry.handoff = bool(entry.chain)
        if entry.chain:
            out.wake = entry.chain[0]
            release = None
            if released_version is not None:
                release = dict(line_addr=state.line_addr, version=released_version & 0xFFFFFFFF,
                               deleted=state.req.is_delete)
            self.ctx[out.wake].release = release

    def _exit(self, out, ctx, status, version=0):
        """Final answer that needs no lock, or a release first if one is held."""
        state = self.ctx[ctx]
        if state.held:
            state.final_status = status
            state.phase = "RELEASE"
            self._lock(out, ctx, LK_RELEASE, lines=0)
            return
        if state.lock_path:
            self._lock(out, ctx, LK_FINISH)
        self._respond(out, ctx, status, version=version)
        self._end_owner(out, ctx)

    def lifetime_end(self, source, ctx, payload):
        """Every step after admission ends a late request, except LE_ERROR and the end of a final release
        decided before the deadline, which answers the status it reached."""
        if source == SRC_LOCK:
            evt = payload["evt"]
            if evt == LE_RELEASED and self.ctx[ctx].phase == "RELEASE":
                return self.ctx[ctx].expired
            return evt == LE_EXPIRED or (self.late(ctx) and evt != LE_ERROR)
        return source in (SRC_VERDICT, SRC_EXPIRY, SRC_WAKE) and self.late(ctx)

    def _lifetime(self, out, ctx, source, payload):
        """Answer ERROR at the lifetime limit, after releasing a held lock."""
        state = self.ctx[ctx]
        out.lifetime = True
        if source == SRC_WAKE:
            entry = self.entry_of(ctx)
            assert entry.chain and entry.chain[0] == ctx, f"model: wake of ctx {ctx} not at head"
            entry.chain.pop(0)
            if entry.chain:
                out.wake = entry.chain[0]
                self.ctx[out.wake].release = state.release
            else:
                entry.handoff = False
        if source == SRC_LOCK:
            evt = payload["evt"]
            held = evt == LE_GRANTED
            owned = (evt == LE_RELEASED and state.phase == "RESTART") or evt == LE_CHANGED
        else:
            held = state.held
            owned = state.lock_path and not state.held
        state.held = held
        if held:
            state.final_status = ST_ERROR
            state.expired = True
            state.phase = "RELEASE"
            self._lock(out, ctx, LK_RELEASE, lines=0)
            return
        if owned:
            self._lock(out, ctx, LK_FINISH)
        self._respond(out, ctx, ST_ERROR)
        out.stats.add(STAT_LIFETIME_EXPIRED)
        out.err = dict(code=ERR_LIFETIME, addr=state.line_addr << 6 if state.candidate else 0, info=0)
        released = None
        if source == SRC_LOCK and payload["evt"] == LE_RELEASED:
            released = payload["version"]
        self._end_owner(out, ctx, released)

    # Event handlers
    def process(self, source, ctx, payload=None):
        out = Outcome()
        state = self.ctx[ctx]
        if self.lifetime_end(source, ctx, payload):
            self._lifetime(out, ctx, source, payload)
            return out
        if source == SRC_ADMIT:
            self._on_admit(out, ctx)
        elif source == SRC_VERDICT:
            self._on_verdict(out, ctx, payload)
        elif source == SRC_LOCK:
            self._on_lock(out, ctx, payload)
        elif source == SRC_DONE:
            assert state.phase == "RESPOND", f"model: done for ctx {ctx} in {state.phase}"
            out.free = True
            self.ctx[ctx] = Context()
        elif source == SRC_EXPIRY:
            assert state.phase == "BACKOFF"
            self._read(out, ctx, RD_BUCKET)
        elif source == SRC_WAKE:
            self._on_wake(out, ctx)
        return out

    def _on_admit(self, out, ctx):
        state = self.ctx[ctx]
        req = state.req
        state.writer = req.writes
        state.fresh = True
        entry = self.entry_of(ctx)
        if req.status != ST_OK:
            self._respond(out, ctx, req.status)
        elif req.writes:
            if entry.busy:
                self._append(out, ctx)
            else:
                self._own(ctx)
                self._read(out, ctx, RD_BUCKET)
        elif entry.busy and entry.owner_hash == req.hash:
            self._append(out, ctx)
        else:
            self._read(out, ctx, RD_BUCKET)

    def _on_verdict(self, out, ctx, v):
        state = self.ctx[ctx]
        kind = v["verdict"]
        if kind == VD_CANDIDATE:
            state.candidate = True
            state.line_addr = v["line_addr"]
            state.lines = v["lines"]
            self._read(out, ctx, RD_LINE0 if state.writer else RD_OBJECT)
        elif kind == VD_NOT_FOUND:
            self._exit(out, ctx, ST_NOT_FOUND)
        elif kind == VD_MISMATCH:
            self._exit(out, ctx, ST_MISMATCH, v["version"])
        elif kind == VD_OBJECT_OK:
            state.version = v["version"]
            state.value_len = v["value_len"]
            state.attempt = v["attempt"]
            if state.phase == "LINE0":
                self._acquire(out, ctx)
            else:
                self._read(out, ctx, RD_VERSION)
        elif kind == VD_HIT:
            self._respond(out, ctx, ST_OK, v["value_len"], v["version"])
        elif kind == VD_RETRY:
            out.backoff = backoff_delay(v["attempt"], self.backoff_base,
                                        self.backoff_max, self.lfsr.value)
            self.lfsr.step()
            state.phase = "BACKOFF"
        elif kind == VD_FALLBACK:
            out.stats.add(STAT_LOCKED_PATH)
            state.candidate = True
            state.line_addr = v["line_addr"]
            state.lines = v["lines"]
            state.version = v["version"]
            state.writer = True
            if self.entry_of(ctx).busy:
                self._append(out, ctx)
            else:
                self._own(ctx)
                self._acquire(out, ctx)
        elif kind == VD_CHECK_OK:
            state.value_len = v["value_len"]
            state.final_status = ST_OK
            state.phase = "RELEASE"
            self._lock(out, ctx, LK_RELEASE,
                       lines=state.req.new_lines if state.req.writes else 0,
                       slot=v["slot"] if state.req.is_delete else None)
        elif kind == VD_CHECK_FAIL and state.lock_path:
            state.phase = "RESTART"
            self._lock(out, ctx, LK_RESTART, lines=0)
        elif kind == VD_CHECK_FAIL:
            # A locked GET woken without a slot, whose first line found its object not live
            self._read(out, ctx, RD_BUCKET)
        elif kind == VD_TOO_LARGE:
            self._exit(out, ctx, ST_TOO_LARGE)
        elif kind == VD_BUSY:
            self._exit(out, ctx, ST_BUSY)
        else:
            self._exit(out, ctx, ST_ERROR)

    def _on_lock(self, out, ctx, e):
        state = self.ctx[ctx]
        kind = e["evt"]
        if kind == LE_GRANTED:
            state.held = True
            state.version = e["version"]
            if state.req.is_delete:
                self._read(out, ctx, RD_BUCKET, locked=True)
            else:
                self._read(out, ctx, RD_LINE0 if state.req.is_put else RD_OBJECT, locked=True)
        elif kind == LE_CHANGED:
            # A failed attempt that keeps the slot, one after the acquire's verdict
            attempt = state.attempt + 1
            if attempt >= max(self.retry_budget, 1):
                self._exit(out, ctx, ST_BUSY)
            else:
                out.backoff = backoff_delay(attempt, self.backoff_base,
                                            self.backoff_max, self.lfsr.value)
                self.lfsr.step()
                state.charge = True
                state.phase = "BACKOFF"
        elif kind == LE_RELEASED:
            state.held = False
            if state.phase == "RESTART":
                self._read(out, ctx, RD_BUCKET)
            else:
                # OK carries the version the release wrote, v + 2
                status = state.final_status
                if status == ST_OK and state.req.writes:
                    self._respond(out, ctx, status, 0, e["version"])
                elif status == ST_OK:
                    self._respond(out, ctx, status, state.value_len, e["version"])
                else:
                    self._respond(out, ctx, status)
                self._end_owner(out, ctx, e["version"])
        else:
            state.held = False
            self._respond(out, ctx, ST_BUSY if kind == LE_BUSY else ST_ERROR)
            self._end_owner(out, ctx)

    def _on_wake(self, out, ctx):
        state = self.ctx[ctx]
        entry = self.entry_of(ctx)
        assert entry.chain and entry.chain[0] == ctx, f"model: wake of ctx {ctx} not at head"
        assert entry.handoff and entry.owner is None
        entry.chain.pop(0)
        if state.writer:
            self._own(ctx)
            if state.req.writes or (state.release and state.release["deleted"]):
                self._read(out, ctx, RD_BUCKET)
            else:
                # Take the version of the owner's final release on the same object when newer
                release = state.release
                if (release and release["line_addr"] == state.line_addr
                        and ((state.version - release["version"]) & STAMP_MASK) >> 31):
                    state.version = release["version"]
                self._acquire(out, ctx)
        else:
            self._read(out, ctx, RD_BUCKET)
            if entry.chain:
                out.wake = entry.chain[0]
                self.ctx[out.wake].release = state.release
            else:
                entry.handoff = False
