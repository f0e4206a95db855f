# Attribution of engine TLPs to single GETs

import struct
from types import SimpleNamespace

import pytest

from dv.common.tlp import CAS, CPLD, MRD, MWR, StreamTlp
from dv.model.attempts import (AttemptTracer, ContextRecord, failure_bound, judge_gets, locked_sessions,
                               match_sessions, odd_intervals, read_context_records)

BUCKET = 0x1000
OBJECT = 0x8000


class Script:
    """Builds the TLP history of GETs on one object step by step."""

    def __init__(self, budget=2):
        self.tracer = AttemptTracer(budget, backoff_base=32, backoff_max=4)
        self.now = 0
        self.ids = 0

    def admit(self, at):
        self.ids += 1
        record = SimpleNamespace(sent=at, request=SimpleNamespace(request_id=self.ids))
        self.tracer.add_get(record, b"k", BUCKET, OBJECT)
        return record

    def read(self, at, addr, len_dw, data=b"", done=None):
        tlp = StreamTlp(ttype=MRD, addr=addr, len_dw=len_dw)
        self.tracer.engine_tlp(tlp, at)
        payload = (data + bytes(4 * len_dw))[:4 * len_dw]
        cpl = StreamTlp(ttype=CPLD, addr=addr, len_dw=len_dw, payload=payload)
        self.tracer.completion(tlp, cpl, done if done is not None else at + 400)

    def attempt(self, at, first, second):
        self.read(at, BUCKET, 16)
        self.read(at + 410, OBJECT, 32, struct.pack("<I", first))
        self.read(at + 820, OBJECT, 1, struct.pack("<I", second))
        return at + 1220

    def cas(self, at, compare, old):
        tlp = StreamTlp(ttype=CAS, addr=OBJECT, len_dw=2, payload=struct.pack("<II", compare, compare + 1))
        self.tracer.engine_tlp(tlp, at)
        self.tracer.completion(tlp, StreamTlp(ttype=CPLD, len_dw=1, payload=struct.pack("<I", old)), at + 400)
        return at + 400

    def release(self, at, version):
        self.tracer.engine_tlp(StreamTlp(ttype=MWR, addr=OBJECT, len_dw=1, payload=struct.pack("<I", version)), at)

    def answer(self, record, at):
        self.tracer.answer(record, at)


def test_clean_get_has_one_attempt():
    script = Script()
    record = script.admit(0)
    end = script.attempt(10, 8, 8)
    script.answer(record, end + 5)
    (trace,) = script.tracer.run()
    assert (trace.attempts, trace.failed, trace.locked) == (1, 0, 0)
    assert not script.tracer.problems


def test_failed_attempts_then_locked_path():
    script = Script(budget=2)
    record = script.admit(0)
    end = script.attempt(10, 8, 10)
    end = script.attempt(end + 40, 10, 11)
    end = script.cas(end + 2, 12, 13)
    end = script.cas(end + 80, 14, 14)
    script.read(end + 2, OBJECT, 32, struct.pack("<I", 15))
    script.release(end + 420, 16)
    script.answer(record, end + 430)
    (trace,) = script.tracer.run()
    assert (trace.failed, trace.locked, len(trace.cas)) == (2, 1, 2)
    assert not script.tracer.problems


def test_cas_retry_with_the_wrong_compare_value_is_reported():
    script = Script(budget=1)
    record = script.admit(0)
    end = script.attempt(10, 8, 9)
    end = script.cas(end + 2, 10, 11)
    end = script.cas(end + 80, 11, 11)
    script.read(end + 2, OBJECT, 32)
    script.release(end + 420, 13)
    script.answer(record, end + 430)
    script.tracer.run()
    assert any("retried its CAS" in text for text in script.tracer.violations)


def test_retry_before_the_backoff_is_counted():
    script = Script()
    record = script.admit(0)
    end = script.attempt(10, 8, 10)
    script.attempt(end + 5, 10, 10)
    script.answer(record, end + 1300)
    script.tracer.run()
    assert script.tracer.early_retries == 1


def test_two_gets_on_one_key_exchange_traces_at_the_answer():
    script = Script()
    first = script.admit(0)
    second = script.admit(3)
    script.attempt(10, 8, 8)
    end = script.attempt(14, 8, 10)
    script.answer(second, end + 5)
    end = script.attempt(end + 60, 10, 10)
    script.answer(first, end + 5)
    traces = script.tracer.run()
    assert not script.tracer.problems
    assert sorted((t.record.request.request_id, t.failed) for t in traces) == [(1, 1), (2, 0)]
    assert script.tracer.swaps == 1


def test_get_beyond_the_budget_is_counted():
    script = Script(budget=1)
    record = script.admit(0)
    end = script.attempt(10, 8, 10)
    end = script.attempt(end + 40, 10, 12)
    script.answer(record, end + 5)
    script.tracer.run()
    assert any("bucket read" in problem for problem in script.tracer.problems)


def test_attempt_failed_on_an_odd_first_version_without_reread():
    script = Script(budget=2)
    record = script.admit(0)
    script.read(10, BUCKET, 16)
    script.read(420, OBJECT, 32, struct.pack("<I", 9))
    end = script.attempt(900, 10, 10)
    script.answer(record, end + 5)
    (trace,) = script.tracer.run()
    assert (trace.attempts, trace.failed, trace.skipped_rereads) == (2, 1, 1)
    assert not script.tracer.problems


def test_failure_bound_counts_odd_intervals_in_the_window():
    history = SimpleNamespace(times=[0, 100, 150, 900, 2000], states=[struct.pack("<I", v) for v in (2, 3, 4, 5, 6)])
    intervals = odd_intervals(history)
    assert intervals == [(100, 150), (900, 2000)]
    assert failure_bound(intervals, 0, 500, gap=832) == 1
    assert failure_bound(intervals, 0, 3000, gap=832) == 3
    assert failure_bound(intervals, 0, 3000, gap=832, first=800) == 2
    assert failure_bound(intervals, 200, 800, gap=832) == 0
    assert failure_bound([(100, None)], 0, 500, gap=832) is None


def record_of(request, failed, locked):
    return ContextRecord(cycle=0, ctx=0, request=request, put=0, status=0, failed=failed, locked=locked, restarts=0)


def test_restart_on_the_locked_path_is_one_entry():
    script = Script(budget=1)
    record = script.admit(0)
    end = script.attempt(10, 8, 10)
    end = script.cas(end + 2, 10, 10)
    script.read(end + 2, OBJECT, 32, struct.pack("<I", 11))
    script.release(end + 420, 12)
    script.read(end + 430, BUCKET, 16)
    script.read(end + 840, OBJECT, 16, struct.pack("<I", 12))
    end = script.cas(end + 1250, 12, 12)
    script.read(end + 2, OBJECT, 32, struct.pack("<I", 13))
    script.release(end + 420, 14)
    script.answer(record, end + 430)
    (trace,) = script.tracer.run()
    assert (trace.failed, trace.locked, trace.restarts, len(trace.cas)) == (1, 1, 1, 2)
    assert trace.certain
    assert not script.tracer.problems


def test_gets_that_could_have_sent_one_read_are_uncertain():
    script = Script(budget=1)
    first = script.admit(0)
    second = script.admit(1)
    end = script.attempt(10, 8, 10)
    end = script.cas(end + 2, 10, 10)
    script.read(end + 2, OBJECT, 32, struct.pack("<I", 11))
    script.release(end + 420, 12)
    script.answer(first, end + 430)
    end = script.attempt(end + 440, 12, 12)
    script.answer(second, end + 5)
    traces = script.tracer.run()
    assert not any(t.certain for t in traces)

    # The guess gives the failed attempt and the CAS to the first GET; the records give them to the
    # second, and neither is held against a GET
    records = {1: record_of(1, 0, 0), 2: record_of(2, 1, 1)}
    verdict = judge_gets(traces, records, {1: None, 2: None}, budget=1)
    assert (verdict.over, verdict.disagree, verdict.checker_only) == ([], [], 2)


def test_judge_fails_on_either_source():
    script = Script(budget=2)
    record = script.admit(0)
    end = script.attempt(10, 8, 10)
    end = script.attempt(end + 40, 10, 10)
    script.answer(record, end + 5)
    traces = script.tracer.run()
    assert traces[0].certain and traces[0].failed == 1

    agree = judge_gets(traces, {1: record_of(1, 1, 0)}, {1: None}, budget=2)
    assert (agree.over, agree.disagree, agree.attributed) == ([], [], 1)
    over = judge_gets(traces, {1: record_of(1, 3, 2)}, {1: None}, budget=2)
    assert over.over == [(1, "checker", 3, 2)]
    assert any("attribution" in text for _, text, _, _ in over.disagree)
    bounded = judge_gets(traces, {1: record_of(1, 1, 0)}, {1: 0}, budget=2)
    assert any("bound" in text for _, text, _, _ in bounded.disagree)
    locked = judge_gets(traces, {1: record_of(1, 1, 1)}, {1: None}, budget=2)
    assert any("locked path after" in text for _, text, _, _ in locked.disagree)
    assert judge_gets(traces, {}, {1: None}, budget=2).missing == [1]


def test_locked_sessions_match_their_owners():
    sent = [StreamTlp(ttype=CAS, addr=OBJECT, time=100), StreamTlp(ttype=CAS, addr=OBJECT, time=500),
            StreamTlp(ttype=MWR, addr=OBJECT, len_dw=1, time=900), StreamTlp(ttype=CAS, addr=OBJECT, time=1000),
            StreamTlp(ttype=MWR, addr=OBJECT, len_dw=1, time=1400), StreamTlp(ttype=CAS, addr=OBJECT, time=2000)]
    sessions, unreleased = locked_sessions(sent, [OBJECT])
    assert sessions[OBJECT] == [(100, 900), (1000, 1400)] and unreleased == [OBJECT]
    assert match_sessions(sessions[OBJECT], [(7, 0, 1500), (8, 50, 950)]) == ([], [])
    assert match_sessions(sessions[OBJECT], [(7, 0, 1500), (8, 1100, 2000)]) == ([(1000, 1400)], [(8, 1100, 2000)])


def test_context_records_are_read_and_checked(tmp_path):
    path = tmp_path / "records"
    path.write_text("12 3 7 0 0 4 1 0\n20 3 8 0 0 0 0 0\n30 4 7 0 0 0 0 0\n")
    records, repeated = read_context_records(path)
    assert (records[8].failed, records[8].ctx, repeated) == (0, 3, [7])
    path.write_text("12 3 7 0 0 4\n")
    with pytest.raises(ValueError):
        read_context_records(path)
