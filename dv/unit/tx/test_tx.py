"""Pytest runner for the response unit tests."""

import pathlib

import pytest
from cocotb_tools.runner import get_results, get_runner

ROOT = pathlib.Path(__file__).resolve().parents[3]
TESTS = ("answer_fields", "multiget_answers", "fill_lines")


def sources():
    files = [ROOT / "rtl" / "ukv_pkg.sv"]
    files += sorted((ROOT / "rtl" / "if").glob("*.sv"))
    files += [ROOT / "rtl" / "ram" / "ukv_ram_1p.sv", ROOT / "rtl" / "ram" / "ukv_ram_1r1w.sv"]
    files += sorted((ROOT / "rtl" / "ram" / "models").glob("*.sv"))
    for listing in (ROOT / "rtl" / "common" / "common.f", ROOT / "rtl" / "tx" / "tx.f",
                    ROOT / "rtl" / "tx" / "tx_chk.f"):
        for line in listing.read_text().split():
            files.append(ROOT / line)
    files.append(ROOT / "dv" / "unit" / "tx" / "ukv_tx_tb.sv")
    return files


@pytest.fixture(scope="module")
def built():
    runner = get_runner("verilator")
    build_dir = ROOT / "build" / "tx" / "sim"
    print(f"building ukv_tx in {build_dir.relative_to(ROOT)}", flush=True)
    runner.build(
        sources=sources(),
        hdl_toplevel="ukv_tx_tb",
        build_dir=build_dir,
        build_args=["--assert", "--x-assign", "unique", "--x-initial", "unique"],
        always=True,
    )
    return runner, build_dir


@pytest.mark.parametrize("testcase", TESTS)
def test_tx(built, testcase):
    runner, build_dir = built
    results = build_dir / f"{testcase}.result.xml"
    if results.exists():
        results.unlink()
    runner.test(
        hdl_toplevel="ukv_tx_tb",
        test_module="tb_tx",
        testcase=testcase,
        build_dir=build_dir,
        test_dir=ROOT / "dv" / "unit" / "tx",
        seed=1,
        extra_env={"PYTHONPATH": f"{ROOT}:{ROOT / 'dv'}"},
        results_xml=str(results),
    )
    assert results.exists(), f"{testcase} wrote no results"
    total, failed = get_results(results)
    print(f"{testcase}: {total} run, {failed} failed", flush=True)
    assert total == 1 and failed == 0, f"{testcase} failed"
