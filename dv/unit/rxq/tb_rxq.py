"""Unit tests of the receive queue: host reads behind host writes, and completions beside them."""

import os
import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge

from common.pkg import parse_package_fallback

NAMES, ENUMS, _ = parse_package_fallback()
TLP_MRD = NAMES["TLP_MRD"]
TLP_MWR = NAMES["TLP_MWR"]
TLP_CAS = NAMES["TLP_CAS"]
TLP_CPL = NAMES["TLP_CPL"]
TLP_CPLD = NAMES["TLP_CPLD"]
CPL_SC = NAMES["CPL_SC"]
CPL_UR = NAMES["CPL_UR"]
POSTED_CREDITS = NAMES["RXQ_POSTED_ENTRIES"]
POSTED_DATA_CREDITS = NAMES["RXQ_POSTED_DATA_CREDITS"]
NONPOSTED_CREDITS = NAMES["RXQ_NONPOSTED_ENTRIES"]
MASK32 = (1 << 32) - 1
BAR_BASE = 0x9_0000_0000
COMPLETER_ID = 0x0100
HOST_ID = 0x00A0
REGISTERS = (0x0000, 0x0004, 0x0010, 0x0024, 0x0100, 0x0F3C)

# A write shows in the register block two cycles after it is taken (ukv_csr timing)
APPLY_DELAY = 2


def initial_value(offset):
    return (offset * 0x9E3779B1 + 0x5A5A) & MASK32


def merge(old, value, be):
    mask = sum(0xFF << (8 * lane) for lane in range(4) if (be >> lane) & 1)
    return (old & ~mask & MASK32) | (value & mask)


def drive_beat(dut, beat, sop, eop):
    """Drive the fields of one receive beat; the caller drives pcie_rx_valid."""
    dut.pcie_rx_sop.value = int(sop)
    dut.pcie_rx_eop.value = int(eop)
    dut.pcie_rx_type.value = beat["type"]
    dut.pcie_rx_addr.value = beat["addr"]
    dut.pcie_rx_len.value = beat["len"]
    dut.pcie_rx_first_be.value = beat["first_be"]
    dut.pcie_rx_last_be.value = beat["last_be"]
    dut.pcie_rx_tag.value = beat["tag"]
    dut.pcie_rx_req_id.value = beat["req_id"]
    dut.pcie_rx_cpl_id.value = beat.get("cpl_id", 0)
    dut.pcie_rx_ro.value = beat.get("ro", 0)
    dut.pcie_rx_ido.value = beat.get("ido", 0)
    dut.pcie_rx_cpl_status.value = CPL_SC
    dut.pcie_rx_byte_count.value = beat.get("byte_count", 0)
    dut.pcie_rx_lower_addr.value = beat.get("lower_addr", 0)
    dut.pcie_rx_data.value = beat["data"]
    dut.pcie_rx_be.value = beat["be_lanes"]
    dut.pcie_rx_bar_hit.value = beat["bar_hit"]


class Bench:
    """Plays the link core on the receive stream, the register block on mmio and the transmit queue
    for host completions, and checks every handshake against a reference kept in arrival order."""

    def __init__(self, dut, seed=1):
        self.dut = dut
        self.rng = random.Random(seed)
        self.cycle = 0
        self.errors = []

        # Link core
        self.queue = deque()
        self.current = None
        self.beat_index = 0
        self.credits = {"ph": 0, "pd": 0, "nph": 0, "npd": 0}
        self.gap_prob = 0.0
        self.next_tag = 0
        self.reference = {}

        # Register side and transmit side
        self.mode = "always"
        self.ready_prob = 1.0
        self.low_run_prob = 0.0
        self.low_run_max = 1
        self.run_left = 0
        self.run_low = False
        self.tx_ready_prob = 1.0
        self.registers = {}
        self.responses = deque()
        self.last_response = 0

        # Requests and completions in arrival order
        self.writes = []
        self.writes_sent = 0
        self.writes_taken = 0
        self.reads = []
        self.reads_sent = 0
        self.reads_taken = 0
        self.nonposted = {}
        self.engine_beats = deque()
        self.engine_sent = 0
        self.engine_delivered = 0
        self.host_completions = []
        self.mmio_log = []
        self.stale_sent = 0
        self.stale_counted = 0
        self.unsupported_sent = 0
        self.unsupported_counted = 0

        # Events the tests look for
        self.read_held_cycles = 0
        self.delivered_while_read_waits = 0
        self.read_offered_cycles = 0

    async def start(self, run=True):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk, 2604, unit="ps").start())
        dut.rst_n.value = 0
        dut.completer_id.value = COMPLETER_ID
        for name in ("pcie_rx_valid", "pcie_rx_sop", "pcie_rx_eop", "pcie_rx_type", "pcie_rx_addr", "pcie_rx_len",
                     "pcie_rx_first_be", "pcie_rx_last_be", "pcie_rx_tag", "pcie_rx_req_id", "pcie_rx_cpl_id",
                     "pcie_rx_ro", "pcie_rx_ido", "pcie_rx_cpl_status", "pcie_rx_byte_count", "pcie_rx_lower_addr",
                     "pcie_rx_data", "pcie_rx_be", "pcie_rx_bar_hit", "mmio_req_ready", "mmio_rsp_valid",
                     "mmio_rsp_rdata", "tx_ready"):
            getattr(dut, name).value = 0
        for _ in range(5):
            await RisingEdge(dut.clk)
        dut.rst_n.value = 1

        # Check that no statistic or error report pulses in the first cycle after reset
        await ReadOnly()
        quiet = not (int(dut.stat_mmio_unsupp.value) or int(dut.stat_cpl_stale.value) or int(dut.err_valid.value))
        self.check(quiet, "a statistic or an error report pulsed in the first cycle after reset")
        if not run:
            return
        cocotb.start_soon(self.run())
        await self.wait(6)
        expected = {"ph": POSTED_CREDITS, "pd": POSTED_DATA_CREDITS, "nph": NONPOSTED_CREDITS,
                    "npd": NONPOSTED_CREDITS}
        self.check(self.credits == expected, f"credits announced {self.credits}, expected {expected}")
        dut._log.info("reset done, credits announced %s", self.credits)

    async def run(self):
        while True:
            await RisingEdge(self.dut.clk)
            self.cycle += 1
            self.drive()
            await ReadOnly()
            self.sample()

    def check(self, condition, text):
        if not condition:
            message = f"cycle {self.cycle}: {text}"
            self.dut._log.error(message)
            self.errors.append(message)

    def raise_errors(self):
        assert not self.errors, f"{len(self.errors)} errors, the first: {self.errors[0]}"

    async def wait(self, cycles):
        for _ in range(cycles):
            await RisingEdge(self.dut.clk)
        self.raise_errors()

    # Build TLPs in arrival order, with the reference register values
    def tag(self):
        self.next_tag = (self.next_tag + 1) % 1024
        return self.next_tag

    def host_write(self, offset, value, be=0xF, dwords=1, bar_hit=1):
        supported = dwords == 1 and bar_hit == 1
        address = BAR_BASE + offset
        lane = (address % 64) // 4
        tlp = {"kind": "write" if supported else "write_dropped", "offset": offset, "value": value, "be": be,
               "beats": [{"type": TLP_MWR, "addr": address, "len": dwords, "first_be": be,
                          "last_be": 0xF if dwords > 1 else 0, "tag": 0, "req_id": HOST_ID,
                          "data": value << (32 * lane), "be_lanes": 0xF << (4 * lane), "bar_hit": bar_hit}]}
        if supported:
            self.reference[offset] = merge(self.reference.get(offset, initial_value(offset)), value, be)
        self.queue.append(tlp)
        return tlp

    def host_read(self, offset, be=0xF, dwords=1, bar_hit=1, cas=False, ro=0, ido=0):
        supported = dwords == 1 and bar_hit == 1 and not cas
        address = BAR_BASE + offset
        tlp = {"kind": "read" if supported else "read_unsupported", "offset": offset, "be": be, "ro": ro,
               "ido": ido, "tag": self.tag(), "cas": cas,
               "expected": self.reference.get(offset, initial_value(offset)) if supported else None}
        tlp["beats"] = [{"type": TLP_CAS if cas else TLP_MRD, "addr": address, "len": 2 if cas else dwords,
                         "first_be": be, "last_be": 0xF if dwords > 1 or cas else 0, "tag": tlp["tag"],
                         "req_id": HOST_ID, "ro": ro, "ido": ido, "data": 0, "be_lanes": 0, "bar_hit": bar_hit}]
        self.queue.append(tlp)
        return tlp

    def completion(self, high, beats=1, low=None):
        tag = (high << 8) | (self.rng.randrange(256) if low is None else low)
        tlp = {"kind": "stale" if high == 0 else "cpl", "port": "lock" if high == 3 else "rd", "tag": tag,
               "beats": []}
        for index in range(beats):
            tlp["beats"].append({"type": TLP_CPLD, "addr": 0, "len": 16 * (beats - index), "first_be": 0,
                                 "last_be": 0, "tag": tag, "req_id": 0x0300, "cpl_id": 0x0010,
                                 "byte_count": 64 * (beats - index), "lower_addr": 0,
                                 "data": self.rng.getrandbits(512), "be_lanes": self.rng.getrandbits(64) | 1,
                                 "bar_hit": 0})
        self.queue.append(tlp)
        return tlp

    def set_mode(self, mode, ready_prob=1.0, low_run_prob=0.0, low_run_max=1):
        self.queue.append({"kind": "mode", "mode": mode, "ready_prob": ready_prob, "low_run_prob": low_run_prob,
                           "low_run_max": low_run_max, "beats": []})

    # Drive one cycle
    def untaken_writes(self):
        return self.writes_sent - self.writes_taken

    def may_start(self, tlp):
        kind = tlp["kind"]
        credits = self.credits
        if kind in ("write", "write_dropped"):
            return credits["ph"] >= 1 and credits["pd"] >= 1
        if kind in ("read", "read_unsupported"):
            return credits["nph"] >= 1 and (not tlp["cas"] or credits["npd"] >= 1)

        # Keep an engine completion within the hold the unit is built for. A register block that takes
        # a request every cycle never leaves more than one write ahead of it.
        if kind in ("cpl", "stale"):
            if self.mode == "always":
                return self.untaken_writes() <= 1
            return self.untaken_writes() == 0
        return True

    def apply_mode(self, item):
        # Enter a throttled mode only once the completions sent under the last one are out
        if item["mode"] != "always" and self.engine_delivered < self.engine_sent:
            return False

        # Enter the always-ready mode only once the queued requests have drained
        if item["mode"] == "always" and (self.untaken_writes() or self.reads_taken < self.reads_sent):
            return False
        self.mode = item["mode"]
        self.ready_prob = item["ready_prob"]
        self.low_run_prob = item["low_run_prob"]
        self.low_run_max = item["low_run_max"]
        self.run_left = 0
        return True

    def next_beat(self):
        if self.current is None:
            while self.queue and self.queue[0]["kind"] == "mode":
                if not self.apply_mode(self.queue[0]):
                    return None
                self.queue.popleft()
            if not self.queue or self.rng.random() < self.gap_prob or not self.may_start(self.queue[0]):
                return None
            self.current = self.queue.popleft()
            self.beat_index = 0
            self.take_credits(self.current)
        return self.current["beats"][self.beat_index]

    def take_credits(self, tlp):
        kind = tlp["kind"]
        if kind in ("write", "write_dropped"):
            self.credits["ph"] -= 1
            self.credits["pd"] -= 1
        elif kind in ("read", "read_unsupported"):
            self.credits["nph"] -= 1
            self.credits["npd"] -= int(tlp["cas"])

    def register_ready(self):
        if self.mode == "always":
            return 1
        if self.mode == "hold":
            return 0
        if self.run_left == 0:
            self.run_low = self.rng.random() < self.low_run_prob
            self.run_left = self.rng.randint(1, self.low_run_max) if self.run_low else 1
        self.run_left -= 1
        return 0 if self.run_low else int(self.rng.random() < self.ready_prob)

    def drive(self):
        dut = self.dut
        beat = self.next_beat()
        dut.pcie_rx_valid.value = int(beat is not None)
        if beat is not None:
            drive_beat(dut, beat, self.beat_index == 0, self.beat_index == len(self.current["beats"]) - 1)
        dut.mmio_req_ready.value = self.register_ready()
        if self.responses and self.responses[0][0] <= self.cycle:
            _, value = self.responses.popleft()
            dut.mmio_rsp_valid.value = 1
            dut.mmio_rsp_rdata.value = value
        else:
            dut.mmio_rsp_valid.value = 0
        dut.tx_ready.value = int(self.rng.random() < self.tx_ready_prob)

    # Sample one cycle
    def sample(self):
        dut = self.dut
        self.credits["ph"] += int(dut.pcie_rx_cred_ph.value)
        self.credits["pd"] += int(dut.pcie_rx_cred_pd.value)
        self.credits["nph"] += int(dut.pcie_rx_cred_nph.value)
        self.credits["npd"] += int(dut.pcie_rx_cred_npd.value)
        self.stale_counted += int(dut.stat_cpl_stale.value)
        self.unsupported_counted += int(dut.stat_mmio_unsupp.value)
        self.sample_receive()
        self.sample_register()
        self.sample_engine()
        self.sample_host()

    def sample_receive(self):
        dut = self.dut
        if not int(dut.pcie_rx_valid.value):
            return
        self.check(int(dut.pcie_rx_ready.value), "receive stream held")
        if not int(dut.pcie_rx_ready.value):
            return
        tlp = self.current
        if self.beat_index == 0:
            self.arrive(tlp)
        if tlp["kind"] == "cpl":
            beat = tlp["beats"][self.beat_index]
            self.engine_beats.append({"tlp": tlp, "sop": int(self.beat_index == 0),
                                      "eop": int(self.beat_index == len(tlp["beats"]) - 1), "beat": beat})
            self.engine_sent += 1
        self.beat_index += 1
        if self.beat_index == len(tlp["beats"]):
            self.current = None

    def arrive(self, tlp):
        tlp["arrival"] = self.cycle
        tlp["writes_before"] = self.writes_sent
        kind = tlp["kind"]
        if kind == "write":
            tlp["index"] = len(self.writes)
            self.writes.append(tlp)
            self.writes_sent += 1
        elif kind == "read":
            self.reads.append(tlp)
            self.reads_sent += 1
            self.nonposted[tlp["tag"]] = tlp
        elif kind == "read_unsupported":
            self.nonposted[tlp["tag"]] = tlp
            self.unsupported_sent += 1
        elif kind == "write_dropped":
            self.unsupported_sent += 1
        elif kind == "stale":
            self.stale_sent += 1

    def sample_register(self):
        dut = self.dut
        valid = int(dut.mmio_req_valid.value)
        ready = int(dut.mmio_req_ready.value)
        write = int(dut.mmio_req_write.value)
        waiting = self.reads[self.reads_taken] if self.reads_taken < self.reads_sent else None

        # Offer a read only once every earlier write has been taken, and ahead of later writes
        if valid and not write:
            self.read_offered_cycles += 1
            self.check(waiting is not None, "read offered with no read received")
            if waiting is not None:
                self.check(self.writes_taken == waiting["writes_before"],
                           f"read tag {waiting['tag']} offered with {self.writes_taken} writes taken, "
                           f"{waiting['writes_before']} received before it")
        if waiting is not None and self.writes_taken < waiting["writes_before"]:
            self.read_held_cycles += 1
        if not (valid and ready):
            return

        address = int(dut.mmio_req_addr.value)
        be = int(dut.mmio_req_be.value)
        if write:
            data = int(dut.mmio_req_wdata.value)
            self.mmio_log.append(("write", address, self.cycle))
            self.check(self.writes_taken < self.writes_sent, f"write to {address:#x} taken with none received")
            if self.writes_taken >= self.writes_sent:
                return
            expected = self.writes[self.writes_taken]
            self.check((address, data, be) == (expected["offset"], expected["value"], expected["be"]),
                       f"write {self.writes_taken} taken as {address:#x} {data:#x} be {be:#x}, sent to "
                       f"{expected['offset']:#x} {expected['value']:#x} be {expected['be']:#x}")
            if waiting is not None:
                self.check(expected["index"] < waiting["writes_before"],
                           f"write {expected['index']} taken ahead of read tag {waiting['tag']} received before it")
            expected["taken"] = self.cycle
            self.writes_taken += 1
            self.registers[address] = merge(self.registers.get(address, initial_value(address)), data, be)
            return

        self.mmio_log.append(("read", address, self.cycle))
        if waiting is None:
            return
        self.check((address, be) == (waiting["offset"], waiting["be"]),
                   f"read taken at {address:#x} be {be:#x}, read tag {waiting['tag']} was to "
                   f"{waiting['offset']:#x} be {waiting['be']:#x}")
        waiting["taken"] = self.cycle
        self.reads_taken += 1

        # Answer in order, three to six cycles later
        due = max(self.cycle + self.rng.randint(3, 6), self.last_response + 1)
        self.last_response = due
        self.responses.append((due, self.registers.get(address, initial_value(address))))

    def applied(self, count):
        """Whether the first count writes received have been applied in the register block."""
        if count == 0:
            return True
        last = self.writes[count - 1]
        return "taken" in last and last["taken"] + APPLY_DELAY <= self.cycle

    def sample_engine(self):
        dut = self.dut
        rd_valid, lock_valid = int(dut.rd_valid.value), int(dut.lock_valid.value)
        if not (rd_valid or lock_valid):
            return
        self.check(not (rd_valid and lock_valid), "completion beats on both ports")
        port = "lock" if lock_valid else "rd"
        prefix = port + "_"
        seen = {name: int(getattr(dut, prefix + name).value) for name in ("sop", "eop", "tag", "data", "be")}
        self.check(bool(self.engine_beats), f"{port} beat {seen['tag']:#x} with none outstanding")
        if not self.engine_beats:
            return
        entry = self.engine_beats.popleft()
        tlp = entry["tlp"]
        beat = entry["beat"]
        expected = {"sop": entry["sop"], "eop": entry["eop"], "tag": tlp["tag"], "data": beat["data"],
                    "be": beat["be_lanes"]}
        self.check(port == tlp["port"] and seen == expected,
                   f"{port} beat tag {seen['tag']:#x} sop {seen['sop']} eop {seen['eop']}, expected {tlp['port']} "
                   f"tag {tlp['tag']:#x} sop {entry['sop']} eop {entry['eop']}, data equal {seen['data'] == beat['data']}")

        # Deliver a completion only after the host writes received before it are applied
        self.check(self.applied(tlp["writes_before"]),
                   f"completion tag {tlp['tag']:#x} delivered before write {tlp['writes_before'] - 1} was applied")
        self.engine_delivered += 1
        if self.reads_taken < self.reads_sent:
            self.delivered_while_read_waits += 1

    def sample_host(self):
        dut = self.dut
        if not (int(dut.tx_valid.value) and int(dut.tx_ready.value)):
            return
        tag = int(dut.tx_tag.value)
        tlp = self.nonposted.pop(tag, None)
        self.check(tlp is not None, f"host completion with tag {tag:#x} that is not outstanding")
        if tlp is None:
            return
        self.host_completions.append((tag, self.cycle))
        seen = {"sop": int(dut.tx_sop.value), "eop": int(dut.tx_eop.value), "req_id": int(dut.tx_req_id.value),
                "cpl_id": int(dut.tx_cpl_id.value), "ro": int(dut.tx_ro.value), "ido": int(dut.tx_ido.value),
                "lower_addr": int(dut.tx_lower_addr.value), "type": int(dut.tx_type.value),
                "status": int(dut.tx_cpl_status.value), "len": int(dut.tx_len.value)}
        expected = {"sop": 1, "eop": 1, "req_id": HOST_ID, "cpl_id": COMPLETER_ID, "ro": tlp["ro"], "ido": tlp["ido"],
                    "lower_addr": (BAR_BASE + tlp["offset"]) & 0x7F}
        if tlp["kind"] == "read_unsupported":
            expected.update({"type": TLP_CPL, "status": CPL_UR, "len": 0})
            self.check(seen == expected, f"UR completion tag {tag:#x}: {seen}, expected {expected}")
            return

        expected.update({"type": TLP_CPLD, "status": CPL_SC, "len": 1})
        self.check(seen == expected, f"completion tag {tag:#x}: {seen}, expected {expected}")
        lane = (tlp["offset"] % 64) // 4
        value = (int(dut.tx_data.value) >> (32 * lane)) & MASK32
        self.check(int(dut.tx_byte_count.value) == 4 and int(dut.tx_be.value) == 0xF << (4 * lane),
                   f"completion tag {tag:#x}: byte count {int(dut.tx_byte_count.value)}, be {int(dut.tx_be.value):#x}")

        # Return the value of the last write received before the read, once that write is applied
        self.check(value == tlp["expected"],
                   f"read tag {tag:#x} of {tlp['offset']:#x} returned {value:#x}, expected {tlp['expected']:#x}")
        self.check(self.applied(tlp["writes_before"]),
                   f"read tag {tag:#x} answered before write {tlp['writes_before'] - 1} was applied")

    # Wait for everything sent to come out
    async def drain(self, limit=20000):
        for _ in range(limit):
            if (not self.queue and self.current is None and self.writes_taken == self.writes_sent
                    and self.engine_delivered == self.engine_sent and not self.nonposted):
                break
            await RisingEdge(self.dut.clk)
        self.raise_errors()
        assert not self.queue and self.current is None, f"{len(self.queue)} TLPs never sent"
        assert self.writes_taken == self.writes_sent, f"{self.writes_sent - self.writes_taken} writes never taken"
        assert self.engine_delivered == self.engine_sent, \
            f"{self.engine_sent - self.engine_delivered} completion beats never delivered"
        assert not self.nonposted, f"host requests never answered: {sorted(self.nonposted)}"

        # Let the last credits come back
        await self.wait(6)
        expected = {"ph": POSTED_CREDITS, "pd": POSTED_DATA_CREDITS, "nph": NONPOSTED_CREDITS,
                    "npd": NONPOSTED_CREDITS}
        assert self.credits == expected, f"credits held by the link core {self.credits}, expected {expected}"
        assert self.stale_counted == self.stale_sent, f"{self.stale_counted} stale counted, {self.stale_sent} sent"
        assert self.unsupported_counted == self.unsupported_sent, \
            f"{self.unsupported_counted} unsupported counted, {self.unsupported_sent} sent"


async def until(bench, condition, limit, text):
    for _ in range(limit):
        if condition():
            return
        await RisingEdge(bench.dut.clk)
    bench.raise_errors()
    raise AssertionError(f"{text} within {limit} cycles")


@cocotb.test()
async def reads_wait_for_writes(dut):
    bench = Bench(dut, seed=3)
    await bench.start()

    # Hold the register side and queue four writes ahead of two reads
    bench.mode = "hold"
    a, b, c = REGISTERS[1], REGISTERS[2], REGISTERS[4]
    writes = [bench.host_write(a, 0x11111111), bench.host_write(b, 0x22222222),
              bench.host_write(a, 0x33333333, be=0x3), bench.host_write(c, 0x44444444)]
    reads = [bench.host_read(a), bench.host_read(b, ro=1, ido=1)]
    await bench.wait(40)
    assert bench.writes_sent == 4 and bench.reads_sent == 2, "requests not all received"
    assert bench.writes_taken == 0 and bench.reads_taken == 0, "a request was taken while the register side held"
    assert bench.read_offered_cycles == 0, "a read was offered ahead of its earlier writes"
    assert not bench.host_completions, "a read was answered while its earlier writes waited"
    dut._log.info("4 writes and 2 reads held for 40 cycles, no read offered, %d held cycles", bench.read_held_cycles)

    # Take one request every fourth cycle
    bench.mode = "throttle"
    bench.ready_prob = 0.25
    await until(bench, lambda: bench.writes_taken == 4, 400, "the writes were not taken")
    assert bench.reads_taken == 0 or reads[0]["taken"] > writes[-1]["taken"], "a read was taken before a write"
    await bench.drain()
    assert [kind for kind, _, _ in bench.mmio_log] == ["write"] * 4 + ["read"] * 2, f"order {bench.mmio_log}"
    assert [tag for tag, _ in bench.host_completions] == [read["tag"] for read in reads], "completions out of order"
    dut._log.info("writes taken at %s, reads at %s, completions at %s",
                  [write["taken"] for write in writes], [read["taken"] for read in reads],
                  [cycle for _, cycle in bench.host_completions])

    # Repeat with writes arriving while the read already waits, and the transmit side throttled
    bench.mode = "hold"
    bench.tx_ready_prob = 0.3
    offered = bench.read_offered_cycles
    for index in range(3):
        bench.host_write(REGISTERS[index], 0xA0000000 + index)
    late = bench.host_read(REGISTERS[0])
    bench.host_write(REGISTERS[0], 0xBBBBBBBB)
    after = bench.host_read(REGISTERS[0])
    await bench.wait(30)
    assert bench.read_offered_cycles == offered, "a read was offered ahead of its earlier writes"
    bench.mode = "always"
    await bench.drain()
    assert late["expected"] == 0xA0000000 and after["expected"] == 0xBBBBBBBB
    dut._log.info("a read behind three writes returned %#x, the one after a later write %#x", late["expected"],
                  after["expected"])


@cocotb.test()
async def completions_pass_waiting_reads(dut):
    bench = Bench(dut, seed=5)
    await bench.start()

    # Hold a read at the head with no write ahead of it, then send completions
    bench.mode = "hold"
    read = bench.host_read(REGISTERS[3])
    await bench.wait(10)
    cpls = [bench.completion(1), bench.completion(3, beats=2), bench.completion(2, beats=3)]
    await until(bench, lambda: bench.engine_delivered == 6, 40, "completions not delivered")
    assert bench.reads_taken == 0, "the read was taken while the register side held"
    assert bench.delivered_while_read_waits == 6, "completions waited for the held read"
    dut._log.info("6 completion beats delivered while the read waited for the register side")
    bench.mode = "always"
    await bench.drain()

    # A completion received ahead of a held write flows, one behind it waits for the write
    bench.mode = "hold"
    before = bench.completion(1)
    bench.host_write(REGISTERS[1], 0x5555AAAA)
    behind_read = bench.host_read(REGISTERS[1])
    await bench.wait(30)
    assert bench.engine_delivered == bench.engine_sent, "a completion ahead of the held write waited"
    assert bench.reads_taken == bench.reads_sent - 1 and bench.read_held_cycles > 0, "the read did not wait"
    dut._log.info("completion ahead of a held write delivered, the read behind it held for %d cycles",
                  bench.read_held_cycles)
    bench.mode = "always"
    await bench.drain()
    behind = bench.completion(2)
    await bench.drain()
    assert behind_read["expected"] == 0x5555AAAA

    # Hold the transmit side: host completions wait, engine completions flow
    bench.tx_ready_prob = 0.0
    reads = [bench.host_read(REGISTERS[index]) for index in range(4)]
    await until(bench, lambda: bench.reads_taken == bench.reads_sent, 40, "reads not taken")
    start = bench.engine_delivered
    for _ in range(4):
        bench.completion(3)
    await until(bench, lambda: bench.engine_delivered == start + 4, 40, "completions stopped by the transmit side")
    assert all(read["tag"] in bench.nonposted for read in reads), "a host completion left with the transmit side held"
    bench.tx_ready_prob = 0.5
    await bench.drain()

    # Send completions straight behind writes, as the register block takes them
    for index in range(20):
        bench.host_write(REGISTERS[index % 6], index)
        bench.completion(1 + index % 3, beats=1 + index % 2)
    await bench.drain()
    dut._log.info("%d completion beats delivered in all, %d host completions", bench.engine_delivered,
                  len(bench.host_completions))
    assert before["arrival"] and behind["arrival"] and cpls


@cocotb.test()
async def read_behind_unsupported_head(dut):
    bench = Bench(dut, seed=7)
    await bench.start()

    # Hold an unsupported read at the head behind a write, with a read and a later write behind it
    bench.mode = "hold"
    offset = REGISTERS[2]
    bench.host_write(offset, 0x0000CAFE)
    bench.host_read(offset, dwords=2)
    read = bench.host_read(offset)
    bench.host_write(offset, 0xDEAD0000)
    await bench.wait(12)
    dut._log.info("write, unsupported read, read and later write queued behind the held register side")

    # Let the register side take every request from now on
    bench.mode = "always"
    await bench.drain()
    dut._log.info("mmio order %s", [kind for kind, _, _ in bench.mmio_log])
    assert read["expected"] == 0x0000CAFE


@cocotb.test()
async def ur_completion_held_by_transmit(dut):
    bench = Bench(dut, seed=9)
    await bench.start()

    # Hold the transmit side while a read's data arrives behind a waiting UR completion
    bench.tx_ready_prob = 0.0
    unsupported = bench.host_read(REGISTERS[0], bar_hit=2)
    read = bench.host_read(REGISTERS[1])
    await until(bench, lambda: bench.reads_taken == 1, 20, "the read was not taken")
    await bench.wait(12)
    dut._log.info("UR completion and a read's completion held by the transmit side")
    bench.tx_ready_prob = 1.0
    await bench.drain()
    assert [tag for tag, _ in bench.host_completions] == [unsupported["tag"], read["tag"]]


@cocotb.test()
async def random_mix(dut):
    seed = int(os.environ.get("RXQ_SEED", "1"))
    count = int(os.environ.get("RXQ_COUNT", "3000"))
    unsupported = os.environ.get("RXQ_UNSUPPORTED", "1") == "1"
    bench = Bench(dut, seed=seed)
    rng = random.Random(seed + 1000)
    dut._log.info("random mix of %d TLPs, seed %d, unsupported requests %s", count, seed,
                  "on" if unsupported else "off")
    await bench.start()

    sent = 0
    segment = 0
    while sent < count:
        # Pick the register and transmit sides for the next stretch
        if rng.random() < 0.3:
            bench.set_mode("always")
        else:
            bench.set_mode("throttle", ready_prob=rng.uniform(0.2, 1.0), low_run_prob=rng.uniform(0.0, 0.3),
                           low_run_max=rng.choice((4, 12, 40)))
        bench.tx_ready_prob = rng.uniform(0.3, 1.0)
        bench.gap_prob = rng.choice((0.0, 0.1, 0.4))
        for _ in range(rng.randint(20, 80)):
            pick = rng.random()
            offset = rng.choice(REGISTERS)
            if pick < 0.35:
                bench.host_write(offset, rng.getrandbits(32), be=rng.choice((0xF, 0xF, 0x1, 0x6, 0xC)))
            elif pick < 0.58:
                bench.host_read(offset, be=rng.choice((0xF, 0x1, 0x8)), ro=rng.randint(0, 1), ido=rng.randint(0, 1))
            elif pick < 0.9:
                bench.completion(rng.choice((1, 2, 3)), beats=rng.randint(1, 3))
            elif pick < 0.93:
                bench.completion(0)
            elif unsupported:
                variant = rng.randrange(4)
                if variant == 0:
                    bench.host_read(offset, dwords=2)
                elif variant == 1:
                    bench.host_read(offset, bar_hit=2)
                elif variant == 2:
                    bench.host_read(offset & ~0x7, cas=True)
                else:
                    bench.host_write(offset, rng.getrandbits(32), dwords=2)
            sent += 1

        # Let the queue run down before piling on more
        while len(bench.queue) > 40:
            await RisingEdge(dut.clk)
        bench.raise_errors()
        segment += 1
        if segment % 5 == 0:
            dut._log.info("cycle %d: %d TLPs queued, %d writes and %d reads taken, %d completion beats, "
                          "%d host completions", bench.cycle, sent, bench.writes_taken, bench.reads_taken,
                          bench.engine_delivered, len(bench.host_completions))

    bench.set_mode("always")
    bench.tx_ready_prob = 1.0
    await bench.drain(limit=50000)
    dut._log.info("seed %d: %d writes, %d reads, %d completion beats, %d host completions in %d cycles", seed,
                  bench.writes_taken, bench.reads_taken, bench.engine_delivered, len(bench.host_completions),
                  bench.cycle)
    dut._log.info("reads held behind writes for %d cycles, %d completion beats delivered while a read waited",
                  bench.read_held_cycles, bench.delivered_while_read_waits)
    assert bench.read_held_cycles > 0, "no read ever waited behind a write"
    assert bench.delivered_while_read_waits > 0, "no completion was delivered while a read waited"


class ResetLink:
    """Plays the link core by hand around a reset, with the register and transmit sides always ready, and
    records what the unit presents in every cycle."""

    OUTPUTS = ("pcie_rx_ready", "pcie_rx_cred_ph", "pcie_rx_cred_pd", "pcie_rx_cred_nph", "pcie_rx_cred_npd",
               "mmio_req_valid", "mmio_req_write", "tx_valid", "rd_valid", "lock_valid")
    CREDITS = ("pcie_rx_cred_ph", "pcie_rx_cred_pd", "pcie_rx_cred_nph", "pcie_rx_cred_npd")
    VALIDS = ("mmio_req_valid", "tx_valid", "rd_valid", "lock_valid")

    def __init__(self, dut):
        self.dut = dut
        self.bench = Bench(dut, seed=13)
        self.credits = dict.fromkeys(self.CREDITS, 0)

    async def start(self):
        await self.bench.start(run=False)
        await self.expect_announcement("the first reset")

    async def step(self, rst_n=1, beat=None, response=None, mmio_ready=1, tx_ready=1):
        dut = self.dut
        await RisingEdge(dut.clk)
        dut.rst_n.value = rst_n
        dut.mmio_req_ready.value = mmio_ready
        dut.tx_ready.value = tx_ready
        dut.pcie_rx_valid.value = int(beat is not None)
        if beat is not None:
            drive_beat(dut, beat, True, True)
        dut.mmio_rsp_valid.value = int(response is not None)
        dut.mmio_rsp_rdata.value = response or 0
        await ReadOnly()
        seen = {name: int(getattr(dut, name).value) for name in self.OUTPUTS}

        # Count released credits as the link core does, afresh from the first cycle after reset
        if rst_n:
            for name in self.CREDITS:
                self.credits[name] += seen[name]
        else:
            self.credits = dict.fromkeys(self.CREDITS, 0)
        return seen

    async def until(self, condition, limit, text):
        for _ in range(limit):
            seen = await self.step()
            if condition(seen):
                return seen
        raise AssertionError(f"{text} within {limit} cycles")

    async def expect_announcement(self, after):
        for _ in range(8):
            await self.step()
        expected = dict(zip(self.CREDITS, (POSTED_CREDITS, POSTED_DATA_CREDITS, NONPOSTED_CREDITS,
                                           NONPOSTED_CREDITS)))
        assert self.credits == expected, f"credits released after {after}: {self.credits}, expected {expected}"
        self.dut._log.info("credits announced after %s: %s", after, self.credits)

    async def reset(self, offered, cycles=4, sink_ready=1):
        """Hold rst_n low for cycles with the beat offered in each, then check the first cycle after. The
        failures are raised after that cycle, so that the checker reports a fault of reset first."""
        failures = []
        for index in range(cycles + 1):
            when = f"cycle {index + 1} of reset" if index < cycles else "the first cycle after reset"
            ready = sink_ready if index < cycles else 1
            seen = await self.step(rst_n=int(index == cycles), beat=offered if index < cycles else None,
                                   mmio_ready=ready, tx_ready=ready)
            released = {name: seen[name] for name in self.CREDITS if seen[name]}
            valids = [name for name in self.VALIDS if seen[name]]
            if seen["pcie_rx_ready"]:
                failures.append(f"pcie_rx_ready high in {when}" + (" with a beat offered" if index < cycles else ""))
            if released:
                failures.append(f"credits released in {when}: {released}")
            if valids:
                failures.append(f"{', '.join(valids)} high in {when}")
        await self.step()
        assert not failures, "; ".join(failures)
        self.dut._log.info("ready and valids low and no credit released in %d cycles of reset and the cycle after",
                           cycles)


@cocotb.test()
async def reset_with_posted_release(dut):
    link = ResetLink(dut)
    await link.start()

    # Reset right after the register side takes a host write, with a completion beat offered
    write = link.bench.host_write(REGISTERS[1], 0x12345678)["beats"][0]
    offered = link.bench.completion(1)["beats"][0]
    seen = await link.step(beat=write)
    assert seen["pcie_rx_ready"], "the host write was not taken"
    await link.until(lambda seen: seen["mmio_req_valid"] and seen["mmio_req_write"], 8, "the write was not offered")
    dut._log.info("host write taken by the register side, its posted credit release registered at this edge")
    await link.reset(offered)
    await link.expect_announcement("a reset with a posted release pending")


@cocotb.test()
async def reset_with_nonposted_release(dut):
    link = ResetLink(dut)
    await link.start()

    # Reset right after the transmit side takes a read completion, with a host write beat offered
    read = link.bench.host_read(REGISTERS[2])["beats"][0]
    offered = link.bench.host_write(REGISTERS[3], 0x0BADF00D)["beats"][0]
    seen = await link.step(beat=read)
    assert seen["pcie_rx_ready"], "the host read was not taken"
    await link.until(lambda seen: seen["mmio_req_valid"] and not seen["mmio_req_write"], 8,
                     "the read was not offered")
    for _ in range(2):
        await link.step()
    await link.step(response=0x5A5A5A5A)
    await link.until(lambda seen: seen["tx_valid"], 8, "the read completion was not offered")
    dut._log.info("read completion taken by the transmit side, its non-posted credit release registered at this edge")
    await link.reset(offered)
    await link.expect_announcement("a reset with a non-posted release pending")


@cocotb.test()
async def reset_with_outputs_busy(dut):
    link = ResetLink(dut)
    await link.start()

    for port, high in (("rd", 1), ("lock", 3)):
        # Measure the cycles from a completion beat to its valid
        beat = link.bench.completion(high)["beats"][0]
        await link.step(beat=beat)
        latency = 1
        while not (await link.step())[f"{port}_valid"]:
            latency += 1
            assert latency < 8, f"the {port} completion was not delivered"

        # Hold a read completion on txreq with the transmit side not ready
        read = link.bench.host_read(REGISTERS[4])["beats"][0]
        seen = await link.step(beat=read, tx_ready=0)
        assert seen["pcie_rx_ready"], "the host read was not taken"
        await link.until(lambda seen: seen["mmio_req_valid"] and not seen["mmio_req_write"], 8,
                         "the first read was not offered")
        await link.step(tx_ready=0)
        await link.step(response=0x600DF00D, tx_ready=0)
        for _ in range(8):
            seen = await link.step(mmio_ready=0, tx_ready=0)
            if seen["tx_valid"]:
                break
        assert seen["tx_valid"], "the read completion was not offered"

        # Hold a second read on mmio with the register side not ready
        read = link.bench.host_read(REGISTERS[5])["beats"][0]
        await link.step(beat=read, mmio_ready=0, tx_ready=0)
        for _ in range(8):
            seen = await link.step(mmio_ready=0, tx_ready=0)
            if seen["mmio_req_valid"]:
                break
        assert seen["mmio_req_valid"] and seen["tx_valid"], f"the second read was not held on mmio: {seen}"

        # Offer a completion so that its valid is due in the first cycle of reset
        beat = link.bench.completion(high)["beats"][0]
        await link.step(beat=beat, mmio_ready=0, tx_ready=0)
        for _ in range(latency - 1):
            await link.step(mmio_ready=0, tx_ready=0)
        dut._log.info("reset with a %s completion due %d cycles after its beat, a read held on mmio and a completion "
                      "held on txreq", port, latency)
        await link.reset(beat, sink_ready=0)
        await link.expect_announcement(f"a reset with the outputs busy and a {port} completion due")
