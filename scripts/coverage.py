#!/usr/bin/env python3
"""RTL line and branch coverage"""

import argparse
import os
import re
import shutil
import subprocess
import sys
from pathlib import Path

SCRIPTS = Path(__file__).resolve().parent
ROOT = SCRIPTS.parent
BUILD = ROOT / "build" / "coverage"
TREE = BUILD / "tree"
DATA = BUILD / "data"
MERGED = BUILD / "merged.dat"
EXCLUSIONS = ROOT / "dv" / "coverage_exclusions.txt"
UNITS = ["rx", "ctx", "val", "lock", "wr", "rd", "txq", "rxq", "tx", "csr"]
TARGET = 90.0

# Drop this folder from the module path after the import, so that nothing takes this file
# for the Python coverage package
if str(SCRIPTS) not in sys.path:
    sys.path.insert(0, str(SCRIPTS))
from mutants import copy_tree  # noqa: E402

sys.path.remove(str(SCRIPTS))

def instrument():
    """Make every Verilator build and run in this process collect line coverage."""
    from cocotb_tools import runner

    build = runner.Verilator.build
    test = runner.Verilator.test
    runs = {"count": 0}

    def build_with_coverage(self, *args, **kwargs):
        kwargs["build_args"] = list(kwargs.get("build_args", [])) + ["--coverage-line"]
        return build(self, *args, **kwargs)

    # Keep the data of passing runs only, so that a failed test counts for nothing
    def test_with_coverage(self, *args, **kwargs):
        runs["count"] += 1
        target = DATA / f"run{runs['count']:04d}.dat"
        kwargs["plusargs"] = list(kwargs.get("plusargs", [])) + [f"+verilator+coverage+file+{target}"]
        try:
            return test(self, *args, **kwargs)
        except BaseException:
            if target.exists():
                target.rename(target.with_suffix(".failed"))
            raise

    runner.Verilator.build = build_with_coverage
    runner.Verilator.test = test_with_coverage


def run_tests(selection):
    import pytest

    print(f"coverage: copying the tree to {TREE.relative_to(ROOT)}", flush=True)
    copy_tree(TREE)
    if DATA.exists():
        shutil.rmtree(DATA)
    DATA.mkdir(parents=True)

    # Run the copy's tests in this process, so the patched runner is the one they use
    os.chdir(TREE)
    sys.path[:0] = [str(TREE / "dv"), str(TREE)]
    os.environ["PYTHONPATH"] = os.pathsep.join([str(TREE / "dv"), str(TREE)])
    instrument()
    print(f"coverage: running {' '.join(selection)}", flush=True)
    code = pytest.main(["-p", "no:cacheprovider", "-q", "-rxXf", f"--junitxml={BUILD / 'tests.xml'}"] + selection)
    os.chdir(ROOT)
    return int(code)


def parse_point(text):
    """Split a coverage.dat key into its fields."""
    fields = {}
    for item in text.split("\x01"):
        if "\x02" in item:
            key, value = item.split("\x02", 1)
            fields[key] = value
    return fields


def read_points(path):
    points = {}
    pattern = re.compile(r"^C '(.*)' (\d+)$")
    for line in path.read_text(errors="replace").splitlines():
        if not line.startswith("C "):
            continue
        match = pattern.match(line)
        if not match:
            raise SystemExit(f"coverage: cannot parse line in {path}: {line[:80]}")
        fields = parse_point(match.group(1))
        name = fields.get("f", "")
        marker = TREE.as_posix() + "/"
        if name.startswith(marker):
            name = name[len(marker):]
        elif name.startswith(ROOT.as_posix() + "/"):
            name = name[len(ROOT.as_posix()) + 1:]
        # Merge instances and parameter sets of a module into one point per source location
        key = (name, int(fields.get("l", "0")), fields.get("t", ""), fields.get("o", ""), fields.get("n", ""))
        points[key] = points.get(key, 0) + int(match.group(2))
    return points


def read_exclusions():
    """Read 'file:first[-last] reason' entries; a missing reason is an error."""
    entries = []
    if not EXCLUSIONS.exists():
        raise SystemExit(f"coverage: {EXCLUSIONS.relative_to(ROOT)} is missing")
    for number, line in enumerate(EXCLUSIONS.read_text().splitlines(), start=1):
        if not line.strip() or line.startswith("#"):
            continue
        match = re.match(r"^(\S+):(\d+)(?:-(\d+))?\s+(\S.*)$", line)
        if not match:
            raise SystemExit(f"coverage: {EXCLUSIONS.name}:{number}: expected 'file:line[-line] reason'")
        first = int(match.group(2))
        last = int(match.group(3) or first)
        entries.append((match.group(1), first, last, match.group(4)))
    return entries


def unit_of(name):
    parts = name.split("/")
    if len(parts) < 2 or parts[0] != "rtl" or not name.endswith(".sv"):
        return None
    if name.endswith("_chk.sv") or "/models/" in name:
        return None
    if len(parts) == 3 and parts[1] in UNITS:
        return parts[1]
    return "shared"


def report(points, exclusions):
    """Print line and branch figures per unit and return the units below target."""
    lines = {}
    branches = {}
    used = set()
    for (name, number, kind, comment, column), count in points.items():
        unit = unit_of(name)
        if unit is None:
            continue
        excluded = [entry for entry in exclusions if entry[0] == name and entry[1] <= number <= entry[2]]
        if excluded:
            used.update(excluded)
            continue
        hit = count > 0
        line_key = (name, number)
        lines.setdefault(unit, {})
        lines[unit][line_key] = lines[unit].get(line_key, False) or hit
        # Count case items as branches too, although Verilator files them under line points
        if kind == "branch" or comment == "case":
            branches.setdefault(unit, {})
            branches[unit][(name, number, comment, column)] = hit
        if kind not in ("branch", "line"):
            raise SystemExit(f"coverage: unexpected point type {kind!r} at {name}:{number}")

    print()
    print(f"{'unit':8} {'lines':>14} {'line %':>7} {'branches':>14} {'branch %':>8}  result")
    below = []
    for unit in UNITS + ["shared"]:
        if unit not in lines:
            print(f"{unit:8} {'no coverage data (no test built this unit)':>46}")
            if unit != "shared" and (ROOT / "rtl" / unit).is_dir():
                below.append(unit)
            continue
        line_hit = sum(lines[unit].values())
        line_total = len(lines[unit])
        branch_hit = sum(branches.get(unit, {}).values())
        branch_total = len(branches.get(unit, {}))
        line_pct = 100.0 * line_hit / line_total
        branch_pct = 100.0 * branch_hit / branch_total if branch_total else 100.0
        ok = line_pct >= TARGET and branch_pct >= TARGET
        if not ok:
            below.append(unit)
        print(f"{unit:8} {line_hit:>6}/{line_total:<7} {line_pct:6.1f}% {branch_hit:>6}/{branch_total:<7} "
              f"{branch_pct:7.1f}%  {'met' if ok else 'below ' + str(TARGET) + '%'}")

    print()
    for entry in exclusions:
        state = "applied" if entry in used else "matched no coverage point"
        print(f"coverage: excluded {entry[0]}:{entry[1]}-{entry[2]} ({state}): {entry[3]}")
    return below


def missed(points, unit, limit):
    """List the first uncovered lines of a unit, to point at the gaps."""
    shown = 0
    for (name, number, _kind, comment, _column), count in sorted(points.items()):
        if unit_of(name) == unit and count == 0:
            print(f"coverage: missed {name}:{number} {comment}")
            shown += 1
            if shown == limit:
                break


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--report-only", action="store_true", help="merge and report the last run's data")
    parser.add_argument("--missed", type=int, default=0, help="list this many uncovered points per unit")
    parser.add_argument("tests", nargs="*", default=["dv/unit", "dv/top"])
    args = parser.parse_args()

    exclusions = read_exclusions()
    status = 0
    if not args.report_only:
        status = run_tests(args.tests)
        if status:
            print(f"coverage: pytest exited with {status}, some tests failed or did not run")

    runs = sorted(DATA.glob("*.dat")) if DATA.exists() else []
    failed = sorted(DATA.glob("*.failed")) if DATA.exists() else []
    if not runs:
        print("coverage: no coverage data was written")
        return 1
    print(f"coverage: merging {len(runs)} passing runs into {MERGED.relative_to(ROOT)}, "
          f"leaving out {len(failed)} failed runs")
    subprocess.run(["verilator_coverage", "--write", str(MERGED)] + [str(run) for run in runs], check=True)
    points = read_points(MERGED)
    below = report(points, exclusions)
    if args.missed:
        for unit in below:
            missed(points, unit, args.missed)
    if below:
        print(f"coverage: below {TARGET}% or not measured: {' '.join(below)}")
    return 1 if below or status else 0


if __name__ == "__main__":
    sys.exit(main())
