# Top-level testbench environment

import logging
import random
import struct
from collections import deque
from dataclasses import dataclass, field

from cocotb.triggers import RisingEdge
from cocotb.utils import get_sim_time
from cocotbext.pcie.core import RootComplex
from cocotbext.pcie.core.tlp import Tlp, TlpAttr, TlpType
from pyuvm import ConfigDB, uvm_analysis_port, uvm_component, uvm_env, uvm_subscriber

from dv.common import pkg
from dv.common.crc32c import key_hash
from dv.common.fabric import Fabric, FabricConfig
from dv.common.frames import (OP_MULTI_GET, Endpoint, MultiGet, Request, build_frame, frame_to_beats, ip_to_int,
                              mac_to_int, parse_response)
from dv.common.hostmem import HostMemory, TableImage, run_now
from dv.common.tlp import MRD, MWR, StreamTlp, expected_beats, from_rc, pack_beats, to_rc, unpack_payload
from dv.common.writers import SeqlockStats, WriterPool
from dv.model.errors import ErrorModel
from dv.model.kvs import EngineConfig, KvsModel, TableConfig
from dv.model.ordering import StreamChecker

CLOCK_NS = 4
HOST_BASE = 0x2_0000_0000
HOST_SIZE = 8 << 20
BAR0 = 0xFE00_0000
BAR2 = 0xFD00_0000
COMPLETER_ID = 0x0100
HOST_ID = 0x0000
CREDIT_LIMITS = {"ph": 255, "nph": 255, "cplh": 255, "pd": 4095, "npd": 4095, "cpld": 4095}
HEADER_WIDTHS = {"type": 3, "addr": 64, "len": 10, "first_be": 4, "last_be": 4, "tag": 10, "req_id": 16, "cpl_id": 16,
                 "ro": 1, "ido": 1, "cpl_status": 3, "byte_count": 12, "lower_addr": 7, "bar_hit": 6}

logging.getLogger("cocotb.pcie").setLevel(logging.WARNING)


class TestbenchError(AssertionError):
    pass


@dataclass
class TbConfig:
    seed: int = 1
    fabric: FabricConfig = field(default_factory=FabricConfig)
    mac_rx_gap: float = 0.1
    mac_tx_ready: float = 0.8
    pcie_tx_ready: float = 0.85
    pcie_rx_gap: float = 0.05
    progress_window: int = 6000
    lifetime_limit: int = 60000
    rx_ready_low_limit: int = 1
    rx_header_noise: bool = False
    report_every: int = 5000
    engine: EngineConfig = field(default_factory=EngineConfig)


def _int(handle):
    return int(handle.value)


class Signal:
    """Write-through cache so unchanged inputs cost no simulator access."""

    def __init__(self, handle, value=0):
        self.handle = handle
        self.value = None
        self.set(value)

    def set(self, value):
        if value != self.value:
            self.handle.value = value
            self.value = value


class MacRxDriver(uvm_component):
    """Receive-stream MAC: sends frames as 512-bit beats and honours tready."""

    def build_phase(self):
        self.tb = ConfigDB().get(self, "", "tb")
        dut = self.tb.dut
        self.tdata = Signal(dut.mac_rx_tdata)
        self.tkeep = Signal(dut.mac_rx_tkeep)
        self.tlast = Signal(dut.mac_rx_tlast)
        self.tuser = Signal(dut.mac_rx_tuser)
        self.tvalid = Signal(dut.mac_rx_tvalid)
        self.tready = dut.mac_rx_tready
        self.queue = deque()
        self.current = None
        self.index = 0
        self.accepted_frames = 0
        self.accepted_beats = 0
        self.reset_drops = []
        self.holding = False

    def send(self, frame, record=None, tuser=False, not_before=0):
        self.queue.append({"beats": frame_to_beats(frame), "record": record, "tuser": tuser,
                           "not_before": not_before, "frame": frame})

    def idle(self):
        return self.current is None and not self.queue

    def sample(self, now):
        self.holding = False
        if not self.tvalid.value:
            return
        if not _int(self.tready):
            self.holding = True
            return
        job = self.current
        if self.index == 0 and job["record"] is not None:
            job["record"].accepted = now
        self.index += 1
        self.accepted_beats += 1
        self.tb.progress(now)
        if self.index == len(job["beats"]):
            if job["record"] is not None:
                job["record"].sent = now
            self.accepted_frames += 1
            self.current = None
            self.index = 0

    def drive(self, now, force=False):
        if self.holding:
            return
        if self.current is None and self.queue and self.queue[0]["not_before"] <= now:
            self.current = self.queue.popleft()
            self.index = 0
        if self.current is None or (not force and self.tb.rng.random() < self.tb.cfg.mac_rx_gap):
            self.tvalid.set(0)
            return
        data, keep, last = self.current["beats"][self.index]
        self.tdata.set(data)
        self.tkeep.set(keep)
        self.tlast.set(int(last))
        self.tuser.set(int(last and self.current["tuser"]))
        self.tvalid.set(1)

    def on_reset(self):
        """The MAC drops the rest of a frame it had started to deliver."""
        if self.current is not None and self.index > 0:
            self.reset_drops.append(self.current)
            if self.current["record"] is not None:
                self.current["record"].fate = "lost"
            self.current = None
            self.index = 0
        self.holding = False
        self.tvalid.set(0)


class MacTxMonitor(uvm_component):
    """Transmit-stream MAC: random tready, frames reassembled and published."""

    def build_phase(self):
        self.tb = ConfigDB().get(self, "", "tb")
        dut = self.tb.dut
        self.tdata = dut.mac_tx_tdata
        self.tkeep = dut.mac_tx_tkeep
        self.tlast = dut.mac_tx_tlast
        self.tvalid = dut.mac_tx_tvalid
        self.tready = Signal(dut.mac_tx_tready)
        self.ap = uvm_analysis_port("ap", self)
        self.beats = bytearray()
        self.first_beat_time = None
        self.stalled = None
        self.frames = 0
        self.ready_override = None

    def sample(self, now):
        valid = _int(self.tvalid)
        if not valid:
            if self.stalled is not None:
                self.tb.problem(now, "mac_tx_tvalid dropped before the beat was taken")
            self.stalled = None
            return
        beat = (_int(self.tdata), _int(self.tkeep), _int(self.tlast))
        if self.stalled is not None and beat != self.stalled:
            self.tb.problem(now, "mac_tx beat changed while tready was low")
        if not self.tready.value:
            self.stalled = beat
            return
        self.stalled = None
        data, keep, last = beat
        self.tb.progress(now)
        count = keep.bit_length()
        if keep != (1 << count) - 1 or count == 0:
            self.tb.problem(now, f"mac_tx_tkeep {keep:#x} not contiguous from bit 0")
        if not last and count != 64:
            self.tb.problem(now, "partial mac_tx beat before tlast")
        if not self.beats:
            self.first_beat_time = now
        self.beats += data.to_bytes(64, "little")[:count]
        if last:
            frame = bytes(self.beats)
            self.beats = bytearray()
            self.frames += 1
            self.ap.write((frame, self.first_beat_time, now))

    def drive(self, now):
        if self.ready_override is not None:
            self.tready.set(self.ready_override)
        else:
            self.tready.set(int(self.tb.rng.random() < self.tb.cfg.mac_tx_ready))

    def on_reset(self):
        """The MAC discards the transmit frame in progress."""
        self.beats = bytearray()
        self.stalled = None


class HostAdapter:
    """Host side of the fabric: the root complex and its memory."""

    def __init__(self, tb):
        self.tb = tb
        self.rc = RootComplex()
        self.mem = HostMemory(HOST_BASE, HOST_SIZE, clock=lambda: tb.now)
        self.rc.mem_address_space.register_region(self.mem, HOST_BASE)
        self.rc.send = self.send_to_engine
        self.mmio_requests = {}
        self.landing_hooks = []
        self.cas_hooks = []

    async def send_to_engine(self, rc_tlp):
        tlp = from_rc(rc_tlp, bar_hit=getattr(rc_tlp, "bar_hit", 1))
        if tlp.ttype == MRD:
            self.mmio_requests[tlp.tag] = tlp
        self.tb.fabric.host_request(tlp)

    def add_window(self, base, size):
        """Sparse host memory outside the main region, for tables and objects at high addresses."""
        self.mem.add_window(base, size)

    def posted_write(self, tlp, time):
        for hook in self.landing_hooks:
            hook(tlp, time)
        start = tlp.addr & ~3
        if not self.mem.contains(start, 4 * tlp.len_dw):
            self.tb.problem(time, f"engine write outside host memory: {tlp!r}")
            return
        if self.mem._window(start, 4 * tlp.len_dw) is None:
            run_now(self.rc.handle_mem_write_tlp(to_rc(tlp)))
            return

        # Apply writes to a window here, because the root complex routes the upper half of the space to its BARs
        enables = tlp.byte_enables()
        index = 0
        while index < len(enables):
            end = index
            while end < len(enables) and enables[end]:
                end += 1
            if end > index:
                self.mem.store(start + index, tlp.payload[index:end], source="pcie")
            index = end + 1

    def cas_done(self, tlp, old, time):
        for hook in self.cas_hooks:
            hook(tlp, old, time)

    def engine_completion(self, tlp, time):
        request = self.mmio_requests.pop(tlp.tag, None)
        if request is None:
            self.tb.problem(time, f"completion for no host read: {tlp!r}")
            return
        self.tb.checker.check_mmio_completion(request, tlp, time)
        run_now(self.rc.handle_tlp(to_rc(tlp)))


class PcieLink(uvm_component):
    """Link core: converts the engine's TLP streams and keeps both credit books."""

    def build_phase(self):
        self.tb = ConfigDB().get(self, "", "tb")
        dut = self.tb.dut
        self.k = pkg.load()
        self.ap = uvm_analysis_port("ap", self)
        self.tx_valid = dut.pcie_tx_valid
        self.tx_ready = Signal(dut.pcie_tx_ready)
        self.tx = {name: getattr(dut, "pcie_tx_" + name) for name in (
            "sop", "eop", "type", "addr", "len", "first_be", "last_be", "tag", "req_id", "cpl_id", "ro", "ido",
            "cpl_status", "byte_count", "lower_addr", "data", "be")}
        self.rx = {name: Signal(getattr(dut, "pcie_rx_" + name)) for name in (
            "valid", "sop", "eop", "type", "addr", "len", "first_be", "last_be", "tag", "req_id", "cpl_id", "ro",
            "ido", "cpl_status", "byte_count", "lower_addr", "data", "be", "bar_hit")}
        self.rx_ready = dut.pcie_rx_ready
        self.cred_in = {name: Signal(getattr(dut, "pcie_tx_cred_" + name)) for name in CREDIT_LIMITS}
        self.cred_out = {name: getattr(dut, "pcie_rx_cred_" + name) for name in ("ph", "pd", "nph", "npd")}
        self.engine_credit = {"ph": 0, "pd": 0, "nph": 0, "npd": 0}
        self.engine_credit_max = {"ph": self.k.RXQ_POSTED_ENTRIES, "pd": self.k.RXQ_POSTED_DATA_CREDITS,
                                  "nph": self.k.RXQ_NONPOSTED_ENTRIES, "npd": self.k.RXQ_NONPOSTED_ENTRIES}
        self.tx_beats = []
        self.tx_header = None
        self.tx_stalled = False
        self.rx_current = None
        self.rx_index = 0
        self.rx_holding = False
        self.rx_low = 0
        self.tx_ready_override = None
        self.held_classes = set()
        self.last_credit_release = {}
        self.noise_rng = random.Random(self.tb.cfg.seed * 13 + 5)
        self.noise_beats = 0

    # engine to host
    def sample(self, now):
        if self.tx_stalled and not _int(self.tx_valid):
            self.tb.problem(now, "pcie_tx_valid dropped before the beat was taken")
        valid = _int(self.tx_valid)
        self.tx_stalled = bool(valid and not self.tx_ready.value)
        if valid and self.tx_ready.value:
            self.tb.progress(now)
            self._tx_beat(now)
        for name, handle in self.cred_out.items():
            value = _int(handle)
            if value:
                self.engine_credit[name] += value
                if self.engine_credit[name] > self.engine_credit_max[name]:
                    self.tb.problem(now, f"engine released {name} credits beyond its {self.engine_credit_max[name]}")
        self.rx_holding = False
        if self.rx["valid"].value:
            if _int(self.rx_ready):
                self._rx_beat_taken(now)
            else:
                self.rx_holding = True
        # Skip the edge of the release and the first cycle after it, when the engine still holds its readies low
        if not _int(self.rx_ready) and get_sim_time("ns") > self.tb.release_ns + CLOCK_NS:
            self.rx_low += 1
            if self.rx_low == self.tb.cfg.rx_ready_low_limit:
                self.tb.problem(now, f"pcie_rx_ready low for {self.rx_low} cycles outside reset")
        else:
            self.rx_low = 0

    def _tx_beat(self, now):
        tx = self.tx
        sop = _int(tx["sop"])
        if sop:
            if self.tx_header is not None:
                self.tb.problem(now, "pcie_tx_sop inside a TLP")
            self.tx_header = StreamTlp(
                ttype=_int(tx["type"]), addr=_int(tx["addr"]), len_dw=_int(tx["len"]), first_be=_int(tx["first_be"]),
                last_be=_int(tx["last_be"]), tag=_int(tx["tag"]), req_id=_int(tx["req_id"]),
                cpl_id=_int(tx["cpl_id"]), ro=_int(tx["ro"]), ido=_int(tx["ido"]),
                cpl_status=_int(tx["cpl_status"]), byte_count=_int(tx["byte_count"]),
                lower_addr=_int(tx["lower_addr"]))
            self.tx_beats = []
        elif self.tx_header is None:
            self.tb.problem(now, "pcie_tx beat without sop")
            return
        tlp = self.tx_header
        self.tx_beats.append((_int(tx["data"]), _int(tx["be"])) if tlp.has_data else (0, _int(tx["be"])))
        if _int(tx["eop"]):
            self.tx_header = None
            if len(self.tx_beats) != expected_beats(tlp):
                self.tb.problem(now, f"{tlp!r} has {len(tlp.payload)} beats, expected {expected_beats(tlp)}")
            if tlp.has_data:
                tlp.payload, tlp.valid_mask = unpack_payload(tlp, self.tx_beats)
                expected = pack_beats(tlp)
                if [be for _, be in expected] != [be for _, be in self.tx_beats][:len(expected)]:
                    self.tb.problem(now, f"{tlp!r}: be lanes do not match its byte enables")
            elif any(be for _, be in self.tx_beats):
                self.tb.problem(now, f"{tlp!r}: payload-free TLP with be set")
            self.tb.checker.on_engine_tlp(tlp, now)
            self.ap.write(tlp)
            self.tb.fabric.from_engine(tlp, now)

    # host to engine
    def _rx_beat_taken(self, now):
        self.rx_index += 1
        if self.rx_index == len(self.rx_beats):
            tlp, read = self.rx_current
            self.tb.fabric.delivered(tlp, read, now)
            for hook in self.tb.delivery_hooks:
                hook(tlp, read, now)
            self.rx_current = None

    def drive(self, now, force=False):
        self.tx_ready.set(self.tx_ready_override if self.tx_ready_override is not None
                          else int(self.tb.rng.random() < self.tb.cfg.pcie_tx_ready))
        released = self.tb.fabric.take_credit_release(CREDIT_LIMITS, self.held_classes)
        for name, signal in self.cred_in.items():
            signal.set(released[name])
        self.last_credit_release = released
        if self.rx_holding:
            return
        if self.rx_current is None:
            picked = None
            if force or self.tb.rng.random() >= self.tb.cfg.pcie_rx_gap:
                picked = self.tb.fabric.next_for_engine(self.engine_credit)
            if picked is None:
                self.rx["valid"].set(0)
                return
            tlp, read = picked
            if tlp.ttype == MWR:
                self.engine_credit["ph"] -= 1
                self.engine_credit["pd"] -= tlp.data_credits()
            elif tlp.ttype == MRD:
                self.engine_credit["nph"] -= 1
            self.rx_current = (tlp, read)
            self.rx_beats = pack_beats(tlp)
            self.rx_index = 0
            rx = self.rx
            rx["type"].set(tlp.ttype)
            rx["addr"].set(tlp.addr)
            rx["len"].set(tlp.len_dw & 0x3FF)
            rx["first_be"].set(tlp.first_be)
            rx["last_be"].set(tlp.last_be)
            rx["tag"].set(tlp.tag)
            rx["req_id"].set(tlp.req_id)
            rx["cpl_id"].set(tlp.cpl_id)
            rx["ro"].set(tlp.ro)
            rx["ido"].set(tlp.ido)
            rx["cpl_status"].set(tlp.cpl_status)
            rx["byte_count"].set(tlp.byte_count)
            rx["lower_addr"].set(tlp.lower_addr)
            rx["bar_hit"].set(tlp.bar_hit if tlp.ttype in (MRD, MWR) else 0)
        if self.tb.rng.random() < self.tb.cfg.pcie_rx_gap and self.rx_index > 0:
            self.rx["valid"].set(0)
            return
        if self.rx_index > 0 and self.tb.cfg.rx_header_noise:
            self._header_noise()
        data, be = self.rx_beats[self.rx_index]
        self.rx["sop"].set(int(self.rx_index == 0))
        self.rx["eop"].set(int(self.rx_index == len(self.rx_beats) - 1))
        self.rx["data"].set(data)
        self.rx["be"].set(be)
        self.rx["valid"].set(1)

    def _header_noise(self):
        """Drive random header fields on a beat after sop, where the engine must ignore them."""
        for name, width in HEADER_WIDTHS.items():
            self.rx[name].set(self.noise_rng.getrandbits(width))
        self.noise_beats += 1

    def on_reset(self, now):
        """Link-down behaviour: nothing in flight survives, credits start again."""
        self.rx_current = None
        self.rx_holding = False
        self.rx["valid"].set(0)
        self.tx_header = None
        self.tx_stalled = False
        self.engine_credit = {name: 0 for name in self.engine_credit}
        for signal in self.cred_in.values():
            signal.set(0)
        self.rx_low = 0
        self.tb.fabric.reset(now)
        self.tb.host.mmio_requests.clear()


class Scoreboard(uvm_subscriber):
    def build_phase(self):
        self.tb = ConfigDB().get(self, "", "tb")
        self.frames = []

    def write(self, item):
        frame, first, last = item
        tb = self.tb
        self.frames.append((first, last, frame))
        try:
            response = parse_response(frame, tb.engine_endpoint)
        except Exception as error:
            tb.problem(last, f"undecodable response frame ({error}): {frame.hex()}")
            return
        tb.batch_checker.on_response(response, last)
        record = tb.model.check_response(response, last)
        if record is not None:
            record.first_response_beat = first
            for listener in tb.response_listeners:
                listener(record, response)


class BatchChecker:
    """Answers and bucket reads of every MULTI_GET, seen at the MAC and PCIe ports.

    Each key of a batch that passed the frame checks gets exactly one answer with opcode 0x84 and its own
    index. Its first-attempt bucket reads are counted per group: the 64-byte reads of the group's bucket sent
    from the batch's last beat until a completion or a failure of a read of that bucket reaches the engine,
    or a key of the group answers. No key of the group can fail an attempt before then, so the count is at
    most the group's size. A group whose bucket another open request also reads is left out of the count.
    With exact set, the test promises that no key waits in a conflict chain and no bucket read fails, and each
    group must read its bucket exactly once over the whole batch.

    With sharing set, every counted group of two or more keys that no failed read touched must show exactly one
    first-attempt read, its leader's, and the checker bounds BUCKET_SHARED over all served batches. A key may
    wait in a chain only if another request with its full hash was open at some time between the batch's
    last beat and its first answer, and only a key that cannot wait is sure to follow its group's leader.
    """

    def __init__(self, tb):
        self.tb = tb
        self.answers = {}
        self.delivered = {}
        self.exact = False
        self.sharing = False
        self.cache_tables = set()
        self.problems = []
        self.groups_counted = 0
        self.groups_left_out = 0
        self.reads_saved = 0
        self.groups_shared = 0
        self.groups_open = 0
        self.shared_low = 0
        self.shared_high = 0

    def on_delivered(self, tlp, read, now):
        if read is not None and read.tlp.ttype == MRD and read.tlp.len_dw == 16:
            self.delivered.setdefault(read.tlp.addr, []).append(now)

    def on_response(self, response, now):
        model = self.tb.model
        ident = model.ident(response.dst_ip, response.dst_port, response.request_id)
        batch = model.batches.get(ident)
        if batch is None:
            if response.opcode == OP_MULTI_GET | 0x80:
                self.problems.append(f"{now}: MULTI_GET answer to request {response.request_id}, which is no batch")
            return
        if response.opcode != OP_MULTI_GET | 0x80:
            self.problems.append(f"{now}: opcode {response.opcode:#x} in an answer to MULTI_GET request "
                                 f"{response.request_id}")
        if response.index >= len(batch):
            self.problems.append(f"{now}: index {response.index} in an answer to MULTI_GET request "
                                 f"{response.request_id} of {len(batch)} keys")
        seen = self.answers.setdefault(id(batch), {})
        if response.index in seen:
            self.problems.append(f"{now}: second answer to key {response.index} of MULTI_GET request "
                                 f"{response.request_id} (first at {seen[response.index]})")
        else:
            seen[response.index] = now

    def bucket_of(self, batch, key):
        image = self.tb.tables.get(batch.request.table)
        return image.bucket_addr(key) if image is not None else None

    def _index(self):
        """Served requests by bucket, and the engine's 64-byte reads by address."""
        self.by_bucket = {}
        for record in self.tb.model.records.values():
            if record.fate != "serve" or record.accepted is None:
                continue
            image = self.tb.tables.get(record.request.table)
            if image is not None:
                self.by_bucket.setdefault(image.bucket_addr(record.request.key), []).append(record)
        self.by_hash = {}
        for record in self.tb.model.records.values():
            if record.fate != "drop" and record.accepted is not None:
                self.by_hash.setdefault(key_hash(record.request.key), []).append(record)
        self.line_reads = {}
        for tlp in self.tb.fabric.sent:
            if tlp.ttype == MRD and tlp.len_dw == 16:
                self.line_reads.setdefault(tlp.addr, []).append(tlp)

    def _others(self, batch, bucket, start, end):
        return any(record.batch is not batch and record.accepted <= end
                   and (record.answered is None or record.answered >= start)
                   for record in self.by_bucket.get(bucket, []))

    def _reads(self, bucket, start, end):
        return [t for t in self.line_reads.get(bucket, []) if start <= t.time <= end]

    def _may_wait(self, batch, record, admitted_by):
        """Whether another request with the key's full hash may have owned its conflict entry at admission."""
        return any(other.batch is not batch and other.accepted <= admitted_by
                   and (other.answered is None or other.answered >= batch.sent)
                   for other in self.by_hash.get(key_hash(record.request.key), []))

    def _may_hint(self, batch, record, admitted_by):
        """Whether the key may have used a cache hint: its table has had the cache enabled and a request with
        its table and full hash was answered OK before the key was admitted, so a fill may have committed."""
        table = batch.request.table
        if not self.cache_tables & {table}:
            return False
        return any(other.request.table == table and other.response is not None
                   and other.response.status == self.tb.k.ST_OK
                   and (getattr(other, "first_response_beat", None) or other.answered) <= admitted_by
                   for other in self.by_hash.get(key_hash(record.request.key), []))

    def check_reads(self, batch):
        """Problems of one answered batch's first-attempt bucket reads."""
        problems = []
        start = batch.sent
        failures = self.tb.fabric.failures
        if self.sharing:
            k = self.tb.k
            at_once = any(record.response is None or record.response.status == k.ST_BAD_TABLE
                          or getattr(record, "reconfigured", False) for record in batch)

            # The keys are admitted on consecutive cycles, all before the round trip of any key's first read
            admitted_by = min(record.answered for record in batch)
        for group in sorted(set(batch.groups)):
            members = batch.members(group)
            bucket = self.bucket_of(batch, batch[group].request.key)
            if bucket is None:
                continue
            answers = [batch[index].answered for index in members]
            last = max(answers)

            # Bound the followers that took the leader's line. A hinted key is neither leader nor follower,
            # and reads its own bucket when its cached attempt turns stale.
            must_share = False
            hinted = 0
            if self.sharing:
                failed = any(f.addr == bucket and f.detected >= start and f.sent <= last for f in failures)
                must_share = len(members) > 1 and not failed and not at_once
                hints = [index for index in members if self._may_hint(batch, batch[index], admitted_by)]
                hinted = len(hints)
                free = sum(1 for index in members if index not in hints
                           and not self._may_wait(batch, batch[index], admitted_by))
                self.shared_high += len(members) - 1
                if must_share:
                    self.shared_low += max(0, free - 1)
                if free < len(members):
                    self.groups_open += 1

            if self._others(batch, bucket, start, last):
                self.groups_left_out += 1
                if self.exact:
                    problems.append(f"MULTI_GET request {batch.request.request_id} group {group}: another "
                                    f"request read bucket {bucket:#x} too, so its reads cannot be counted exactly")
                continue
            self.groups_counted += 1
            ends = [min(answers)]
            ends += [time for time in self.delivered.get(bucket, []) if time >= start]
            ends += [f.detected for f in failures if f.addr == bucket and f.detected >= start]
            first = self._reads(bucket, start, min(ends))
            where = (f"MULTI_GET request {batch.request.request_id} group {group} (keys {members}, bucket "
                     f"{bucket:#x})")
            if len(first) > len(members):
                problems.append(f"{where}: {len(first)} first-attempt bucket reads at {[t.time for t in first]}, "
                                f"more than its {len(members)} keys")
            if must_share and hinted:
                unhinted = len(members) - hinted
                most = hinted + (1 if unhinted else 0)
                if len(first) > most or (unhinted and not first):
                    problems.append(f"{where}: {len(first)} first-attempt bucket reads at "
                                    f"{[t.time for t in first]}, expected {int(unhinted > 0)} to {most} with "
                                    f"{hinted} keys that may have used a cache hint")
                elif len(first) == 1 and unhinted >= 2:
                    self.groups_shared += 1
            elif must_share:
                if len(first) == 1:
                    self.groups_shared += 1
                else:
                    problems.append(f"{where}: {len(first)} first-attempt bucket reads at "
                                    f"{[t.time for t in first]}, expected only the leader's, shared by its "
                                    f"{len(members) - 1} followers")
            if self.exact:
                every = self._reads(bucket, start, last)
                if len(every) != 1:
                    problems.append(f"{where}: {len(every)} bucket reads at {[t.time for t in every]} between "
                                    f"the last beat at {start} and the last answer at {last}, expected one")
                else:
                    self.reads_saved += len(members) - 1
        return problems

    def final(self):
        problems = list(self.problems)
        self.groups_counted = self.groups_left_out = self.reads_saved = 0
        self.groups_shared = self.groups_open = self.shared_low = self.shared_high = 0
        self._index()
        for batch in self.tb.model.batches.values():
            if batch.fate == "lost":
                continue
            seen = self.answers.get(id(batch), {})
            missing = [index for index in range(len(batch)) if index not in seen and batch[index].fate != "lost"]
            if missing:
                problems.append(f"MULTI_GET request {batch.request.request_id} of {len(batch)} keys: no answer "
                                f"to keys {missing}")
            elif batch.fate == "serve" and all(record.fate == "serve" for record in batch):
                problems += self.check_reads(batch)
        if self.tb.model.batches:
            self.tb.log.info("batch bucket reads: %d groups counted, %d left out for other traffic%s",
                             self.groups_counted, self.groups_left_out,
                             f", {self.reads_saved} reads saved" if self.exact else "")
            if self.sharing:
                self.tb.log.info("batch sharing: %d counted groups read their bucket once for 2 or more keys, "
                                 "%d groups with a key that may have waited in a chain, BUCKET_SHARED bounds "
                                 "%d to %d", self.groups_shared, self.groups_open, self.shared_low,
                                 self.shared_high)
        return problems


class UkvEnv(uvm_env):
    def build_phase(self):
        self.mac_rx = MacRxDriver("mac_rx", self)
        self.mac_tx = MacTxMonitor("mac_tx", self)
        self.pcie = PcieLink("pcie", self)
        self.scoreboard = Scoreboard("scoreboard", self)

    def connect_phase(self):
        self.mac_tx.ap.connect(self.scoreboard.analysis_export)


class Testbench:
    """State shared by the agents and the cycle loop."""

    def __init__(self, dut, cfg, log):
        self.dut = dut
        self.cfg = cfg
        self.log = log
        self.k = pkg.load()
        self.rng = random.Random(cfg.seed)
        self.now = 0
        self.in_reset = True
        self.reset_check = 0
        self.problems = []
        self.last_progress = 0
        self.response_listeners = []
        self.engine_endpoint = Endpoint(cfg.engine.mac, cfg.engine.ip, cfg.engine.port)
        self.writers = WriterPool()
        self.writer_stats = []
        self.cycle_hooks = []
        self.host = HostAdapter(self)
        self.fabric = Fabric(self.host, cfg.fabric, random.Random(cfg.seed * 7 + 3))
        self.tables = {}
        self.model = KvsModel(cfg.engine, self.host.mem, self.tables)
        self.checker = StreamChecker(self)
        self.batch_checker = BatchChecker(self)
        self.delivery_hooks = [self.batch_checker.on_delivered]
        self.errors = ErrorModel(self)
        self.model.verdict = self.errors.verdict
        self.model.busy_after_restart = self.errors.busy_after_restart
        self.fabric.classify = self.read_kind
        self.next_request_id = 1
        self.clients = [Endpoint(f"02:00:00:00:01:{i:02x}", f"10.0.1.{i + 10}", 40000 + i) for i in range(8)]
        self.rst_n = Signal(dut.rst_n, 0)
        self.completer = Signal(dut.pcie_completer_id, COMPLETER_ID)
        self.env = None
        self.stopped = False
        self.release_time = None
        self.release_ns = 0

    def new_writer_stats(self):
        stats = SeqlockStats()
        self.writer_stats.append(stats)
        return stats

    def problem(self, now, text):
        if len(self.problems) < 200:
            self.problems.append(f"{now}: {text}")
            self.log.error("%d: %s", now, text)

    def progress(self, now):
        self.last_progress = now

    # cycle loop
    async def run(self):
        edge = RisingEdge(self.dut.clk)
        env = self.env
        while not self.stopped:
            await edge
            self.now += 1
            now = self.now
            self._reset_outputs_check(now)
            if self.in_reset or get_sim_time() == self.release_time:
                continue
            env.mac_rx.sample(now)
            env.mac_tx.sample(now)
            env.pcie.sample(now)
            self.fabric.tick(now)
            self.writers.tick(now)
            for hook in list(self.cycle_hooks):
                hook(now)
            self._watchdog(now)
            env.mac_rx.drive(now)
            env.mac_tx.drive(now)
            env.pcie.drive(now)
            if self.cfg.report_every and now % self.cfg.report_every == 0:
                self.log.info("cycle %d: %d requests answered, %d open, %d reads pending", now,
                              self.model.responses, len(self.model.outstanding()), len(self.fabric.pending))

    def _reset_outputs_check(self, now):
        if self.reset_check <= 0:
            return
        self.reset_check -= 1
        dut = self.dut
        busy = {"mac_rx_tready": dut.mac_rx_tready, "mac_tx_tvalid": dut.mac_tx_tvalid,
                "pcie_tx_valid": dut.pcie_tx_valid, "pcie_rx_ready": dut.pcie_rx_ready,
                "pcie_rx_cred_ph": dut.pcie_rx_cred_ph, "pcie_rx_cred_pd": dut.pcie_rx_cred_pd,
                "pcie_rx_cred_nph": dut.pcie_rx_cred_nph, "pcie_rx_cred_npd": dut.pcie_rx_cred_npd}
        for name, handle in busy.items():
            if _int(handle):
                self.problem(now, f"{name} high during reset or in the first cycle after it")

    def _watchdog(self, now):
        open_requests = self.model.outstanding()
        live = [r for r in open_requests if r.fate not in ("lost",) and r.accepted is not None]
        if live and now - self.last_progress > self.cfg.progress_window:
            self.problem(now, f"no progress for {self.cfg.progress_window} cycles with {len(live)} requests open")
            self.last_progress = now
        for record in live:
            if now - record.accepted > self.cfg.lifetime_limit and not getattr(record, "overdue", False):
                record.overdue = True
                self.problem(now, f"request {record.request.request_id} open for {self.cfg.lifetime_limit} cycles")
        if now % 256 == 0:
            for read in self.fabric.overdue(now):
                read.deadline = None
                self.problem(now, f"{read.tlp!r} sent at {read.sent} still pending: completions not taken")

    async def reset(self, cycles=8, first=False, drive_at_release=False, offer_first=False):
        """Hold rst_n low; the MAC and link core restart at a boundary.

        With drive_at_release the MAC, the link core and the credit inputs are
        driven in the same step that raises rst_n, so the engine sees them in
        the first cycle after reset. The cycle loop then skips the edge of the
        release, which would otherwise drive a second time before that cycle.

        With offer_first the MAC and the link core keep offering the beats and
        credits they drove for the first cycle of reset, as agents that see
        rst_n at the same edge as the engine, and drop them only after it.
        Call it once the cycle loop has driven the edge, so that those beats
        are the ones of that cycle.
        """
        self.rst_n.set(0)
        self.in_reset = True
        self.reset_check = cycles + 1
        env = self.env
        if offer_first:
            await RisingEdge(self.dut.clk)
            cycles -= 1
        if not first:
            env.mac_rx.on_reset()
            env.mac_rx.queue.clear()
            env.mac_rx.current = None
            env.mac_tx.on_reset()
            for record in self.model.outstanding():
                if record.fate != "lost":
                    record.fate = "lost"
        env.pcie.on_reset(self.now)
        self.fabric.cpl_timeout = self.k.CPL_TIMEOUT_RESET
        self.errors.reset(self.now)
        self.checker.reset()
        env.mac_tx.tready.set(0)
        env.pcie.tx_ready.set(0)
        for _ in range(cycles):
            await RisingEdge(self.dut.clk)
        self.rst_n.set(1)
        self.release_ns = get_sim_time("ns")
        self.in_reset = False
        self.last_progress = self.now + cycles
        if drive_at_release:
            self.release_time = get_sim_time()
            env.mac_rx.drive(self.now, force=True)
            env.mac_tx.drive(self.now)
            env.pcie.drive(self.now, force=True)

    def expect_no_response_for_lost(self):
        for ident, record in list(self.model.records.items()):
            if record.fate == "lost" and record.response is None:
                self.model.lost[ident] = (record, self.now)
                del self.model.records[ident]
                self.model.open.pop(ident, None)

    def read_kind(self, tlp):
        """Kind of an engine read: bucket, object, line, chunk0, chunk1, version or locked."""
        for image in self.tables.values():
            if image.base <= tlp.addr < image.base + (64 << image.geom):
                return "bucket"
        entry = self.checker._object_at(tlp.addr)
        if entry is None:
            return "other"
        grant = self.checker.grants.get(entry.addr)
        if grant is not None and not grant["released"]:
            return "locked"
        if tlp.len_dw == 1:
            return "version"
        if tlp.len_dw == 16 and entry.lines > 1:
            return "line"
        if entry.lines > 4:
            return "chunk0" if tlp.addr == entry.addr else "chunk1"
        return "object"

    # host memory and tables
    def add_table(self, table_id, geom, object_blocks, req_id=0x0200, put=True, ido=False, enable=True, base=None,
                  object_base=None, clear=True, delete=False, cache=False):
        base = base if base is not None else HOST_BASE + 0x10000 + table_id * 0x100000
        object_base = object_base if object_base is not None else base + (64 << geom)
        image = TableImage(self.host.mem, table_id, base, geom, object_base, object_blocks, self.rng, clear)
        self.tables[table_id] = image
        self.cfg.engine.tables[table_id] = TableConfig(base, geom, req_id, enable, put, ido, delete, cache)
        return image

    # frames
    def request(self, opcode, key, table=0, value=b"", client=None, **kwargs):
        request_id = self.next_request_id
        self.next_request_id += 1
        return Request(opcode, table, request_id, bytes(key), bytes(value),
                       client or self.clients[request_id % len(self.clients)], **kwargs)

    def multi_request(self, keys, table=0, client=None, **kwargs):
        request_id = self.next_request_id
        self.next_request_id += 1
        return MultiGet(table, request_id, [bytes(key) for key in keys],
                        client=client or self.clients[request_id % len(self.clients)], **kwargs)

    def send(self, request, faults=None, tuser=False, not_before=0, allowed=None):
        frame = build_frame(request, self.engine_endpoint, request.client, **(faults or {}))
        record = self.model.submit(request, frame, tuser, allowed=allowed)
        self.env.mac_rx.send(frame, record, tuser, not_before)
        return record

    def send_raw(self, frame, tuser=False, request=None, not_before=0):
        record = None
        if request is not None:
            record = self.model.submit(request, frame, tuser)
        self.env.mac_rx.send(frame, record, tuser, not_before)
        return record

    # MMIO through the root complex
    async def mmio_read(self, offset, bar=0, len_dw=1, first_be=0xF, ro=0, ido=0, timeout=40000):
        tlp = Tlp()
        tlp.fmt_type = TlpType.MEM_READ_64
        tlp.requester_id = HOST_ID
        tlp.address = (BAR0 if bar == 0 else BAR2) + offset
        tlp.length = len_dw
        tlp.first_be = first_be
        tlp.last_be = 0xF if len_dw > 1 else 0
        tlp.attr = TlpAttr((TlpAttr.RO if ro else 0) | (TlpAttr.IDO if ido else 0))
        tlp.bar_hit = 1 << bar
        completions = await self.host.rc.perform_nonposted_operation(tlp, timeout * CLOCK_NS, "ns")
        if not completions:
            raise TestbenchError(f"MMIO read of {offset:#x} got no completion within {timeout} cycles")
        cpl = completions[0]
        if cpl.status != 0:
            return None, int(cpl.status)
        return struct.unpack("<I", bytes(cpl.data[:4]))[0], 0

    async def read_reg(self, offset, **kwargs):
        value, status = await self.mmio_read(offset, **kwargs)
        if status:
            raise TestbenchError(f"MMIO read of {offset:#x} returned status {status}")
        return value

    async def write_reg(self, offset, value, bar=0, len_dw=1, first_be=0xF, data=None):
        tlp = Tlp()
        tlp.fmt_type = TlpType.MEM_WRITE_64
        tlp.requester_id = HOST_ID
        tlp.address = (BAR0 if bar == 0 else BAR2) + offset
        tlp.length = len_dw
        tlp.first_be = first_be
        tlp.last_be = 0xF if len_dw > 1 else 0
        tlp.data = bytearray(data if data is not None else struct.pack("<I", value & 0xFFFFFFFF))
        tlp.bar_hit = 1 << bar
        if bar == 0 and len_dw == 1 and first_be == 0xF:
            self.errors.register_written(self.now, offset, value)
            self._note_cache_bit(offset, value)
            if offset == self.k.REG_CPL_TIMEOUT:
                self.fabric.cpl_timeout = value
        await self.host.rc.perform_posted_operation(tlp)

    def _note_cache_bit(self, offset, value):
        """Tables that have had the cache enabled, where MULTI_GET keys may use hints."""
        k = self.k
        table, field = divmod(offset - k.REG_TABLE_BASE, k.REG_TABLE_STRIDE)
        if 0 <= table < 8 and field == k.REG_TBL_CTRL and value >> k.TBL_CTRL_CACHE & 1:
            self.batch_checker.cache_tables.add(table)

    async def read_stat(self, index):
        k = self.k
        low = await self.read_reg(k.REG_STAT_BASE + k.REG_STAT_STRIDE * index)
        high = await self.read_reg(k.REG_STAT_BASE + k.REG_STAT_STRIDE * index + 4)
        return (high & 0xFFFF) << 32 | low

    async def read_stats(self, names):
        return {name: await self.read_stat(getattr(self.k, name)) for name in names}

    async def configure(self, enable=True, **registers):
        """Program the engine from the model's configuration."""
        k = self.k
        cfg = self.cfg.engine
        mac = mac_to_int(cfg.mac)
        await self.write_reg(k.REG_MAC_LO, mac & 0xFFFFFFFF)
        await self.write_reg(k.REG_MAC_HI, mac >> 32)
        await self.write_reg(k.REG_IP_ADDR, ip_to_int(cfg.ip))
        await self.write_reg(k.REG_UDP_PORT, cfg.port)
        for name, value in registers.items():
            await self.write_reg(getattr(k, "REG_" + name), value)
        for table_id, table in cfg.tables.items():
            if table_id >= cfg.tables_built:
                continue
            base = k.REG_TABLE_BASE + k.REG_TABLE_STRIDE * table_id
            await self.write_reg(base + k.REG_TBL_BASE_LO, table.base & 0xFFFFFFFF)
            await self.write_reg(base + k.REG_TBL_BASE_HI, table.base >> 32)
            await self.write_reg(base + k.REG_TBL_GEOMETRY, table.geom)
            await self.write_reg(base + k.REG_TBL_REQ_ID, table.req_id)
            ctrl = ((table.enable << k.TBL_CTRL_ENABLE) | (table.put << k.TBL_CTRL_PUT)
                    | (table.ido << k.TBL_CTRL_IDO) | (table.delete << k.TBL_CTRL_DELETE)
                    | (table.cache << k.TBL_CTRL_CACHE))
            await self.write_reg(base + k.REG_TBL_CTRL, ctrl)
        if enable:
            await self.write_reg(k.REG_CTRL, 1 << k.CTRL_ENABLE)
        ident = await self.read_reg(k.REG_ID)
        if ident != k.ID_VALUE:
            raise TestbenchError(f"ID register reads {ident:#x}, expected {k.ID_VALUE:#x}")

    async def cycles(self, count):
        for _ in range(count):
            await RisingEdge(self.dut.clk)

    async def wait_for(self, condition, limit, what):
        start = self.now
        while not condition():
            if self.now - start > limit:
                raise TestbenchError(f"{what} did not happen within {limit} cycles")
            await RisingEdge(self.dut.clk)

    async def drain(self, limit=30000):
        """Wait for every request to be answered and every read to complete."""
        await self.wait_for(lambda: self.env.mac_rx.idle(), limit, "MAC receive queue drained")
        await self.wait_for(lambda: not [r for r in self.model.outstanding() if r.fate != "lost"], limit,
                            "every request answered")
        await self.wait_for(lambda: not [r for r in self.fabric.pending.values() if not r.abandoned], limit,
                            "every engine read completed")
        await self.wait_for(lambda: not self.fabric.posted_in_flight(), limit, "every engine write landed")
        await self.cycles(50)

    async def check_errors(self, counters=True, log=True, msi=True):
        """Compare the error counters, the error log and the MSI writes with the error model."""
        k = self.k
        problems = []
        if counters:
            expected = self.errors.expected_counters(self.now)
            names = [name for name in expected if name != "STAT_CPL_STALE"] + ["STAT_CPL_STALE"]
            seen = await self.read_stats(names)
            for name in names:
                if expected[name] is None:
                    problems.append(f"{name}: the model cannot tell which request owns every failed read")
                elif seen[name] != expected[name]:
                    problems.append(f"{name} {seen[name]}, expected {expected[name]}")
        expected_log, msis = self.errors.expected_log(self.now)
        if log:
            seen = {"ERR_STATUS": await self.read_reg(k.REG_ERR_STATUS),
                    "ERR_COUNT": await self.read_reg(k.REG_ERR_COUNT)}
            if "ERR_CODE" in expected_log:
                seen["ERR_CODE"] = await self.read_reg(k.REG_ERR_CODE)
                seen["ERR_ADDR"] = await self.read_reg(k.REG_ERR_ADDR_LO) | await self.read_reg(k.REG_ERR_ADDR_HI) << 32
                seen["ERR_INFO"] = await self.read_reg(k.REG_ERR_INFO)
            for name, value in expected_log.items():
                if isinstance(value, frozenset):
                    if seen[name] not in value:
                        problems.append(f"{name} {seen[name]:#x}, expected one of {sorted(hex(v) for v in value)}")
                elif seen[name] != value:
                    problems.append(f"{name} {seen[name]:#x}, expected {value:#x}")
        if msi:
            sent = [(time, struct.unpack("<I", tlp.payload[:4])[0]) for time, tlp in self.checker.msi]
            if [data for _, data in sent] != [data for _, data in msis]:
                problems.append(f"MSI writes {sent}, expected data {[data for _, data in msis]} "
                                f"for the errors captured at {[time for time, _ in msis]}")
            for (time, data), (captured, _) in zip(sent, msis):
                if time < captured:
                    problems.append(f"MSI at {time} before the error it reports was captured at {captured}")
        for text in problems:
            self.problem(self.now, text)
        self.log.info("error state checked: log %s, %d MSI writes%s", expected_log, len(msis),
                      f", {len(problems)} differences" if problems else "")
        return problems

    def final_checks(self, credits=True):
        problems = list(self.problems)
        problems += self.fabric.problems
        problems += self.errors.restart_problems()
        problems += self.checker.final()
        problems += self.batch_checker.final()
        problems += self.model.final_checks(self.now)
        problems += [p for p in self.model.problems if p not in problems]
        if credits and not self.in_reset:
            for name, value in self.env.pcie.engine_credit.items():
                if value != self.env.pcie.engine_credit_max[name]:
                    problems.append(f"engine receive credit {name} at {value} after draining, "
                                    f"expected {self.env.pcie.engine_credit_max[name]}")
        if problems:
            text = "\n".join(problems[:40])
            raise TestbenchError(f"{len(problems)} problems:\n{text}")
