# Reference model and stream checker

import struct

import pytest

from dv.common import pkg
from dv.common.crc32c import key_hash
from dv.common.frames import Endpoint, Request, Response, build_frame
from dv.common.hostmem import put_image, slot_word
from dv.common.tlp import CAS, MRD, MWR, StreamTlp
from dv.model.kvs import classify
from dv.model.ordering import StreamChecker
from dv.top.tests_py.helpers import fake_tb, make_model

CLIENT = Endpoint("02:00:00:00:01:05", "10.0.1.5", 40005)


def engine(model):
    return Endpoint(model.cfg.mac, model.cfg.ip, model.cfg.port)


@pytest.mark.parametrize("faults,reason", [
    ({"truncate": 80}, "RUNT"), ({"ethertype": 0x86DD}, "ETHERTYPE"), ({"ip_version_ihl": 0x46}, "IP_HEADER"),
    ({"ip_flags": 1}, "FRAGMENT"), ({"frag": 3}, "FRAGMENT"), ({"dst_mac": "02:00:00:00:00:09"}, "DST_MAC"),
    ({"dst_ip": "10.9.9.9"}, "DST_IP"), ({"proto": 6}, "PROTOCOL"), ({"dport": 1}, "UDP_PORT"),
    ({"bad_ip_csum": True}, "IP_CSUM"), ({"bad_udp_csum": True}, "UDP_CSUM"), ({"udp_len_delta": -2}, "LENGTH"),
    ({"magic": 0x1234}, "MAGIC"), ({"key_len": 0}, "KEY_LEN"), ({"key_len": 40}, "KEY_LEN")])
def test_classify_drop_reasons(faults, reason):
    model, image, mem, clock = make_model()
    frame = build_frame(Request(1, 0, 1, b"abc"), engine(model), CLIENT, **faults)
    assert classify(frame, False, model.cfg) == ("drop", getattr(pkg.load(), "STAT_DROP_" + reason))


def test_classify_early_status_order():
    k = pkg.load()
    model, image, mem, clock = make_model()
    cfg = model.cfg
    assert classify(build_frame(Request(1, 0, 1, b"a"), engine(model), CLIENT), True, cfg)[1] == k.STAT_DROP_MAC_ERROR
    assert classify(build_frame(Request(1, 0, 1, b"a"), engine(model), CLIENT, udp_csum_zero=True), False,
                    cfg) == ("serve", None)
    assert classify(build_frame(Request(1, 0, 1, b"a"), engine(model), CLIENT, opcode=9), False,
                    cfg) == ("answer", k.ST_UNSUPPORTED)
    assert classify(build_frame(Request(2, 0, 1, b"a", b"v" * 473), engine(model), CLIENT), False,
                    cfg) == ("answer", k.ST_TOO_LARGE)
    assert classify(build_frame(Request(2, 3, 1, b"a", b"v"), engine(model), CLIENT), False,
                    cfg) == ("answer", k.ST_UNSUPPORTED)
    assert classify(build_frame(Request(1, 3, 1, b"a"), engine(model), CLIENT), False, cfg) == ("answer", k.ST_BAD_TABLE)
    cfg.put_built = False
    assert classify(build_frame(Request(2, 0, 1, b"a", b"v"), engine(model), CLIENT), False,
                    cfg) == ("answer", k.ST_UNSUPPORTED)


def test_classify_length_rules():
    k = pkg.load()
    model, image, mem, clock = make_model()
    cfg = model.cfg
    get = build_frame(Request(1, 0, 1, b"a"), engine(model), CLIENT)
    assert classify(get, False, cfg) == ("serve", None)
    assert classify(get + bytes(4), False, cfg) == ("drop", k.STAT_DROP_LENGTH)
    assert classify(build_frame(Request(1, 0, 1, b"a", value_len_field=300, flags=0xFF), engine(model), CLIENT),
                    False, cfg) == ("serve", None)
    put = build_frame(Request(2, 0, 1, b"a", bytes(110)), engine(model), CLIENT)
    assert len(put) == 200 and classify(put, False, cfg) == ("serve", None)
    assert classify(put[:150], False, cfg) == ("drop", k.STAT_DROP_RUNT)
    for field, value in ((10, bytes(20)), (20, bytes(10))):
        frame = build_frame(Request(2, 0, 1, b"a", value, value_len_field=field), engine(model), CLIENT)
        assert classify(frame, False, cfg) == ("drop", k.STAT_DROP_LENGTH)


def _respond(model, record, clock, status, value=b"", version=0, at=None):
    clock.now = at if at is not None else clock.now + 1
    request = record.request
    response = Response(request.opcode | 0x80, status, request.request_id, len(value), request.table, version, value,
                        CLIENT.mac, CLIENT.ip, CLIENT.port)
    return model.check_response(response, clock.now)


def _submit(model, opcode, key, value=b"", at=0):
    request = Request(opcode, 0, len(model.records) + 1, key, value, CLIENT)
    record = model.submit(request, build_frame(request, engine(model), CLIENT))
    record.accepted = at
    return record


def test_get_linearizable_against_history():
    k = pkg.load()
    model, image, mem, clock = make_model()
    entry = image.insert(b"alpha", b"one", version=4)
    record = _submit(model, 1, b"alpha", at=0)
    clock.now = 10
    mem.store32(entry.addr, 5)
    clock.now = 11
    mem.store(entry.addr + 40, b"two")
    clock.now = 12
    mem.store32(entry.addr, 6)
    _respond(model, record, clock, k.ST_OK, b"one", 4, at=20)
    assert model.problems == []
    record = _submit(model, 1, b"alpha", at=5)
    _respond(model, record, clock, k.ST_OK, b"two", 4, at=30)
    assert model.problems and "never held" in model.problems[0]


def test_get_of_a_header_that_is_not_sane_is_flagged():
    k = pkg.load()
    model, image, mem, clock = make_model()
    entry = image.insert(b"alpha", b"v" * 24, version=4)
    mem.store(entry.addr + 6, struct.pack("<H", 25))
    record = _submit(model, 1, b"alpha", at=0)
    _respond(model, record, clock, k.ST_OK, mem.load(entry.addr + 40, 24) + b"\x00", 4, at=20)
    assert model.problems and "never held" in model.problems[0]


def test_get_under_engine_read_only_lock():
    k = pkg.load()
    model, image, mem, clock = make_model()
    entry = image.insert(b"alpha", b"one", version=4)
    clock.now = 10
    mem.cas32(entry.addr, 4, 5)
    model.locks.grant(entry.addr, 4, 10)
    record = _submit(model, 1, b"alpha", at=12)
    model.locks.released(entry.addr, 18)
    _respond(model, record, clock, k.ST_OK, b"one", 6, at=19)
    assert model.problems == []
    _respond(model, _submit(model, 1, b"alpha", at=12), clock, k.ST_OK, b"one", 4, at=19)
    assert model.problems and "never held" in model.problems[-1]
    model.problems.clear()
    _respond(model, _submit(model, 1, b"alpha", at=12), clock, k.ST_OK, b"one", 5, at=19)
    assert model.problems and "odd version" in model.problems[-1]


def test_get_outside_lifetime_is_flagged():
    k = pkg.load()
    model, image, mem, clock = make_model()
    entry = image.insert(b"alpha", b"one", version=4)
    clock.now = 10
    mem.store(entry.addr, struct.pack("<I", 6))
    record = _submit(model, 1, b"alpha", at=20)
    _respond(model, record, clock, k.ST_OK, b"one", 4, at=30)
    assert model.problems


def test_unexpected_status_duplicate_and_missing_response():
    k = pkg.load()
    model, image, mem, clock = make_model()
    image.insert(b"alpha", b"one", version=4)
    first = _submit(model, 1, b"alpha")
    _submit(model, 1, b"beta")
    _respond(model, first, clock, k.ST_BUSY)
    _respond(model, first, clock, k.ST_OK, b"one", 4)
    problems = model.final_checks(clock.now)
    text = " ".join(model.problems)
    assert "not expected" in text and "second response" in text and problems


def test_put_deferred_image_check():
    k = pkg.load()
    model, image, mem, clock = make_model()
    entry = image.insert(b"alpha", b"one", version=4)
    record = _submit(model, 2, b"alpha", b"fresh")
    _respond(model, record, clock, k.ST_OK, version=6, at=10)
    assert model.final_checks(11)
    model.problems.clear()
    clock.now = 12
    mem.store(entry.addr, struct.pack("<I", 6) + put_image(b"alpha", b"fresh", 1))
    model.deferred = [(record, entry)]
    assert model.final_checks(13) == []


def test_put_ok_with_a_value_length_is_flagged():
    k = pkg.load()
    model, image, mem, clock = make_model()
    image.insert(b"alpha", b"one", version=4)
    record = _submit(model, 2, b"alpha", b"fresh")
    clock.now = 10
    response = Response(0x82, k.ST_OK, record.request.request_id, 5, 0, 6, b"", CLIENT.mac, CLIENT.ip, CLIENT.port)
    model.check_response(response, clock.now)
    assert model.problems and "value length 5, expected 0" in model.problems[0]


def test_checker_flags_tag_and_lock_order():
    tb, image, mem, clock = fake_tb()
    entry = image.insert(b"alpha", b"one", version=4)
    checker = StreamChecker(tb)
    checker.on_engine_tlp(StreamTlp(MRD, addr=entry.bucket_addr, len_dw=16, first_be=0xF, last_be=0xF, tag=0x005,
                                    req_id=0x200), 1)
    assert any("00" in p for p in checker.problems)
    checker.problems.clear()
    image_write = StreamTlp(MWR, addr=entry.addr + 4, len_dw=15, first_be=0xF, last_be=0xF, ro=1, req_id=0x200,
                            payload=put_image(b"alpha", b"new", 1)[:60])
    checker.on_engine_tlp(image_write, 2)
    assert any("does not hold" in p for p in checker.problems)
    checker.problems.clear()
    cas = StreamTlp(CAS, addr=entry.addr, len_dw=2, tag=0x312, req_id=0x200, payload=struct.pack("<II", 4, 5))
    checker.on_engine_tlp(cas, 3)
    mem.cas32(entry.addr, 4, 5)
    checker.on_cas(cas, 4, 4)
    release = StreamTlp(MWR, addr=entry.addr, len_dw=1, first_be=0xF, req_id=0x200, payload=struct.pack("<I", 8))
    checker.on_engine_tlp(release, 5)
    assert any("release writes" in p for p in checker.problems)


def test_checker_release_landing_over_torn_image():
    tb, image, mem, clock = fake_tb()
    entry = image.insert(b"alpha", b"one" * 20, version=4)
    checker = StreamChecker(tb)
    cas = StreamTlp(CAS, addr=entry.addr, len_dw=2, tag=0x312, req_id=0x200, payload=struct.pack("<II", 4, 5))
    checker.on_engine_tlp(cas, 1)
    mem.cas32(entry.addr, 4, 5)
    checker.on_cas(cas, 4, 2)
    mem.store(entry.addr + 40, b"X")
    release = StreamTlp(MWR, addr=entry.addr, len_dw=1, first_be=0xF, req_id=0x200, payload=struct.pack("<I", 6))
    checker.on_engine_tlp(release, 3)
    checker.on_landing(release, 4)
    assert any("neither" in p for p in checker.problems)


def test_checker_knows_an_object_placed_while_others_are_retired():
    tb, image, mem, clock = fake_tb()
    first = image.insert(b"alpha", b"one", version=4)
    second = image.insert(b"beta", b"two", version=6)
    checker = StreamChecker(tb)
    checker.on_engine_tlp(StreamTlp(MRD, addr=first.addr, len_dw=16, first_be=0xF, last_be=0xF, tag=0x104,
                                    req_id=0x200), 1)

    # Retire two keys around an insert, which leaves the number of objects unchanged
    for entry in (first, second):
        mem.store(entry.bucket_addr + 8 * entry.slot, bytes(8))
    image.retire(first, 1000)
    fresh = image.insert(b"gamma", b"three", version=8)
    image.retire(second, 1000)

    checker.on_engine_tlp(StreamTlp(MRD, addr=fresh.addr, len_dw=16, first_be=0xF, last_be=0xF, tag=0x106,
                                    req_id=0x200), 2)
    assert not checker.problems


def _error_tb():
    from types import SimpleNamespace
    from dv.model.errors import ErrorModel
    tb, image, mem, clock = fake_tb()
    tb.fabric = SimpleNamespace(failures=[], stale=0, sent=[])
    errors = ErrorModel(tb)
    tb.model.verdict = errors.verdict
    return tb, image, errors, clock


def _failure(code, addr, kind, sent, detected, tag=0x101):
    from dv.common.fabric import FailedRead
    tlp = StreamTlp(MRD, addr=addr, len_dw=16, tag=tag)
    tlp.time = sent
    return FailedRead(code, addr, tag, kind, sent, detected, tlp)


def test_error_verdict_follows_the_budget():
    k = pkg.load()
    tb, image, errors, clock = _error_tb()
    entry = image.insert(b"alpha", b"one", version=4)
    record = _submit(tb.model, 1, b"alpha", at=0)
    tb.fabric.failures.append(_failure(k.ERR_CPL_STATUS, entry.addr, "object", 10, 20))
    tb.fabric.failures.append(_failure(k.ERR_CPL_STATUS, entry.addr, "object", 30, 40))
    assert errors.verdict(record, 100) == "recover"
    _respond(tb.model, record, clock, k.ST_ERROR, at=100)
    assert any("error restart left" in p for p in tb.model.problems)
    tb.fabric.failures.append(_failure(k.ERR_CPL_TIMEOUT, entry.addr, "version", 50, 90))
    assert errors.verdict(record, 100) == "error"
    errors.register_written(0, k.REG_ERROR_BUDGET, 7)
    assert errors.verdict(record, 100) == "recover"


def test_error_verdict_unsure_with_two_owners_or_overlap():
    k = pkg.load()
    tb, image, errors, clock = _error_tb()
    entry = image.insert(b"alpha", b"one", version=4)
    first = _submit(tb.model, 1, b"alpha", at=0)
    errors.register_written(0, k.REG_ERROR_BUDGET, 0)
    tb.fabric.failures.append(_failure(k.ERR_CPL_STATUS, entry.addr, "object", 10, 20))
    assert errors.verdict(first, 50) == "error"
    second = _submit(tb.model, 1, b"alpha", at=5)
    assert errors.verdict(first, 50) is None and errors.verdict(second, 50) is None
    assert errors.expected_counters(50)["STAT_CPL_ERROR"] == 1


def test_error_log_capture_overflow_clear_and_msi():
    k = pkg.load()
    tb, image, errors, clock = _error_tb()
    errors.register_written(0, k.REG_MSI_DATA, 0x55)
    errors.register_written(0, k.REG_MSI_CTRL, 1)
    tb.fabric.failures += [_failure(k.ERR_CPL_STATUS, 0x1000, "bucket", 10, 20, tag=0x111),
                           _failure(k.ERR_CPL_MALFORMED, 0x2000, "object", 30, 40, tag=0x122)]
    log, msis = errors.expected_log(100)
    assert log == {"ERR_STATUS": 3, "ERR_COUNT": 2, "ERR_CODE": 1, "ERR_ADDR": 0x1000, "ERR_INFO": 0x111}
    assert msis == [(20, 0x55)]
    errors.register_written(50, k.REG_ERR_STATUS, 3)
    tb.fabric.failures.append(_failure(k.ERR_CPL_TIMEOUT, 0x3000, "version", 60, 70, tag=0x233))
    log, msis = errors.expected_log(100)
    assert log["ERR_STATUS"] == 1 and log["ERR_CODE"] == 2 and log["ERR_INFO"] == 0x233 and len(msis) == 2
    counted = errors.expected_counters(100)
    assert (counted["STAT_CPL_ERROR"], counted["STAT_CPL_MALFORMED"], counted["STAT_CPL_TIMEOUT"]) == (1, 1, 1)


def _sent(tb, ttype, addr, len_dw, time, tag=0x120):
    tlp = StreamTlp(ttype, addr=addr, len_dw=len_dw, tag=tag)
    tlp.time = time
    tb.fabric.sent.append(tlp)
    return tlp


def test_restart_points_of_object_and_bucket_failures():
    k = pkg.load()
    tb, image, errors, clock = _error_tb()
    entry = image.insert(b"alpha", bytes(472), version=4)
    assert entry.lines == 8
    errors.register_written(0, k.REG_BACKOFF_BASE, 100)
    record = _submit(tb.model, 1, b"alpha", at=0)
    _sent(tb, MRD, entry.bucket_addr, 16, 10)
    _sent(tb, MRD, entry.addr, 64, 420)
    failed = _sent(tb, MRD, entry.addr + 256, 64, 430)
    tb.fabric.failures.append(_failure(k.ERR_CPL_STATUS, failed.addr, "chunk1", 430, 850, tag=failed.tag))
    failed.kind = "chunk1"
    _sent(tb, MRD, entry.addr + 256, 64, 1000)
    _sent(tb, MRD, entry.addr, 1, 1500)
    _respond(tb.model, record, clock, k.ST_OK, bytes(472), 4, at=2000)
    problems = errors.restart_problems()
    assert len(problems) == 1 and "expected the object read" in problems[0]


def test_restart_must_wait_the_backoff_and_stop_after_the_budget():
    k = pkg.load()
    tb, image, errors, clock = _error_tb()
    entry = image.insert(b"alpha", b"one", version=4)
    errors.register_written(0, k.REG_BACKOFF_BASE, 100)
    errors.register_written(0, k.REG_ERROR_BUDGET, 1)
    record = _submit(tb.model, 1, b"alpha", at=0)
    for index, time in enumerate((10, 480)):
        _sent(tb, MRD, entry.bucket_addr, 16, time, tag=0x100 + index)
        tb.fabric.failures.append(_failure(k.ERR_CPL_STATUS, entry.bucket_addr, "bucket", time, time + 450,
                                           tag=0x100 + index))
    _sent(tb, MRD, entry.bucket_addr, 16, 1100, tag=0x102)
    _respond(tb.model, record, clock, k.ST_ERROR, at=1600)
    assert record.verdict == "error" and not tb.model.problems
    problems = errors.restart_problems()
    assert len(problems) == 2
    assert "before the backoff" in problems[0] and "no error restart left" in problems[1]


def test_failed_reads_of_one_attempt_cost_one_restart():
    k = pkg.load()
    tb, image, errors, clock = _error_tb()
    entry = image.insert(b"alpha", bytes(472), version=4)
    errors.register_written(0, k.REG_ERROR_BUDGET, 1)
    record = _submit(tb.model, 1, b"alpha", at=0)
    tb.fabric.failures.append(_failure(k.ERR_CPL_STATUS, entry.addr, "chunk0", 400, 900))
    tb.fabric.failures.append(_failure(k.ERR_CPL_TIMEOUT, entry.addr + 256, "chunk1", 500, 1200))
    assert [len(group) for group in errors.attempts(tb.fabric.failures)] == [2]
    assert errors.verdict(record, 2000) == "recover"
    tb.fabric.failures.append(_failure(k.ERR_CPL_STATUS, entry.addr, "chunk0", 1203, 1700))
    assert errors.verdict(record, 2000) is None
    tb.fabric.failures[-1] = _failure(k.ERR_CPL_STATUS, entry.addr, "chunk0", 1500, 1700)
    assert errors.verdict(record, 2000) == "error"


def test_locked_read_failing_after_the_lease_answers_error():
    from types import SimpleNamespace
    k = pkg.load()
    tb, image, errors, clock = _error_tb()
    tb.fabric.cfg = SimpleNamespace(read_latency=400, read_jitter=40, line_gap=(1, 6))
    entry = image.insert(b"alpha", b"one", version=4)
    errors.register_written(0, k.REG_LEASE, 3000)
    record = _submit(tb.model, 1, b"alpha", at=0)
    _sent(tb, CAS, entry.addr, 2, 100)
    tb.fabric.failures.append(_failure(k.ERR_CPL_STATUS, entry.addr, "locked", 500, 900))
    assert errors.verdict(record, 4000) == "recover"
    tb.fabric.failures[-1] = _failure(k.ERR_CPL_STATUS, entry.addr, "locked", 2900, 3200)
    assert errors.verdict(record, 4000) == "error"
    tb.fabric.failures[-1] = _failure(k.ERR_CPL_STATUS, entry.addr, "locked", 2200, 2600)
    assert errors.verdict(record, 4000) is None


def test_delete_bucket_read_under_its_lock_follows_the_lease():
    from types import SimpleNamespace
    from dv.common.frames import OP_DELETE
    k = pkg.load()
    tb, image, errors, clock = _error_tb()
    tb.model.cfg.tables[0].delete = True
    tb.fabric.cfg = SimpleNamespace(read_latency=400, read_jitter=40, line_gap=(1, 6))
    entry = image.insert(b"alpha", b"one", version=4)
    errors.register_written(0, k.REG_LEASE, 3000)
    record = _submit(tb.model, OP_DELETE, b"alpha", at=0)
    _sent(tb, CAS, entry.addr, 2, 100)
    tb.model.locks.grant(entry.addr, 4, 150)

    # The bucket read that follows the grant is the locked read of the DELETE
    tb.fabric.failures.append(_failure(k.ERR_CPL_STATUS, entry.bucket_addr, "bucket", 2900, 3200))
    assert errors.under_lock(record, tb.fabric.failures[-1])
    assert errors.verdict(record, 4000) == "error"
    tb.fabric.failures[-1] = _failure(k.ERR_CPL_STATUS, entry.bucket_addr, "bucket", 500, 900)
    assert errors.verdict(record, 4000) == "recover"

    # Before the grant, or after the release, a bucket read is an ordinary one
    tb.model.locks.released(entry.addr, 1000)
    tb.fabric.failures[-1] = _failure(k.ERR_CPL_STATUS, entry.bucket_addr, "bucket", 2900, 3200)
    assert not errors.under_lock(record, tb.fabric.failures[-1])
    assert errors.verdict(record, 4000) == "recover"
    assert not errors.under_lock(record, _failure(k.ERR_CPL_STATUS, entry.bucket_addr, "bucket", 120, 400))


def test_cas_error_counts_in_neither_recovery_counter():
    from dv.common.fabric import FailedRead
    k = pkg.load()
    tb, image, errors, clock = _error_tb()
    entry = image.insert(b"alpha", b"one", version=4)
    record = _submit(tb.model, 2, b"alpha", b"two", at=0)
    tb.fabric.failures.append(_failure(k.ERR_CPL_STATUS, entry.addr, "line", 10, 400))
    cas = StreamTlp(CAS, addr=entry.addr, len_dw=2, tag=0x305, payload=struct.pack("<II", 4, 5))
    tb.fabric.failures.append(FailedRead(k.ERR_CAS_STATUS, entry.addr, 5, "cas", 900, 1300, cas, malformed=True))
    _respond(tb.model, record, clock, k.ST_ERROR, at=1400)
    assert record.verdict == "error" and not tb.model.problems
    counted = errors.expected_counters(1500)
    assert (counted["STAT_ERR_RECOVERED"], counted["STAT_ERR_FAILED"]) == (0, 0)
    assert (counted["STAT_CPL_ERROR"], counted["STAT_CPL_MALFORMED"]) == (1, 1)


def test_put_line_failure_restarts_at_the_bucket_and_locked_failure_resends_the_whole_read():
    k = pkg.load()
    tb, image, errors, clock = _error_tb()
    errors.register_written(0, k.REG_BACKOFF_BASE, 100)
    entry = image.insert(b"alpha", bytes(100), version=4)
    put = _submit(tb.model, 2, b"alpha", b"two", at=0)
    _sent(tb, MRD, entry.bucket_addr, 16, 10)
    failed = _sent(tb, MRD, entry.addr, 16, 420)
    tb.fabric.failures.append(_failure(k.ERR_CPL_STATUS, entry.addr, "line", 420, 830, tag=failed.tag))
    _sent(tb, MRD, entry.addr, 16, 1000)
    _respond(tb.model, put, clock, k.ST_OK, version=6, at=2000)
    problems = errors.restart_problems()
    assert len(problems) == 1 and "expected the bucket read" in problems[0]

    tb, image, errors, clock = _error_tb()
    entry = image.insert(b"alpha", bytes(472), version=4)
    get = _submit(tb.model, 1, b"alpha", at=0)
    _sent(tb, CAS, entry.addr, 2, 300)
    _sent(tb, MRD, entry.addr, 64, 720)
    failed = _sent(tb, MRD, entry.addr + 256, 64, 730)
    tb.fabric.failures.append(_failure(k.ERR_CPL_STATUS, failed.addr, "locked", 730, 1150, tag=failed.tag))
    _sent(tb, MRD, entry.addr + 256, 64, 1160)
    _respond(tb.model, get, clock, k.ST_OK, bytes(472), 4, at=2000)
    problems = errors.restart_problems()
    assert len(problems) == 1 and "whole locked read" in problems[0]


def test_busy_allowed_after_a_restart_past_the_lease():
    k = pkg.load()
    tb, image, errors, clock = _error_tb()
    tb.model.busy_after_restart = errors.busy_after_restart
    entry = image.insert(b"alpha", bytes(100), version=4)
    errors.register_written(0, k.REG_LEASE, 1000)
    early = _submit(tb.model, 1, b"alpha", at=0)
    _sent(tb, CAS, entry.addr, 2, 100)
    tb.fabric.failures.append(_failure(k.ERR_CPL_STATUS, entry.addr, "line", 600, 900))
    _respond(tb.model, early, clock, k.ST_BUSY, at=1200)
    assert not tb.model.problems
    late = _submit(tb.model, 1, b"alpha", at=2000)
    _respond(tb.model, late, clock, k.ST_BUSY, at=2500)
    assert any("status 2 not expected" in p for p in tb.model.problems)


def test_queued_chunk_leaving_after_the_failure_is_no_restart():
    k = pkg.load()
    tb, image, errors, clock = _error_tb()
    entry = image.insert(b"alpha", bytes(472), version=4)
    errors.register_written(0, k.REG_BACKOFF_BASE, 100)
    record = _submit(tb.model, 1, b"alpha", at=0)
    _sent(tb, MRD, entry.bucket_addr, 16, 10)
    failed = _sent(tb, MRD, entry.addr, 64, 420)
    tb.fabric.failures.append(_failure(k.ERR_CPL_STATUS, entry.addr, "chunk0", 420, 850, tag=failed.tag))
    _sent(tb, MRD, entry.addr + 256, 64, 856)
    _sent(tb, MRD, entry.addr, 64, 1400)
    _sent(tb, MRD, entry.addr + 256, 64, 1810)
    _sent(tb, MRD, entry.addr, 1, 2250)
    _respond(tb.model, record, clock, k.ST_OK, bytes(472), 4, at=2700)
    assert errors.restart_problems() == []
    tb.fabric.sent[2].time = 1000
    tb.fabric.sent.sort(key=lambda t: t.time)
    problems = errors.restart_problems()
    assert len(problems) == 1 and "expected the object read" in problems[0]


def test_put_not_found_needs_a_bucket_without_the_key():
    k = pkg.load()
    model, image, mem, clock = make_model()
    entry = image.insert(b"alpha", b"one", version=4)
    record = _submit(model, 2, b"alpha", b"two", at=0)
    clock.now = 10
    mem.store(entry.addr + 5, b"\x00")
    _respond(model, record, clock, k.ST_NOT_FOUND, at=20)
    assert model.problems and "links a candidate" in model.problems[-1]
    model.problems.clear()
    record = _submit(model, 2, b"alpha", b"two", at=30)
    clock.now = 40
    mem.store(entry.bucket_addr + 8 * entry.slot, bytes(8))
    _respond(model, record, clock, k.ST_NOT_FOUND, at=50)
    assert model.problems == []
    assert not model._candidates(model.bucket_states(entry.bucket_addr, 45, 45)[0][1], 45, b"alpha")


def test_get_not_found_before_the_bucket_is_watched():
    k = pkg.load()
    model, image, mem, clock = make_model()

    # Insert the key after the GET arrived, which starts its bucket's history
    record = _submit(model, 1, b"alpha", at=0)
    clock.now = 10
    entry = image.insert(b"alpha", b"one", version=4)
    assert model.bucket_history(entry.bucket_addr).times[0] == 10
    _respond(model, record, clock, k.ST_NOT_FOUND, at=20)
    assert model.problems == []
    assert model.absent_within(0, b"alpha", 0, 5)
    assert not model.absent_within(0, b"alpha", 10, 20)

    # Link a key by a bare slot store before its bucket is watched
    clock.now = 30
    other = image.place(b"beta", b"two", version=6)
    assert other.bucket_addr != entry.bucket_addr and model.bucket_history(other.bucket_addr) is None
    mem.store(other.bucket_addr, struct.pack("<Q", slot_word(key_hash(b"beta") >> 16, other.lines, other.addr)))
    record = _submit(model, 1, b"beta", at=35)
    clock.now = 40
    image.link(other, slot=0)
    assert model.bucket_history(other.bucket_addr).times == [40]

    # Check that the key counts as present from the slot store on
    _respond(model, record, clock, k.ST_NOT_FOUND, at=50)
    assert model.problems and "present throughout" in model.problems[-1]
    assert [time for time, _ in model.bucket_states(other.bucket_addr, 35, 50)] == [30, 40]

def test_put_busy_on_a_linked_object_that_is_not_live():
    k = pkg.load()
    model, image, mem, clock = make_model()
    live = image.insert(b"alpha", b"one", version=4)
    dead = image.insert(b"beta", b"one", version=4, live=False)
    _respond(model, _submit(model, 2, b"beta", b"two", at=0), clock, k.ST_BUSY, at=10)
    assert model.problems == []
    _respond(model, _submit(model, 2, b"alpha", b"two", at=0), clock, k.ST_BUSY, at=20)
    assert model.problems and "not expected" in model.problems[-1]
    del live, dead


def test_lifetime_expiry_verdict_counters_and_log():
    k = pkg.load()
    tb, image, errors, clock = _error_tb()
    entry = image.insert(b"alpha", b"one", version=4)
    errors.register_written(0, k.REG_LIFETIME, 1000)
    early = _submit(tb.model, 2, b"alpha", b"two", at=0)
    _respond(tb.model, early, clock, k.ST_ERROR, at=500)
    assert tb.model.problems and "not expected" in tb.model.problems[-1]
    tb.model.problems.clear()
    late = _submit(tb.model, 2, b"alpha", b"two", at=0)
    _respond(tb.model, late, clock, k.ST_ERROR, at=1200)
    assert tb.model.problems == [] and late.verdict == "lifetime" and late.lifetime is True
    assert errors.expected_counters(1300)["STAT_LIFETIME_EXPIRED"] == 1
    log, msis = errors.expected_log(1300)
    assert log["ERR_CODE"] == k.ERR_LIFETIME and log["ERR_ADDR"] == frozenset({0, entry.addr})
    assert log["ERR_INFO"] == 0 and log["ERR_COUNT"] == 1 and msis == []
    slow = _submit(tb.model, 1, b"alpha", at=2000)
    slow.sent = 2000
    _respond(tb.model, slow, clock, k.ST_OK, b"one", 4, at=4000)
    assert tb.model.problems and "lifetime limit" in tb.model.problems[-1]


def test_lifetime_window_overlaps_a_failed_read():
    k = pkg.load()
    tb, image, errors, clock = _error_tb()
    entry = image.insert(b"alpha", b"one", version=4)
    other = image.insert(b"gamma", b"one", version=4)
    errors.register_written(0, k.REG_LIFETIME, 1000)
    record = _submit(tb.model, 2, b"alpha", b"two", at=0)
    _respond(tb.model, record, clock, k.ST_ERROR, at=1500)
    tb.fabric.failures.append(_failure(k.ERR_CPL_STATUS, other.addr, "object", 1100, 1200, tag=0x1AB))
    log, _ = errors.expected_log(2000)
    assert log["ERR_CODE"] == frozenset({k.ERR_LIFETIME, k.ERR_CPL_STATUS}) and log["ERR_COUNT"] == 2
    assert log["ERR_ADDR"] == frozenset({0, entry.addr, other.addr})


def test_register_mirror_stores_one_for_zero():
    from dv.model.errors import RegisterMirror
    k = pkg.load()
    mirror = RegisterMirror()
    assert mirror.at(k.REG_LIFETIME, 5) == k.LIFETIME_RESET and mirror.at(k.REG_QUARANTINE_MAX, 5) == 32
    mirror.write(10, k.REG_RETRY_BUDGET, 0)
    mirror.write(10, k.REG_QUARANTINE_MAX, 0x100)
    assert mirror.at(k.REG_RETRY_BUDGET, 20) == 1 and mirror.at(k.REG_QUARANTINE_MAX, 20) == 1


def test_refusals_possible_at_the_quarantine_bound():
    k = pkg.load()
    tb, image, errors, clock = _error_tb()
    entry = image.insert(b"alpha", b"one", version=4)
    errors.register_written(0, k.REG_QUARANTINE_MAX, 2)
    errors.register_written(0, k.REG_CPL_TIMEOUT, 1000)
    record = _submit(tb.model, 1, b"alpha", at=100)
    tb.fabric.failures.append(_failure(k.ERR_CPL_MALFORMED, entry.bucket_addr, "bucket", 110, 500, tag=0x101))
    assert errors.verdict(record, 2000) == "recover"
    assert errors.expected_counters(2000)["STAT_READ_REFUSED"] == 0
    tb.fabric.failures.append(_failure(k.ERR_CPL_MALFORMED, entry.bucket_addr, "bucket", 600, 900, tag=0x102))
    assert errors.verdict(record, 2000) == "refused"
    assert "STAT_READ_REFUSED" not in errors.expected_counters(2000)
    _respond(tb.model, record, clock, k.ST_ERROR, at=2000)
    assert tb.model.problems == []
