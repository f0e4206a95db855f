"""Object cache unit test runner."""

from pathlib import Path

import pytest
from cocotb_tools.runner import get_results, get_runner

ROOT = Path(__file__).resolve().parents[3]
BUILD = ROOT / "build" / "cache" / "sim"
RUN = ROOT / "build" / "cache" / "run"
TESTS = [
    "test_hint",
    "test_copy_lines",
    "test_recheck_fails",
    "test_lifetime_age",
    "test_copy_age_each_entry",
    "test_fill_then_hit",
    "test_fill_pinned",
    "test_fill_port_busy",
    "test_fill_flush_and_cache_bit",
    "test_flush_lifetime_write",
    "test_flush_one_table",
    "test_expiry",
    "test_short_refill",
    "test_reset_cases",
    "test_counters",
    "test_copy_throughput",
    "test_random_seed1",
    "test_random_seed2",
]


def sources():
    files = [ROOT / "rtl" / "ukv_pkg.sv"]
    files += sorted((ROOT / "rtl" / "if").glob("*.sv"))
    files += [ROOT / "rtl" / "ram" / "ukv_ram_1p.sv", ROOT / "rtl" / "ram" / "ukv_ram_1r1w.sv"]
    files += sorted((ROOT / "rtl" / "ram" / "models").glob("*.sv"))
    for listing in ("common/common.f", "common/common_chk.f", "cache/cache.f", "cache/cache_chk.f"):
        for line in (ROOT / "rtl" / listing).read_text().split():
            files.append(ROOT / line)
    files.append(Path(__file__).parent / "ukv_cache_tb.sv")
    return files


def build():
    RUN.mkdir(parents=True, exist_ok=True)
    sim = get_runner("verilator")
    sim.build(
        sources=sources(),
        hdl_toplevel="ukv_cache_tb",
        build_dir=BUILD,
        build_args=["--assert", "--x-assign", "unique", "--x-initial", "unique"],
        timescale=("1ns", "1ps"),
        always=True,
    )
    return sim


pytestmark = pytest.mark.model("cache sim", build)


@pytest.fixture(scope="module")
def runner():
    return build()


@pytest.mark.parametrize("name", TESTS)
def test_cache(runner, name):
    results = BUILD / f"results_{name}.xml"
    results.unlink(missing_ok=True)
    runner.test(
        hdl_toplevel="ukv_cache_tb",
        test_module="tb_cache_unit",
        testcase=name,
        build_dir=BUILD,
        test_dir=RUN,
        seed=1,
        results_xml=str(results),
    )
    total, failed = get_results(results)
    assert total == 1 and failed == 0, f"{name}: {failed} of {total} failed"
