# CRC, frames, host memory and TLP packing

import random
import struct

import pytest
from scapy.layers.inet import IP, UDP
from scapy.layers.l2 import Ether

from dv.common import pkg
from dv.common.crc32c import colliding_key, crc32c, crc32c_bitwise, key_field, key_hash
from dv.common.frames import Endpoint, Request, build_frame, frame_to_beats, parse_response, udp_checksum
from dv.common.hostmem import HostMemory, TableImage, decode_object, lines_for, object_bytes, put_image
from dv.common.tlp import CAS, CPLD, MRD, MWR, StreamTlp, expected_beats, pack_beats, unpack_payload
from dv.top.tests_py.helpers import BASE, Clock

ENGINE = Endpoint("02:00:00:00:00:01", "10.0.0.1", 7000)
CLIENT = Endpoint("02:00:00:00:01:05", "10.0.1.5", 40005)


def test_crc32c_check_value():
    assert crc32c(b"123456789") == 0xE3069283
    assert crc32c_bitwise(b"123456789") == 0xE3069283


def test_crc32c_table_matches_definition():
    rng = random.Random(3)
    for _ in range(50):
        data = bytes(rng.getrandbits(8) for _ in range(rng.randint(0, 40)))
        assert crc32c(data) == crc32c_bitwise(data)


def test_key_hash_covers_padded_field_and_length():
    assert key_hash(b"abc") == crc32c(b"abc" + bytes(29) + b"\x03")
    assert key_hash(b"abc") != key_hash(b"abc\x00")
    with pytest.raises(ValueError):
        key_field(b"x" * 33)


@pytest.mark.parametrize("full", [False, True])
def test_colliding_key_shares_bucket_and_signature(full):
    key = b"key-000001-abcde"
    other = colliding_key(key, 6, random.Random(1), same_full_hash=full)
    assert other != key and len(other) == len(key)
    assert key_hash(other) >> 16 == key_hash(key) >> 16
    assert key_hash(other) & 63 == key_hash(key) & 63
    assert (key_hash(other) == key_hash(key)) == full


def test_get_frame_layout():
    frame = build_frame(Request(1, 2, 0x01020304, b"hello"), ENGINE, CLIENT)
    assert len(frame) == 90
    parsed = Ether(frame)
    assert parsed[IP].dst == ENGINE.ip and parsed[UDP].dport == ENGINE.port and parsed[IP].len == 76
    assert frame[42:44] == b"\x55\x4b" and frame[44] == 1 and frame[45] == 2
    assert frame[46:50] == b"\x01\x02\x03\x04" and frame[50] == 5
    assert frame[58:63] == b"hello" and frame[63:90] == bytes(27)


def test_put_frame_value_offset():
    frame = build_frame(Request(2, 0, 9, b"k", b"VALUE"), ENGINE, CLIENT)
    assert len(frame) == 95 and frame[90:95] == b"VALUE" and frame[52:54] == b"\x00\x05"


def _response(status=0, value=b"", version=4, fix_csum=True):
    header = struct.pack(">HBBIHBBI", 0x554B, 0x81, status, 77, len(value), 0, 0, version)
    frame = bytearray(bytes(Ether(dst=CLIENT.mac, src=ENGINE.mac) / IP(src=ENGINE.ip, dst=CLIENT.ip, flags=2, ttl=64, id=0)
                            / UDP(sport=ENGINE.port, dport=CLIENT.port) / (header + value)))
    if not fix_csum:
        frame[40:42] = b"\x00\x00"
    return bytes(frame)


def test_parse_good_response():
    response = parse_response(_response(value=b"abc"), ENGINE)
    assert response.problems == []
    assert (response.status, response.request_id, response.value, response.version) == (0, 77, b"abc", 4)


def test_parse_flags_zero_udp_checksum_and_missing_value():
    assert any("zero" in p for p in parse_response(_response(fix_csum=False), ENGINE).problems)
    bad = bytearray(_response(value=b"abc"))
    bad[22] = 63
    assert parse_response(bytes(bad), ENGINE).problems


def test_udp_checksum_never_zero():
    assert udp_checksum(b"\x00" * 4, b"\x00" * 4, b"\x00" * 8) != 0


def test_frame_beats():
    beats = frame_to_beats(bytes(range(90)))
    assert len(beats) == 2 and beats[0][1] == (1 << 64) - 1 and beats[1][1] == (1 << 26) - 1
    assert beats[1][2] and not beats[0][2]


def test_history_between_and_cas():
    clock = Clock()
    mem = HostMemory(BASE, 4096, clock=clock)
    mem.watch(BASE + 64, 64)
    clock.now = 10
    mem.store32(BASE + 64, 2)
    clock.now = 20
    assert mem.cas32(BASE + 64, 2, 3) == 2
    assert mem.cas32(BASE + 64, 2, 5) == 3
    clock.now = 30
    mem.store32(BASE + 64, 4)
    history = mem.history[BASE + 64]
    versions = [struct.unpack("<I", s[:4])[0] for s in history.between(15, 25)]
    assert versions == [2, 3]
    assert [struct.unpack("<I", s[:4])[0] for s in history.between(0, 5)] == [0]


def test_table_placement_rule_and_slots():
    clock = Clock()
    mem = HostMemory(BASE, 1 << 20, clock=clock)
    image = TableImage(mem, 0, BASE, 4, BASE + 0x10000, 256, random.Random(2))
    for index in range(60):
        value = bytes(index % 7 for _ in range([10, 100, 216, 300, 472][index % 5]))
        entry = image.insert(b"key%03d" % index, value)
        size = entry.lines * 64
        if size <= 256:
            assert entry.addr // 256 == (entry.addr + size - 1) // 256
        else:
            assert entry.addr % 256 == 0
        word = struct.unpack("<Q", mem.load(entry.bucket_addr + 8 * entry.slot, 8))[0]
        assert word & 0xFFFF == key_hash(entry.key) >> 16
        assert word >> 16 & 0xF == entry.lines and (word >> 20) << 6 == entry.addr
        assert decode_object(mem.load(entry.addr, size))["value"] == value


def test_sparse_window_at_the_top_of_the_address_space():
    clock = Clock()
    mem = HostMemory(BASE, 4096, clock=clock)
    top = (1 << 64) - (1 << 22)
    mem.add_window(top, 1 << 22)
    assert mem.contains(top + 100, 64) and not mem.contains(top - 64, 64)
    assert mem.load((1 << 64) - 64, 64) == bytes(64)
    mem.store(top + 4094, b"abcd")
    assert mem.load(top + 4092, 8) == bytes(2) + b"abcd" + bytes(2)
    mem.watch(top + 4096, 64)
    clock.now = 5
    mem.store32(top + 4096, 7)
    assert mem.history[top + 4096].at(5)[:4] == bytes([7, 0, 0, 0])
    with pytest.raises(ValueError):
        mem.add_window(top - 64, 128)
    with pytest.raises(IndexError):
        mem.load(top - 64, 4)


def test_table_in_a_window_and_slot_size_zero():
    clock = Clock()
    mem = HostMemory(BASE, 4096, clock=clock)
    base = 0x0000_FFFF_FFE0_0000
    mem.add_window(base, (64 << 16) + 0x10000)
    image = TableImage(mem, 0, base, 16, base + (64 << 16), 256, random.Random(1), clear=False)
    entry = image.insert(b"alpha", b"one", slot_lines=0, addr=base + (64 << 16) + 0xFFC0)
    word = struct.unpack("<Q", mem.load(entry.bucket_addr + 8 * entry.slot, 8))[0]
    assert word >> 16 & 0xF == 0 and entry.size == 0 and (word >> 20) << 6 == entry.addr
    assert 255 not in image.free_blocks


def test_put_image_layout():
    image = put_image(b"key", b"abc", 2)
    assert len(image) == 124
    assert image[:4] == bytes([3, 1, 3, 0]) and image[4:7] == b"key" and image[36:39] == b"abc"
    assert object_bytes(b"key", b"abc", 6, 2)[4:] == image and lines_for(24) == 1 and lines_for(25) == 2


def test_tlp_pack_unpack_round_trip():
    rng = random.Random(4)
    for _ in range(40):
        addr = 0x1000 + 4 * rng.randrange(0, 64)
        length = rng.randint(1, 64)
        tlp = StreamTlp(MWR, addr=addr, len_dw=length, first_be=0xE, last_be=0x7 if length > 1 else 0,
                        payload=bytes(rng.getrandbits(8) for _ in range(4 * length)))
        beats = pack_beats(tlp)
        assert len(beats) == expected_beats(tlp)
        payload, mask = unpack_payload(tlp, beats)
        assert payload == tlp.payload and mask == tlp.byte_enables()


def test_completion_lanes_follow_lower_address():
    cpl = StreamTlp(CPLD, len_dw=1, lower_addr=0x48, byte_count=4, payload=b"\x01\x02\x03\x04")
    (data, be), = pack_beats(cpl)
    assert be == 0xF << 8 and (data >> 64) & 0xFFFFFFFF == 0x04030201


def test_cas_data_credit_and_payload_free_beats():
    cas = StreamTlp(CAS, addr=0x40, len_dw=2, payload=bytes(8))
    assert cas.data_credits() == 1 and pack_beats(cas)[0][1] == 0xFF
    assert pack_beats(StreamTlp(MRD, addr=0, len_dw=16)) == [(0, 0)]


def test_package_constants_and_order_rule():
    k = pkg.load()
    assert k.ORDER_TABLE == [[2, 0, 0], [1, 1, 0], [2, 0, 1]]
    assert k.must_wait(0, 0, 0, 1, 0, 1) and not k.must_wait(0, 1, 0, 1, 0, 1)
    assert not k.must_wait(0, 0, 1, 1, 0, 2) and k.must_wait(0, 0, 1, 1, 0, 1)
    assert k.must_wait(0, 0, 1, 1, 0, 2, ido_built=False)
    assert k.must_wait(1, 1, 1, 1, 0, 2) and not k.must_wait(1, 0, 0, 1, 2, 1)
    assert k.must_wait(2, 0, 1, 0x100, 0, 0x100) and not k.must_wait(2, 0, 1, 0x100, 0, 0x200)
    assert not k.must_wait(0, 0, 0, 1, 1, 1) and not k.must_wait(0, 0, 0, 1, 2, 1)
    assert k.REG_STAT_BASE == 0x400 and k.NUM_STATS == 50 and k.ST_BAD_TABLE == 6
    assert (k.STAT_CACHE_HITS, k.STAT_CACHE_STALE, k.STAT_CACHE_FILLS, k.STAT_CACHE_FILL_DROPS) == (46, 47, 48, 49)
    assert k.REG_CACHE_CAP == 0x00C and k.TBL_CTRL_CACHE == 4


def test_generated_tables_agree_with_package():
    generated = pytest.importorskip("dv.common.ukv_tables", reason="ukv_tables not generated yet")
    names, _, _ = pkg.parse_package_fallback()
    for name in dir(generated):
        if name.isupper() and name in names and name not in ("ORDER_TABLE", "ORDER_FREE"):
            value = getattr(generated, name)
            if isinstance(value, int):
                assert value == names[name], name
    if hasattr(generated, "ORDER_TABLE"):
        assert pkg._normalize_order(generated.ORDER_TABLE) == names["ORDER_TABLE"]
