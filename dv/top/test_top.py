# Top-level test runner

import os
import sys
import threading
import time
from pathlib import Path

import pytest

ROOT = Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT))

from cocotb_tools.runner import get_results, get_runner  # noqa: E402

from dv.top.sources import lint_control_files, top_sources  # noqa: E402

HARNESS = ROOT / "dv" / "top" / "ukv_top_tb.sv"
FULL = {"PUT_EN": 1, "IDO_EN": 1, "TABLES": 8}
MINIMAL = {"PUT_EN": 0, "IDO_EN": 0, "TABLES": 1}
NO_PUT = {"PUT_EN": 0, "IDO_EN": 1, "TABLES": 8}
NO_IDO = {"PUT_EN": 1, "IDO_EN": 0, "TABLES": 8}
ONE_TABLE = {"PUT_EN": 1, "IDO_EN": 1, "TABLES": 1}
BUILDS = {"sim": FULL, "sim_minimal": MINIMAL, "sim_noput": NO_PUT, "sim_noido": NO_IDO, "sim_onetable": ONE_TABLE}
# Warnings are left to the lint target, so a style warning does not stop the simulation build
BUILD_ARGS = ["--assert", "--x-assign", "unique", "--x-initial", "unique", "-Wno-fatal"]

_built = {}
_background = {}
_selected = set()


@pytest.fixture(autouse=True, scope="session")
def _selected_tests(request):
    _selected.update(item.name for item in request.session.items)


def _builds_selected():
    """Builds other than the default one that the selected tests need, in the order of BUILDS."""
    needed = set()
    for name in _selected:
        function = globals().get(name.split("[")[0])
        build = getattr(function, "build", None)
        if build is not None:
            needed.add(build)
    return [name for name in BUILDS if name in needed]


def _compile(name, parameters):
    build_dir = ROOT / "build" / "top" / name
    runner = get_runner("verilator")
    sources = [str(path) for path in lint_control_files() + top_sources() + [HARNESS]]
    started = time.time()
    print(f"building ukv_top {parameters} in {build_dir.relative_to(ROOT)}", flush=True)
    runner.build(sources=sources, hdl_toplevel="ukv_top_tb", build_dir=str(build_dir), build_args=BUILD_ARGS,
                 parameters=parameters, always=True, log_file=str(build_dir.parent / f"{name}_build.log"))
    print(f"built {name} in {time.time() - started:.0f} s", flush=True)
    return runner, build_dir, parameters


def _compile_in_background(names):
    """Compile the builds one after another in a thread, so they overlap the tests of the default build."""
    outcomes = {name: {"done": threading.Event()} for name in names}

    def work():
        for name in names:
            outcome = outcomes[name]
            try:
                outcome["built"] = _compile(name, BUILDS[name])
            except Exception as error:
                outcome["error"] = error
            outcome["done"].set()
    thread = threading.Thread(target=work, daemon=True)
    thread.start()
    _background.update(outcomes)


def _build(name, parameters):
    if name in _built:
        return _built[name]
    if name in _background:
        outcome = _background.pop(name)
        outcome["done"].wait()
        if "error" in outcome:
            raise outcome["error"]
        _built[name] = outcome["built"]
    else:
        _built[name] = _compile(name, parameters)
    # A parallel run builds every model ahead, so only a serial run overlaps builds with tests
    if name == "sim" and "PYTEST_XDIST_WORKER" not in os.environ:
        waiting = [other for other in _builds_selected() if other not in _built and other not in _background]
        if waiting:
            _compile_in_background(waiting)
    return _built[name]


def model(build):
    """Mark tests with the build they run in, so that a parallel run can build it ahead."""
    return pytest.mark.model(f"top {build}", lambda: _build(build, BUILDS[build]))


pytestmark = model("sim")


def in_build(build):
    """Mark a test function with the build it runs in."""
    def mark(function):
        function.build = build
        return model(build)(function)
    return mark


# Modules of the cocotb tests
MMIO = "dv.top.tb_mmio"
PATHS = "dv.top.tb_paths"
ERRORS = "dv.top.tb_errors"
RESETS = "dv.top.tb_resets"
ORDERING = "dv.top.tb_ordering"
TARGETS = "dv.top.tb_targets"
BUILD_TESTS = "dv.top.tb_builds"
FEATURES = "dv.top.tb_features"
FRAMES = "dv.top.tb_frames"
TABLE = "dv.top.tb_table"
COUNTERS = "dv.top.tb_counters"
LINK = "dv.top.tb_link"
MULTIGET = "dv.top.tb_multiget"


def run_cocotb(test_name, seed=1, build="sim", *, module):
    runner, build_dir, parameters = _build(build, BUILDS[build])
    build_env = ",".join(f"{key}={value}" for key, value in parameters.items())
    results = build_dir / f"results_{test_name}.xml"
    log = build_dir / f"{test_name}.log"
    records = build_dir / f"{test_name}.ctx_records"
    if results.exists():
        results.unlink()
    records.unlink(missing_ok=True)
    started = time.time()
    try:
        runner.test(hdl_toplevel="ukv_top_tb", test_module=module, testcase=test_name,
                    build_dir=str(build_dir), test_dir=str(ROOT), seed=seed, results_xml=str(results),
                    plusargs=[f"+verilator+seed+{seed}", "+verilator+rand+reset+2", f"+ukv_ctx_records={records}"],
                    extra_env={"PYTHONPATH": os.pathsep.join([str(ROOT)] + sys.path), "UKV_BUILD": build_env},
                    log_file=str(log))
    except RuntimeError as error:
        pytest.fail(f"{test_name}: simulator stopped ({error}); see {log.relative_to(ROOT)}")
    except SystemExit:
        pass
    assert results.exists(), f"{test_name} wrote no results; see {log.relative_to(ROOT)}"
    total, failed = get_results(results)
    print(f"{test_name}: {total} run, {failed} failed in {time.time() - started:.0f} s", flush=True)
    assert total == 1, f"{test_name} did not run; see {log.relative_to(ROOT)}"
    assert failed == 0, f"{test_name} failed; see {log.relative_to(ROOT)}"


def test_mmio_registers():
    run_cocotb("MmioRegisters", seed=11, module=MMIO)


def test_host_read_after_write_burst():
    run_cocotb("HostReadAfterWriteBurst", seed=12, module=MMIO)


def test_get_basic():
    run_cocotb("GetBasic", seed=13, module=PATHS)


def test_frame_checks():
    run_cocotb("FrameChecks", seed=14, module=PATHS)


def test_put_then_get():
    run_cocotb("PutThenGet", seed=15, module=PATHS)


def test_dr1_staged_image_and_version_reread():
    run_cocotb("Dr1StagedImageAndVersionReread", seed=16, module=PATHS)


def test_busy_after_lease():
    run_cocotb("BusyAfterLease", seed=17, module=PATHS)


def test_dr3_lease_expiry_with_cas_in_flight():
    run_cocotb("Dr3LeaseExpiryWithCasInFlight", seed=18, module=PATHS)


def test_dr2_exits_with_waiters():
    run_cocotb("Dr2ExitsWithWaiters", seed=19, module=PATHS)


def test_version_wrap():
    run_cocotb("VersionWrap", seed=20, module=PATHS)


def test_all_tags_pending_timeout():
    run_cocotb("AllTagsPendingTimeout", seed=21, module=ERRORS)


def test_error_mid_object():
    run_cocotb("ErrorMidObject", seed=22, module=ERRORS)


def test_transient_error_bucket():
    run_cocotb("TransientErrorBucket", seed=41, module=ERRORS)


def test_transient_error_first_chunk():
    run_cocotb("TransientErrorFirstChunk", seed=42, module=ERRORS)


def test_transient_error_second_chunk():
    run_cocotb("TransientErrorSecondChunk", seed=43, module=ERRORS)


def test_transient_error_version():
    run_cocotb("TransientErrorVersion", seed=44, module=ERRORS)


def test_transient_error_locked():
    run_cocotb("TransientErrorLocked", seed=45, module=ERRORS)


def test_transient_error_put_line0():
    run_cocotb("TransientErrorPutLine0", seed=56, module=ERRORS)


def test_persistent_error_budget():
    run_cocotb("PersistentErrorBudget", seed=46, module=ERRORS)


def test_timeout_late_completion():
    run_cocotb("TimeoutLateCompletion", seed=47, module=ERRORS)


def test_malformed_lower_address():
    run_cocotb("MalformedLowerAddress", seed=51, module=ERRORS)


def test_malformed_byte_count():
    run_cocotb("MalformedByteCount", seed=52, module=ERRORS)


def test_malformed_no_data():
    run_cocotb("MalformedNoData", seed=53, module=ERRORS)


def test_malformed_beyond_byte_count():
    run_cocotb("MalformedBeyondByteCount", seed=54, module=ERRORS)


def test_malformed_short():
    run_cocotb("MalformedShort", seed=55, module=ERRORS)


def test_non_posted_credits_withheld():
    run_cocotb("NonPostedCreditsWithheld", seed=49, module=ERRORS)


def test_cas_credits_withheld():
    run_cocotb("CasCreditsWithheld", seed=57, module=ERRORS)


def test_malformed_cas_completion():
    run_cocotb("MalformedCasCompletion", seed=58, module=ERRORS)


def test_host_read_among_writes():
    run_cocotb("HostReadAmongWrites", seed=50, module=MMIO)


def test_host_reads_back_to_back():
    run_cocotb("HostReadsBackToBack", seed=59, module=MMIO)


def test_cas_timeout():
    run_cocotb("CasTimeout", seed=31, module=ERRORS)


def test_delete_during_locked_path():
    run_cocotb("DeleteDuringLockedPath", seed=32, module=PATHS)


def test_lease_expiry_during_put_writes():
    run_cocotb("LeaseExpiryDuringPutWrites", seed=33, module=PATHS)


def test_cas_backoff_spacing():
    run_cocotb("CasBackoffSpacing", seed=34, module=PATHS)


def test_dr4_reset_mid_traffic():
    run_cocotb("Dr4ResetMidTraffic", seed=23, module=RESETS)


def test_mac_reset_mid_frame():
    run_cocotb("MacResetMidFrame", seed=24, module=RESETS)


def test_posted_starvation_and_ido():
    run_cocotb("PostedStarvationAndIdo", seed=25, module=ORDERING)


def test_completion_behind_posted_writes():
    run_cocotb("CompletionBehindPostedWrites", seed=35, module=ORDERING)


def test_release_passes_stuck_reads():
    run_cocotb("ReleasePassesStuckReads", seed=36, module=ORDERING)


def test_case_release_ro():
    run_cocotb("CaseReleaseRo", seed=37, module=ORDERING)


def test_case_lease_release():
    run_cocotb("CaseLeaseRelease", seed=38, module=ORDERING)


def test_case_move_locked():
    run_cocotb("CaseMoveLocked", seed=39, module=ORDERING)


def test_case_reuse_early():
    run_cocotb("CaseReuseEarly", seed=40, module=ORDERING)


def test_case_record_reuse():
    run_cocotb("CaseRecordReuse", seed=41, module=ORDERING)


def test_case_record_wrap():
    run_cocotb("CaseRecordWrap", seed=48, module="dv.top.tb_record_wrap")


def test_dr6_signature_collision():
    run_cocotb("Dr6SignatureCollision", seed=26, module=ORDERING)


def test_dr10_tag_values():
    run_cocotb("Dr10TagValues", seed=27, module=ORDERING)


def test_target_throughput():
    run_cocotb("TargetThroughput", seed=28, module=TARGETS)


def test_target_latency_dr9():
    run_cocotb("TargetLatencyDr9", seed=29, module=TARGETS)


def test_target_contention_dr8():
    run_cocotb("TargetContentionDr8", seed=30, module=TARGETS)


def test_eight_tables():
    run_cocotb("EightTables", seed=81, module=BUILD_TESTS)


def test_reset_with_get_reads():
    run_cocotb("ResetWithGetReads", seed=82, module=RESETS)


def test_reset_with_put_writes():
    run_cocotb("ResetWithPutWrites", seed=83, module=RESETS)


def test_reset_with_host_read_waiting():
    run_cocotb("ResetWithHostReadWaiting", seed=84, module=RESETS)


@pytest.mark.long
def test_target_contention_per_get_seed1():
    run_cocotb("TargetContentionPerGetSeed1", seed=61, module=TARGETS)


@pytest.mark.long
def test_target_contention_per_get_seed2():
    run_cocotb("TargetContentionPerGetSeed2", seed=62, module=TARGETS)


@pytest.mark.long
def test_target_contention_per_get_seed3():
    run_cocotb("TargetContentionPerGetSeed3", seed=63, module=TARGETS)


def test_target_contention_per_get_short():
    run_cocotb("TargetContentionPerGetShort", seed=63, module=TARGETS)


def test_random_seed1():
    run_cocotb("RandomSeed1", seed=101, module=RESETS)


def test_random_seed2_reset():
    run_cocotb("RandomSeed2Reset", seed=202, module=RESETS)


@in_build("sim_minimal")
def test_minimal_build():
    run_cocotb("MinimalBuild", seed=31, build="sim_minimal", module=BUILD_TESTS)


@in_build("sim_noput")
def test_noput_mmio_registers():
    run_cocotb("MmioRegisters", seed=71, build="sim_noput", module=MMIO)


@in_build("sim_noput")
def test_noput_locked_get():
    run_cocotb("NoPutLockedGet", seed=72, build="sim_noput", module=BUILD_TESTS)


@in_build("sim_noido")
def test_noido_mmio_registers():
    run_cocotb("MmioRegisters", seed=73, build="sim_noido", module=MMIO)


@in_build("sim_noido")
def test_noido_attributes():
    run_cocotb("NoIdoAttributes", seed=74, build="sim_noido", module=BUILD_TESTS)


@in_build("sim_noido")
def test_noido_posted_starvation():
    run_cocotb("PostedStarvationAndIdo", seed=75, build="sim_noido", module=ORDERING)


@in_build("sim_onetable")
def test_onetable_mmio_registers():
    run_cocotb("MmioRegisters", seed=76, build="sim_onetable", module=MMIO)


@in_build("sim_onetable")
def test_onetable_absent_tables():
    run_cocotb("OneTableAbsent", seed=77, build="sim_onetable", module=BUILD_TESTS)


def test_lifetime_credits_withheld():
    run_cocotb("LifetimeCreditsWithheld", seed=91, module=FEATURES)


def test_lifetime_lock_held_before_image():
    run_cocotb("LifetimeLockHeldBeforeImage", seed=92, module=FEATURES)


def test_quarantine_bound():
    run_cocotb("QuarantineBound", seed=93, module=FEATURES)


def test_put_moved_key():
    run_cocotb("PutMovedKey", seed=94, module=FEATURES)


def test_put_deleted_key():
    run_cocotb("PutDeletedKey", seed=95, module=FEATURES)


def test_locked_get_handoff():
    run_cocotb("LockedGetHandoffClean", seed=96, module=FEATURES)


def test_locked_get_handoff_writer():
    run_cocotb("LockedGetHandoffWriter", seed=97, module=FEATURES)


def test_locked_restart_bucket_error():
    run_cocotb("LockedRestartBucketError", seed=98, module=FEATURES)


def test_locked_restart_line_error():
    run_cocotb("LockedRestartLineError", seed=99, module=FEATURES)


def test_odd_first_version_no_reread():
    run_cocotb("OddFirstVersionNoReread", seed=100, module=FEATURES)


def test_frame_precedence():
    run_cocotb("FramePrecedence", seed=410, module=FRAMES)


def test_frame_lengths():
    run_cocotb("FrameLengths", seed=411, module=FRAMES)


def test_response_header_fields():
    run_cocotb("ResponseHeaderFields", seed=412, module=FRAMES)


def test_ignored_request_fields():
    run_cocotb("IgnoredRequestFields", seed=413, module=FRAMES)


def test_oversize_put_and_table_numbers():
    run_cocotb("OversizePutAndTableNumbers", seed=414, module=FRAMES)


def test_slot_size_skip():
    run_cocotb("SlotSizeSkip", seed=430, module=TABLE)


def test_key_length_mismatch():
    run_cocotb("KeyLengthMismatch", seed=431, module=TABLE)


def test_insane_value_length():
    run_cocotb("InsaneValueLength", seed=432, module=TABLE)


def test_high_address_tables():
    run_cocotb("HighAddressTables", seed=433, module=TABLE)


def test_geometry_limits():
    run_cocotb("GeometryLimits", seed=434, module=TABLE)


def test_dr6_locked_matched_key():
    run_cocotb("Dr6LockedMatchedKey", seed=435, module=TABLE)


def test_version_wrap_straddle():
    run_cocotb("VersionWrapStraddle", seed=436, module=TABLE)


def test_cas_failed_count():
    run_cocotb("CasFailedCount", seed=450, module=COUNTERS)


def test_conflict_wait_one_key():
    run_cocotb("ConflictWaitOneKey", seed=451, module=COUNTERS)


def test_lease_expired_once():
    run_cocotb("LeaseExpiredOnce", seed=452, module=COUNTERS)


def test_request_counts_directed():
    run_cocotb("RequestCountsDirected", seed=453, module=COUNTERS)


def test_cas_backoff_cap():
    run_cocotb("CasBackoffCap", seed=454, module=COUNTERS)


def test_dr10_both_generations():
    run_cocotb("Dr10BothGenerations", seed=455, module=COUNTERS)


def test_header_noise_get_put():
    run_cocotb("HeaderNoiseGetPut", seed=470, module=LINK)


def test_split_completions_allowed():
    run_cocotb("SplitCompletionsAllowed", seed=471, module=LINK)


def test_split_completions_forbidden():
    run_cocotb("SplitCompletionsForbidden", seed=472, module=LINK)


def test_completion_status_crs():
    run_cocotb("CompletionStatusCrs", seed=473, module=LINK)


def test_rx_ready_under_host_writes():
    run_cocotb("RxReadyUnderHostWrites", seed=474, module=LINK)


def test_mmio_error_log():
    run_cocotb("MmioErrorLog", seed=475, module=LINK)


def test_minimum_reset_values():
    run_cocotb("MinimumResetValues", seed=476, module=LINK)


def test_dr4_reset_host_read_first_cycle():
    run_cocotb("Dr4ResetHostReadFirstCycle", seed=477, module=LINK)


def test_mixed_conditional_short():
    run_cocotb("MixedConditionalShort", seed=7, module="dv.top.tb_regress")


def test_mixed_batches_short():
    run_cocotb("MixedBatchesShort", seed=9, module="dv.top.tb_regress")


CONDITIONAL = "dv.top.tb_conditional"
CONDITIONAL_RACES = "dv.top.tb_conditional_races"
CONDITIONAL_CASES = "dv.top.tb_conditional_cases"


def test_conditional_match():
    run_cocotb("ConditionalMatch", seed=501, module=CONDITIONAL)


def test_conditional_mismatch():
    run_cocotb("ConditionalMismatch", seed=502, module=CONDITIONAL)


def test_conditional_odd_first_line():
    run_cocotb("ConditionalOddFirstLine", seed=503, module=CONDITIONAL)


def test_conditional_odd_expected():
    run_cocotb("ConditionalOddExpected", seed=504, module=CONDITIONAL)


def test_delete_outcomes():
    run_cocotb("DeleteOutcomes", seed=505, module=CONDITIONAL)


@in_build("sim_noput")
def test_noput_delete():
    run_cocotb("DeleteNoPutBuild", seed=506, build="sim_noput", module=CONDITIONAL)


def test_conditional_lease_expiry():
    run_cocotb("ConditionalLeaseExpiry", seed=507, module=CONDITIONAL)


def test_delete_cas_error():
    run_cocotb("DeleteCasError", seed=508, module=CONDITIONAL)


def test_delete_locked_bucket_error():
    run_cocotb("DeleteLockedBucketError", seed=509, module=CONDITIONAL)


def test_delete_lifetime_before_writes():
    run_cocotb("DeleteLifetimeBeforeWrites", seed=510, module=CONDITIONAL)


def test_conditional_version_wrap():
    run_cocotb("ConditionalVersionWrap", seed=511, module=CONDITIONAL)


def test_dr11_locked_get_version():
    run_cocotb("Dr11LockedGetVersion", seed=512, module=CONDITIONAL_RACES)


def test_dr12_host_delete_during_cas():
    run_cocotb("Dr12HostDeleteDuringCas", seed=513, module=CONDITIONAL_RACES)


def test_dr12_host_move_during_cas():
    run_cocotb("Dr12HostMoveDuringCas", seed=514, module=CONDITIONAL_RACES)


def test_dr13_delete_slot_refilled():
    run_cocotb("Dr13DeleteSlotRefilled", seed=515, module=CONDITIONAL_RACES)


def test_dr15_chained_behind_delete():
    run_cocotb("Dr15ChainedBehindDelete", seed=516, module=CONDITIONAL_RACES)


def test_dr16_reset_mid_delete():
    run_cocotb("Dr16ResetMidDelete", seed=517, module=CONDITIONAL_RACES)


def test_delete_conditional_latency():
    run_cocotb("DeleteConditionalLatency", seed=518, module=CONDITIONAL_RACES)


def test_case_cas_even_mismatch():
    run_cocotb("CaseCasEvenMismatch", seed=519, module=CONDITIONAL_CASES)


def test_case_search_stored_line():
    run_cocotb("CaseSearchStoredLine", seed=520, module=CONDITIONAL_CASES)


# MULTI_GET


def test_target_batch_throughput():
    run_cocotb("TargetBatchThroughput", seed=1216, module=TARGETS)


def test_batch_one_and_eight():
    run_cocotb("BatchOneAndEight", seed=1201, module=MULTIGET)


def test_batch_one_bucket():
    run_cocotb("BatchOneBucket", seed=1202, module=MULTIGET)


def test_batch_duplicate_keys():
    run_cocotb("BatchDuplicateKeys", seed=1203, module=MULTIGET)


def test_batch_found_and_missing():
    run_cocotb("BatchFoundAndMissing", seed=1204, module=MULTIGET)


def test_batch_frame_checks():
    run_cocotb("BatchFrameChecks", seed=1205, module=MULTIGET)


def test_batch_bad_table():
    run_cocotb("BatchBadTable", seed=1206, module=MULTIGET)


def test_batch_counters():
    run_cocotb("BatchCounters", seed=1207, module=MULTIGET)


def test_batch_contexts_busy():
    run_cocotb("BatchContextsBusy", seed=1208, module=MULTIGET)


def test_batch_lifetime_limit():
    run_cocotb("BatchLifetimeLimit", seed=1209, module=MULTIGET)


def test_batch_leader_timeout():
    run_cocotb("BatchLeaderTimeout", seed=1210, module=MULTIGET)


def test_batch_reset_mid_batch():
    run_cocotb("BatchResetMidBatch", seed=1211, module=MULTIGET)


def test_batch_in_build():
    run_cocotb("BatchInBuild", seed=1212, module=MULTIGET)


@in_build("sim_noput")
def test_noput_batch():
    run_cocotb("BatchInBuild", seed=1213, build="sim_noput", module=MULTIGET)


@in_build("sim_noido")
def test_noido_batch():
    run_cocotb("BatchInBuild", seed=1214, build="sim_noido", module=MULTIGET)


@in_build("sim_onetable")
def test_onetable_batch():
    run_cocotb("BatchInBuild", seed=1215, build="sim_onetable", module=MULTIGET)


SHARE = "dv.top.tb_multiget_share"


def test_multiget_leader_chained():
    run_cocotb("MultiGetLeaderChained", seed=601, module=SHARE)


def test_multiget_follower_failed_attempt():
    run_cocotb("MultiGetFollowerFailedAttempt", seed=602, module=SHARE)


def test_multiget_follower_locked_path():
    run_cocotb("MultiGetFollowerLockedPath", seed=603, module=SHARE)


def test_dr17_admission_wakeups():
    run_cocotb("Dr17AdmissionWakeups", seed=604, module=SHARE)


def test_dr17_refused_leader():
    run_cocotb("Dr17RefusedLeader", seed=605, module=SHARE)


def test_dr18_reconfigure_waiting():
    run_cocotb("Dr18ReconfigureWaiting", seed=606, module=SHARE)


def test_dr18_enable_during_admission():
    run_cocotb("Dr18EnableDuringAdmission", seed=607, module=SHARE)


def test_dr19_leader_not_found_quick():
    run_cocotb("Dr19LeaderNotFoundQuick", seed=608, module=SHARE)


def test_dr20_leader_read_fails():
    run_cocotb("Dr20LeaderReadFails", seed=609, module=SHARE)


# MULTI_GET parsing and admission
MULTIGET_RX = "dv.top.tb_multiget_rx"


def test_multiget_drops():
    run_cocotb("MultiGetDrops", seed=601, module=MULTIGET_RX)


def test_multiget_admission():
    run_cocotb("MultiGetAdmission", seed=602, module=MULTIGET_RX)


def test_multiget_waits_for_contexts():
    run_cocotb("MultiGetWaitsForContexts", seed=603, module=MULTIGET_RX)


def test_multiget_geometry_while_waiting():
    run_cocotb("MultiGetGeometryWhileWaiting", seed=606, module=MULTIGET_RX)


def test_multiget_mixed_admission():
    run_cocotb("MultiGetMixedAdmission", seed=607, module=MULTIGET_RX)


def test_multiget_bad_table():
    run_cocotb("MultiGetBadTable", seed=604, module=MULTIGET_RX)


def test_multiget_answers():
    run_cocotb("MultiGetAnswers", seed=605, module=MULTIGET_RX)


# Object cache
CACHE = "dv.top.tb_cache"


def test_cache_hit():
    run_cocotb("CacheHit", seed=701, module=CACHE)


def test_cache_stale_host():
    run_cocotb("CacheStaleHost", seed=702, module=CACHE)


def test_cache_dr24_deleted_reused():
    run_cocotb("CacheDr24DeletedReused", seed=703, module=CACHE)


def test_cache_hash_collision():
    run_cocotb("CacheHashCollision", seed=704, module=CACHE)


def test_cache_dr23_read_fails():
    run_cocotb("CacheDr23ReadFails", seed=705, module=CACHE)


def test_cache_flush_causes():
    run_cocotb("CacheFlushCauses", seed=706, module=CACHE)


def test_cache_dr25_lifetime_during_fill():
    run_cocotb("CacheDr25LifetimeDuringFill", seed=707, module=CACHE)


def test_cache_dr22_read_only_lock():
    run_cocotb("CacheDr22ReadOnlyLock", seed=708, module=CACHE)


def test_cache_dr26_cached_attempt_lifetime():
    run_cocotb("CacheDr26CachedAttemptLifetime", seed=709, module=CACHE)


def test_cache_engine_writers():
    run_cocotb("CacheEngineWriters", seed=710, module=CACHE)


def test_cache_batch_hints():
    run_cocotb("CacheBatchHints", seed=711, module=CACHE)


def test_cache_replacement_race():
    run_cocotb("CacheReplacementRace", seed=712, module=CACHE)


def test_cache_fill_meets_copy():
    run_cocotb("CacheFillMeetsCopy", seed=713, module=CACHE)


def test_cache_resets():
    run_cocotb("CacheResets", seed=714, module=CACHE)


def test_cache_bit_under_traffic():
    run_cocotb("CacheBitUnderTraffic", seed=715, module=CACHE)


def test_cache_dr21_empty_value():
    run_cocotb("CacheDr21EmptyValue", seed=716, module=CACHE)


def test_cache_in_build():
    run_cocotb("CacheInBuild", seed=717, module=CACHE)


@in_build("sim_minimal")
def test_minimal_cache():
    run_cocotb("CacheInBuild", seed=718, build="sim_minimal", module=CACHE)


@in_build("sim_noput")
def test_noput_cache():
    run_cocotb("CacheInBuild", seed=719, build="sim_noput", module=CACHE)


@in_build("sim_noido")
def test_noido_cache():
    run_cocotb("CacheInBuild", seed=720, build="sim_noido", module=CACHE)


@in_build("sim_onetable")
def test_onetable_cache():
    run_cocotb("CacheInBuild", seed=721, build="sim_onetable", module=CACHE)


def test_mixed_cache_short():
    run_cocotb("MixedCacheShort", seed=11, module="dv.top.tb_regress")


# Replays of the protocol model's cache cases
CACHE_CASES = "dv.top.tb_cache_cases"


def test_model_cache_lifetime_raise():
    run_cocotb("CaseCacheLifetimeRaise", seed=741, module=CACHE_CASES)


def test_model_cache_hit_no_compare():
    run_cocotb("CaseCacheHitNoCompare", seed=742, module=CACHE_CASES)


def test_model_cache_hit_no_lifetime():
    run_cocotb("CaseCacheHitNoLifetime", seed=743, module=CACHE_CASES)


def test_model_cache_hit_locked():
    run_cocotb("CaseCacheHitLocked", seed=744, module=CACHE_CASES)


def test_model_cache_stale_object_read():
    run_cocotb("CaseCacheStaleObjectRead", seed=745, module=CACHE_CASES)


def test_model_cache_fill_across_flush():
    run_cocotb("CaseCacheFillAcrossFlush", seed=746, module=CACHE_CASES)


# Targets of the object cache
CACHE_TARGETS = "dv.top.tb_cache_targets"


def test_target_cache_hit_latency_short():
    run_cocotb("TargetCacheHitLatencyShort", seed=731, module=CACHE_TARGETS)


def test_target_cache_hit_rate():
    run_cocotb("TargetCacheHitRate", seed=732, module=CACHE_TARGETS)


def test_target_throughput_cache():
    run_cocotb("TargetThroughputCache", seed=733, module=CACHE_TARGETS)


def test_target_batch_throughput_cache():
    run_cocotb("TargetBatchThroughputCache", seed=736, module=CACHE_TARGETS)


def test_target_latency_cache():
    run_cocotb("TargetLatencyCache", seed=734, module=CACHE_TARGETS)


def test_target_cache_contention_short():
    run_cocotb("TargetCacheContentionShort", seed=64, module=CACHE_TARGETS)


@pytest.mark.long
def test_target_cache_hit_latency():
    run_cocotb("TargetCacheHitLatency", seed=735, module=CACHE_TARGETS)


@pytest.mark.long
def test_target_cache_contention_seed1():
    run_cocotb("TargetCacheContentionSeed1", seed=65, module=CACHE_TARGETS)


@pytest.mark.long
def test_target_cache_contention_seed2():
    run_cocotb("TargetCacheContentionSeed2", seed=66, module=CACHE_TARGETS)


# Locked path of a GET
LOCKED = "dv.top.tb_locked"


def test_locked_get_key_moved_twice():
    run_cocotb("LockedGetKeyMovedTwice", seed=4401, module=LOCKED)


@in_build("sim_noput")
def test_noput_locked_get_key_moved_twice():
    run_cocotb("NoPutBuildKeyMovedTwice", seed=4402, build="sim_noput", module=LOCKED)


def test_locked_first_cas_after_reread():
    run_cocotb("LockedFirstCasAfterReread", seed=4403, module=LOCKED)


def test_locked_backoff_past_sixteen():
    run_cocotb("LockedBackoffPastSixteen", seed=4404, module=LOCKED)


def test_locked_backoff_new_candidate():
    run_cocotb("LockedBackoffNewCandidate", seed=4405, module=LOCKED)


# Batch snapshots, reset edges of the receive port and cache copies behind a conditional first line
EDGES = "dv.top.tb_edges"


def test_batch_geometry_snapshot():
    run_cocotb("BatchGeometrySnapshot", seed=1361, module=EDGES)


def test_reset_edge_beats():
    run_cocotb("ResetEdgeBeats", seed=1362, module=EDGES)


def test_reset_edge_credits():
    run_cocotb("ResetEdgeCredits", seed=1363, module=EDGES)


def test_copy_after_conditional_line():
    run_cocotb("CopyAfterConditionalLine", seed=1364, module=EDGES)


# Resets of exactly two cycles
SHORT_RESETS = "dv.top.tb_short_resets"


def test_short_reset_mid_traffic():
    run_cocotb("ShortResetMidTraffic", seed=1371, module=SHORT_RESETS)


def test_short_resets_gap1():
    run_cocotb("ShortResetsGap1", seed=1372, module=SHORT_RESETS)


def test_short_resets_gap2():
    run_cocotb("ShortResetsGap2", seed=1373, module=SHORT_RESETS)


def test_short_resets_gap3():
    run_cocotb("ShortResetsGap3", seed=1374, module=SHORT_RESETS)


def test_short_reset_after_receive_beat():
    run_cocotb("ShortResetAfterReceiveBeat", seed=1375, module=SHORT_RESETS)


def test_short_reset_after_completion_beat():
    run_cocotb("ShortResetAfterCompletionBeat", seed=1376, module=SHORT_RESETS)


def test_short_reset_after_host_request():
    run_cocotb("ShortResetAfterHostRequest", seed=1377, module=SHORT_RESETS)
