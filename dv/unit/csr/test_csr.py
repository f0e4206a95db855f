"""Pytest runner for the register block unit tests."""

import pathlib

import pytest
from cocotb_tools.runner import get_results, get_runner

ROOT = pathlib.Path(__file__).resolve().parents[3]
TESTS = ("new_counters", "malformed_error_log_and_msi", "error_budget", "table_descriptors")


def sources():
    files = [ROOT / "rtl" / "ukv_pkg.sv"]
    files += sorted((ROOT / "rtl" / "if").glob("*.sv"))
    for listing in ("csr.f", "csr_chk.f"):
        for line in (ROOT / "rtl" / "csr" / listing).read_text().split():
            files.append(ROOT / line)
    files.append(ROOT / "dv" / "unit" / "csr" / "ukv_csr_tb.sv")
    return files


def build(tables):
    runner = get_runner("verilator")
    build_dir = ROOT / "build" / "csr" / ("sim" if tables > 1 else "sim_onetable")
    print(f"building ukv_csr with {tables} tables in {build_dir.relative_to(ROOT)}", flush=True)
    runner.build(
        sources=sources(),
        hdl_toplevel="ukv_csr_tb",
        build_dir=build_dir,
        parameters={"TABLES": tables},
        build_args=["--assert", "--x-assign", "unique", "--x-initial", "unique"],
        always=True,
    )
    return runner, build_dir


def run(runner, build_dir, testcase, tables):
    results = build_dir / f"{testcase}.result.xml"
    if results.exists():
        results.unlink()
    runner.test(
        hdl_toplevel="ukv_csr_tb",
        test_module="tb_csr",
        testcase=testcase,
        build_dir=build_dir,
        test_dir=ROOT / "dv" / "unit" / "csr",
        seed=1,
        extra_env={"CSR_TABLES": str(tables), "PYTHONPATH": str(ROOT / "dv")},
        results_xml=str(results),
    )
    assert results.exists(), f"{testcase} wrote no results"
    total, failed = get_results(results)
    print(f"{testcase}: {total} run, {failed} failed", flush=True)
    assert total == 1 and failed == 0, f"{testcase} failed"


pytestmark = pytest.mark.model("csr sim", lambda: build(8))


@pytest.fixture(scope="module")
def built():
    return build(8)


@pytest.mark.parametrize("testcase", TESTS)
def test_csr(built, testcase):
    runner, build_dir = built
    run(runner, build_dir, testcase, 8)


@pytest.mark.model("csr sim_onetable", lambda: build(1))
def test_csr_one_table():
    runner, build_dir = build(1)
    run(runner, build_dir, "table_descriptors", 1)
