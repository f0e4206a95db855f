"""Pytest runner for the receive queue unit tests."""

import os
import pathlib

import pytest
from cocotb_tools.runner import get_results, get_runner

ROOT = pathlib.Path(__file__).resolve().parents[3]
TESTS = ("reads_wait_for_writes", "completions_pass_waiting_reads", "read_behind_unsupported_head",
         "ur_completion_held_by_transmit", "random_mix", "reset_with_posted_release", "reset_with_nonposted_release",
         "reset_with_outputs_busy")


def sources():
    files = [ROOT / "rtl" / "ukv_pkg.sv"]
    files += sorted((ROOT / "rtl" / "if").glob("*.sv"))
    for listing in ("rxq.f", "rxq_chk.f"):
        for line in (ROOT / "rtl" / "rxq" / listing).read_text().split():
            files.append(ROOT / line)
    files.append(ROOT / "dv" / "unit" / "rxq" / "ukv_rxq_tb.sv")
    return files


def build():
    runner = get_runner("verilator")
    build_dir = ROOT / "build" / "rxq" / "sim"
    print(f"building ukv_rxq in {build_dir.relative_to(ROOT)}", flush=True)
    runner.build(
        sources=sources(),
        hdl_toplevel="ukv_rxq_tb",
        build_dir=build_dir,
        parameters={"IDO_EN": 1},
        build_args=["--assert", "--x-assign", "unique", "--x-initial", "unique"],
        always=True,
    )
    return runner, build_dir


pytestmark = pytest.mark.model("rxq sim", build)


@pytest.fixture(scope="module")
def built():
    return build()


def run(built, testcase, seed, unsupported=True):
    runner, build_dir = built
    name = testcase if unsupported else f"{testcase}_supported_only"
    results = build_dir / f"{name}.result.xml"
    if results.exists():
        results.unlink()
    runner.test(
        hdl_toplevel="ukv_rxq_tb",
        test_module="tb_rxq",
        testcase=testcase,
        build_dir=build_dir,
        test_dir=ROOT / "dv" / "unit" / "rxq",
        seed=1,
        extra_env={"PYTHONPATH": str(ROOT / "dv"), "RXQ_SEED": str(seed),
                   "RXQ_COUNT": os.environ.get("RXQ_COUNT", "3000"), "RXQ_UNSUPPORTED": str(int(unsupported))},
        results_xml=str(results),
    )
    assert results.exists(), f"{name} wrote no results"
    total, failed = get_results(results)
    print(f"{name}: {total} run, {failed} failed", flush=True)
    assert total == 1 and failed == 0, f"{name} failed"


@pytest.mark.parametrize("testcase", TESTS)
def test_rxq(built, testcase):
    run(built, testcase, int(os.environ.get("RXQ_SEED", "1")))


# Run the random mix also without unsupported requests, to keep the hazard of an unsupported
# request at the head apart from the other checks
def test_rxq_supported_only(built):
    run(built, "random_mix", int(os.environ.get("RXQ_SEED", "2")), unsupported=False)
