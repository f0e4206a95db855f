# Release 1.1 frame classification of the directed tests

import random
import struct
from types import SimpleNamespace

import pytest

from dv.common import pkg
from dv.common.frames import FLAG_IF_VERSION, OP_DELETE, OP_GET, OP_PUT, Endpoint, Request, build_frame
from dv.common.hostmem import TableImage
from dv.common.tlp import MWR, StreamTlp
from dv.model.kvs import EngineConfig, TableConfig
from dv.top.tb_conditional import DELETED_FLAGS, check_deleted, deleted_image, plus, spec_fate
from dv.top.tb_conditional_races import repair
from dv.top.tests_py.helpers import BASE, Clock, FakeHost

ENGINE = Endpoint("02:00:00:00:00:01", "10.0.0.1", 7000)
CLIENT = Endpoint("02:00:00:00:01:05", "10.0.1.5", 40005)


def bench(put_built=True):
    tables = {0: TableConfig(0x1000, 4, 0x200, True, True, False, True),
              1: TableConfig(0x2000, 4, 0x200, True, True, False, False),
              2: TableConfig(0x3000, 4, 0x200, False, True, False, True)}
    engine = EngineConfig(put_built=put_built, tables=tables)
    return SimpleNamespace(k=pkg.load(), cfg=SimpleNamespace(engine=engine))


def fate(tb, opcode, table=0, value=b"", expected=None, flags=None, **faults):
    if flags is None:
        flags = FLAG_IF_VERSION if expected is not None else 0
    request = Request(opcode, table, 1, b"key", value, CLIENT, flags=flags, expected=expected or 0)
    return spec_fate(tb, build_frame(request, ENGINE, CLIENT, **faults))


def test_delete_frames_and_answers():
    tb = bench()
    k = tb.k
    assert fate(tb, OP_DELETE) == ("serve", None)
    assert fate(tb, OP_DELETE, value=b"12345678") == ("drop", k.STAT_DROP_LENGTH)
    assert fate(tb, OP_DELETE, value=b"1234", magic=0x1111) == ("drop", k.STAT_DROP_LENGTH)
    assert fate(tb, OP_DELETE, table=1) == ("answer", k.ST_UNSUPPORTED)
    assert fate(tb, OP_DELETE, table=1, expected=3) == ("answer", k.ST_UNSUPPORTED)
    assert fate(tb, OP_DELETE, table=2) == ("answer", k.ST_BAD_TABLE)
    assert fate(tb, OP_DELETE, table=9) == ("answer", k.ST_UNSUPPORTED)
    assert fate(bench(put_built=False), OP_DELETE) == ("answer", k.ST_UNSUPPORTED)


def test_conditional_answers_in_order():
    tb = bench()
    k = tb.k
    assert fate(tb, OP_PUT, value=b"v", expected=4) == ("serve", None)
    assert fate(tb, OP_PUT, value=b"v", expected=5) == ("answer", k.ST_MISMATCH)
    assert fate(tb, OP_PUT, value=bytes(473), expected=5) == ("answer", k.ST_TOO_LARGE)
    assert fate(tb, OP_PUT, table=1, value=b"v", expected=6) == ("serve", None)
    assert fate(tb, OP_DELETE, table=2, expected=0xFFFFFFFF) == ("answer", k.ST_MISMATCH)
    assert fate(tb, OP_PUT, value=b"v", expected=5, flags=0xFE) == ("serve", None)
    assert fate(tb, OP_GET, expected=5) == ("serve", None)
    assert fate(bench(put_built=False), OP_PUT, value=b"v", expected=5) == ("answer", k.ST_UNSUPPORTED)


def test_deleted_image_and_wrap():
    before = bytes([0xFE, 0xFF, 0xFF, 0xFF, 3, 1, 5, 0]) + bytes(56)
    after = deleted_image(before, plus(0xFFFFFFFE, 2))
    assert after[:8] == bytes([0, 0, 0, 0, 3, 0x02, 5, 0]) and after[8:] == before[8:]


def delete_bench():
    """A table with one object and the three writes of its DELETE, applied to host memory."""
    clock = Clock()
    host = FakeHost(clock)
    image = TableImage(host.mem, 0, BASE, 4, BASE + 0x4000, 16, random.Random(5))
    entry = image.insert(b"key", b"value" * 4, version=10)
    tb = SimpleNamespace(host=host, fabric=SimpleNamespace(sent=[]))
    before = (host.mem.load(entry.bucket_addr, 64), host.mem.load(entry.addr, 64 * entry.lines))
    writes = [StreamTlp(MWR, entry.bucket_addr + 8 * entry.slot, 2, 0xF, 0xF, ro=1, payload=bytes(8), time=5),
              StreamTlp(MWR, entry.addr + 4, 1, 0x2, 0, ro=1, payload=bytes([0, DELETED_FLAGS, 0, 0]), time=6),
              StreamTlp(MWR, entry.addr, 1, 0xF, 0, ro=0, payload=struct.pack("<I", 12), time=7)]
    return tb, host, entry, before, writes


def test_check_deleted_accepts_the_three_writes():
    tb, host, entry, before, writes = delete_bench()
    for tlp in writes:
        tb.fabric.sent.append(tlp)
        host.posted_write(tlp, tlp.time)
    check_deleted(tb, entry, before, 10, 0, "DELETE")


@pytest.mark.parametrize("fault", ["no flags", "wrong slot", "live left", "release first"])
def test_check_deleted_refuses_faults(fault):
    tb, host, entry, before, writes = delete_bench()
    if fault == "no flags":
        del writes[1]
    elif fault == "wrong slot":
        writes[0].addr += 8
    elif fault == "live left":
        writes[1].payload = bytes([0, 0x03, 0, 0])
    else:
        writes[2].time, writes[0].time = writes[0].time, writes[2].time
    for tlp in writes:
        tb.fabric.sent.append(tlp)
        host.posted_write(tlp, tlp.time)
    with pytest.raises(AssertionError):
        check_deleted(tb, entry, before, 10, 0, "DELETE")


def test_repair_after_reset():
    clock = Clock()
    host = FakeHost(clock)
    mem = host.mem
    image = TableImage(mem, 0, BASE, 4, BASE + 0x4000, 16, random.Random(6))
    unlinked, flagged, held = (image.insert(bytes([65 + index]) * 4, b"v" * 10, version=20) for index in range(3))
    mem.store32(unlinked.addr, 21)
    mem.store(unlinked.bucket_addr + 8 * unlinked.slot, bytes(8))
    mem.store32(flagged.addr, 21)
    mem.store(flagged.addr + 5, bytes([0x03]))
    mem.store32(held.addr, 21)
    done = repair(SimpleNamespace(host=host), image)
    assert sorted(done) == sorted([(unlinked.addr, "deleted"), (flagged.addr, "deleted"), (held.addr, "released")])
    for entry in (unlinked, flagged):
        assert mem.load(entry.addr, 8)[:6] == struct.pack("<I", 22) + bytes([4, DELETED_FLAGS])
        assert mem.load(entry.bucket_addr + 8 * entry.slot, 8) == bytes(8)
    assert mem.load(held.addr, 6) == struct.pack("<I", 22) + bytes([4, 1])
    assert mem.load(held.bucket_addr + 8 * held.slot, 8) != bytes(8)
