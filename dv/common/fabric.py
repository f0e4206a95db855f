# Fabric between the engine and the host

import heapq
import itertools
import struct
from dataclasses import dataclass, field

from dv.common import pkg
from dv.common.tlp import CA, CAS, CPL, CPLD, MRD, MWR, SC, UR, StreamTlp

LINE = 64
HOST_ID = 0x0000
CLASSES = ("p", "np", "cpl")
READ_KINDS = ("bucket", "object", "line", "chunk0", "chunk1", "version", "locked", "cas")
MALFORMED = ("lower_addr", "byte_count", "no_data", "beyond", "short")
CAS_MALFORMED = ("no_data", "length", "byte_count", "lower_addr")
# A late piece this close to the engine's timeout could land on either side of it
TIMEOUT_GUARD = 32
# Cycles a completion may spend on the receive stream after it leaves the queue
DELIVERY_MARGIN = 32


@dataclass
class FabricConfig:
    read_latency: int = 400
    read_jitter: int = 40
    line_gap: tuple = (1, 6)
    split_probability: float = 0.8
    write_delay: tuple = (4, 40)
    ro_extra_delay: tuple = (0, 120)
    completion_delay: tuple = (2, 20)
    credit_delay: tuple = (2, 12)
    credit_withhold_probability: float = 0.05
    credit_withhold: tuple = (50, 400)
    credits: dict = field(default_factory=lambda: {"ph": 16, "pd": 256, "nph": 32, "npd": 32,
                                                   "cplh": 8, "cpld": 32})
    ido_built: bool = True


@dataclass
class ReadFault:
    """A fault placed on engine reads of the given kinds.

    fault is "status" (a completion with ``status`` in place of piece
    ``piece``), "timeout" (the read is dropped, or served ``late`` cycles after
    it was sent) or "malformed" (piece ``piece`` broken as ``variant`` says).
    A transient fault hits the first matching read after ``skip`` others, a
    persistent one every matching read. ``where`` limits it to reads that start
    in an address range.
    """

    kinds: tuple
    fault: str = "status"
    status: int = CA
    piece: int = 0
    variant: str = None
    late: int = None
    persistent: bool = False
    where: tuple = None
    skip: int = 0
    active: bool = True
    hits: list = field(default_factory=list)
    seen: int = 0

    def __post_init__(self):
        if isinstance(self.kinds, str):
            self.kinds = (self.kinds,)
        unknown = set(self.kinds) - set(READ_KINDS) - {"any"}
        if unknown:
            raise ValueError(f"unknown read kinds {unknown}")
        if self.fault not in ("status", "timeout", "malformed"):
            raise ValueError(f"unknown fault {self.fault}")
        if self.fault == "malformed" and self.variant not in MALFORMED + CAS_MALFORMED:
            raise ValueError(f"unknown malformed completion {self.variant}")

    def matches(self, tlp, kind):
        if not self.active or ("any" not in self.kinds and kind not in self.kinds):
            return False
        if self.where is not None and not self.where[0] <= tlp.addr < self.where[1]:
            return False
        self.seen += 1
        if self.seen <= self.skip:
            return False
        if self.hits and not self.persistent:
            return False
        return True

    def action(self, now):
        if self.fault == "status":
            return {"error_piece": self.piece, "status": self.status}
        if self.fault == "timeout":
            if self.late is None:
                return {"drop": True}
            return {"late": True, "serve_at": now + self.late}
        return {"malformed": self.variant, "bad_piece": self.piece}


@dataclass
class FailedRead:
    """A read or CAS that failed, as the engine must see it."""

    code: int
    addr: int
    info: int
    kind: str
    sent: int
    detected: int
    tlp: StreamTlp
    malformed: bool = False


@dataclass
class PendingRead:
    tlp: StreamTlp
    sent: int
    pieces_left: int
    abandoned: bool = False
    completed: int = None
    deadline: int = None
    kind: str = "other"
    ended: int = None
    stale: int = 0
    limit: int = None


class Fabric:
    """Takes every freedom the ordering rules give between engine and host.

    Posted writes land after a random delay, never before an earlier write
    they may not pass. Reads and CAS are served after the read latency and
    never before an earlier write has landed. Completions are formed line by
    line, each line sampled from memory when its completion is formed, and
    queued for the receive stream in formation order, so different tags
    interleave freely while the pieces of one tag stay in address order.
    No completion reaches the engine later than twice ``cpl_timeout`` after
    its request was sent: a late read is served early enough for that, and a
    piece still queued at that bound is never delivered.

    Every read or CAS that fails (error status, malformed completion, or no
    completion within ``cpl_timeout``) is listed in ``failures`` with the cycle
    at which the engine learns of it, and every completion that reaches the
    engine after its read ended is counted in ``stale``.
    """

    def __init__(self, host, cfg, rng):
        self.k = pkg.load()
        self.host = host
        self.mem = host.mem
        self.cfg = cfg
        self.rng = rng
        self.seq = itertools.count()
        self.events = []
        self.rx_queue = []
        self.pending = {}
        self.read_hooks = []
        self.faults = []
        self.failures = []
        self.stale = 0
        self.stale_times = []
        self.expired = []
        self.now = 0
        self.cpl_timeout = self.k.CPL_TIMEOUT_RESET
        self.classify = lambda tlp: "other"
        self.problems = []
        self.landed = []
        self.sent = []
        self.credit_returns = []
        self.reset_epoch = 0
        self.reset(0, first=True)

    # reset behaviour
    def reset(self, now, first=False):
        """Transaction-layer reset: drop completions and host requests, restore credits."""
        self.reset_epoch += 1
        self.events = [e for e in self.events if e[2] == "land"]
        heapq.heapify(self.events)
        dropped_hosts = [item for item in self.rx_queue if item[1].ttype in (MRD, MWR)]
        self.rx_queue = []
        for read in self.pending.values():
            read.abandoned = True
        self.pending = {}
        self.failures = [f for f in self.failures if f.detected <= now]
        self.tx_credit = dict(self.cfg.credits)
        self.announce = dict(self.cfg.credits)
        self.credit_returns = []
        self.last_posted_land = 0
        self.last_posted_land_by_id = {}
        return dropped_hosts

    def add_read_hook(self, hook):
        """hook(tlp, now) returns None or an action dict for that read."""
        self.read_hooks.append(hook)

    def release_held(self, match, at):
        """Serve at cycle at the reads that match and wait for a later serve, as a host that releases reads
        it held back. Returns the released requests."""
        released = []
        events = []
        for event in self.events:
            time, seq, kind, payload = event
            if kind == "serve" and time > at and match(payload[0]):
                read = payload[1]
                if read.deadline is not None:
                    read.deadline -= time - at
                event = (at, seq, kind, payload)
                released.append(payload[0])
            events.append(event)
        heapq.heapify(events)
        self.events = events
        return released

    def add_fault(self, fault):
        self.faults.append(fault)
        return fault

    def schedule(self, time, kind, payload):
        heapq.heappush(self.events, (time, next(self.seq), kind, payload))

    # engine to host
    def from_engine(self, tlp, now):
        tlp.time = now
        self.sent.append(tlp)
        klass = tlp.klass
        header, data = CLASSES[klass] + "h", CLASSES[klass] + "d"
        if klass == 2:
            header, data = "cplh", "cpld"
        need_data = tlp.data_credits()
        self.tx_credit[header] -= 1
        self.tx_credit[data] -= need_data
        if self.tx_credit[header] < 0 or self.tx_credit[data] < 0:
            self.problems.append(f"{now}: {tlp!r} sent without {header}/{data} credits "
                                 f"(left {self.tx_credit[header]}/{self.tx_credit[data]})")
        consume = now + self.rng.randint(*self.cfg.credit_delay)
        if self.rng.random() < self.cfg.credit_withhold_probability:
            consume += self.rng.randint(*self.cfg.credit_withhold)
        self.schedule(consume, "credit", (header, 1, data, need_data))

        barrier = self._posted_barrier(tlp)
        if tlp.ttype == MWR:
            land = now + self.rng.randint(*self.cfg.write_delay)
            if tlp.ro:
                land += self.rng.randint(*self.cfg.ro_extra_delay)
            land = max(land, barrier + 1 if barrier else 0)
            self.last_posted_land = max(self.last_posted_land, land)
            self.last_posted_land_by_id[tlp.req_id] = max(self.last_posted_land_by_id.get(tlp.req_id, 0), land)
            self.schedule(land, "land", tlp)
        elif tlp.ttype in (MRD, CAS):
            if tlp.tag in self.pending:
                self.problems.append(f"{now}: tag {tlp.tag:#05x} reused while pending ({tlp!r})")
            kind = self.classify(tlp) if tlp.ttype == MRD else "cas"
            tlp.kind = kind
            action = None
            for hook in self.read_hooks:
                action = hook(tlp, now)
                if action is not None:
                    break
            if action is None:
                for fault in self.faults:
                    if fault.matches(tlp, kind):
                        fault.hits.append((now, tlp))
                        action = fault.action(now)
                        break
            action = action or {}
            serve = now + self.cfg.read_latency + self.rng.randint(0, self.cfg.read_jitter)
            serve = max(serve, barrier + 1) + action.get("delay", 0)
            if "serve_at" in action:
                serve = max(action["serve_at"], barrier + 1)
            read = PendingRead(tlp, now, 0, kind=kind, limit=now + 2 * self.cpl_timeout)
            serve = self._within_limit(tlp, read, action, serve, now)
            if not action.get("drop") and not action.get("late"):
                read.deadline = serve + 16 * self.cfg.line_gap[1] + action.get("piece_delay", 0) + 4000
            if not action.get("drop"):
                self.pending[tlp.tag] = read
            self._check_timeout(tlp, read, action, serve, now)
            self.schedule(serve, "serve", (tlp, read, action, self.reset_epoch))
        else:
            deliver = max(now + self.rng.randint(*self.cfg.completion_delay), barrier + 1)
            self.schedule(deliver, "to_host", tlp)

    def _within_limit(self, tlp, read, action, serve, now):
        """Serve a late read early enough that its last piece can reach the engine by the limit."""
        span = action.get("piece_delay", 0) + 16 * self.cfg.line_gap[1] + DELIVERY_MARGIN
        if action.get("drop") or serve + span <= read.limit:
            return serve
        latest = read.limit - span
        if latest <= now + self.cpl_timeout + TIMEOUT_GUARD:
            self.problems.append(f"{now}: {tlp!r} cannot be served after its timeout and still arrive by "
                                 f"{read.limit}")
        return max(latest, now)

    def _check_timeout(self, tlp, read, action, serve, now):
        """List a read or CAS whose completions come after the engine's timeout."""
        expiry = now + self.cpl_timeout
        last = serve + action.get("piece_delay", 0) + 16 * self.cfg.line_gap[1]
        if not action.get("drop") and last < expiry - TIMEOUT_GUARD:
            return
        if not action.get("drop") and serve <= expiry + TIMEOUT_GUARD:
            self.problems.append(f"{now}: {tlp!r} is answered between cycles {serve} and {last}, too close to "
                                 f"its timeout at {expiry} to predict")
            return
        read.ended = expiry
        k = self.k
        if tlp.ttype == CAS:
            swap = struct.unpack("<I", tlp.payload[4:8])[0]
            self.failures.append(FailedRead(k.ERR_CAS_TIMEOUT, tlp.addr, swap, "cas", now, expiry, tlp))
        else:
            self.failures.append(FailedRead(k.ERR_CPL_TIMEOUT, tlp.addr, tlp.tag, read.kind, now, expiry, tlp))

    def _posted_barrier(self, tlp):
        """Latest landing among earlier posted writes that this TLP may not pass."""
        klass = tlp.klass
        k = self.k
        rule = k.ORDER_TABLE[klass][0]
        if rule == 0:
            return 0
        if rule == 1:
            return self.last_posted_land
        if tlp.ro:
            return 0
        if tlp.ido and self.cfg.ido_built:
            return self.last_posted_land_by_id.get(tlp.order_id(), 0)
        return self.last_posted_land

    # host side events
    def tick(self, now):
        self.now = now
        returned = {name: 0 for name in self.cfg.credits}
        while self.events and self.events[0][0] <= now:
            time, _, kind, payload = heapq.heappop(self.events)
            if kind == "land":
                self.landed.append((time, payload))
                self.host.posted_write(payload, time)
            elif kind == "credit":
                header, hcount, data, dcount = payload
                returned[header] += hcount
                returned[data] += dcount
            elif kind == "serve":
                self._serve(time, *payload)
            elif kind == "piece":
                self._form_piece(time, *payload)
            elif kind == "to_host":
                self.host.engine_completion(payload, time)
        for name, count in returned.items():
            self.announce[name] += count
            self.tx_credit[name] += count

    def take_credit_release(self, limits, held=()):
        """Credits the link core releases this cycle, within the port widths."""
        out = {}
        for name, count in self.announce.items():
            if name in held:
                out[name] = 0
                continue
            amount = min(count, limits[name])
            out[name] = amount
            self.announce[name] -= amount
        return out

    def _serve(self, now, tlp, read, action, epoch):
        if epoch != self.reset_epoch or read.abandoned and not action.get("late"):
            return
        if action.get("drop"):
            return
        if tlp.ttype == CAS:
            read.completed = now
            compare = struct.unpack("<I", tlp.payload[0:4])[0]
            swap = struct.unpack("<I", tlp.payload[4:8])[0]
            if action.get("status", SC) != SC:
                self._queue_completion(now, read, self._cpl(tlp, action["status"], 4, tlp.addr, b""))
                return
            if action.get("malformed") is not None:
                self._queue_completion(now, read, self._malformed_cas(tlp, action["malformed"]))
                return
            try:
                old = self.mem.cas32(tlp.addr, compare, swap, source=f"engine-cas:{tlp.req_id:#x}")
            except IndexError:
                self.problems.append(f"{now}: {tlp!r} outside host memory, answered UR")
                self._queue_completion(now, read, self._cpl(tlp, UR, 4, tlp.addr, b""))
                return
            self.host.cas_done(tlp, old, now)
            self._queue_completion(now, read, self._cpl(tlp, SC, 4, tlp.addr, struct.pack("<I", old)))
            return
        first = tlp.addr & ~3
        total = 4 * tlp.len_dw
        end = first + total
        forced = action.get("error_piece") is not None or action.get("malformed") is not None
        if action.get("cuts") is not None:
            cuts = [first + offset for offset in action["cuts"]]
        elif self.rng.random() < self.cfg.split_probability or forced:
            cuts = list(range((first // LINE + 1) * LINE, end, LINE))
        else:
            cuts = []
        bounds = [first] + cuts + [end]
        pieces = [[start, stop, None] for start, stop in zip(bounds[:-1], bounds[1:])]
        if action.get("cuts") is not None:
            if action.get("order") is not None:
                pieces = [pieces[index] for index in action["order"]]
            self._mark_split(pieces, first, end)
        variant = action.get("malformed")
        if variant is not None:
            # A length beyond the byte count can only be shown on the last piece
            index = len(pieces) - 1 if variant == "beyond" else min(action["bad_piece"], len(pieces) - 1)
            start, stop, _ = pieces[index]
            if variant == "short":
                middle = start + min(32, (stop - start) // 2) if stop - start > 4 else start
                if middle == start:
                    raise ValueError(f"{tlp!r}: a 4-byte read cannot be cut short")
                pieces[index:index + 1] = [[start, middle, variant], [middle, stop, None]]
            else:
                pieces[index][2] = variant
        read.pieces_left = len(pieces)
        time = now
        for index, (start, stop, fault) in enumerate(pieces):
            self.schedule(time, "piece", (tlp, read, index, start, stop, first, total, action, epoch, fault))
            time += self.rng.randint(*self.cfg.line_gap)
            if index == 0:
                time += action.get("piece_delay", 0)

    @staticmethod
    def _mark_split(pieces, first, end):
        """Mark the first piece of a chosen split, in delivery order, that the engine must take as malformed.

        A piece out of address order disagrees with the byte count still expected, and a piece that ends
        inside a line before the end of its read is cut short.
        """
        expected = first
        for piece in pieces:
            start, stop, _ = piece
            if start != expected:
                piece[2] = "order"
                return
            if stop != end and stop % LINE:
                piece[2] = "short"
                return
            expected = stop

    def _form_piece(self, now, tlp, read, index, start, stop, first, total, action, epoch, fault):
        if epoch != self.reset_epoch or read.abandoned and not action.get("late"):
            return
        if read.completed is not None:
            return
        remaining = total - (start - first)
        error_piece = action.get("error_piece")
        if error_piece is not None and index == error_piece:
            cpl = self._cpl(tlp, action.get("status", CA), remaining, start, b"")
            read.completed = now
            self._queue_completion(now, read, cpl)
            return
        length = stop - start + (LINE if fault == "beyond" else 0)
        try:
            data = self.mem.load(start, length)
        except IndexError:
            self.problems.append(f"{now}: {tlp!r} reads outside host memory, answered UR")
            read.completed = now
            self._queue_completion(now, read, self._cpl(tlp, UR, remaining, start, b""))
            return
        cpl = self._cpl(tlp, SC, remaining, start, data)
        if fault is not None:
            cpl.fault = fault
            if fault == "lower_addr":
                cpl.lower_addr ^= 0x40
            elif fault == "byte_count":
                cpl.byte_count = (remaining + LINE) & 0xFFF
            elif fault == "no_data":
                cpl = self._cpl(tlp, SC, remaining, start, b"")
                cpl.fault = fault
        read.pieces_left -= 1
        if read.pieces_left == 0:
            read.completed = now
        self._queue_completion(now, read, cpl)

    def _malformed_cas(self, tlp, variant):
        """A broken completion to a CAS that was never applied to memory."""
        old = self.mem.load32(tlp.addr)
        if variant == "no_data":
            cpl = self._cpl(tlp, SC, 4, tlp.addr, b"")
        elif variant == "length":
            cpl = self._cpl(tlp, SC, 4, tlp.addr, struct.pack("<II", old, 0))
        else:
            cpl = self._cpl(tlp, SC, 4, tlp.addr, struct.pack("<I", old))
            if variant == "byte_count":
                cpl.byte_count = 8
            else:
                cpl.lower_addr ^= 0x04
        cpl.fault = variant
        return cpl

    def _cpl(self, tlp, status, byte_count, addr, data):
        return StreamTlp(ttype=CPLD if data else CPL, len_dw=len(data) // 4, tag=tlp.tag, req_id=tlp.req_id,
                         cpl_id=HOST_ID, ro=tlp.ro, ido=tlp.ido, cpl_status=status,
                         byte_count=byte_count & 0xFFF, lower_addr=addr & 0x7F, payload=bytes(data), addr=addr)

    def _queue_completion(self, now, read, cpl):
        self.rx_queue.append((next(self.seq), cpl, read))

    # host requests to the engine
    def host_request(self, tlp):
        self.rx_queue.append((next(self.seq), tlp, None))

    def next_for_engine(self, credits):
        """Oldest receive-stream TLP that may go now, or None."""
        k = self.k
        self._drop_expired()
        for position, (seq, tlp, read) in enumerate(self.rx_queue):
            if tlp.ttype == MWR and (credits["ph"] < 1 or credits["pd"] < tlp.data_credits()):
                continue
            if tlp.ttype == MRD and credits["nph"] < 1:
                continue
            blocked = False
            for _, older, _ in self.rx_queue[:position]:
                if k.must_wait(tlp.klass, tlp.ro, tlp.ido, tlp.order_id(), older.klass, older.order_id(),
                                    self.cfg.ido_built):
                    blocked = True
                    break
            if blocked:
                continue
            del self.rx_queue[position]
            return tlp, read
        return None

    def _drop_expired(self):
        """Drop the completions that could no longer reach the engine within twice the timeout."""
        now = self.now
        kept = []
        for item in self.rx_queue:
            read = item[2]
            if read is not None and read.limit is not None and now + DELIVERY_MARGIN > read.limit:
                self.expired.append((now, item[1]))
                continue
            kept.append(item)
        self.rx_queue = kept

    def delivered(self, tlp, read, now):
        """Called when the last beat of a TLP has been accepted by the engine."""
        if read is None:
            return
        k = self.k
        request = read.tlp
        if read.limit is not None and now > read.limit:
            self.problems.append(f"{now}: {tlp!r} delivered after {read.limit}, twice the timeout after its "
                                 f"request was sent")
        if read.ended is not None:
            if now < read.ended + TIMEOUT_GUARD and read.ended == read.sent + self.cpl_timeout:
                self.problems.append(f"{now}: late completion {tlp!r} came within {TIMEOUT_GUARD} cycles of the "
                                     f"timeout at {read.ended}")
            self.stale += 1
            self.stale_times.append(now)
            read.stale += 1
        elif getattr(tlp, "fault", None) is not None and request.ttype == CAS:
            read.ended = now
            swap = struct.unpack("<I", request.payload[4:8])[0]
            self.failures.append(FailedRead(k.ERR_CAS_STATUS, request.addr, swap, "cas", read.sent, now, request,
                                            malformed=True))
        elif getattr(tlp, "fault", None) is not None:
            read.ended = now
            self.failures.append(FailedRead(k.ERR_CPL_MALFORMED, request.addr, request.tag, read.kind, read.sent,
                                            now, request))
        elif tlp.cpl_status != SC:
            read.ended = now
            if request.ttype == CAS:
                swap = struct.unpack("<I", request.payload[4:8])[0]
                self.failures.append(FailedRead(k.ERR_CAS_STATUS, request.addr, swap, "cas", read.sent, now,
                                                request))
            else:
                self.failures.append(FailedRead(k.ERR_CPL_STATUS, request.addr, request.tag, read.kind, read.sent,
                                                now, request))
        if (read.completed is not None and read.pieces_left <= 0) or tlp.cpl_status != SC:
            if self.pending.get(tlp.tag) is read:
                del self.pending[tlp.tag]

    def posted_in_flight(self):
        return sum(1 for event in self.events if event[2] == "land")

    def overdue(self, now):
        return [r for r in self.pending.values() if r.deadline is not None and now > r.deadline]
