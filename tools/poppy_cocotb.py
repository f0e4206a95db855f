#!/usr/bin/env python3
# One cocotb test of the top-level testbench in Poppy

import argparse
import os
import subprocess
import sys
import time
from collections import Counter
import xml.etree.ElementTree as ElementTree
from pathlib import Path

import cocotb_tools.config
import find_libpython

ROOT = Path(__file__).resolve().parents[1]


def fail(text):
    print(f"poppy: FAIL {text}", flush=True)
    sys.exit(1)


def read_results(path):
    """Count the test cases and those that failed or were skipped."""
    try:
        tree = ElementTree.parse(path)
    except (OSError, ElementTree.ParseError) as error:
        fail(f"cannot read {path}: {error}")
    total = failed = skipped = 0
    for case in tree.iter("testcase"):
        total += 1
        if case.find("failure") is not None or case.find("error") is not None:
            failed += 1
        if case.find("skipped") is not None:
            skipped += 1
    return total, failed, skipped


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--files", required=True, help="file list of the simulation")
    parser.add_argument("--top", required=True)
    parser.add_argument("--module", required=True, help="Python modules of the tests, comma-separated")
    parser.add_argument("--test", required=True, help="name of the one test to run")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--out", required=True, help="folder of the log and results")
    parser.add_argument("--timeout", type=int, default=3600, help="seconds")
    parser.add_argument("--build", default="PUT_EN=1,IDO_EN=1,TABLES=8")
    parser.add_argument("poppy_args", nargs="*", help="further options of poppy sim")
    args = parser.parse_args()

    out = Path(args.out)
    out.mkdir(parents=True, exist_ok=True)
    results = out / f"results_{args.test}.xml"
    log = out / f"{args.test}.log"
    results.unlink(missing_ok=True)
    for path in (Path(args.files),):
        if not path.is_file():
            fail(f"{path} is missing")

    # Set up cocotb's embedding as its own runner does
    libpython = find_libpython.find_libpython()
    if libpython is None:
        fail("libpython was not found")
    env = dict(os.environ)
    env.update({
        "PYGPI_PYTHON_BIN": sys.executable,
        "GPI_USERS": ";".join([libpython, cocotb_tools.config.pygpi_entry_point()]),
        "COCOTB_TEST_MODULES": args.module,
        "COCOTB_TOPLEVEL": args.top,
        "TOPLEVEL_LANG": "verilog",
        "COCOTB_TEST_FILTER": rf"\.{args.test}$",
        "COCOTB_RANDOM_SEED": str(args.seed),
        "COCOTB_RESULTS_FILE": str(results.resolve()),
        "PYTHONPATH": os.pathsep.join([str(ROOT)] + sys.path),
        "UKV_BUILD": args.build,
    })
    vpi = cocotb_tools.config.lib_name_path("vpi", "icarus")
    command = ["poppy", "sim", "-f", args.files, "--top", args.top, "--timescale", "1ns/1ps",
               "--seed", str(args.seed), "-vpi", str(vpi)] + args.poppy_args

    # Run the simulation with its output in the log
    print(f"poppy: {args.test} on {args.top}, log in {log}", flush=True)
    started = time.time()
    with open(log, "w") as handle:
        try:
            status = subprocess.run(command, cwd=ROOT, env=env, stdout=handle, stderr=subprocess.STDOUT,
                                    timeout=args.timeout).returncode
        except subprocess.TimeoutExpired:
            fail(f"{args.test} did not finish within {args.timeout} s; see {log}")
        except OSError as error:
            fail(f"poppy could not start: {error}")
    print(f"poppy: {args.test} ended with status {status} after {time.time() - started:.0f} s", flush=True)

    # Report failed assertions, then judge by the results file, since a failed test still exits 0
    lines = log.read_text(errors="replace").splitlines()
    assertions = Counter()
    for index, line in enumerate(lines):
        if "AssertFail" in line:
            where = line.split(": [")[0].removeprefix("ERROR: ")
            following = lines[index + 1] if index + 1 < len(lines) else ""
            scope = following.split("Scope:")[-1].strip() if "Scope:" in following else "unknown scope"
            assertions[f"{scope} ({where})"] += 1
    for name, count in assertions.most_common():
        print(f"poppy: assertion {name} failed {count} times")
    if not results.exists():
        fail(f"{args.test} wrote no results; see {log}")
    total, failed, skipped = read_results(results)
    print(f"poppy: {args.test}: {total} run, {failed} failed, {skipped} skipped", flush=True)
    if total != 1 or skipped:
        fail(f"{args.test} did not run; see {log}")
    if failed:
        fail(f"{args.test} failed; see {log}")
    if assertions or status != 0:
        fail(f"{args.test} passed in cocotb but the simulator ended with status {status}; see {log}")
    print(f"poppy: PASS {args.test}", flush=True)


if __name__ == "__main__":
    main()
