# Reference model of DELETE and conditional requests, and the host table operations

import random
import struct

import pytest

from dv.common import pkg
from dv.common.frames import FLAG_IF_VERSION, OP_DELETE, OP_GET, OP_PUT, Endpoint, Request, Response, build_frame
from dv.common.hostmem import FLAG_DELETED, decode_object
from dv.common.tlp import CAS, MWR, StreamTlp
from dv.common.writers import SeqlockStats, host_delete, host_insert, host_move, host_update, reclaim_deleted
from dv.model.kvs import classify
from dv.model.ordering import StreamChecker
from dv.top.tests_py.helpers import fake_tb
from dv.top.tests_py.helpers import make_model as make_plain_model

CLIENT = Endpoint("02:00:00:00:01:05", "10.0.1.5", 40005)


def make_model(seed=1):
    """A model of one table with PUT and DELETE enabled."""
    model, image, mem, clock = make_plain_model(seed)
    model.cfg.tables[0].delete = True
    return model, image, mem, clock


def engine(model):
    return Endpoint(model.cfg.mac, model.cfg.ip, model.cfg.port)


def frame(model, opcode, key=b"a", value=b"", table=0, **fields):
    return build_frame(Request(opcode, table, 1, key, value, CLIENT, **fields), engine(model), CLIENT)


def submit(model, opcode, key, value=b"", at=0, expected=None):
    fields = {} if expected is None else {"flags": FLAG_IF_VERSION, "expected": expected}
    request = Request(opcode, 0, len(model.records) + 1, key, value, CLIENT, **fields)
    record = model.submit(request, build_frame(request, engine(model), CLIENT))
    record.accepted = at
    return record


def respond(model, record, clock, status, value=b"", version=0, at=None):
    clock.now = at if at is not None else clock.now + 1
    request = record.request
    response = Response(request.opcode | 0x80, status, request.request_id, len(value), request.table, version, value,
                        CLIENT.mac, CLIENT.ip, CLIENT.port)
    return model.check_response(response, clock.now)


def run(coroutine, clock, step=1):
    """Run a host operation to its end, advancing the clock by each wait."""
    for wait in coroutine:
        clock.now += max(int(wait), step)


def engine_delete(mem, image, entry, clock, model=None):
    """What an engine DELETE leaves in memory: lock v, clear the slot, flags 0x02, release v + 2."""
    version = mem.load32(entry.addr)
    clock.now += 1
    mem.cas32(entry.addr, version, version + 1, source="engine-cas")
    if model is not None:
        model.locks.grant(entry.addr, version, clock.now)
        model.locks.wrote(entry.addr)
    clock.now += 5
    slot = image.slot_of(entry)
    mem.store(entry.bucket_addr + 8 * slot, bytes(8), source="pcie")
    clock.now += 5
    mem.store(entry.addr + 5, bytes([FLAG_DELETED]), source="pcie")
    clock.now += 5
    mem.store32(entry.addr, version + 2, source="pcie")
    if model is not None:
        model.locks.released(entry.addr, clock.now)
    return version


# frames and answers at once
def test_delete_frame_rule_and_identity():
    k = pkg.load()
    model, image, mem, clock = make_model()
    model.cfg.tables[0].delete = True
    assert classify(frame(model, OP_DELETE), False, model.cfg) == ("serve", None)
    assert classify(frame(model, OP_DELETE, value_len_field=300), False, model.cfg) == ("serve", None)
    assert classify(frame(model, OP_DELETE, value=b"xy"), False, model.cfg) == ("drop", k.STAT_DROP_LENGTH)
    assert k.ID_VALUE == 0x554B0103 and k.STAT_DELETE_REQUESTS == 41 and k.STAT_RESP_MISMATCH == 42
    assert k.ST_MISMATCH == 7


def test_answered_at_once_order():
    k = pkg.load()
    model, image, mem, clock = make_plain_model()
    cfg = model.cfg
    odd = {"flags": FLAG_IF_VERSION, "expected": 5}
    assert classify(frame(model, OP_DELETE, **odd), False, cfg) == ("answer", k.ST_UNSUPPORTED)
    cfg.tables[0].delete = True
    assert classify(frame(model, OP_DELETE, **odd), False, cfg) == ("answer", k.ST_MISMATCH)
    assert classify(frame(model, OP_PUT, value=b"v", **odd), False, cfg) == ("answer", k.ST_MISMATCH)
    assert classify(frame(model, OP_PUT, value=b"v" * 473, **odd), False, cfg) == ("answer", k.ST_TOO_LARGE)
    assert classify(frame(model, OP_GET, **odd), False, cfg) == ("serve", None)
    assert classify(frame(model, OP_DELETE, expected=5), False, cfg) == ("serve", None)
    assert classify(frame(model, OP_DELETE, flags=FLAG_IF_VERSION, expected=6), False, cfg) == ("serve", None)
    # Mismatch comes before the table check, after the enables
    assert classify(frame(model, OP_DELETE, table=3, **odd), False, cfg) == ("answer", k.ST_UNSUPPORTED)
    cfg.tables[3] = type(cfg.tables[0])(delete=True)
    assert classify(frame(model, OP_DELETE, table=3, **odd), False, cfg) == ("answer", k.ST_MISMATCH)
    assert classify(frame(model, OP_DELETE, table=3), False, cfg) == ("answer", k.ST_BAD_TABLE)
    cfg.put_built = False
    assert classify(frame(model, OP_DELETE, **odd), False, cfg) == ("answer", k.ST_UNSUPPORTED)
    assert classify(frame(model, OP_PUT, value=b"v", **odd), False, cfg) == ("answer", k.ST_UNSUPPORTED)
    assert classify(frame(model, 0x05), False, cfg) == ("answer", k.ST_UNSUPPORTED)


def test_mismatch_at_once_carries_version_zero():
    k = pkg.load()
    model, image, mem, clock = make_model()
    model.cfg.tables[0].delete = True
    image.insert(b"alpha", b"one", version=4)
    record = submit(model, OP_DELETE, b"alpha", expected=7)
    assert record.fate == "answer"
    respond(model, record, clock, k.ST_MISMATCH, version=0)
    assert model.problems == []
    record = submit(model, OP_DELETE, b"alpha", expected=9)
    respond(model, record, clock, k.ST_MISMATCH, version=4)
    assert model.problems and "answered at once with version 4" in model.problems[-1]


def test_response_opcode_and_version_fields():
    k = pkg.load()
    model, image, mem, clock = make_model()
    model.cfg.tables[0].delete = True
    image.insert(b"alpha", b"one", version=4)
    record = submit(model, OP_DELETE, b"alpha")
    clock.now = 5
    response = Response(0x82, k.ST_NOT_FOUND, record.request.request_id, 0, 0, 6, b"", CLIENT.mac, CLIENT.ip,
                        CLIENT.port)
    model.check_response(response, clock.now)
    text = " ".join(model.problems)
    assert "opcode 0x82" in text and "status 1 with version 6" in text


# conditional answers
def test_mismatch_needs_a_live_version_within_the_lifetime():
    k = pkg.load()
    model, image, mem, clock = make_model()
    entry = image.insert(b"alpha", b"one", version=10)
    clock.now = 20
    mem.store32(entry.addr, 11)
    clock.now = 30
    mem.store32(entry.addr, 12)
    respond(model, submit(model, OP_PUT, b"alpha", b"new", at=25, expected=10), clock, k.ST_MISMATCH,
            version=12, at=40)
    assert model.problems == []
    respond(model, submit(model, OP_PUT, b"alpha", b"new", at=25, expected=10), clock, k.ST_MISMATCH,
            version=14, at=41)
    assert "no live object of the key held" in model.problems[-1]
    respond(model, submit(model, OP_PUT, b"alpha", b"new", at=25, expected=12), clock, k.ST_MISMATCH,
            version=12, at=42)
    assert "odd or the expected one" in model.problems[-1]
    respond(model, submit(model, OP_PUT, b"alpha", b"new", at=25), clock, k.ST_MISMATCH, version=12, at=43)
    assert "without IF_VERSION" in model.problems[-1]
    respond(model, submit(model, OP_GET, b"alpha", at=25), clock, k.ST_MISMATCH, version=12, at=44)
    assert "VERSION_MISMATCH to a GET" in model.problems[-1]


def test_mismatch_of_a_deleted_object_is_flagged():
    k = pkg.load()
    model, image, mem, clock = make_model()
    entry = image.insert(b"alpha", b"one", version=10)
    clock.now = 50
    stats = SeqlockStats()
    run(host_delete(mem, image, entry, random.Random(1), 20, stats, lambda: 1000), clock)
    assert stats.deletes == 1 and decode_object(mem.load(entry.addr, 64))["version"] == 12
    record = submit(model, OP_DELETE, b"alpha", at=60, expected=10)
    respond(model, record, clock, k.ST_MISMATCH, version=12, at=clock.now + 50)
    assert model.problems and "no live object" in model.problems[-1]
    model.problems.clear()
    respond(model, submit(model, OP_DELETE, b"alpha", at=60, expected=10), clock, k.ST_NOT_FOUND,
            at=clock.now + 60)
    assert model.problems == []


def test_conditional_ok_must_release_the_expected_version():
    k = pkg.load()
    model, image, mem, clock = make_model()
    entry = image.insert(b"alpha", b"one", version=10)
    record = submit(model, OP_PUT, b"alpha", b"new", at=0, expected=10)
    respond(model, record, clock, k.ST_OK, version=14, at=30)
    assert "expected the release of the expected version, 12" in model.problems[-1]
    model.problems.clear()
    record = submit(model, OP_PUT, b"alpha", b"new", at=40, expected=10)
    clock.now = 45
    mem.cas32(entry.addr, 10, 11)
    clock.now = 50
    from dv.common.hostmem import put_image
    mem.store(entry.addr + 4, put_image(b"alpha", b"new", 1))
    clock.now = 55
    mem.store32(entry.addr, 12)
    respond(model, record, clock, k.ST_OK, version=12, at=60)
    assert model.problems == [] and model.final_checks(70) == []


def test_conditional_busy_needs_another_version():
    k = pkg.load()
    model, image, mem, clock = make_model()
    entry = image.insert(b"alpha", b"one", version=10)
    respond(model, submit(model, OP_PUT, b"alpha", b"new", at=0, expected=10), clock, k.ST_BUSY, at=20)
    assert "status 2 not expected" in model.problems[-1]
    model.problems.clear()
    clock.now = 25
    mem.store32(entry.addr, 11)
    clock.now = 28
    mem.store32(entry.addr, 12)
    respond(model, submit(model, OP_PUT, b"alpha", b"new", at=21, expected=10), clock, k.ST_BUSY, at=40)
    assert model.problems == []


# DELETE
def test_delete_ok_checked_against_memory():
    k = pkg.load()
    model, image, mem, clock = make_model()
    entry = image.insert(b"alpha", b"one", version=10)
    other = image.insert(b"beta", b"two", version=20)
    record = submit(model, OP_DELETE, b"alpha", at=0)
    engine_delete(mem, image, entry, clock, model)
    respond(model, record, clock, k.ST_OK, version=12, at=clock.now + 5)
    assert model.problems == [] and model.final_checks(clock.now) == []
    obj = decode_object(mem.load(entry.addr, 64))
    assert obj["flags"] == FLAG_DELETED and not obj["live"] and obj["version"] == 12

    # An answer whose object kept its link, or a DELETE that never happened, fails at the end
    wrong = submit(model, OP_DELETE, b"beta", at=clock.now)
    respond(model, wrong, clock, k.ST_OK, version=22, at=clock.now + 30)
    assert model.problems == []
    problems = model.final_checks(clock.now)
    assert problems and "no object went from version 20 to 22" in problems[0]
    assert other.addr


def test_delete_writes_beyond_the_flags_byte_fail():
    k = pkg.load()
    model, image, mem, clock = make_model()
    entry = image.insert(b"alpha", b"one", version=10)
    record = submit(model, OP_DELETE, b"alpha", at=0)
    clock.now = 5
    mem.cas32(entry.addr, 10, 11)
    clock.now = 6
    mem.store(entry.bucket_addr + 8 * entry.slot, bytes(8))
    mem.store(entry.addr + 40, b"xyz")
    mem.store(entry.addr + 5, bytes([FLAG_DELETED]))
    clock.now = 8
    mem.store32(entry.addr, 12)
    respond(model, record, clock, k.ST_OK, version=12, at=20)
    problems = model.final_checks(30)
    assert problems and "changed beyond the flags byte" in problems[0]


def test_get_after_delete_is_not_found_and_never_old_value():
    k = pkg.load()
    model, image, mem, clock = make_model()
    entry = image.insert(b"alpha", b"one", version=10)
    engine_delete(mem, image, entry, clock, model)
    start = clock.now + 1
    respond(model, submit(model, OP_GET, b"alpha", at=start), clock, k.ST_NOT_FOUND, at=start + 20)
    assert model.problems == []
    respond(model, submit(model, OP_GET, b"alpha", at=start), clock, k.ST_OK, b"one", 10, at=start + 30)
    assert model.problems and "never held" in model.problems[-1]


def test_not_found_needs_an_absent_instant():
    k = pkg.load()
    model, image, mem, clock = make_model()
    image.insert(b"alpha", b"one", version=10)
    respond(model, submit(model, OP_GET, b"alpha", at=0), clock, k.ST_NOT_FOUND, at=20)
    assert "present throughout" in model.problems[-1]
    respond(model, submit(model, OP_DELETE, b"alpha", at=0), clock, k.ST_NOT_FOUND, at=21)
    assert "links a candidate" in model.problems[-1]


def test_reinserted_key_is_found_again():
    k = pkg.load()
    model, image, mem, clock = make_model()
    entry = image.insert(b"alpha", b"one", version=10)
    engine_delete(mem, image, entry, clock, model)
    stats = SeqlockStats()
    assert reclaim_deleted(mem, image, stats, lambda: 1000) == [b"alpha"]
    assert b"alpha" not in image.entries
    start = clock.now
    run(host_insert(mem, image, b"alpha", b"again", random.Random(2), stats, version=40), clock)
    assert stats.inserts == 1 and image.entries[b"alpha"].addr != entry.addr
    respond(model, submit(model, OP_GET, b"alpha", at=start), clock, k.ST_OK, b"again", 40, at=clock.now + 10)
    assert model.problems == []
    assert [what for _, what, _ in image.key_log[b"alpha"]] == ["link", "engine delete", "place", "link"]


# GET version after the engine's read-only lock
def test_get_reports_v_plus_2_only_under_the_engine_lock():
    k = pkg.load()
    model, image, mem, clock = make_model()
    entry = image.insert(b"alpha", b"one", version=4)
    clock.now = 10
    mem.cas32(entry.addr, 4, 5)
    lock = model.locks.grant(entry.addr, 4, 10)
    record = submit(model, OP_GET, b"alpha", at=12)
    respond(model, record, clock, k.ST_OK, b"one", 6, at=15)
    assert model.problems == [] and model.deferred_gets
    clock.now = 20
    model.locks.released(entry.addr, 20)
    mem.store32(entry.addr, 6)
    assert model.final_checks(30) == []
    assert lock.release_sent == 20

    # A host lock over the same bytes excuses nothing
    model, image, mem, clock = make_model()
    entry = image.insert(b"alpha", b"one", version=4)
    clock.now = 10
    mem.cas32(entry.addr, 4, 5)
    respond(model, submit(model, OP_GET, b"alpha", at=12), clock, k.ST_OK, b"one", 6, at=15)
    assert model.problems and "read-only lock" in model.problems[-1]


def test_get_of_v_plus_2_after_a_put_lock_fails():
    k = pkg.load()
    model, image, mem, clock = make_model()
    entry = image.insert(b"alpha", b"one", version=4)
    clock.now = 10
    mem.cas32(entry.addr, 4, 5)
    model.locks.grant(entry.addr, 4, 10)
    model.locks.wrote(entry.addr)
    model.locks.released(entry.addr, 14)
    respond(model, submit(model, OP_GET, b"alpha", at=12), clock, k.ST_OK, b"one", 6, at=15)
    assert model.problems and "never held" in model.problems[-1]


# writes answered before a reset
def test_reset_loses_answered_writes_whose_release_never_left():
    k = pkg.load()
    model, image, mem, clock = make_model()
    kept = image.insert(b"alpha", b"one", version=10)
    cut = image.insert(b"beta", b"two", version=20)
    put_cut = image.insert(b"gamma", b"three", version=30)
    done = submit(model, OP_DELETE, b"alpha", at=0)
    engine_delete(mem, image, kept, clock, model)
    respond(model, done, clock, k.ST_OK, version=12, at=clock.now + 5)

    # The reset falls after the slot clear of a DELETE and before the release of a PUT
    deleted = submit(model, OP_DELETE, b"beta", at=clock.now)
    mem.cas32(cut.addr, 20, 21, source="engine-cas")
    mem.store(cut.bucket_addr + 8 * image.slot_of(cut), bytes(8), source="pcie")
    respond(model, deleted, clock, k.ST_OK, version=22, at=clock.now + 5)
    written = submit(model, OP_PUT, b"gamma", b"new", at=clock.now)
    mem.cas32(put_cut.addr, 30, 31, source="engine-cas")
    respond(model, written, clock, k.ST_OK, version=32, at=clock.now + 5)
    assert model.problems == []
    assert model.lose_unreleased() == [written, deleted]
    assert model.deferred == [] and model.deferred_deletes == [done]
    assert model.final_checks(clock.now + 10) == []


# stream checker of the DELETE writes
def delete_tlps(entry, version, slot):
    cas = StreamTlp(CAS, addr=entry.addr, len_dw=2, tag=0x312, req_id=0x200,
                    payload=struct.pack("<II", version, version + 1))
    clear = StreamTlp(MWR, addr=entry.bucket_addr + 8 * slot, len_dw=2, first_be=0xF, last_be=0xF, ro=1,
                      req_id=0x200, payload=bytes(8))
    flags = StreamTlp(MWR, addr=entry.addr + 4, len_dw=1, first_be=0x2, last_be=0, ro=1, req_id=0x200,
                      payload=bytes([0, FLAG_DELETED, 0, 0]))
    release = StreamTlp(MWR, addr=entry.addr, len_dw=1, first_be=0xF, req_id=0x200,
                        payload=struct.pack("<I", version + 2))
    return cas, clear, flags, release


def land(mem, tlp, checker, now):
    checker.on_landing(tlp, now)
    enables = tlp.byte_enables()
    for index, byte in enumerate(tlp.payload):
        if enables[index]:
            mem.store((tlp.addr & ~3) + index, bytes([byte]), source="pcie")


def test_checker_accepts_a_delete_and_records_the_lock():
    tb, image, mem, clock = fake_tb()
    entry = image.insert(b"alpha", b"one", version=4)
    checker = StreamChecker(tb)
    cas, clear, flags, release = delete_tlps(entry, 4, entry.slot)
    checker.on_engine_tlp(cas, 1)
    clock.now = 2
    mem.cas32(entry.addr, 4, 5)
    checker.on_cas(cas, 4, 2)
    for now, tlp in ((3, clear), (4, flags), (5, release)):
        checker.on_engine_tlp(tlp, now)
    for now, tlp in ((6, clear), (7, flags), (8, release)):
        clock.now = now
        land(mem, tlp, checker, now)
    assert checker.problems == [] and checker.final() == []
    lock = tb.model.locks.locks[entry.addr][0]
    assert lock.wrote and lock.release_sent == 5 and lock.landed == 8


def test_checker_flags_a_slot_clear_of_another_object():
    tb, image, mem, clock = fake_tb()
    entry = image.insert(b"alpha", b"one", version=4)
    checker = StreamChecker(tb)
    cas, clear, flags, release = delete_tlps(entry, 4, entry.slot)
    checker.on_engine_tlp(cas, 1)
    mem.cas32(entry.addr, 4, 5)
    checker.on_cas(cas, 4, 2)
    checker.on_engine_tlp(clear, 3)
    # The host moved the link meanwhile, against rule 7, and another object took the slot
    other = image.place(b"walrus", b"w", 8)
    mem.store(entry.bucket_addr + 8 * entry.slot, struct.pack("<Q", (other.addr >> 6) << 20 | 1 << 16))
    land(mem, clear, checker, 6)
    assert any("does not link an object whose lock the engine holds" in p for p in checker.problems)


def test_checker_keeps_a_delete_apart_from_a_put_in_the_same_bucket():
    tb, image, mem, clock = fake_tb()
    first = image.insert(b"alpha", b"one", version=4)
    key = next(bytes([index]) * 3 for index in range(256)
               if image.bucket_addr(bytes([index]) * 3) == first.bucket_addr and bytes([index]) * 3 != b"alpha")
    second = image.insert(key, b"two" * 20, version=10)
    checker = StreamChecker(tb)

    # Lock both objects, the first for a DELETE and the second for a PUT
    cas, clear, flags, release = delete_tlps(first, 4, first.slot)
    put_cas = StreamTlp(CAS, addr=second.addr, len_dw=2, tag=0x313, req_id=0x200,
                        payload=struct.pack("<II", 10, 11))
    for now, tlp, version in ((1, cas, 4), (2, put_cas, 10)):
        checker.on_engine_tlp(tlp, now)
        mem.cas32(tlp.addr, version, version + 1)
        checker.on_cas(tlp, version, now)

    # Send the DELETE writes, then the PUT image and release
    image_write = StreamTlp(MWR, addr=second.addr + 4, len_dw=4, first_be=0xF, last_be=0xF, ro=1, req_id=0x200,
                            payload=bytes(16))
    put_release = StreamTlp(MWR, addr=second.addr, len_dw=1, first_be=0xF, req_id=0x200,
                            payload=struct.pack("<I", 12))
    for now, tlp in enumerate((clear, flags, release, image_write, put_release), start=3):
        checker.on_engine_tlp(tlp, now)
    assert checker.problems == []
    assert checker.grants[first.addr]["clears"] == 1 and checker.grants[second.addr]["clears"] == 0

    # Land the DELETE whole and the PUT release alone
    for now, tlp in enumerate((clear, flags, release, put_release), start=10):
        clock.now = now
        land(mem, tlp, checker, now)
    assert checker.problems == [] and checker.final() == []


@pytest.mark.parametrize("change", ["first_be", "ro", "data"])
def test_checker_flags_a_bad_flags_write(change):
    tb, image, mem, clock = fake_tb()
    entry = image.insert(b"alpha", b"one", version=4)
    checker = StreamChecker(tb)
    cas, clear, flags, release = delete_tlps(entry, 4, entry.slot)
    checker.on_engine_tlp(cas, 1)
    mem.cas32(entry.addr, 4, 5)
    checker.on_cas(cas, 4, 2)
    checker.on_engine_tlp(clear, 3)
    if change == "first_be":
        flags.first_be = 0x3
    elif change == "ro":
        flags.ro = 0
    else:
        flags.payload = bytes([0, 0x03, 0, 0])
    checker.on_engine_tlp(flags, 4)
    assert any("flags write must be" in p for p in checker.problems)


# host operations under the host rules
def test_host_move_keeps_the_rules():
    model, image, mem, clock = make_model()
    entry = image.insert(b"alpha", b"one" * 10, version=10)
    stats = SeqlockStats()
    run(host_move(mem, image, entry, random.Random(3), 20, stats, lambda: 5000), clock)
    moved = image.entries[b"alpha"]
    assert stats.moves == 1 and moved.addr != entry.addr
    old = decode_object(mem.load(entry.addr, 64))
    new = decode_object(mem.load(moved.addr, 128))
    assert not old["live"] and old["version"] == 12 and new["live"] and new["version"] == 12
    assert new["value"] == b"one" * 10 and image.slot_of(entry) is None and image.slot_of(moved) is not None

    # Rule 6: the old object is odd from before the copy until it is unlinked and not live
    history = mem.history[entry.addr]
    copied = mem.history[moved.addr].times[0]
    locked = [t for t, s in zip(history.times, history.states) if struct.unpack("<I", s[:4])[0] == 11]
    released = [t for t, s in zip(history.times, history.states) if struct.unpack("<I", s[:4])[0] == 12][0]
    assert locked[0] <= copied
    words = dict(model.bucket_states(entry.bucket_addr, 0, clock.now))
    unlinked = min(t for t, s in words.items() if all(w >> 20 != entry.addr >> 6 for w in struct.unpack("<8Q", s)))
    assert locked[0] < unlinked < released
    # Rule 7: no state links either object twice
    for state in words.values():
        links = [w >> 20 for w in struct.unpack("<8Q", state) if w]
        assert len(links) == len(set(links))
    # The blocks of the old object stay out of use for the lifetime
    assert image.quarantine and image.quarantine[-1][0] == clock.now + 5000 - (clock.now - released)


def test_host_operations_leave_unlinked_objects_alone():
    model, image, mem, clock = make_model()
    entry = image.insert(b"alpha", b"one", version=10)
    engine_delete(mem, image, entry, clock)
    before = mem.load(entry.addr, 64)
    stats = SeqlockStats()
    for operation in (host_update(mem, image, entry, random.Random(4), 5, lambda e: b"new", stats),
                      host_delete(mem, image, entry, random.Random(4), 5, stats, lambda: 100),
                      host_move(mem, image, entry, random.Random(4), 5, stats, lambda: 100)):
        run(operation, clock)
    assert mem.load(entry.addr, 64) == before and stats.skipped == 3


def test_model_follows_a_moved_key():
    k = pkg.load()
    model, image, mem, clock = make_model()
    entry = image.insert(b"alpha", b"one", version=10)
    stats = SeqlockStats()
    clock.now = 1
    run(host_move(mem, image, entry, random.Random(5), 5, stats, lambda: 100, keep_version=False), clock)
    moved = image.entries[b"alpha"]
    version = mem.load32(moved.addr)
    respond(model, submit(model, OP_GET, b"alpha", at=0), clock, k.ST_OK, b"one", 10, at=clock.now + 5)
    respond(model, submit(model, OP_GET, b"alpha", at=0), clock, k.ST_OK, b"one", version, at=clock.now + 5)
    respond(model, submit(model, OP_PUT, b"alpha", b"x", at=0, expected=10), clock, k.ST_MISMATCH,
            version=version, at=clock.now + 5)
    assert model.problems == []
