# Seed regression of the mixed-traffic scenario

import argparse
import json
import os
import signal
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor, as_completed
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
BUILD_DIR = ROOT / "build" / "regress" / "sim"
CASES_DIR = ROOT / "dv" / "tests" / "cases"

# Scenario settings, recorded in full in every case file
SETTINGS = {
    "requests": 4000,
    "request_gap": [0, 40],
    "put_share": 0.2,
    "miss_share": 0.05,
    "bad_frame_share": 0.04,
    "oversize_share": 0.15,
    "hot_share": 0.4,
    "entries_per_table": 16,
    "writers": 3,
    "writer_hold": [20, 200],
    "writer_gap": [50, 400],
    "read_fault_rate": 0.008,
    "cas_fault_rate": 0.03,
    "cas_faults": ["status", "malformed", "lost"],
    "fault_mix": {"status": 4, "malformed": 3, "lost": 2, "late": 2},
    "error_bursts": 2,
    "burst_length": [1500, 4000],
    "credit_withhold": 0.08,
    "mac_rx_gap": 0.15,
    "mac_tx_ready": 0.7,
    "pcie_tx_ready": 0.75,
    "pcie_rx_gap": 0.08,
    "cpl_timeout": 3000,
    "lease": 16384,
    "backoff": 64,
    "retry_budget": 3,
    "mmio_gap": [150, 600],
    "tunables": ["LIFETIME", "QUARANTINE_MAX", "RETRY_BUDGET"],
    "table_toggles": 2,
    "lifetime_watch": 100000,
    "cycle_limit": None,
    "stop_early": True,
    "trace": False,
}


# The conditional traffic keeps the settings above that it shares, and adds its own
CONDITIONAL_SETTINGS = dict(
    SETTINGS,
    requests=3000,
    mix={"get": 0.4, "put": 0.12, "delete": 0.1, "if_put": 0.2, "if_delete": 0.18},
    key_pool=24,
    hot_keys=4,
    hot_share=0.5,
    oversize_share=0.05,
    object_blocks=400,
    writers=3,
    writer_gap=[100, 600],
    host_mix={"update": 3, "insert": 3, "delete": 1, "move": 2},
    host_lifetime=1 << 24,
    read_fault_rate=0.0,
    cas_fault_rate=0.0,
    error_bursts=0,
    table_toggles=0,
    credit_withhold=0.1,
)
CONDITIONAL_SETTINGS.pop("put_share")
CONDITIONAL_SETTINGS.pop("miss_share")
CONDITIONAL_SETTINGS.pop("bad_frame_share")

# The batch traffic adds MULTI_GET batches of 1 to 8 keys, half of each batch's keys drawn from buckets it
# already reads, to the conditional traffic
BATCH_SETTINGS = dict(
    CONDITIONAL_SETTINGS,
    mix={"get": 0.2, "batch": 0.3, "put": 0.1, "delete": 0.08, "if_put": 0.17, "if_delete": 0.15},
    batch_keys=[1, 8],
    same_bucket=0.5,
)

# The cache traffic keeps the batch traffic with the cache on half of the tables, a LIFETIME small enough for
# the host to reuse the memory of deleted and moved objects within the run, and flushes under traffic
CACHE_SETTINGS = dict(
    BATCH_SETTINGS,
    cache_tables=[0, 2, 3, 5],
    lifetime=30000,
    host_lifetime=30000,
    tunables=["QUARANTINE_MAX", "RETRY_BUDGET"],
    cache_flush_gap=[2000, 8000],
)

# Scenarios of the regression, with their settings and the prefix of their failing cases
SCENARIOS = {"MixedTraffic": (SETTINGS, "regress_seed_"),
             "MixedConditional": (CONDITIONAL_SETTINGS, "regress_conditional_seed_"),
             "MixedBatches": (BATCH_SETTINGS, "regress_batches_seed_"),
             "MixedCache": (CACHE_SETTINGS, "regress_cache_seed_")}


def log(text):
    print(text, flush=True)


def build():
    """Compile the default build once for every seed of the run."""
    sys.path.insert(0, str(ROOT))
    import cocotb_tools.runner as runner_module
    from dv.top.sources import lint_control_files, top_sources
    from dv.top.test_top import BUILD_ARGS, FULL, HARNESS

    runner_module.MAX_PARALLEL_BUILD_JOBS = 2
    runner = runner_module.get_runner("verilator")
    sources = [str(path) for path in lint_control_files() + top_sources() + [HARNESS]]
    started = time.time()
    log(f"regress: building ukv_top {FULL} in {BUILD_DIR.relative_to(ROOT)}")
    runner.build(sources=sources, hdl_toplevel="ukv_top_tb", build_dir=str(BUILD_DIR), build_args=BUILD_ARGS,
                 parameters=FULL, always=True, log_file=str(BUILD_DIR.parent / "build.log"))
    log(f"regress: built in {time.time() - started:.0f} s")


def run_one(test, name, seed, settings):
    """Run a scenario on one seed in this process (called in a child of the runner)."""
    sys.path.insert(0, str(ROOT))
    from cocotb_tools.runner import get_runner
    from dv.top.test_top import FULL

    settings = dict(settings, seed=seed)
    out = BUILD_DIR / name
    results = out.with_suffix(".xml")
    summary = out.with_suffix(".json")
    for path in (results, summary):
        if path.exists():
            path.unlink()
    env = {"PYTHONPATH": os.pathsep.join([str(ROOT)] + sys.path), "PYTHONHASHSEED": "0",
           "UKV_BUILD": ",".join(f"{key}={value}" for key, value in FULL.items()),
           "UKV_REGRESS": json.dumps(settings), "UKV_REGRESS_SUMMARY": str(summary)}
    try:
        get_runner("verilator").test(
            hdl_toplevel="ukv_top_tb", hdl_toplevel_lang="verilog", test_module="dv.top.tb_regress", testcase=test,
            build_dir=str(BUILD_DIR), test_dir=str(ROOT), seed=seed, results_xml=str(results), extra_env=env,
            plusargs=[f"+verilator+seed+{seed}", "+verilator+rand+reset+2"], log_file=str(out.with_suffix(".log")))
    except (RuntimeError, SystemExit):
        pass


def stop_message(path):
    """The simulator's own error (an assertion of a bound checker) that stopped the run, if any."""
    if not path.exists():
        return None
    for line in path.read_text(errors="replace").splitlines():
        if "%Error" in line:
            return " ".join(line.split())[:300]
    return None


def last_output_line(path):
    output = path.with_suffix(".out")
    lines = output.read_text(errors="replace").strip().splitlines() if output.exists() else []
    return lines[-1][:200] if lines else "no output"


def judge(test, name, seed, settings, timeout):
    """Run one seed in its own process group and read back what it left."""
    out = BUILD_DIR / name
    command = [sys.executable, str(Path(__file__).resolve()), "--worker", name, "--test", test, "--seed", str(seed),
               "--settings", json.dumps(settings)]
    started = time.time()
    BUILD_DIR.mkdir(parents=True, exist_ok=True)
    with open(out.with_suffix(".out"), "w") as output:
        process = subprocess.Popen(command, cwd=ROOT, stdout=output, stderr=subprocess.STDOUT,
                                   start_new_session=True)
    try:
        process.wait(timeout=timeout)
        timed_out = False
    except subprocess.TimeoutExpired:
        os.killpg(process.pid, signal.SIGKILL)
        process.wait()
        timed_out = True
    log_path = out.with_suffix(".log")
    result = {"test": test, "name": name, "seed": seed, "seconds": time.time() - started, "cycles": None, "requests": None,
              "passed": False, "failure": None, "log": str(log_path.relative_to(ROOT))}
    summary = out.with_suffix(".json")
    if summary.exists():
        data = json.loads(summary.read_text())
        result.update(cycles=data["cycles"], requests=data["requests"], failure=data["failure"],
                      injected=data.get("injected", {}))
    results = out.with_suffix(".xml")
    stopped = stop_message(log_path)
    if timed_out:
        result["failure"] = f"wall-clock time-out after {timeout} s"
    elif stopped is not None:
        result["failure"] = f"simulator stopped: {stopped}"
    elif not log_path.exists():
        result["failure"] = f"no log written ({last_output_line(log_path)})"
    elif not results.exists():
        result["failure"] = result["failure"] or f"no results written ({last_output_line(log_path)})"
    else:
        from cocotb_tools.runner import get_results
        total, failed = get_results(results)
        if total != 1:
            result["failure"] = f"{total} tests ran"
        elif failed or result["failure"] is not None:
            result["failure"] = result["failure"] or "test failed without a message"
        elif not summary.exists():
            result["failure"] = "no summary written"
        else:
            result["passed"] = True
    return result


def write_case(result, settings):
    """Keep a failing seed as a named case, unless it is one already."""
    test = result["test"]
    path = CASES_DIR / f"{SCENARIOS[test][1]}{result['seed']}.yaml"
    if path.exists():
        return None
    import yaml
    case = {"name": path.stem, "level": "top", "origin": f"seed regression, seed {result['seed']}", "test": test,
            "seed": result["seed"], "settings": settings, "first_failure": result["failure"],
            "replay": f"make regress CASES={path.stem}"}
    text = yaml.safe_dump(case, sort_keys=False, width=100, default_flow_style=None)
    path.write_text("# Seed regression failure\n" + text)
    return path


def load_case(name):
    import yaml
    path = CASES_DIR / f"{name}.yaml"
    if not path.exists():
        raise SystemExit(f"regress: no case {path.relative_to(ROOT)}")
    case = yaml.safe_load(path.read_text())
    test = case.get("test", "MixedTraffic")
    return test, case["seed"], dict(SCENARIOS[test][0], **case.get("settings", {}))


def report(result):
    verdict = "PASS" if result["passed"] else "FAIL"
    cycles = result["cycles"] if result["cycles"] is not None else "-"
    requests = result["requests"] if result["requests"] is not None else "-"
    line = f"{result['test']:<16}  seed {result['seed']:>5}  {verdict}  cycles {cycles:>7}  requests {requests:>5}  " \
           f"{result['seconds']:.0f} s"
    if not result["passed"]:
        line += f"  {result['failure']}  (log {result['log']})"
    log(line)


def main():
    parser = argparse.ArgumentParser(description="Run the mixed-traffic scenarios on many seeds")
    parser.add_argument("--seeds", type=int, default=10)
    parser.add_argument("--seed-start", type=int, default=1)
    parser.add_argument("--jobs", type=int, default=max(1, (os.cpu_count() or 1) // 3))
    parser.add_argument("--timeout", type=int, default=1200, help="wall-clock seconds for one seed")
    parser.add_argument("--cases", default="", help="case names to replay, comma-separated, or all")
    parser.add_argument("--tests", default=",".join(SCENARIOS), help="scenarios to run, comma-separated")
    parser.add_argument("--set", action="append", default=[], metavar="NAME=VALUE",
                        help="change one scenario setting, the value in JSON (repeatable)")
    parser.add_argument("--no-build", action="store_true")
    parser.add_argument("--worker", default=None, help=argparse.SUPPRESS)
    parser.add_argument("--test", default=None, help=argparse.SUPPRESS)
    parser.add_argument("--seed", type=int, default=None, help=argparse.SUPPRESS)
    parser.add_argument("--settings", default=None, help=argparse.SUPPRESS)
    args = parser.parse_args()

    if args.worker:
        run_one(args.test, args.worker, args.seed, json.loads(args.settings))
        return 0
    tests = [name.strip() for name in args.tests.split(",") if name.strip()]
    unknown = [name for name in tests if name not in SCENARIOS]
    if unknown:
        raise SystemExit(f"regress: no scenario {', '.join(unknown)}; scenarios are {', '.join(SCENARIOS)}")
    settings = {test: dict(SCENARIOS[test][0]) for test in tests}
    for item in args.set:
        name, _, value = item.partition("=")
        known = [test for test in tests if name in settings[test]]
        if not known:
            raise SystemExit(f"regress: no setting {name} in {', '.join(tests)}")
        for test in known:
            settings[test][name] = json.loads(value)

    # Seeds or cases to run
    if args.cases:
        names = sorted(p.stem for prefix in {prefix for _, prefix in SCENARIOS.values()}
                       for p in CASES_DIR.glob(f"{prefix}*.yaml")) if args.cases == "all" \
            else [name.strip() for name in args.cases.split(",") if name.strip()]
        runs = []
        for name in names:
            test, seed, case_settings = load_case(name)
            runs.append((test, name, seed, case_settings))
        if not runs:
            log("regress: no cases to replay")
            return 0
    else:
        if args.seed_start < 1:
            raise SystemExit("regress: seeds start at 1, because the simulator takes seed 0 as a random seed")
        runs = [(test, f"seed_{seed}" if test == "MixedTraffic" else f"{test}_seed_{seed}", seed, settings[test])
                for test in tests for seed in range(args.seed_start, args.seed_start + args.seeds)]

    if not args.no_build:
        build()
    log(f"regress: {len(runs)} runs of {', '.join(sorted({run[0] for run in runs}))}, {args.jobs} at a time, "
        f"logs in {BUILD_DIR.relative_to(ROOT)}")

    results = []
    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = [pool.submit(judge, test, name, seed, run_settings, args.timeout)
                   for test, name, seed, run_settings in runs]
        for future in as_completed(futures):
            result = future.result()
            report(result)
            results.append(result)
    results.sort(key=lambda r: (r["test"], r["seed"]))

    # Failing seeds become cases
    failed = [r for r in results if not r["passed"]]
    if not args.cases:
        for result in failed:
            path = write_case(result, settings[result["test"]])
            if path is not None:
                log(f"regress: seed {result['seed']} kept as {path.relative_to(ROOT)}")
    injected = {}
    for result in results:
        for kind, count in result.get("injected", {}).items():
            injected[kind] = injected.get(kind, 0) + count
    if injected:
        log("regress: injected over all runs: " + ", ".join(f"{kind} {count}" for kind, count in
                                                             sorted(injected.items())))
    log(f"{len(results) - len(failed)} passed, {len(failed)} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
