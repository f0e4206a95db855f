# TLPs with named fields

from dataclasses import dataclass, field

from cocotbext.pcie.core.tlp import CplStatus, Tlp, TlpAttr, TlpType
from cocotbext.pcie.core.utils import PcieId

from dv.common import pkg

LINE = 64

MRD, MWR, CAS, CPL, CPLD = 0, 1, 2, 3, 4
TYPE_NAMES = {MRD: "MRd", MWR: "MWr", CAS: "CAS", CPL: "Cpl", CPLD: "CplD"}
SC, UR, CRS, CA = 0, 1, 2, 4


@dataclass
class StreamTlp:
    """One TLP as it crosses the engine's PCIe ports."""

    ttype: int
    addr: int = 0
    len_dw: int = 0
    first_be: int = 0
    last_be: int = 0
    tag: int = 0
    req_id: int = 0
    cpl_id: int = 0
    ro: int = 0
    ido: int = 0
    cpl_status: int = 0
    byte_count: int = 0
    lower_addr: int = 0
    bar_hit: int = 0
    payload: bytes = b""
    valid_mask: list = field(default_factory=list)
    time: int = 0

    @property
    def name(self):
        return TYPE_NAMES.get(self.ttype, f"type{self.ttype}")

    @property
    def klass(self):
        return pkg.tlp_class(self.ttype)

    @property
    def has_data(self):
        return self.ttype in (MWR, CAS, CPLD)

    @property
    def start_lane(self):
        """Lane of the first payload DW."""
        if self.ttype in (CPL, CPLD):
            return self.lower_addr & 0x3C
        return self.addr & 0x3C

    def data_credits(self):
        if self.ttype == CAS:
            return 1
        return -(-len(self.payload) // 16) if self.has_data else 0

    def order_id(self):
        return self.cpl_id if self.ttype in (CPL, CPLD) else self.req_id

    def byte_enables(self):
        """Enabled payload bytes, per PCIe first and last byte enables."""
        if self.ttype in (CPL, MRD):
            return []
        count = len(self.payload)
        if self.ttype in (CAS, CPLD):
            return [True] * count
        mask = [True] * count
        for i in range(4):
            mask[i] = bool(self.first_be >> i & 1)
        if self.len_dw > 1:
            for i in range(4):
                mask[count - 4 + i] = bool(self.last_be >> i & 1)
        return mask

    def __repr__(self):
        text = f"{self.name} tag={self.tag:#05x}"
        if self.ttype in (MRD, MWR, CAS):
            text += f" addr={self.addr:#x} len={self.len_dw} req_id={self.req_id:#06x}"
        else:
            text += f" status={self.cpl_status} bc={self.byte_count} la={self.lower_addr:#x} len={self.len_dw}"
        return text + f" ro={self.ro} ido={self.ido}"


def pack_beats(tlp):
    """Beats (data, be) of a TLP, payload address-aligned on the lanes."""
    if not tlp.has_data:
        return [(0, 0)]
    start = tlp.start_lane
    enables = tlp.byte_enables()
    total = start + len(tlp.payload)
    beats = []
    for line in range(0, total, LINE):
        data = 0
        be = 0
        for lane in range(LINE):
            index = line + lane - start
            if 0 <= index < len(tlp.payload):
                data |= tlp.payload[index] << (8 * lane)
                if enables[index]:
                    be |= 1 << lane
        beats.append((data, be))
    return beats


def unpack_payload(tlp, beats):
    """Payload bytes and per-byte lane enables from received beats."""
    if not tlp.has_data:
        return b"", []
    start = tlp.start_lane
    count = 4 * tlp.len_dw
    payload = bytearray(count)
    mask = [False] * count
    for index in range(count):
        position = start + index
        beat = position // LINE
        if beat >= len(beats):
            break
        data, be = beats[beat]
        lane = position % LINE
        payload[index] = (data >> (8 * lane)) & 0xFF
        mask[index] = bool(be >> lane & 1)
    return bytes(payload), mask


def expected_beats(tlp):
    return -(-(tlp.start_lane + 4 * tlp.len_dw) // LINE) if tlp.has_data else 1


def to_rc(tlp):
    """Convert a stream TLP to a cocotbext-pcie TLP object."""
    out = Tlp()
    if tlp.ttype == MRD:
        out.fmt_type = TlpType.MEM_READ_64
    elif tlp.ttype == MWR:
        out.fmt_type = TlpType.MEM_WRITE_64
    elif tlp.ttype == CAS:
        out.fmt_type = TlpType.CAS_64
    elif tlp.ttype == CPL:
        out.fmt_type = TlpType.CPL
    else:
        out.fmt_type = TlpType.CPL_DATA
    out.address = tlp.addr & ~3
    out.length = tlp.len_dw if tlp.ttype != CPL else 0
    out.first_be = tlp.first_be
    out.last_be = tlp.last_be
    out.tag = tlp.tag
    out.requester_id = PcieId.from_int(tlp.req_id)
    out.completer_id = PcieId.from_int(tlp.cpl_id)
    out.status = CplStatus(tlp.cpl_status)
    out.byte_count = tlp.byte_count
    out.lower_address = tlp.lower_addr
    out.attr = TlpAttr((TlpAttr.RO if tlp.ro else 0) | (TlpAttr.IDO if tlp.ido else 0))
    if tlp.has_data:
        out.data = bytearray(tlp.payload)
    return out


def from_rc(rc_tlp, bar_hit=0):
    """Convert a cocotbext-pcie TLP object to a stream TLP."""
    types = {TlpType.MEM_READ: MRD, TlpType.MEM_READ_64: MRD, TlpType.MEM_WRITE: MWR, TlpType.MEM_WRITE_64: MWR,
             TlpType.CAS: CAS, TlpType.CAS_64: CAS, TlpType.CPL: CPL, TlpType.CPL_DATA: CPLD}
    ttype = types[rc_tlp.fmt_type]
    attr = int(rc_tlp.attr)
    return StreamTlp(
        ttype=ttype, addr=rc_tlp.address, len_dw=rc_tlp.length, first_be=rc_tlp.first_be, last_be=rc_tlp.last_be,
        tag=rc_tlp.tag, req_id=int(rc_tlp.requester_id), cpl_id=int(rc_tlp.completer_id),
        ro=int(bool(attr & TlpAttr.RO)), ido=int(bool(attr & TlpAttr.IDO)), cpl_status=int(rc_tlp.status),
        byte_count=rc_tlp.byte_count, lower_addr=rc_tlp.lower_address, bar_hit=bar_hit,
        payload=bytes(rc_tlp.data) if ttype in (MWR, CAS, CPLD) else b"")
