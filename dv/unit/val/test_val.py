"""Pytest runner for the validator unit tests."""

import pathlib

import pytest
from cocotb_tools.runner import get_results, get_runner

ROOT = pathlib.Path(__file__).resolve().parents[3]
TESTS = ("put_not_live", "put_not_found", "put_budget", "odd_first_version", "record_window", "failed_reads",
         "conditional_first_line", "delete_locked_bucket", "charge_bucket", "get_version_report", "replay_found",
         "replay_back_to_back", "replay_next_candidate", "replay_counter", "locked_get_not_live", "fallback_version")
TESTS_NO_PUT = ("odd_first_version", "record_window", "failed_reads", "get_version_report", "replay_found",
                "replay_back_to_back", "replay_next_candidate", "locked_get_not_live", "fallback_version")
CACHE_TESTS = ("copy_header", "cached_reread", "cached_lifetime", "cached_record", "clean_flag", "copy_arbitration",
               "copy_reset", "reset_first_cycle", "key_requests")
CACHE_TESTS_PUT = ("copy_after_conditional_line",)
FULL = {"PUT_EN": 1}
NO_PUT = {"PUT_EN": 0}


def sources():
    files = [ROOT / "rtl" / "ukv_pkg.sv"]
    files += sorted((ROOT / "rtl" / "if").glob("*.sv"))
    files += [ROOT / "rtl" / "ram" / "ukv_ram_1p.sv", ROOT / "rtl" / "ram" / "ukv_ram_1r1w.sv"]
    files += sorted((ROOT / "rtl" / "ram" / "models").glob("*.sv"))
    for listing in (ROOT / "rtl" / "common" / "common.f", ROOT / "rtl" / "val" / "val.f",
                    ROOT / "rtl" / "val" / "val_chk.f"):
        for line in listing.read_text().split():
            files.append(ROOT / line)
    files.append(ROOT / "dv" / "unit" / "val" / "ukv_val_tb.sv")
    return files


def build(parameters):
    runner = get_runner("verilator")
    build_dir = ROOT / "build" / "val" / ("sim" if parameters == FULL else "sim_noput")
    print(f"building ukv_val {parameters} in {build_dir.relative_to(ROOT)}", flush=True)
    runner.build(
        sources=sources(),
        hdl_toplevel="ukv_val_tb",
        build_dir=build_dir,
        parameters=parameters,
        build_args=["--assert", "--x-assign", "unique", "--x-initial", "unique"],
        always=True,
    )
    return runner, build_dir, parameters


def run(built, testcase, module="tb_val"):
    runner, build_dir, parameters = built
    results = build_dir / f"{testcase}.result.xml"
    if results.exists():
        results.unlink()
    runner.test(
        hdl_toplevel="ukv_val_tb",
        test_module=module,
        testcase=testcase,
        build_dir=build_dir,
        test_dir=ROOT / "dv" / "unit" / "val",
        seed=1,
        extra_env={"PYTHONPATH": str(ROOT / "dv"), "VAL_PUT_EN": str(parameters["PUT_EN"])},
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
def built_no_put():
    return build(NO_PUT)


@pytest.mark.parametrize("testcase", TESTS)
def test_val(built, testcase):
    run(built, testcase)


@pytest.mark.parametrize("testcase", TESTS_NO_PUT)
def test_val_no_put(built_no_put, testcase):
    run(built_no_put, testcase)


@pytest.mark.parametrize("testcase", CACHE_TESTS)
def test_val_cache(built, testcase):
    run(built, testcase, "tb_val_cache")


@pytest.mark.parametrize("testcase", CACHE_TESTS_PUT)
def test_val_cache_put(built, testcase):
    run(built, testcase, "tb_val_cache")


@pytest.mark.parametrize("testcase", CACHE_TESTS)
def test_val_cache_no_put(built_no_put, testcase):
    run(built_no_put, testcase, "tb_val_cache")
