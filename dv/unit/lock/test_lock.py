"""Pytest runner for the lock unit tests."""

import pathlib

import pytest
from cocotb_tools.runner import get_results, get_runner

ROOT = pathlib.Path(__file__).resolve().parents[3]
TESTS = ("retry_under_held_lock", "put_release_image", "cas_pick_all_slots", "cas_send_held_past_timeout",
         "cas_timeout_from_send", "cas_timeout_beside_other_slot",
         "cas_malformed_completion", "cas_refused_at_deadline", "cas_discarded_in_queue",
         "image_skipped_expired", "outputs_quiet_in_reset", "reset_with_cas_waiting",
         "record_dropped_after_release",
         "odd_results_saturate", "odd_count_per_object")
# The conditional CAS loop, held lock records and DELETE releases exist only with the PUT path
PUT_TESTS = ("conditional_odd_retry", "conditional_changed", "hold_records", "delete_release")
NO_PUT_TESTS = ("put_fields_ignored",)
MINIMAL = {"PUT_EN": 0, "IDO_EN": 0, "TABLES": 1}
FULL = {"PUT_EN": 1, "IDO_EN": 1, "TABLES": 8}


def sources():
    files = [ROOT / "rtl" / "ukv_pkg.sv"]
    files += sorted((ROOT / "rtl" / "if").glob("*.sv"))
    files += [ROOT / "rtl" / "ram" / "ukv_ram_1p.sv", ROOT / "rtl" / "ram" / "ukv_ram_1r1w.sv"]
    files += sorted((ROOT / "rtl" / "ram" / "models").glob("*.sv"))
    for listing in (ROOT / "rtl" / "common" / "common.f", ROOT / "rtl" / "lock" / "lock.f",
                    ROOT / "rtl" / "common" / "common_chk.f", ROOT / "rtl" / "lock" / "lock_chk.f"):
        for line in listing.read_text().split():
            files.append(ROOT / line)
    files.append(ROOT / "dv" / "unit" / "lock" / "ukv_lock_tb.sv")
    return files


def build(parameters):
    runner = get_runner("verilator")
    build_dir = ROOT / "build" / "lock" / ("sim" if parameters == FULL else "sim_minimal")
    print(f"building ukv_lock {parameters} in {build_dir.relative_to(ROOT)}", flush=True)
    runner.build(
        sources=sources(),
        hdl_toplevel="ukv_lock_tb",
        build_dir=build_dir,
        parameters=parameters,
        build_args=["--assert", "--x-assign", "unique", "--x-initial", "unique"],
        always=True,
    )
    return runner, build_dir, parameters


def run(built, testcase):
    runner, build_dir, parameters = built
    results = build_dir / f"{testcase}.result.xml"
    if results.exists():
        results.unlink()
    runner.test(
        hdl_toplevel="ukv_lock_tb",
        test_module="tb_lock",
        testcase=testcase,
        build_dir=build_dir,
        test_dir=ROOT / "dv" / "unit" / "lock",
        seed=1,
        extra_env={"PYTHONPATH": str(ROOT / "dv"), "LOCK_PUT_EN": str(parameters["PUT_EN"]),
                   "LOCK_IDO_EN": str(parameters["IDO_EN"]), "LOCK_TABLES": str(parameters["TABLES"])},
        results_xml=str(results),
    )
    assert results.exists(), f"{testcase} wrote no results"
    total, failed = get_results(results)
    print(f"{testcase}: {total} run, {failed} failed", flush=True)
    assert total == 1 and failed == 0, f"{testcase} failed"


@pytest.fixture(scope="module")
def built():
    return build(FULL)


@pytest.fixture(scope="module")
def built_minimal():
    return build(MINIMAL)


@pytest.mark.model("lock sim", lambda: build(FULL))
@pytest.mark.parametrize("testcase", TESTS + PUT_TESTS)
def test_lock(built, testcase):
    run(built, testcase)


@pytest.mark.model("lock sim_minimal", lambda: build(MINIMAL))
@pytest.mark.parametrize("testcase", TESTS + NO_PUT_TESTS)
def test_lock_minimal(built_minimal, testcase):
    run(built_minimal, testcase)
