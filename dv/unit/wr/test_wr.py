"""Pytest runner for the write engine unit tests."""

import pathlib

import pytest
from cocotb_tools.runner import get_results, get_runner

ROOT = pathlib.Path(__file__).resolve().parents[3]
TESTS = ("image_then_release", "image_skipped_late", "delete_writes", "delete_skipped_late")
MINIMAL_TESTS = ("image_skipped_late", "delete_ignored_without_put")
FULL = {"PUT_EN": 1, "IDO_EN": 1, "TABLES": 8}
MINIMAL = {"PUT_EN": 0, "IDO_EN": 0, "TABLES": 1}


def sources():
    files = [ROOT / "rtl" / "ukv_pkg.sv"]
    files += sorted((ROOT / "rtl" / "if").glob("*.sv"))
    files += [ROOT / "rtl" / "ram" / "ukv_ram_1p.sv", ROOT / "rtl" / "ram" / "ukv_ram_1r1w.sv"]
    files += sorted((ROOT / "rtl" / "ram" / "models").glob("*.sv"))
    for listing in (ROOT / "rtl" / "common" / "common.f", ROOT / "rtl" / "wr" / "wr.f",
                    ROOT / "rtl" / "common" / "common_chk.f", ROOT / "rtl" / "wr" / "wr_chk.f"):
        for line in listing.read_text().split():
            files.append(ROOT / line)
    files.append(ROOT / "dv" / "unit" / "wr" / "ukv_wr_tb.sv")
    return files


def build(parameters):
    runner = get_runner("verilator")
    build_dir = ROOT / "build" / "wr" / ("sim" if parameters == FULL else "sim_minimal")
    print(f"building ukv_wr {parameters} in {build_dir.relative_to(ROOT)}", flush=True)
    runner.build(
        sources=sources(),
        hdl_toplevel="ukv_wr_tb",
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
        hdl_toplevel="ukv_wr_tb",
        test_module="tb_wr",
        testcase=testcase,
        build_dir=build_dir,
        test_dir=ROOT / "dv" / "unit" / "wr",
        seed=1,
        extra_env={"PYTHONPATH": str(ROOT / "dv"), "WR_PUT_EN": str(parameters["PUT_EN"])},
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


@pytest.mark.parametrize("testcase", TESTS)
def test_wr(built, testcase):
    run(built, testcase)


@pytest.mark.parametrize("testcase", MINIMAL_TESTS)
def test_wr_minimal(built_minimal, testcase):
    run(built_minimal, testcase)
