"""Pytest runner for the register block unit tests."""

import pathlib

import pytest
from cocotb_tools.runner import get_results, get_runner

ROOT = pathlib.Path(__file__).resolve().parents[3]
TESTS = ("new_counters", "multiget_counters", "counter_wrap", "counter_snapshot", "malformed_error_log_and_msi", "error_budget",
         "table_descriptors", "identity_and_table_control", "cache_registers", "reset_with_read_and_msi_pending")


def sources():
    files = [ROOT / "rtl" / "ukv_pkg.sv"]
    files += sorted((ROOT / "rtl" / "if").glob("*.sv"))
    for listing in ("csr.f", "csr_chk.f"):
        for line in (ROOT / "rtl" / "csr" / listing).read_text().split():
            files.append(ROOT / line)
    files.append(ROOT / "dv" / "unit" / "csr" / "ukv_csr_tb.sv")
    return files


def build(tables, put=True):
    runner = get_runner("verilator")
    name = "sim" if tables > 1 else "sim_onetable"
    build_dir = ROOT / "build" / "csr" / (name if put else name + "_noput")
    print(f"building ukv_csr with {tables} tables{'' if put else ' without PUT'} in "
          f"{build_dir.relative_to(ROOT)}", flush=True)
    runner.build(
        sources=sources(),
        hdl_toplevel="ukv_csr_tb",
        build_dir=build_dir,
        parameters={"TABLES": tables, "PUT_EN": int(put)},
        build_args=["--assert", "--x-assign", "unique", "--x-initial", "unique"],
        always=True,
    )
    return runner, build_dir


def run(runner, build_dir, testcase, tables, put=True):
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
        extra_env={"CSR_TABLES": str(tables), "CSR_PUT": str(int(put)), "PYTHONPATH": str(ROOT / "dv")},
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


@pytest.fixture(scope="module")
def built_one_table():
    return build(1)


@pytest.mark.model("csr sim_onetable", lambda: build(1))
@pytest.mark.parametrize("testcase", ("table_descriptors", "identity_and_table_control", "cache_registers"))
def test_csr_one_table(built_one_table, testcase):
    runner, build_dir = built_one_table
    run(runner, build_dir, testcase, 1)


@pytest.mark.model("csr sim_noput", lambda: build(8, put=False))
def test_csr_no_put():
    runner, build_dir = build(8, put=False)
    run(runner, build_dir, "identity_and_table_control", 8, put=False)
