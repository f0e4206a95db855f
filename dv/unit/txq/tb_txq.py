"""Transmit queue unit tests."""

import collections
import os
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly

from txq_model import CLASS_NAMES, Package, Scoreboard, Tlp, data_credits

PORTS = ("rd", "lock", "wr", "cpl")
HDR_FIELDS = ("type", "addr", "len", "first_be", "last_be", "tag", "req_id", "cpl_id", "ro", "ido",
              "cpl_status", "byte_count", "lower_addr")
CRED_PORTS = (("ph", "pd"), ("nph", "npd"), ("cplh", "cpld"))
COMPLETER_ID = 0x0100
HOST_ID = 0x0000
REQ_IDS = (0x0100, 0x0200, 0x0300)
CPL_UR = 0b001
# Cycles from a cancel bit driven by the bench to the earliest discard notice it allows
DISCARD_DELAY = 4


def ido_built():
    return int(os.environ.get("TXQ_IDO_EN", "1")) != 0


class PortDriver:
    """Presents queued TLPs on one writer port and holds each beat until taken."""

    def __init__(self, dut, name, rng):
        self.dut = dut
        self.name = name
        self.rng = rng
        self.queue = collections.deque()
        self.current = None
        self.beat = 0
        self.gap = 0.3
        self.valid = 0
        self.cache = {}
        self.handles = {sig: getattr(dut, f"{name}_{sig}")
                        for sig in ("valid", "sop", "eop", "data", "be") + HDR_FIELDS}
        self.ready = getattr(dut, f"{name}_ready")

    def write(self, sig, value):
        if self.cache.get(sig) != value:
            self.handles[sig].value = value
            self.cache[sig] = value

    def abandon(self):
        self.current = None
        self.beat = 0

    def withdraw(self):
        """Take back the TLP on offer before it is taken, as the lock writer does at a cancel."""
        tlp = self.current
        self.abandon()
        self.valid = 0
        return tlp

    def drive(self, force=False):
        if self.valid:
            return
        if self.current is None and self.queue and (force or self.rng.random() >= self.gap):
            self.current = self.queue.popleft()
            self.beat = 0
        if self.current is not None and (force or self.beat == 0 or self.rng.random() >= self.gap / 2):
            tlp = self.current
            data, be = tlp.beats[self.beat]
            self.write("valid", 1)
            self.write("sop", int(self.beat == 0))
            self.write("eop", int(self.beat == len(tlp.beats) - 1))
            for name in HDR_FIELDS:
                self.write(name, tlp.hdr[name])
            self.write("data", data)
            self.write("be", be)
            self.valid = 1
        else:
            self.write("valid", 0)

    def sample(self):
        """Return (fired, tlp completed by this beat)."""
        if not self.valid:
            return False, None
        if not int(self.ready.value):
            return False, None
        self.valid = 0
        self.beat += 1
        if self.beat == len(self.current.beats):
            tlp = self.current
            self.current = None
            return True, tlp
        return True, None


class Link:
    """Link core model: finite credits per class, returned after a delay, withheld at times."""

    def __init__(self, dut, rng, limits):
        self.dut = dut
        self.rng = rng
        self.limits = limits
        self.pending = [[0, 0] for _ in range(3)]
        self.returns = []
        self.withhold = [False, False, False]
        self.auto = True
        self.ready_prob = 0.8
        self.cache = {}

    def reset(self):
        self.returns = []
        self.pending = [[header, data] for header, data in self.limits]

    def write(self, handle, value):
        if self.cache.get(handle._name) != value:
            handle.value = value
            self.cache[handle._name] = value

    def consumed(self, cycle, cls, header, data):
        if self.auto:
            self.returns.append((cycle + self.rng.randint(4, 40), cls, header, data))

    def grant(self, cls, header, data):
        self.pending[cls][0] += header
        self.pending[cls][1] += data

    def drive(self, cycle, in_reset, scoreboard):
        due = [item for item in self.returns if item[0] <= cycle]
        self.returns = [item for item in self.returns if item[0] > cycle]
        for _, cls, header, data in due:
            self.grant(cls, header, data)
        for cls, (hname, dname) in enumerate(CRED_PORTS):
            header = data = 0
            if not in_reset and not self.withhold[cls] and self.rng.random() < 0.7:
                header = min(self.pending[cls][0], self.rng.randint(1, 8), 255)
                data = min(self.pending[cls][1], self.rng.randint(1, 64), 4095)
                self.pending[cls][0] -= header
                self.pending[cls][1] -= data
                scoreboard.release(cls, header, data)
            self.write(getattr(self.dut, f"pcie_tx_cred_{hname}"), header)
            self.write(getattr(self.dut, f"pcie_tx_cred_{dname}"), data)
        self.write(self.dut.pcie_tx_ready, int(self.rng.random() < self.ready_prob))


class Bench:
    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.pkg = Package()
        self.types = self.pkg.enums["tlp_type_e"]
        self.ido = ido_built()
        self.sb = Scoreboard(self.pkg, self.ido, dut._log)
        self.ports = {name: PortDriver(dut, name, self.rng) for name in PORTS}
        self.link = Link(dut, self.rng, [(32, 256), (16, 32), (8, 16)])
        self.cycle = 0
        self.serial = 1
        self.rst_n = 0
        self.out_beats = []
        self.out_hdr = None
        self.departures = []
        self.accept_log = []
        self.refused = {name: 0 for name in PORTS}
        self.fired = set()
        self.cancel = 0
        self.cancel_history = {}
        self.discards = []
        self.cancel_cache = None

    # TLP builders
    def next_serial(self):
        serial = self.serial
        self.serial = (self.serial + 1) & 0xFFFF or 1
        return serial

    def base_hdr(self, ttype, serial):
        return {"type": ttype, "addr": serial << 32, "len": 0, "first_be": 0, "last_be": 0, "tag": 0,
                "req_id": 0, "cpl_id": 0, "ro": 0, "ido": 0, "cpl_status": 0, "byte_count": 0,
                "lower_addr": 0}

    def make_mrd(self, req_id=None, ro=None, ido=None):
        serial = self.next_serial()
        hdr = self.base_hdr(self.types["TLP_MRD"], serial)
        length = self.rng.choice((1, 16, 16, 32, 64))
        hdr["addr"] |= self.rng.getrandbits(20) << 8
        hdr["len"] = length
        hdr["first_be"] = 0xF
        hdr["last_be"] = 0xF if length > 1 else 0
        hdr["tag"] = (self.rng.choice((1, 2)) << 8) | self.rng.getrandbits(8)
        hdr["req_id"] = self.rng.choice(REQ_IDS) if req_id is None else req_id
        hdr["ro"] = self.rng.getrandbits(1) if ro is None else ro
        hdr["ido"] = self.rng.getrandbits(1) if ido is None else ido
        return Tlp(serial, "rd", hdr, [(0, 0)])

    def make_cas(self, req_id=None, slot=None):
        serial = self.next_serial()
        hdr = self.base_hdr(self.types["TLP_CAS"], serial)
        lane = self.rng.randrange(8) * 8
        hdr["addr"] |= (self.rng.getrandbits(20) << 6) | lane
        hdr["len"] = 2
        hdr["first_be"] = 0xF
        hdr["last_be"] = 0xF
        if slot is None:
            hdr["tag"] = (3 << 8) | self.rng.getrandbits(8)
        else:
            hdr["tag"] = (3 << 8) | (self.rng.getrandbits(4) << 4) | slot
        hdr["req_id"] = self.rng.choice(REQ_IDS) if req_id is None else req_id
        hdr["ido"] = self.rng.getrandbits(1)
        data = self.rng.getrandbits(64) << (8 * lane)
        return Tlp(serial, "lock", hdr, [(data, 0xFF << lane)])

    def make_mwr(self, length=None, start=None, req_id=None, ro=None, ido=None):
        serial = self.next_serial()
        hdr = self.base_hdr(self.types["TLP_MWR"], serial)
        if length is None:
            length = self.rng.choice((1, 1, 2, 4, 8, 16, 16, 32, 48, 63, 64))
        if start is None:
            start = self.rng.randrange(16) * 4
        hdr["addr"] |= (self.rng.getrandbits(20) << 8) | start
        hdr["len"] = length
        hdr["first_be"] = self.rng.choice((0xF, 0xF, 0xE, 0xC, 0x8, 0x1, 0x3))
        hdr["last_be"] = self.rng.choice((0xF, 0xF, 0x7, 0x3, 0x1)) if length > 1 else 0
        hdr["tag"] = (self.rng.randint(1, 3) << 8) | self.rng.getrandbits(8)
        hdr["req_id"] = self.rng.choice(REQ_IDS) if req_id is None else req_id
        hdr["ro"] = self.rng.getrandbits(1) if ro is None else ro
        hdr["ido"] = self.rng.getrandbits(1) if ido is None else ido
        nbytes = length * 4
        lines = (start + nbytes + 63) // 64
        beats = []
        for line in range(lines):
            data = self.rng.getrandbits(512)
            be = 0
            for lane in range(64):
                offset = line * 64 + lane - start
                if offset < 0 or offset >= nbytes:
                    continue
                if offset < 4 and not (hdr["first_be"] >> offset) & 1:
                    continue
                if length > 1 and offset >= nbytes - 4 and not (hdr["last_be"] >> (offset - nbytes + 4)) & 1:
                    continue
                be |= 1 << lane
            beats.append((data, be))
        return Tlp(serial, "wr", hdr, beats)

    def make_cpl(self, with_data=None, ro=None, ido=None):
        serial = self.next_serial()
        with_data = self.rng.random() < 0.8 if with_data is None else with_data
        hdr = self.base_hdr(self.types["TLP_CPLD" if with_data else "TLP_CPL"], serial)
        lower = self.rng.randrange(32) * 4
        hdr["lower_addr"] = lower
        hdr["byte_count"] = 4
        hdr["tag"] = self.rng.getrandbits(10)
        hdr["req_id"] = HOST_ID
        hdr["cpl_id"] = COMPLETER_ID
        hdr["ro"] = self.rng.getrandbits(1) if ro is None else ro
        hdr["ido"] = self.rng.getrandbits(1) if ido is None else ido
        if with_data:
            hdr["len"] = 1
            lane = lower & 63
            beats = [(self.rng.getrandbits(32) << (8 * lane), 0xF << lane)]
        else:
            hdr["cpl_status"] = CPL_UR
            beats = [(0, 0)]
        return Tlp(serial, "cpl", hdr, beats)

    def make_random(self, port):
        return {"rd": self.make_mrd, "lock": self.make_cas, "wr": self.make_mwr, "cpl": self.make_cpl}[port]()

    def push(self, tlp):
        self.ports[tlp.port].queue.append(tlp)

    # Simulation
    async def start(self):
        cocotb.start_soon(Clock(self.dut.clk, 10, unit="ns").start())
        await self.reset(4)

    async def reset(self, cycles, first_port=None):
        """Hold reset for some cycles; with first_port, offer a TLP in the first cycle after it."""
        self.rst_n = 0
        for port in self.ports.values():
            port.abandon()
            port.valid = 0
        self.out_beats = []
        self.sb.reset()
        self.link.reset()
        for _ in range(cycles):
            await self.step(check_reset=True)
        self.rst_n = 1
        if first_port is not None:
            tlp = self.make_random(first_port)
            self.ports[first_port].queue.appendleft(tlp)
            await self.step(force=first_port)
            if first_port not in self.fired:
                raise AssertionError(f"{first_port} beat not taken in the first cycle after reset")
            self.dut._log.info("TLP on %s taken in the first cycle after reset", first_port)

    async def step(self, check_reset=False, force=None):
        await FallingEdge(self.dut.clk)
        self.dut.rst_n.value = self.rst_n
        for name, port in self.ports.items():
            if self.rst_n and (force is None or name == force):
                port.drive(force=(name == force))
            else:
                port.write("valid", 0)
        self.link.drive(self.cycle, not self.rst_n, self.sb)
        if self.cancel != self.cancel_cache:
            self.dut.cancel.value = self.cancel
            self.cancel_cache = self.cancel
        self.cancel_history[self.cycle] = self.cancel
        await ReadOnly()

        if check_reset or not self.rst_n:
            for name in PORTS:
                if int(getattr(self.dut, f"{name}_ready").value):
                    raise AssertionError(f"{name}_ready high in reset")
            if int(self.dut.pcie_tx_valid.value):
                raise AssertionError("pcie_tx_valid high in reset")
            self.cycle += 1
            return

        # Writer side
        eops = 0
        self.fired = set()
        for name, port in self.ports.items():
            if port.valid and not int(port.ready.value):
                self.refused[name] += 1
            fired, tlp = port.sample()
            if fired:
                self.fired.add(name)
            if tlp is not None:
                eops += 1
                self.sb.accept(tlp, self.cycle)
                self.accept_log.append((self.cycle, tlp))
        if eops > 1:
            raise AssertionError(f"cycle {self.cycle}: {eops} TLPs completed in one cycle")

        # Discard notices, each for a waiting lock CAS whose slot was cancelled
        if int(self.dut.discard_valid.value):
            tag = int(self.dut.discard_tag.value)
            cancelled = self.cancel_history.get(self.cycle - DISCARD_DELAY, 0)
            if not (cancelled >> (tag & 0xF)) & 1:
                raise AssertionError(f"cycle {self.cycle}: discard of tag {tag:#x} without its cancel bit "
                                     f"{DISCARD_DELAY} cycles before")
            self.discards.append((self.cycle, self.sb.discard(tag, self.cycle)))

        # Link side
        if int(self.dut.pcie_tx_valid.value) and int(self.dut.pcie_tx_ready.value):
            if int(self.dut.pcie_tx_sop.value):
                if self.out_beats:
                    raise AssertionError(f"cycle {self.cycle}: sop inside a TLP")
                self.out_hdr = {name: int(getattr(self.dut, f"pcie_tx_{name}").value) for name in HDR_FIELDS}
            elif not self.out_beats:
                raise AssertionError(f"cycle {self.cycle}: beat without sop")
            self.out_beats.append((int(self.dut.pcie_tx_data.value), int(self.dut.pcie_tx_be.value)))
            if int(self.dut.pcie_tx_eop.value):
                tlp = self.sb.depart(self.out_hdr, self.out_beats, self.cycle)
                self.departures.append((self.cycle, tlp))
                self.link.consumed(self.cycle, tlp.cls, 1, data_credits(self.pkg, tlp.hdr))
                self.out_beats = []
        self.cycle += 1

    async def run(self, cycles):
        for _ in range(cycles):
            await self.step()

    async def drain(self, limit=20000):
        if not self.link.auto:
            self.link.auto = True
            for cls in range(3):
                self.link.grant(cls, *self.link.limits[cls])
        for cls in range(3):
            self.link.withhold[cls] = False
        self.link.ready_prob = 0.9
        start = self.cycle
        while self.sb.pending or any(p.queue or p.current for p in self.ports.values()):
            if self.cycle - start > limit:
                raise AssertionError(f"drain did not finish, {len(self.sb.pending)} TLPs left")
            await self.step()

    def checker_counts(self):
        chk = self.dut.u_txq.u_txq_chk
        counts = {}
        for name in ("pass_count", "pass_ro_count", "pass_ido_count", "blocked_count"):
            value = int(getattr(chk, name).value)
            counts[name] = [(value >> (32 * cell)) & 0xFFFFFFFF for cell in range(9)]
        return counts

    def report(self):
        log = self.dut._log
        log.info("accepted %d, sent %d, dropped by reset %d", self.sb.accepted, self.sb.departed, self.sb.dropped)
        for (later, earlier, kind), count in sorted(self.sb.pass_counts.items()):
            log.info("scoreboard pass %-3s after %-3s (%s): %d", CLASS_NAMES[later], CLASS_NAMES[earlier],
                     kind, count)
        counts = self.checker_counts()
        for cell in range(9):
            later, earlier = divmod(cell, 3)
            log.info("checker %-3s after %-3s %-12s pass %6d ro %6d ido %6d blocked %6d",
                     CLASS_NAMES[later], CLASS_NAMES[earlier], self.pkg.rule(later, earlier),
                     counts["pass_count"][cell], counts["pass_ro_count"][cell],
                     counts["pass_ido_count"][cell], counts["blocked_count"][cell])
        return counts


async def random_traffic(bench, count, phase_len=(20, 400)):
    """Feed random TLPs on all ports while withholding credits of one class at a time."""
    rng = bench.rng
    sent = 0
    next_phase = 0
    weights = {"rd": 4, "lock": 1, "wr": 4, "cpl": 2}
    while sent < count:
        if bench.cycle >= next_phase:
            for cls in range(3):
                bench.link.withhold[cls] = rng.random() < 0.3
            bench.link.ready_prob = rng.choice((0.5, 0.8, 1.0))
            for port in bench.ports.values():
                port.gap = rng.choice((0.0, 0.3, 0.8))
            next_phase = bench.cycle + rng.randint(*phase_len)
        for name, port in bench.ports.items():
            if len(port.queue) < 2 and rng.random() < weights[name] / 8:
                bench.push(bench.make_random(name))
                sent += 1
        await bench.step()
        if bench.cycle % 2000 == 0:
            bench.dut._log.info("cycle %d: %d accepted, %d sent, %d queued", bench.cycle, bench.sb.accepted,
                                bench.sb.departed, len(bench.sb.pending))


@cocotb.test()
async def random_mix(dut):
    """Random mix of the four writers with RO, IDO, several IDs and withheld credits."""
    bench = Bench(dut, int(os.environ.get("TXQ_SEED", "1")))
    await bench.start()
    await random_traffic(bench, int(os.environ.get("TXQ_COUNT", "6000")))
    await bench.drain()
    bench.report()
    missing = [cell for cell in bench.pkg.allowed_cells(bench.ido) if bench.sb.pass_counts[cell] == 0]
    assert not missing, f"allowed cells never seen passing: {missing}"
    counts = bench.checker_counts()
    for later in range(3):
        for earlier in range(3):
            if bench.pkg.rule(later, earlier) != "ORD_PASS":
                assert counts["blocked_count"][later * 3 + earlier] > 0, \
                    f"forbidden cell {CLASS_NAMES[later]} after {CLASS_NAMES[earlier]} never seen blocked"
    assert bench.sb.accepted == bench.sb.departed


async def wait_accepted(bench, tlps, limit=200):
    for _ in range(limit):
        if all(tlp.seq >= 0 for tlp in tlps):
            return
        await bench.step()
    raise AssertionError("TLPs not taken")


@cocotb.test()
async def posted_credit_zero(dut):
    """Reads and completions never pass a posted write that lacks credits, the write passes them."""
    bench = Bench(dut, 11)
    await bench.start()
    for port in bench.ports.values():
        port.gap = 0.0

    # Give exact credits only: none posted, enough for the reads and completions below
    bench.link.auto = False
    bench.link.pending = [[0, 0], [2, 0], [4, 3]]
    await bench.run(20)

    # Posted write of the completer's own ID, then a read and completions
    write = bench.make_mwr(length=16, req_id=COMPLETER_ID, ro=0, ido=0)
    bench.push(write)
    await wait_accepted(bench, [write])
    read = bench.make_mrd(ro=1, ido=1)
    cpl_same_id = bench.make_cpl(with_data=True, ro=0, ido=1)
    cpl_plain = bench.make_cpl(with_data=False, ro=0, ido=0)
    bench.push(read)
    bench.push(cpl_same_id)
    await wait_accepted(bench, [read, cpl_same_id])
    bench.push(cpl_plain)
    await wait_accepted(bench, [cpl_plain])
    await bench.run(100)
    assert not bench.departures, "a TLP passed the posted write that lacks credits"
    dut._log.info("read and completions held behind the posted write for 100 cycles")

    bench.link.grant(0, 1, data_credits(bench.pkg, write.hdr))
    await bench.run(100)
    order = [tlp.serial for _, tlp in bench.departures]
    assert order[0] == write.serial, "posted write did not leave first"
    assert set(order) == {write.serial, read.serial, cpl_same_id.serial, cpl_plain.serial}

    # IDO completion of another ID and an RO completion pass a stuck write
    bench.departures.clear()
    other_write = bench.make_mwr(length=8, req_id=0x0300, ro=0, ido=0)
    bench.push(other_write)
    await wait_accepted(bench, [other_write])
    read2 = bench.make_mrd()
    cpl_ido = bench.make_cpl(with_data=True, ro=0, ido=1)
    cpl_ro = bench.make_cpl(with_data=True, ro=1, ido=0)
    for tlp in (read2, cpl_ido, cpl_ro):
        bench.push(tlp)
    await wait_accepted(bench, [read2, cpl_ido, cpl_ro])
    await bench.run(100)
    gone = {tlp.serial for _, tlp in bench.departures}
    expected = {cpl_ro.serial} | ({cpl_ido.serial} if bench.ido else set())
    assert gone == expected, f"with posted credits at zero {gone} left, expected {expected}"
    dut._log.info("RO and IDO completions passed the stuck posted write, the read waited")
    bench.link.grant(0, 1, data_credits(bench.pkg, other_write.hdr))
    await bench.run(100)
    assert {tlp.serial for _, tlp in bench.departures} == {other_write.serial, read2.serial} | expected

    # A posted write passes reads and completions that lack credits
    bench.departures.clear()
    blocked = [bench.make_mrd(), bench.make_cas(), bench.make_cpl(), bench.make_cpl()]
    for tlp in blocked:
        bench.push(tlp)
    await wait_accepted(bench, blocked)
    late_write = bench.make_mwr(length=4, ro=0, ido=0)
    bench.link.grant(0, 1, data_credits(bench.pkg, late_write.hdr))
    bench.push(late_write)
    await wait_accepted(bench, [late_write])
    await bench.run(100)
    gone = [tlp.serial for _, tlp in bench.departures]
    assert gone == [late_write.serial], f"expected only the posted write to leave, got {gone}"
    dut._log.info("posted write passed reads and completions without credits")
    await bench.drain()
    bench.report()


@cocotb.test()
async def credit_accounting(dut):
    """Header and data credits are consumed exactly."""
    bench = Bench(dut, 21)
    await bench.start()
    bench.link.auto = False
    bench.link.pending = [[0, 0] for _ in range(3)]
    for port in bench.ports.values():
        port.gap = 0.0
    await bench.run(10)

    def batch():
        return [bench.make_mwr(length=16), bench.make_mwr(length=5), bench.make_mwr(length=64, start=8),
                bench.make_mwr(length=1), bench.make_mrd(), bench.make_mrd(), bench.make_cas(),
                bench.make_cpl(with_data=True), bench.make_cpl(with_data=True), bench.make_cpl(with_data=False)]

    for round_index in range(3):
        tlps = batch()
        for tlp in tlps:
            bench.push(tlp)
        await wait_accepted(bench, tlps)
        await bench.run(40)
        assert not bench.departures, "TLP sent before its credits were released"
        need = [[0, 0] for _ in range(3)]
        for tlp in tlps:
            need[tlp.cls][0] += 1
            need[tlp.cls][1] += data_credits(bench.pkg, tlp.hdr)
        for cls in range(3):
            bench.link.grant(cls, *need[cls])
        await bench.run(150)
        gone = {tlp.serial for _, tlp in bench.departures}
        assert gone == {tlp.serial for tlp in tlps}, f"round {round_index}: only {len(gone)} of {len(tlps)} sent"
        dut._log.info("round %d: exact credits %s sent all %d TLPs", round_index, need, len(tlps))
        bench.departures.clear()
    for cls in range(3):
        assert bench.sb.consumed_h[cls] == bench.sb.released_h[cls]
        assert bench.sb.consumed_d[cls] == bench.sb.released_d[cls]
    bench.report()


@cocotb.test()
async def full_partitions(dut):
    """Ready drops per class when its partition is full, other classes still enter."""
    bench = Bench(dut, 31)
    await bench.start()
    for cls in range(3):
        bench.link.withhold[cls] = True
    for port in bench.ports.values():
        port.gap = 0.0
    part = (bench.pkg.params["TXQ_POSTED"], bench.pkg.params["TXQ_NONPOSTED"], bench.pkg.params["TXQ_COMPLETION"])

    # Fill the non-posted partition first
    for _ in range(10):
        bench.push(bench.make_mrd())
        bench.push(bench.make_cas())
    await bench.run(60)
    by_class = collections.Counter(tlp.cls for tlp in bench.sb.pending.values())
    assert by_class[1] == part[1], f"non-posted entries {by_class[1]}, partition {part[1]}"
    assert not int(dut.rd_ready.value) and not int(dut.lock_ready.value)
    dut._log.info("non-posted partition full at %d, rd and lock ready low", part[1])

    # Posted writes and completions still enter
    for _ in range(part[0] + 4):
        bench.push(bench.make_mwr())
    for _ in range(part[2] + 3):
        bench.push(bench.make_cpl())
    await bench.run(200)
    by_class = collections.Counter(tlp.cls for tlp in bench.sb.pending.values())
    assert by_class[0] == part[0] and by_class[2] == part[2], f"entries per class {dict(by_class)}"
    await bench.run(20)
    by_class_after = collections.Counter(tlp.cls for tlp in bench.sb.pending.values())
    assert by_class_after == by_class
    assert bench.ports["wr"].valid and not int(dut.wr_ready.value)
    assert bench.ports["cpl"].valid and not int(dut.cpl_ready.value)
    dut._log.info("partitions full at %s, every writer held", part)
    await bench.drain()
    bench.report()


@cocotb.test()
async def reset_mid_traffic(dut):
    """Reset under traffic, no transfer in reset, a TLP taken in the first cycle after it."""
    bench = Bench(dut, 41)
    await bench.start()
    for index, port in enumerate(("rd", "wr", "cpl", "lock")):
        await random_traffic(bench, 300)
        # Try to land the reset inside a posted TLP
        for _ in range(200):
            if bench.ports["wr"].current is not None and bench.ports["wr"].beat > 0:
                break
            await bench.step()
        queued = len(bench.sb.pending)
        dut._log.info("reset %d with %d TLPs queued, wr beat %d", index, queued, bench.ports["wr"].beat)
        await bench.reset(3 + index, first_port=port)
    await random_traffic(bench, 500)
    await bench.drain()
    bench.report()
    assert bench.sb.dropped > 0, "no reset landed with TLPs queued"


def make_of_class(bench, cls, role, variant, order_id):
    """A TLP of one class for the boundary cases: earlier ones need more data credits than later ones."""
    ro = int(variant == "ro")
    ido = int(variant.startswith("ido"))
    if cls == 0:
        return bench.make_mwr(length=64 if role == "earlier" else 1, start=0, req_id=order_id, ro=ro, ido=ido)
    if cls == 1:
        if role == "earlier":
            return bench.make_cas(req_id=order_id)
        return bench.make_mrd(req_id=order_id, ro=ro, ido=ido)
    tlp = bench.make_cpl(with_data=role == "earlier", ro=ro, ido=ido)
    tlp.hdr["cpl_id"] = order_id
    return tlp


def order_id_of(cls, tlp):
    return tlp.hdr["cpl_id"] if cls == 2 else tlp.hdr["req_id"]


async def queue_stuck(bench, tlps):
    for tlp in tlps:
        bench.push(tlp)
        await wait_accepted(bench, [tlp])


def departed(bench):
    return [tlp.serial for _, tlp in bench.departures]


async def boundary_case(bench, later_cls, earlier_cls, variant):
    """Earlier TLP held by its credits, later TLP with credits: it leaves exactly when the table lets it."""
    earlier_id = 0x0100
    later_id = 0x0300 if variant == "ido_other" else earlier_id
    earlier = make_of_class(bench, earlier_cls, "earlier", variant="plain", order_id=earlier_id)
    later = make_of_class(bench, later_cls, "later", variant, order_id=later_id)
    bench.departures.clear()
    await queue_stuck(bench, [earlier, later])

    # Credits for the later TLP only; in one class the earlier lacks data credits
    need_later = data_credits(bench.pkg, later.hdr)
    if later_cls == earlier_cls:
        bench.link.grant(later_cls, 2, need_later)
    else:
        bench.link.grant(later_cls, 1, need_later)
    await bench.run(60)

    later_ido = later.hdr["ido"] if bench.ido else 0
    waits = bench.pkg.must_wait(later_cls, later.hdr["ro"], later_ido, order_id_of(later_cls, later),
                                earlier_cls, order_id_of(earlier_cls, earlier))
    name = f"{CLASS_NAMES[later_cls]} after {CLASS_NAMES[earlier_cls]} ({variant})"
    gone = departed(bench)
    assert earlier.serial not in gone, f"{name}: earlier TLP left without its credits"
    if waits:
        assert not gone, f"{name}: later TLP passed although the table makes it wait"
    elif later_cls != earlier_cls:
        # A class never waits for credits of another class, so an allowed pass must happen
        assert gone == [later.serial], f"{name}: later TLP did not pass although the table allows it"

    # Credits for the earlier TLP, then both must be gone in an order the table allows
    bench.link.grant(earlier_cls, 1, data_credits(bench.pkg, earlier.hdr) + (0 if gone else need_later))
    await bench.run(80)
    gone = departed(bench)
    assert sorted(gone) == sorted([earlier.serial, later.serial]), f"{name}: left {gone}"
    if waits:
        assert gone == [earlier.serial, later.serial], f"{name}: order {gone}"
    outcome = "waited" if gone[0] == earlier.serial else "passed"
    bench.dut._log.info("%-22s %-9s table %-11s %s", name, variant,
                        bench.pkg.rule(later_cls, earlier_cls), outcome)
    return outcome


async def posted_window_case(bench, variant):
    """Two plain writes and a third, all held without credits, then credits for all three.

    Credits go to the oldest order-ready write of the class. The third write is order-ready in the
    cycle after the first leaves, while the second still waits for the first's row to clear, so a
    third write that the table lets pass leaves ahead of the second.
    """
    first_id = 0x0100
    third_id = 0x0300 if variant == "ido_other" else first_id
    writes = [bench.make_mwr(length=4, start=0, req_id=first_id, ro=0, ido=0),
              bench.make_mwr(length=4, start=0, req_id=first_id, ro=0, ido=0),
              bench.make_mwr(length=4, start=0, req_id=third_id, ro=int(variant == "ro"),
                             ido=int(variant.startswith("ido")))]
    bench.departures.clear()
    await queue_stuck(bench, writes)
    bench.link.grant(0, 3, sum(data_credits(bench.pkg, tlp.hdr) for tlp in writes))
    await bench.run(80)
    gone = departed(bench)
    assert sorted(gone) == sorted(tlp.serial for tlp in writes), f"P after P ({variant}): left {gone}"
    third = writes[2]
    waits = bench.pkg.must_wait(0, third.hdr["ro"], third.hdr["ido"] if bench.ido else 0, third_id, 0, first_id)
    expected = [writes[0].serial] + ([writes[1].serial, third.serial] if waits else [third.serial, writes[1].serial])
    assert gone == expected, f"P after P ({variant}): order {gone}, expected {expected}"
    bench.dut._log.info("P after P window     %-9s %s", variant, "waited" if waits else "passed")


@cocotb.test()
async def class_boundaries(dut):
    """Every cell of the ordering table, plain and with RO, IDO of the same ID and IDO of another ID."""
    bench = Bench(dut, 51)
    await bench.start()
    for port in bench.ports.values():
        port.gap = 0.0
    bench.link.auto = False
    bench.link.pending = [[0, 0] for _ in range(3)]
    await bench.run(10)

    # Run each cell and variant with zero credits at the start
    outcomes = {}
    for later_cls in range(3):
        for earlier_cls in range(3):
            for variant in ("plain", "ro", "ido_same", "ido_other"):
                outcomes[(later_cls, earlier_cls, variant)] = await boundary_case(
                    bench, later_cls, earlier_cls, variant)
    for variant in ("plain", "ro", "ido_same", "ido_other"):
        await posted_window_case(bench, variant)

    # Relaxed cells across classes pass with RO always, and with IDO of another ID where built
    for later_cls in range(3):
        for earlier_cls in range(3):
            rule = bench.pkg.rule(later_cls, earlier_cls)
            if rule == "ORD_RELAXED" and later_cls != earlier_cls:
                assert outcomes[(later_cls, earlier_cls, "ro")] == "passed"
                assert outcomes[(later_cls, earlier_cls, "ido_other")] == ("passed" if bench.ido else "waited")
                assert outcomes[(later_cls, earlier_cls, "ido_same")] == "waited"
    assert bench.sb.accepted == bench.sb.departed
    counts = bench.report()
    for later_cls in range(3):
        for earlier_cls in range(3):
            cell = later_cls * 3 + earlier_cls
            rule = bench.pkg.rule(later_cls, earlier_cls)
            if rule != "ORD_PASS":
                assert counts["blocked_count"][cell] > 0, f"cell {cell} never blocked"
            if rule == "ORD_PASS":
                assert counts["pass_count"][cell] > 0, f"cell {cell} never passed"
            if rule == "ORD_RELAXED":
                assert counts["pass_ro_count"][cell] > 0, f"cell {cell} never passed with RO"
                assert counts["pass_ido_count"][cell] > 0 or not bench.ido, f"cell {cell} never passed with IDO"


@cocotb.test()
async def lock_discard(dut):
    """Cancelled lock CASes leave without being sent or taking credits, the other TLPs keep theirs."""
    bench = Bench(dut, 61)
    await bench.start()
    for port in bench.ports.values():
        port.gap = 0.0
    bench.link.auto = False
    bench.link.pending = [[1, 2], [0, 0], [8, 16]]
    await bench.run(10)

    # Queue requests behind withheld non-posted credits, with posted credits for one write
    read_a = bench.make_mrd()
    cas = {slot: bench.make_cas(slot=slot) for slot in (1, 2, 3, 4)}
    write = bench.make_mwr(length=8, ro=0, ido=0)
    read_b = bench.make_mrd()
    await queue_stuck(bench, [read_a, cas[1], cas[2], write, cas[3], read_b, cas[4]])
    await bench.run(40)
    assert departed(bench) == [write.serial], f"only the posted write may leave, left {departed(bench)}"

    # Cancel two CASes, one of them the oldest of its slot pair
    bench.cancel = (1 << 2) | (1 << 4)
    await bench.run(20)
    discarded = sorted(tlp.serial for _, tlp in bench.discards)
    assert discarded == sorted([cas[2].serial, cas[4].serial]), f"discarded {discarded}"
    assert departed(bench) == [write.serial], f"a request left without credits: {departed(bench)}"
    bench.cancel = 0
    dut._log.info("two cancelled CASes discarded without credits, notices for both")

    # Exact credits for the rest, which all leave
    rest = [read_a, cas[1], cas[3], read_b]
    bench.link.grant(1, len(rest), sum(data_credits(bench.pkg, tlp.hdr) for tlp in rest))
    await bench.run(100)
    assert sorted(departed(bench)) == sorted([write.serial] + [tlp.serial for tlp in rest]), \
        f"left {departed(bench)}"
    assert bench.sb.consumed_h[1] == bench.sb.released_h[1] and bench.sb.consumed_d[1] == bench.sb.released_d[1]
    dut._log.info("the other requests left on exact credits")

    # A cancelled CAS leaves even while it waits behind a posted write that lacks credits
    bench.departures.clear()
    bench.link.grant(1, 4, 8)
    stuck = bench.make_mwr(length=16, ro=0, ido=0)
    behind = bench.make_cas(slot=6)
    await queue_stuck(bench, [stuck, behind])
    await bench.run(30)
    assert not departed(bench), f"passed the posted write without credits: {departed(bench)}"
    bench.cancel = 1 << 6
    await bench.run(20)
    assert bench.discards[-1][1].serial == behind.serial, "the CAS behind the posted write was not discarded"
    bench.cancel = 0
    bench.link.grant(0, 1, data_credits(bench.pkg, stuck.hdr))
    await bench.run(60)
    assert departed(bench) == [stuck.serial], f"left {departed(bench)}"
    dut._log.info("a CAS behind a stuck posted write discarded, the write left on its credits")

    # Withdraw a CAS offered while the non-posted partition is full
    bench.departures.clear()
    bench.link.pending[1] = [0, 0]
    reads = [bench.make_mrd() for _ in range(bench.pkg.params["TXQ_NONPOSTED"] + 4)]
    await queue_stuck(bench, reads)
    offered = bench.make_cas(slot=7)
    bench.push(offered)
    await bench.run(10)
    assert bench.ports["lock"].valid and not int(dut.lock_ready.value), "CAS not held at a full partition"
    bench.cancel = 1 << 7
    bench.ports["lock"].withdraw()
    await bench.run(3)
    bench.cancel = 0
    assert offered.seq < 0, "the withdrawn CAS was accepted"
    bench.link.grant(1, len(reads), 0)
    await bench.drain()
    assert bench.sb.accepted == bench.sb.departed + bench.sb.discarded
    dut._log.info("CAS withdrawn at a full partition with its cancel bit, %d discards in all",
                  bench.sb.discarded)
    bench.report()


async def discard_traffic(bench, count):
    """Random traffic in which accepted CASes have their slot cancelled at random times, one CAS
    per slot at a time, the cancel held until the CAS is sent or discarded, as the lock unit does."""
    rng = bench.rng
    sent = 0
    next_phase = 0
    free_slots = list(range(16))
    by_slot = {}
    reuse = []
    cancelled_sent = 0
    while sent < count:
        if bench.cycle >= next_phase:
            for cls in range(3):
                bench.link.withhold[cls] = rng.random() < 0.4
            bench.link.ready_prob = rng.choice((0.5, 0.8, 1.0))
            next_phase = bench.cycle + rng.randint(20, 300)
        for name, port in bench.ports.items():
            if len(port.queue) >= 2 or rng.random() >= {"rd": 3, "lock": 3, "wr": 3, "cpl": 1}[name] / 8:
                continue
            if name == "lock":
                if not free_slots:
                    continue
                slot = free_slots.pop(rng.randrange(len(free_slots)))
                tlp = bench.make_cas(slot=slot)
                by_slot[slot] = tlp
            else:
                tlp = bench.make_random(name)
            bench.push(tlp)
            sent += 1
        waiting = [slot for slot, tlp in by_slot.items() if tlp.serial in bench.sb.pending]
        if waiting and rng.random() < 0.05:
            bench.cancel |= 1 << rng.choice(waiting)
        for slot, tlp in list(by_slot.items()):
            if tlp.seq >= 0 and tlp.serial not in bench.sb.pending:
                if (bench.cancel >> slot) & 1 and all(gone is not tlp for _, gone in bench.discards):
                    cancelled_sent += 1
                bench.cancel &= ~(1 << slot)
                del by_slot[slot]
                reuse.append((bench.cycle + 6, slot))
        free_slots += [slot for due, slot in reuse if due <= bench.cycle]
        reuse = [(due, slot) for due, slot in reuse if due > bench.cycle]
        await bench.step()
    return cancelled_sent


@cocotb.test()
async def discard_mix(dut):
    """Random mix with withheld credits and random cancels of waiting lock CASes."""
    bench = Bench(dut, int(os.environ.get("TXQ_SEED", "71")))
    await bench.start()
    cancelled_sent = await discard_traffic(bench, int(os.environ.get("TXQ_COUNT", "4000")))
    await bench.drain()
    bench.report()
    dut._log.info("%d CASes discarded, %d sent after their cancel had been raised", bench.sb.discarded,
                  cancelled_sent)
    assert bench.sb.discarded > 0, "no CAS was discarded"
    assert bench.sb.accepted == bench.sb.departed + bench.sb.discarded
