"""Read engine unit test runner."""

from pathlib import Path

import cocotb_tools.runner as runner_module
import pytest
from cocotb_tools.runner import get_results, get_runner

ROOT = Path(__file__).resolve().parents[3]
BUILD = ROOT / "build" / "rd" / "sim"
BUILD_NO_PUT = ROOT / "build" / "rd" / "sim_noput"
RUN = ROOT / "build" / "rd" / "run"

# Keep the C++ compile to two jobs, because the machine is shared
runner_module.MAX_PARALLEL_BUILD_JOBS = 2
TESTS = [
    "test_reads",
    "test_follow_up_waits",
    "test_all_tags_timeout",
    "test_error_mid_object",
    "test_stale_tags",
    "test_bank_contention",
    "test_validator_only_reads",
    "test_reset_mid_traffic",
    "test_sent_late",
    "test_sent_then_timeout",
    "test_malformed",
    "test_refused_at_head",
    "test_refused_follow_up",
    "test_quarantine_count",
    "test_quarantine_release",
    "test_follow_up_carry",
    "test_malformed_slot_reused",
    "test_copy_writes",
    "test_copy_alternation",
]
# Copy writes exist in every build, so the build without the PUT path runs them as well
NO_PUT_TESTS = ["test_reads", "test_copy_writes"]


def sources():
    shared = [ROOT / "rtl" / "ukv_pkg.sv"]
    shared += sorted((ROOT / "rtl" / "if").glob("*.sv"))
    shared += [ROOT / "rtl" / "ram" / "ukv_ram_1p.sv", ROOT / "rtl" / "ram" / "ukv_ram_1r1w.sv"]
    shared += sorted((ROOT / "rtl" / "ram" / "models").glob("*.sv"))
    unit = []
    for name in ("rd.f", "rd_chk.f"):
        for line in (ROOT / "rtl" / "rd" / name).read_text().split():
            unit.append(ROOT / line)
    return shared + unit + [ROOT / "dv" / "unit" / "rd" / "ukv_rd_tb.sv"]


def build(put=True):
    RUN.mkdir(parents=True, exist_ok=True)
    r = get_runner("verilator")
    r.build(
        sources=sources(),
        hdl_toplevel="ukv_rd_tb",
        build_dir=BUILD if put else BUILD_NO_PUT,
        parameters={"PUT_EN": int(put)},
        build_args=["--assert", "--x-assign", "unique", "--x-initial", "unique"],
        always=True,
    )
    return r


pytestmark = pytest.mark.model("rd sim", build)


@pytest.fixture(scope="module")
def runner():
    return build()


@pytest.mark.parametrize("name", TESTS)
def test_rd(runner, name):
    results = runner.test(
        hdl_toplevel="ukv_rd_tb",
        test_module="tb_rd",
        testcase=name,
        build_dir=BUILD,
        test_dir=RUN,
        seed=1,
    )
    total, failed = get_results(results)
    assert total == 1 and failed == 0


@pytest.fixture(scope="module")
def runner_no_put():
    return build(put=False)


@pytest.mark.model("rd sim_noput", lambda: build(put=False))
@pytest.mark.parametrize("name", NO_PUT_TESTS)
def test_rd_no_put(runner_no_put, name):
    results = runner_no_put.test(
        hdl_toplevel="ukv_rd_tb",
        test_module="tb_rd",
        testcase=name,
        build_dir=BUILD_NO_PUT,
        test_dir=RUN,
        seed=1,
        extra_env={"RD_PUT_EN": "0"},
    )
    total, failed = get_results(results)
    assert total == 1 and failed == 0
