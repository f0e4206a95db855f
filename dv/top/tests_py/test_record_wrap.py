# Replay of the record wrap case on the lock record model

from pathlib import Path

import pytest
import yaml

from dv.model.lockrec import RecordValidator

CASE = Path(__file__).resolve().parents[2] / "tests" / "cases" / "model_record_wrap.yaml"
OBJECT_A = 0x4000


class AnyAttempt(RecordValidator):
    """The record used by every attempt, whenever its line 0 arrived."""

    def usable(self, record, line0):
        return True


class CaseObject:
    """Object A as the case sees it: a version and the value of each of its two lines."""

    def __init__(self, bits, value):
        self.mask = (1 << bits) - 1
        self.version = 0
        self.lines = [value, value]

    def lock(self):
        assert self.version % 2 == 0, f"host lock of odd version {self.version}"
        self.version = (self.version + 1) & self.mask

    def release(self):
        self.version = (self.version + 1) & self.mask

    def write(self, value):
        self.lock()
        self.lines = [value, value]
        self.release()


class Replay:
    """Steps of model_record_wrap in order, with the validator judging each GET attempt."""

    def __init__(self, validator, budget):
        self.validator = validator
        self.budget = budget
        self.obj = CaseObject(validator.bits, "V1")
        self.now = 0
        self.steps = []

    def step(self, text):
        self.now += 1
        self.steps.append(f"{self.now}: {text} (version {self.obj.version}, lines {self.obj.lines})")

    def attempt(self):
        """One optimistic attempt: (value, version) on a hit, or the last version seen on a failure."""
        obj = self.obj
        first, line0, value0 = obj.version, self.now, obj.lines[0]
        self.step(f"line 0 sampled at version {first} with {value0}")
        value1 = obj.lines[1]
        self.step(f"line 1 sampled with {value1}")
        if not self.validator.rereads(OBJECT_A, first, line0):
            self.step("attempt fails at its odd first version")
            return None, first
        second = obj.version
        hit, version = self.validator.decide(OBJECT_A, first, second, line0)
        self.step(f"version re-read {second}, {'hit' if hit else 'attempt fails'}")
        return ((value0, value1), version) if hit else (None, second)

    def locked_path(self, seen, host_turn):
        """Take the lock from the last version seen, read the object under it and release."""
        obj = self.obj
        v = seen + 1 if seen % 2 else seen
        while True:
            if obj.version == v:
                obj.lock()
                self.validator.grant(OBJECT_A, v, self.now)
                self.step(f"CAS {v} to {v + 1 & obj.mask} takes the lock, record ({OBJECT_A:#x}, {v})")
                value = tuple(obj.lines)
                obj.release()
                self.validator.release(OBJECT_A, self.now)
                self.step(f"release with {obj.version}")
                return value, obj.version
            found = obj.version
            self.step(f"CAS {v} fails on {found}")
            if found % 2:
                v = found + 1 & obj.mask
                host_turn()
            else:
                v = found

    def get(self, after_failure=lambda: None, host_turn=lambda: None):
        failed = 0
        while True:
            value, result = self.attempt()
            if value is not None:
                return value, result, failed
            failed += 1
            after_failure()
            if failed >= self.budget:
                value, version = self.locked_path(result, host_turn)
                return value, version, failed

    def run(self):
        obj = self.obj

        # g1 meets a host lock, fails once and takes the locked path
        obj.lock()
        self.step("host locks A")
        def unlock():
            obj.release()
            self.step("host releases A")
        g1 = self.get(after_failure=unlock)

        # Three host writes take the version past zero
        for value in ("V2", "V3", "V4"):
            obj.write(value)
            self.step(f"host writes {value}")

        # g2 samples line 0 under a new host lock and line 1 before the host writes it
        obj.lock()
        obj.lines[0] = "V5"
        self.step("host locks A and writes line 0 with V5")

        def finish():
            if obj.version % 2:
                obj.lines[1] = "V5"
                obj.release()
                self.step("host writes line 1 with V5 and releases")
        g2 = self.get(host_turn=finish)
        finish()
        return g1, g2


@pytest.fixture(scope="module")
def case():
    return yaml.safe_load(CASE.read_text())


def replay(case, validator_class, bits=None):
    width = bits or case["version_width"]
    run = Replay(validator_class(width), case["registers"]["retry_budget"])
    g1, g2 = run.run()
    print(f"{validator_class.__name__} at {width}-bit versions:")
    for line in run.steps:
        print(f"  {line}")
    print(f"  g1 answers {g1[0]} version {g1[1]} after {g1[2]} failed attempts")
    print(f"  g2 answers {g2[0]} version {g2[1]} after {g2[2]} failed attempts")
    return g1, g2


def test_record_wrap_case(case):
    g1, g2 = replay(case, RecordValidator)
    assert g1 == (("V1", "V1"), 4, 1), "g1 must fail once and answer V1 with the version of its release"
    value, version, failed = g2
    assert value in (("V4", "V4"), ("V5", "V5")), f"g2 answers {value}, not V4 or V5 whole"
    assert failed == 1, "g2 must fail the attempt that sampled the torn lines"


def test_record_wrap_without_condition(case):
    g1, g2 = replay(case, AnyAttempt)
    assert g1[0] == ("V1", "V1")
    assert g2[0] == ("V5", "V4"), f"without the condition g2 answers {g2[0]}, not the case's mixed value"


def test_record_wrap_needs_the_wrap(case):
    _, g2 = replay(case, AnyAttempt, bits=32)
    assert g2[0] in (("V4", "V4"), ("V5", "V5")), "at 32-bit versions three writes cannot bring back the record"


def test_excused_attempt_reports_the_release_version():
    validator = RecordValidator(32)
    validator.grant(OBJECT_A, 6, 10)
    for first, second in ((6, 6), (6, 7), (7, 7), (7, 8), (6, 8)):
        assert validator.decide(OBJECT_A, first, second, 12) == (True, 8), (first, second)
    assert validator.decide(OBJECT_A, 7, 9, 12) == (False, None)

    # Once line 0 arrives after the release, the record takes no part
    validator.release(OBJECT_A, 20)
    assert validator.decide(OBJECT_A, 8, 8, 25) == (True, 8)
    assert validator.decide(OBJECT_A, 6, 6, 25) == (True, 6)
    assert validator.decide(OBJECT_A, 7, 8, 25) == (False, None)
    assert validator.decide(OBJECT_A, 0xFFFFFFFE, 0xFFFFFFFE, 25) == (True, 0xFFFFFFFE)
