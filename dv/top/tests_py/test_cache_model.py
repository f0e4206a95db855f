# Cached attempts in the attribution and in the error model

import struct
from types import SimpleNamespace

from dv.common.tlp import MRD, StreamTlp
from dv.model.errors import ErrorModel
from dv.top.tests_py.test_attempts import BUCKET, OBJECT, Script


def test_hit_is_one_version_read():
    script = Script()
    record = script.admit(0)
    script.read(20, OBJECT, 1, struct.pack("<I", 8))
    script.answer(record, 500)
    (trace,) = script.tracer.run()
    assert (trace.cached, trace.hit, trace.attempts, trace.failed) == (1, True, 0, 0)
    assert not script.tracer.problems


def test_stale_attempt_reads_bucket_at_once_and_fails_nothing():
    script = Script()
    record = script.admit(0)
    script.read(20, OBJECT, 1, struct.pack("<I", 10))
    end = script.attempt(421, 10, 10)
    script.answer(record, end + 5)
    (trace,) = script.tracer.run()
    assert (trace.cached, trace.hit, trace.attempts, trace.failed, trace.locked) == (1, False, 1, 0, 0)
    assert trace.certain and not script.tracer.problems


def test_second_cached_attempt_fits_no_get():
    script = Script()
    record = script.admit(0)
    script.read(20, OBJECT, 1, struct.pack("<I", 10))
    script.read(430, OBJECT, 1, struct.pack("<I", 10))
    script.answer(record, 900)
    (trace,) = script.tracer.run()
    assert trace.cached == 1 and script.tracer.problems


def failing_version_read(sent_at, detected):
    tlp = StreamTlp(ttype=MRD, addr=OBJECT, len_dw=1)
    tlp.time = sent_at
    return SimpleNamespace(kind="version", addr=OBJECT, sent=sent_at, detected=detected, tlp=tlp)


def test_failed_version_read_without_object_read_is_cached():
    errors = ErrorModel.__new__(ErrorModel)
    record = SimpleNamespace(accepted=100)
    bucket = StreamTlp(ttype=MRD, addr=BUCKET, len_dw=16)
    bucket.time = 120
    errors.tb = SimpleNamespace(fabric=SimpleNamespace(sent=[bucket]))
    assert errors._cached_read(record, failing_version_read(130, 600))
    whole = StreamTlp(ttype=MRD, addr=OBJECT, len_dw=16)
    whole.time = 125
    errors.tb.fabric.sent.append(whole)
    assert not errors._cached_read(record, failing_version_read(530, 900))
