"""Mutant run scheduling"""

import pathlib
import sys
import threading

import pytest

ROOT = pathlib.Path(__file__).resolve().parents[3]
sys.path.insert(0, str(ROOT / "scripts"))
import mutants  # noqa: E402

sys.path.remove(str(ROOT / "scripts"))

CTX = "dv/unit/ctx/test_ctx.py"


@pytest.mark.parametrize("first, second, expected", [
    (CTX, f"{CTX}::test_ctx[test_reset_mid_traffic]", True),
    (f"{CTX}::test_ctx", f"{CTX}::test_ctx[test_reset_mid_traffic]", True),
    (f"{CTX}::test_ctx[test_reset_mid_traffic]", f"{CTX}::test_ctx[test_reset_mid_traffic]", True),
    (f"{CTX}::test_ctx[test_reset_mid_traffic]", f"{CTX}::test_ctx_lifetime[test_reset_mid_traffic]", True),
    (f"{CTX}::test_ctx[test_reset_mid_traffic]", f"{CTX}::test_ctx[test_backoff_same_slot]", False),
    ("dv/top/test_top.py::test_get_basic", "dv/top/test_top.py::test_get_basic_burst", False),
    ("dv/top/test_top.py::test_get_basic", "dv/top/test_top.py::test_put_then_get", False),
])
def test_overlap(first, second, expected):
    print(f"overlap {first} {second}")
    assert mutants.overlap(first, second) is expected
    assert mutants.overlap(second, first) is expected


def test_heaviest_ready_task_first():
    schedule = mutants.Schedule(1)
    order = []
    for name, weight in (("light", 1), ("heavy", 5), ("middle", 3)):
        schedule.add(mutants.Task(lambda name=name: order.append(name), weight=lambda weight=weight: weight))
    schedule.run()
    print(f"order {order}")
    assert order == ["heavy", "middle", "light"]


def test_waiting_task_starts_after_its_condition():
    schedule = mutants.Schedule(4)
    done = set()
    order = []

    def finish(name):
        with schedule.condition:
            done.add(name)
            order.append(name)

    schedule.add(mutants.Task(lambda: finish("row"), ready=lambda: "baseline" in done, weight=lambda: 10))
    schedule.add(mutants.Task(lambda: finish("baseline")))
    schedule.run()
    print(f"order {order}")
    assert order == ["baseline", "row"]


def test_tasks_run_side_by_side():
    schedule = mutants.Schedule(3)
    barrier = threading.Barrier(3, timeout=10)
    for _ in range(3):
        schedule.add(mutants.Task(barrier.wait))
    schedule.run()
    print("three tasks met at the barrier")
    assert barrier.n_waiting == 0


def test_task_that_can_never_start_is_an_error():
    schedule = mutants.Schedule(2)
    schedule.add(mutants.Task(lambda: None, ready=lambda: False))
    with pytest.raises(RuntimeError, match="never finish"):
        schedule.run()


def test_error_in_a_task_stops_the_run():
    schedule = mutants.Schedule(1)
    ran = []

    def fail():
        raise OSError("copy failed")

    schedule.add(mutants.Task(fail, weight=lambda: 2))
    schedule.add(mutants.Task(lambda: ran.append(True), weight=lambda: 1))
    with pytest.raises(OSError, match="copy failed"):
        schedule.run()
    print(f"tasks run after the error: {len(ran)}")
    assert not ran
