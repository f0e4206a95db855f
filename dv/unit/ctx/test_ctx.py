"""Runs the context table unit tests under Verilator."""

from pathlib import Path

import pytest
from cocotb_tools.runner import get_runner

ROOT = Path(__file__).resolve().parents[3]
BUILD = ROOT / "build" / "ctx" / "sim"
TESTS = [
    "test_admit_full_rate",
    "test_free_list_exhaustion",
    "test_same_key_race",
    "test_owner_exits",
    "test_backoff_same_slot",
    "test_backoff_whole_lap",
    "test_reset_mid_traffic",
    "test_random_seed1",
    "test_random_seed2",
    "test_random_seed3",
    "test_case_pipe_two_owners",
    "test_case_pipe_wake_lost",
    "test_case_pipe_wake_owner",
    "test_case_pipe_wake_twice",
    "test_random_arrival_order",
    "test_delete_flow",
    "test_mismatch",
    "test_changed_restart",
    "test_changed_budget",
    "test_locked_get_behind_delete",
    "test_locked_get_not_live",
    "test_random_delete_conditional",
]
RECOVERY_TESTS = [
    "test_recover_get",
    "test_budget_exhausted",
    "test_backoff_of_latest_attempt",
    "test_put_recovery",
    "test_lease_expired_retry",
    "test_exhausted_under_lock",
    "test_undefined_verdict",
    "test_recovery_random_budget2",
    "test_recovery_random_budget7",
    "test_delete_recovery",
]
LIFETIME_TESTS = [
    "test_lifetime_lock_held",
    "test_lifetime_release_in_time",
    "test_lifetime_slot_owned",
    "test_lifetime_plain",
    "test_lock_expired",
    "test_put_retry_busy",
    "test_release_handoff",
    "test_release_record_traffic",
    "test_lifetime_wrap",
    "test_random_lifetime",
    "test_lifetime_changed",
]
BATCH_TESTS = [
    "test_batch_one_follower",
    "test_batch_seven_followers",
    "test_batch_held_refused",
    "test_batch_held_shared",
    "test_batch_follower_then_leader_exit",
    "test_batch_leader_exit_then_follower",
    "test_batch_leader_read_error",
    "test_batch_leader_read_timeout",
    "test_batch_chained_leader",
    "test_batch_random_budget2",
    "test_batch_random_budget0",
    "test_batch_random_lifetime",
    "test_batch_random_snapshot",
    "test_batch_snapshot_geometry",
    "test_single_admission_geometry",
    "test_case_pipe_share_admit_race",
    "test_case_pipe_share_replay_race",
    "test_case_pipe_share_no_hold",
]
CACHE_TESTS = [
    "test_cache_hint_copy",
    "test_cache_stale",
    "test_cache_stale_err_restart",
    "test_cache_stale_err_spent",
    "test_cache_batch",
    "test_cache_batch_snapshot",
    "test_cache_hint_in_chain",
    "test_cache_fill",
    "test_cache_late",
    "test_cache_random",
    "test_cache_random_lifetime",
]


def sources():
    files = [ROOT / "rtl" / "ukv_pkg.sv"]
    files += sorted((ROOT / "rtl" / "if").glob("*.sv"))
    files += [ROOT / "rtl" / "ram" / "ukv_ram_1p.sv", ROOT / "rtl" / "ram" / "ukv_ram_1r1w.sv"]
    files += sorted((ROOT / "rtl" / "ram" / "models").glob("*.sv"))
    for listing in ("ctx.f", "ctx_chk.f"):
        for line in (ROOT / "rtl" / "ctx" / listing).read_text().split():
            files.append(ROOT / line)
    files.append(Path(__file__).parent / "ukv_ctx_tb.sv")
    return files


def build():
    sim = get_runner("verilator")
    sim.build(
        sources=sources(),
        hdl_toplevel="ukv_ctx_tb",
        build_dir=BUILD,
        build_args=[
            "--assert",
            "--x-assign", "unique",
            "--x-initial", "unique",
            "-DUKV_CTX_LIVE_BOUND=20000",
            "-j", "2",
        ],
        timescale=("1ns", "1ps"),
        always=True,
    )
    return sim


pytestmark = pytest.mark.model("ctx sim", build)


@pytest.fixture(scope="module")
def runner():
    return build()


@pytest.mark.parametrize("name", TESTS)
def test_ctx(runner, name):
    runner.test(
        hdl_toplevel="ukv_ctx_tb",
        test_module="tb_ctx",
        testcase=name,
        build_dir=BUILD,
        test_dir=Path(__file__).parent,
        seed=1,
        results_xml=str(BUILD / f"results_{name}.xml"),
    )


@pytest.mark.parametrize("name", RECOVERY_TESTS)
def test_ctx_recovery(runner, name):
    runner.test(
        hdl_toplevel="ukv_ctx_tb",
        test_module="tb_ctx_recovery",
        testcase=name,
        build_dir=BUILD,
        test_dir=Path(__file__).parent,
        seed=1,
        results_xml=str(BUILD / f"results_{name}.xml"),
    )


@pytest.mark.parametrize("name", LIFETIME_TESTS)
def test_ctx_lifetime(runner, name):
    runner.test(
        hdl_toplevel="ukv_ctx_tb",
        test_module="tb_ctx_lifetime",
        testcase=name,
        build_dir=BUILD,
        test_dir=Path(__file__).parent,
        seed=1,
        results_xml=str(BUILD / f"results_{name}.xml"),
    )


@pytest.mark.parametrize("name", BATCH_TESTS)
def test_ctx_batch(runner, name):
    runner.test(
        hdl_toplevel="ukv_ctx_tb",
        test_module="tb_ctx_batch",
        testcase=name,
        build_dir=BUILD,
        test_dir=Path(__file__).parent,
        seed=1,
        results_xml=str(BUILD / f"results_{name}.xml"),
    )


@pytest.mark.parametrize("name", CACHE_TESTS)
def test_ctx_cache(runner, name):
    runner.test(
        hdl_toplevel="ukv_ctx_tb",
        test_module="tb_ctx_cache",
        testcase=name,
        build_dir=BUILD,
        test_dir=Path(__file__).parent,
        seed=1,
        results_xml=str(BUILD / f"results_{name}.xml"),
    )
