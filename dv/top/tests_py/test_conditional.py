# Release 1.1 frame classification of the directed tests

from types import SimpleNamespace

from dv.common import pkg
from dv.common.frames import FLAG_IF_VERSION, OP_DELETE, OP_GET, OP_PUT, Endpoint, Request, build_frame
from dv.model.kvs import EngineConfig, TableConfig
from dv.top.tb_conditional import deleted_image, plus, spec_fate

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
