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
class PendingRead:
    tlp: StreamTlp
    sent: int
    pieces_left: int
    abandoned: bool = False
    completed: int = None
    deadline: int = None


class Fabric:
    """Takes every freedom the ordering rules give between engine and host.

    Posted writes land after a random delay, never before an earlier write
    they may not pass. Reads and CAS are served after the read latency and
    never before an earlier write has landed. Completions are formed line by
    line, each line sampled from memory when its completion is formed, and
    queued for the receive stream in formation order, so different tags
    interleave freely while the pieces of one tag stay in address order.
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
        self.tx_credit = dict(self.cfg.credits)
        self.announce = dict(self.cfg.credits)
        self.credit_returns = []
        self.last_posted_land = 0
        self.last_posted_land_by_id = {}
        return dropped_hosts

    def add_read_hook(self, hook):
        """hook(tlp, now) returns None or an action dict for that read."""
        self.read_hooks.append(hook)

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
            action = None
            for hook in self.read_hooks:
                action = hook(tlp, now)
                if action is not None:
                    break
            action = action or {}
            serve = now + self.cfg.read_latency + self.rng.randint(0, self.cfg.read_jitter)
            serve = max(serve, barrier + 1) + action.get("delay", 0)
            read = PendingRead(tlp, now, 0)
            if not action.get("drop") and not action.get("late"):
                read.deadline = serve + 16 * self.cfg.line_gap[1] + action.get("piece_delay", 0) + 4000
            if not action.get("drop"):
                self.pending[tlp.tag] = read
            self.schedule(serve, "serve", (tlp, read, action, self.reset_epoch))
        else:
            deliver = max(now + self.rng.randint(*self.cfg.completion_delay), barrier + 1)
            self.schedule(deliver, "to_host", tlp)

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
        if self.rng.random() < self.cfg.split_probability or action.get("error_piece") is not None:
            cuts = list(range((first // LINE + 1) * LINE, end, LINE))
        else:
            cuts = []
        bounds = [first] + cuts + [end]
        pieces = list(zip(bounds[:-1], bounds[1:]))
        read.pieces_left = len(pieces)
        time = now
        for index, (start, stop) in enumerate(pieces):
            self.schedule(time, "piece", (tlp, read, index, start, stop, first, total, action, epoch))
            time += self.rng.randint(*self.cfg.line_gap)
            if index == 0:
                time += action.get("piece_delay", 0)

    def _form_piece(self, now, tlp, read, index, start, stop, first, total, action, epoch):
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
        try:
            data = self.mem.load(start, stop - start)
        except IndexError:
            self.problems.append(f"{now}: {tlp!r} reads outside host memory, answered UR")
            read.completed = now
            self._queue_completion(now, read, self._cpl(tlp, UR, remaining, start, b""))
            return
        cpl = self._cpl(tlp, SC, remaining, start, data)
        read.pieces_left -= 1
        if read.pieces_left == 0:
            read.completed = now
        self._queue_completion(now, read, cpl)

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

    def delivered(self, tlp, read, now):
        """Called when the last beat of a TLP has been accepted by the engine."""
        if read is None:
            return
        if (read.completed is not None and read.pieces_left <= 0) or tlp.cpl_status != SC:
            if self.pending.get(tlp.tag) is read:
                del self.pending[tlp.tag]

    def posted_in_flight(self):
        return sum(1 for event in self.events if event[2] == "land")

    def overdue(self, now):
        return [r for r in self.pending.values() if r.deadline is not None and now > r.deadline]
