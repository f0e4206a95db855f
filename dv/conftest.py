# Shared test session setup

import fcntl
import os
import re
import shutil
import sys
import time
import zlib
from pathlib import Path

import pytest
from cocotb_tools import runner as runner_module

ROOT = Path(__file__).resolve().parent.parent
KNOWN_LINE = re.compile(r"^\s*[-*]\s+``(dv/[^`]+::[^`]+)``")
COVERAGE_ARGS = ["--coverage-line", "--coverage-user"]
# Split the C++ of a plain build into small files, so that a rebuild after a one-line RTL change (a mutant
# row, an edit) compiles a few small files again and takes the rest from the compiler cache. A top-level
# mutant row measured about half the compile time with this, and a build from an empty cache about 6% more,
# so the coverage builds, which CI always makes from an empty cache, keep the default split.
SPLIT_ARGS = ["--output-split", "5000", "--output-split-cfuncs", "2000"]
COVERAGE_DATA = os.environ.get("UKV_COVERAGE_DATA")
WORKER = os.environ.get("PYTEST_XDIST_WORKER", "main")


def known_issue_ids():
    """Read the test IDs listed under the README's known issues."""
    ids = set()
    in_section = False
    for line in (ROOT / "README.rst").read_text().splitlines():
        if line.strip() == "Known issues":
            in_section = True
            continue
        if in_section and line and not line.startswith((" ", "-", "*", "=", "~")):
            in_section = False
        if in_section:
            match = KNOWN_LINE.match(line)
            if match:
                ids.add(match.group(1))
    return ids


def build_jobs():
    """C++ compile jobs of one simulator build, two unless UKV_BUILD_JOBS says otherwise."""
    return max(1, int(os.environ.get("UKV_BUILD_JOBS", "2")))


def relative(source):
    path = Path(source)
    if path.is_absolute() and path.is_relative_to(ROOT):
        return os.path.relpath(path, ROOT)
    return source


def progress(text):
    # Print to stderr, because a parallel worker's stdout is not shown
    print(f"[{WORKER}] {text}", file=sys.stderr, flush=True)


# Cache C++ objects, which serves the copies of the tree in a mutant run
if shutil.which("ccache"):
    os.environ.setdefault("OBJCACHE", "ccache")
    os.environ.setdefault("CCACHE_DIR", str(ROOT / "build" / "ccache"))

# Serialize builds of one folder between processes
#
# Parallel workers share the build folders, so each build takes a lock on its folder. A build
# that finds the model up to date returns in well under a second.
_plain_build = runner_module.Verilator.build
_plain_test = runner_module.Verilator.test
_run_files = []
_run_count = [0]


def _locked_build(self, *args, **kwargs):
    build_dir = Path(kwargs.get("build_dir", "sim_build")).resolve()
    build_dir.parent.mkdir(parents=True, exist_ok=True)
    extra = COVERAGE_ARGS if COVERAGE_DATA else SPLIT_ARGS
    kwargs["build_args"] = list(kwargs.get("build_args", [])) + extra

    # Name the sources from the top of the tree, so that the generated C++ is the same in every copy
    kwargs["sources"] = [relative(source) for source in kwargs.get("sources", [])]
    kwargs.setdefault("cwd", ROOT)
    with open(build_dir.parent / f".{build_dir.name}.lock", "w") as lock:
        fcntl.flock(lock, fcntl.LOCK_EX)
        runner_module.MAX_PARALLEL_BUILD_JOBS = build_jobs()
        return _plain_build(self, *args, **kwargs)


# Write each run's coverage to its own file, and set aside the data of failed runs
def _covered_test(self, *args, **kwargs):
    folder = Path(COVERAGE_DATA)
    _run_count[0] += 1
    target = folder / f"{WORKER}-{_run_count[0]:04d}.dat"
    _run_files.append(target)
    kwargs["plusargs"] = list(kwargs.get("plusargs", [])) + [f"+verilator+coverage+file+{target}"]
    result = _plain_test(self, *args, **kwargs)
    if not target.exists():
        target.with_suffix(".missing").write_text(
            f"{kwargs.get('testcase', '?')} in {kwargs.get('build_dir', '?')}\n")
        return result

    # The runner returns normally outside pytest when a cocotb test fails, so read its results too
    total, failed = runner_module.get_results(Path(result))
    if failed or not total:
        _set_aside()
    return result


def _set_aside():
    for path in _run_files:
        if path.exists():
            path.rename(path.with_suffix(".failed"))
        path.with_suffix(".missing").unlink(missing_ok=True)


# Compile the models' fast paths at -O1 instead of Verilator's -Os. The C++ compile takes about a
# quarter of the time, and a top-level test measured no slower.
_plain_command = runner_module.Verilator._build_command


def _build_command(self):
    commands = _plain_command(self)
    commands[-1] = list(commands[-1]) + ["OPT_FAST=-O1"]
    return commands


# Start every run from random initial state on a seed of its own test
#
# A runner that passes its own simulator seed keeps it. Any other run takes a seed drawn from its
# pytest ID, so a test replays the same initial state on every run and in every copy of the tree.
_current_test = [None]


def initial_state_seed(name):
    """Simulator seed of a test, from 1 to 2**31 - 1, because 0 asks for a random seed."""
    return zlib.crc32(name.encode()) % (2**31 - 1) + 1


def _seeded_test(self, *args, **kwargs):
    plusargs = list(kwargs.get("plusargs", []))
    if not any(str(arg).startswith("+verilator+seed+") for arg in plusargs):
        name = _current_test[0] or f"{kwargs.get('hdl_toplevel')}::{kwargs.get('testcase')}"
        seed = initial_state_seed(name)
        plusargs += [f"+verilator+seed+{seed}", "+verilator+rand+reset+2"]
        progress(f"{name}: random initial state on seed {seed}")
    kwargs["plusargs"] = plusargs
    return _unseeded_test(self, *args, **kwargs)


_unseeded_test = _covered_test if COVERAGE_DATA else _plain_test
runner_module.Verilator.build = _locked_build
runner_module.Verilator._build_command = _build_command
runner_module.Verilator.test = _seeded_test


def pytest_configure(config):
    config.addinivalue_line("markers", "model(name, build): the simulator model a test runs on and the call "
                                       "that builds it")
    config.addinivalue_line("markers", "long: a long target measurement, run by make targets and not in CI")

    # Hand out one test at a time, because the run starts with the longest tests and whole chunks of them
    # would land on one worker
    if getattr(config.option, "maxschedchunk", 0) is None:
        config.option.maxschedchunk = 1


def recorded_times():
    """Seconds per test ID from the recorded times, empty when there are none."""
    times = {}
    path = ROOT / "dv" / "test_times.txt"
    if path.exists():
        for line in path.read_text().splitlines():
            if line and not line.startswith("#"):
                seconds, node = line.split(" ", 1)
                times[node] = float(seconds)
    return times


def longest_first(items):
    """Order the tests by their recorded time, longest first. A test with no time takes the mean of its file."""
    times = recorded_times()
    by_file = {}
    for node, seconds in times.items():
        by_file.setdefault(node.split("::")[0], []).append(seconds)
    default = sum(times.values()) / len(times) if times else 0.0

    def estimate(item):
        if item.nodeid in times:
            return times[item.nodeid]
        known = by_file.get(item.nodeid.split("::")[0])
        return sum(known) / len(known) if known else default
    items.sort(key=lambda item: -estimate(item))


def pytest_collection_modifyitems(config, items):
    known = known_issue_ids()
    for item in items:
        node = item.nodeid
        if node in known:
            item.add_marker(pytest.mark.xfail(reason="listed in the README's known issues", strict=False))

    # Start the longest tests first in a parallel run, so that no long test is left for the end
    if hasattr(config, "workerinput"):
        longest_first(items)


@pytest.hookimpl(trylast=True)
def pytest_collection_finish(session):
    """In a parallel run, build every model the selected tests need before the first test starts."""
    worker = getattr(session.config, "workerinput", None)
    if worker is None or session.config.option.collectonly:
        return
    models = {}
    for item in session.items:
        marker = item.get_closest_marker("model")
        if marker:
            name, build = marker.args
            models.setdefault(name, [build, 0])[1] += 1

    # Share the C++ jobs between the builds that run at the same time. Give each twice its share, because
    # the small builds end early and leave their cores to the large ones.
    if "UKV_BUILD_JOBS" not in os.environ:
        cores = len(os.sched_getaffinity(0))
        os.environ["UKV_BUILD_JOBS"] = str(max(1, 2 * cores // max(1, min(worker["workercount"], len(models)))))

    # Take the models with the most tests first, skipping any that another worker is building
    for name, (build, _count) in sorted(models.items(), key=lambda pair: -pair[1][1]):
        claim = ROOT / "build" / ".claims" / re.sub(r"\W", "_", name)
        claim.parent.mkdir(parents=True, exist_ok=True)
        with open(claim, "w") as lock:
            try:
                fcntl.flock(lock, fcntl.LOCK_EX | fcntl.LOCK_NB)
            except BlockingIOError:
                continue
            started = time.time()
            progress(f"building {name}")

            # Leave a failed build to the tests that need it, which then fail with its error
            try:
                build()
            except Exception as error:
                progress(f"build of {name} failed: {error}")
                continue
            progress(f"built {name} in {time.time() - started:.0f} s")


@pytest.hookimpl(hookwrapper=True)
def pytest_runtest_protocol(item, nextitem):
    _run_files.clear()
    _current_test[0] = f"{relative(item.path)}::{item.name}"
    yield
    _current_test[0] = None
    _run_files.clear()


@pytest.hookimpl(hookwrapper=True)
def pytest_runtest_makereport(item, call):
    outcome = yield
    report = outcome.get_result()

    # A known issue that fails is reported as xfail, and its data counts for nothing either
    if report.failed or (report.skipped and hasattr(report, "wasxfail")):
        _set_aside()
