# Request and response frames

import struct
from dataclasses import dataclass, field

from scapy.layers.inet import IP, UDP
from scapy.layers.l2 import Ether

from dv.common import pkg
from dv.common.crc32c import key_field

REQ_HDR = struct.Struct(">HBBIBBH4s")
RESP_HDR = struct.Struct(">HBBIHBBI")
OP_GET = 0x01
OP_PUT = 0x02
OP_DELETE = 0x03
OP_MULTI_GET = 0x04
BATCH_MAX = 8
FLAG_IF_VERSION = 0x01
MAGIC = 0x554B


def mac_to_bytes(mac):
    return bytes.fromhex(mac.replace(":", ""))


def mac_to_int(mac):
    return int.from_bytes(mac_to_bytes(mac), "big")


def ip_to_int(ip):
    return int.from_bytes(bytes(int(p) for p in ip.split(".")), "big")


@dataclass
class Endpoint:
    mac: str
    ip: str
    port: int


@dataclass
class Request:
    opcode: int
    table: int
    request_id: int
    key: bytes
    value: bytes = b""
    client: Endpoint = None
    key_field_bytes: bytes = None
    flags: int = 0
    value_len_field: int = None
    expected: int = 0

    def udp_payload(self):
        value_len = len(self.value) if self.value_len_field is None else self.value_len_field
        header = REQ_HDR.pack(MAGIC, self.opcode, self.table, self.request_id, len(self.key) if self.key else 0,
                              self.flags, value_len, struct.pack(">I", self.expected & 0xFFFFFFFF))
        keyf = self.key_field_bytes if self.key_field_bytes is not None else key_field(self.key)
        return header + keyf + bytes(self.value)


@dataclass
class MultiGet:
    """A MULTI_GET of up to eight keys of one table. key_lengths, when given, replaces the eight
    key length bytes of the header, and key_fields the 32-byte key fields."""
    table: int
    request_id: int
    keys: list
    key_lengths: list = None
    key_fields: list = None
    client: Endpoint = None
    opcode: int = OP_MULTI_GET

    def udp_payload(self):
        lengths = self.key_lengths
        if lengths is None:
            lengths = [len(key) for key in self.keys] + [0] * (BATCH_MAX - len(self.keys))
        header = struct.pack(">HBBI", MAGIC, self.opcode, self.table, self.request_id) + bytes(lengths)
        fields = self.key_fields if self.key_fields is not None else [key_field(key) for key in self.keys]
        return header + b"".join(fields)


def build_frame(request, engine, client, **faults):
    """Build request frame bytes with scapy, then apply named faults."""
    payload = request.udp_payload()
    dst_mac = faults.get("dst_mac", engine.mac)
    frame = (Ether(dst=dst_mac, src=client.mac, type=faults.get("ethertype", 0x0800))
             / IP(src=client.ip, dst=faults.get("dst_ip", engine.ip), proto=faults.get("proto", 17),
                  flags=faults.get("ip_flags", 0), frag=faults.get("frag", 0), id=request.request_id & 0xFFFF,
                  ttl=64)
             / UDP(sport=client.port, dport=faults.get("dport", engine.port))
             / payload)
    data = bytearray(bytes(frame))
    if faults.get("udp_csum_zero"):
        data[40:42] = b"\x00\x00"
    if faults.get("bad_udp_csum"):
        data[40] ^= 0x55
    if faults.get("bad_ip_csum"):
        data[24] ^= 0x01
    if "ip_version_ihl" in faults:
        data[14] = faults["ip_version_ihl"]
        _fix_ip_checksum(data)
    if "udp_len_delta" in faults:
        udp_len = struct.unpack(">H", data[38:40])[0] + faults["udp_len_delta"]
        data[38:40] = struct.pack(">H", udp_len)
        _fix_udp_checksum(data)
    if "magic" in faults:
        data[42:44] = struct.pack(">H", faults["magic"])
        _fix_udp_checksum(data)
    if "key_len" in faults:
        data[50] = faults["key_len"]
        _fix_udp_checksum(data)
    if "opcode" in faults:
        data[44] = faults["opcode"]
        _fix_udp_checksum(data)
    if "truncate" in faults:
        del data[faults["truncate"]:]
    return bytes(data)


def _ones_sum(data):
    if len(data) % 2:
        data = bytes(data) + b"\x00"
    total = 0
    for i in range(0, len(data), 2):
        total += (data[i] << 8) | data[i + 1]
    while total >> 16:
        total = (total & 0xFFFF) + (total >> 16)
    return total


def ip_checksum_ok(ip_header):
    return _ones_sum(ip_header) == 0xFFFF


def _fix_ip_checksum(data):
    data[24:26] = b"\x00\x00"
    data[24:26] = struct.pack(">H", 0xFFFF - _ones_sum(data[14:34]))


def udp_checksum(src_ip, dst_ip, udp_segment):
    pseudo = bytes(src_ip) + bytes(dst_ip) + struct.pack(">BBH", 0, 17, len(udp_segment))
    segment = bytearray(udp_segment)
    segment[6:8] = b"\x00\x00"
    value = 0xFFFF - _ones_sum(pseudo + bytes(segment))
    return 0xFFFF if value == 0 else value


def _fix_udp_checksum(data):
    udp_len = struct.unpack(">H", data[38:40])[0]
    segment = data[34:34 + udp_len]
    data[40:42] = struct.pack(">H", udp_checksum(data[26:30], data[30:34], segment))


def fix_checksums(data):
    """Recompute the IPv4 and UDP checksums of frame bytes in place after fields were edited."""
    _fix_ip_checksum(data)
    _fix_udp_checksum(data)


@dataclass
class Response:
    opcode: int
    status: int
    request_id: int
    value_len: int
    table: int
    version: int
    value: bytes
    dst_mac: str
    dst_ip: str
    dst_port: int
    problems: list = field(default_factory=list)
    index: int = 0


def parse_response(data, engine):
    """Decode a response frame and list every field that breaks the format."""
    data = bytes(data)
    problems = []
    k = pkg.load()
    if len(data) < 58:
        raise AssertionError(f"response frame of {len(data)} bytes is shorter than 58")
    frame = Ether(data)
    ip = frame[IP]
    udp = frame[UDP]
    if frame.type != 0x0800:
        problems.append(f"EtherType {frame.type:#x}")
    if frame.src.lower() != engine.mac.lower():
        problems.append(f"source MAC {frame.src}")
    if ip.version != 4 or ip.ihl != 5:
        problems.append(f"IP version/IHL {ip.version}/{ip.ihl}")
    if ip.tos != 0 or ip.id != 0:
        problems.append(f"TOS {ip.tos} id {ip.id}")
    if int(ip.flags) != 2 or ip.frag != 0:
        problems.append(f"IP flags {ip.flags} frag {ip.frag}")
    if ip.ttl != k.RESP_IP_TTL or ip.proto != 17:
        problems.append(f"TTL {ip.ttl} protocol {ip.proto}")
    if ip.len != len(data) - 14:
        problems.append(f"IP total length {ip.len} for a {len(data)}-byte frame")
    if not ip_checksum_ok(data[14:34]):
        problems.append("IP header checksum")
    if ip.src != engine.ip:
        problems.append(f"source IP {ip.src}")
    if udp.sport != engine.port:
        problems.append(f"UDP source port {udp.sport}")
    if udp.len != ip.len - 20:
        problems.append(f"UDP length {udp.len}")
    raw_csum = struct.unpack(">H", data[40:42])[0]
    if raw_csum == 0:
        problems.append("UDP checksum sent as zero")
    elif raw_csum != udp_checksum(data[26:30], data[30:34], data[34:34 + udp.len]):
        problems.append(f"UDP checksum {raw_csum:#06x}")
    payload = data[42:34 + udp.len]
    magic, opcode, status, request_id, value_len, table, index, version = RESP_HDR.unpack(payload[:16])
    if magic != MAGIC:
        problems.append(f"magic {magic:#x}")
    if opcode == (OP_MULTI_GET | 0x80):
        if index >= BATCH_MAX:
            problems.append(f"key index {index}")
    elif index != 0:
        problems.append("reserved byte 11 not zero")
    value = payload[16:]
    with_value = status == k.ST_OK and opcode in (OP_GET | 0x80, OP_MULTI_GET | 0x80)
    if len(value) != (value_len if with_value else 0):
        problems.append(f"{len(value)} value bytes for value length {value_len} status {status}")
    return Response(opcode, status, request_id, value_len, table, version, bytes(value),
                    frame.dst.lower(), ip.dst, udp.dport, problems, index)


def frame_to_beats(data, beat_bytes=64):
    """Split frame bytes into (tdata, tkeep, tlast) beats."""
    beats = []
    for offset in range(0, len(data), beat_bytes):
        chunk = data[offset:offset + beat_bytes]
        beats.append((int.from_bytes(chunk, "little"), (1 << len(chunk)) - 1, offset + beat_bytes >= len(data)))
    return beats
