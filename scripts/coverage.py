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
TIMES = ROOT / "dv" / "test_times.txt"
TIMES_TITLE = ("# Test times in seconds of a coverage run, longest first. Written by scripts/coverage.py --save-times\n"
               "# from the run's build/coverage/tests.xml; parallel runs start the longest tests first.\n")
UNITS = ["rx", "ctx", "val", "lock", "wr", "rd", "txq", "rxq", "tx", "csr", "cache"]
TARGET = 90.0
CLASSES = ("P", "NP", "CPL")
RULES = {0: "pass", 1: "wait", 2: "relaxed"}
CELL_PATTERN = re.compile(r"^c_(pass|pass_ro|pass_ido|blocked)_(p|np|cpl)_(p|np|cpl)$")

# Drop this folder from the module path after the import, so that nothing takes this file
# for the Python coverage package
if str(SCRIPTS) not in sys.path:
    sys.path.insert(0, str(SCRIPTS))
from exclusions import ExclusionError, load  # noqa: E402
from mutants import copy_tree  # noqa: E402

sys.path.remove(str(SCRIPTS))

def run_tests(selection, jobs, marks):
    import pytest

    print(f"coverage: copying the tree to {TREE.relative_to(ROOT)}", flush=True)
    copy_tree(TREE)
    if DATA.exists():
        shutil.rmtree(DATA)
    DATA.mkdir(parents=True)

    # Run the copy's tests, whose conftest adds the coverage options to every build and run
    os.chdir(TREE)
    sys.path[:0] = [str(TREE / "dv"), str(TREE)]
    os.environ["PYTHONPATH"] = os.pathsep.join([str(TREE / "dv"), str(TREE)])
    os.environ["UKV_COVERAGE_DATA"] = str(DATA)
    os.environ.setdefault("CCACHE_DIR", str(ROOT / "build" / "ccache"))
    options = ["-p", "no:cacheprovider", "-q", "-rxXf", f"--junitxml={BUILD / 'tests.xml'}"]
    if jobs > 1:
        options += ["-n", str(jobs)]
    if marks:
        options += ["-m", marks]
    print(f"coverage: running {' '.join(selection)} with {jobs} jobs{', marks ' + marks if marks else ''}",
          flush=True)
    code = pytest.main(options + selection)
    os.chdir(ROOT)
    return int(code)


def save_times():
    """Write the test times of the last run, longest first, for the order of parallel runs."""
    import xml.etree.ElementTree as ElementTree

    results = BUILD / "tests.xml"
    if not results.exists():
        print(f"coverage: no {results.relative_to(ROOT)}, so no test times to save")
        return 1
    times = {}
    for case in ElementTree.parse(results).iter("testcase"):
        module, name = case.get("classname", ""), case.get("name", "")
        if not module or not name:
            continue
        times[f"{module.replace('.', '/')}.py::{name}"] = float(case.get("time", 0))
    with TIMES.open("w") as out:
        out.write(TIMES_TITLE)
        for node, seconds in sorted(times.items(), key=lambda pair: (-pair[1], pair[0])):
            out.write(f"{seconds:.1f} {node}\n")
    print(f"coverage: wrote the times of {len(times)} tests to {TIMES.relative_to(ROOT)}")
    return 0


def order_table():
    """Read the ordering table from the package, rows later class, columns earlier."""
    sys.path.insert(0, str(ROOT / "dv"))
    try:
        from common.pkg import parse_package_fallback
    finally:
        sys.path.remove(str(ROOT / "dv"))
    names, _enums, _skipped = parse_package_fallback(ROOT / "rtl" / "ukv_pkg.sv")
    return names["ORDER_TABLE"]


def parse_point(text):
    """Split a coverage.dat key into its fields."""
    fields = {}
    for item in text.split("\x01"):
        if "\x02" in item:
            key, value = item.split("\x02", 1)
            fields[key] = value
    return fields


def read_points(path):
    """Return line and branch points per source location, and cover points per instance."""
    points = {}
    covers = {}
    pattern = re.compile(r"^C '(.*)' (\d+)$")
    text = path.read_text(errors="replace").splitlines()
    if not text or not text[0].startswith("# SystemC::Coverage"):
        raise SystemExit(f"coverage: {path} has no coverage header")
    for line in text[1:]:
        match = pattern.match(line)
        if not match:
            raise SystemExit(f"coverage: cannot parse line in {path}: {line[:80]}")
        fields = parse_point(match.group(1))
        if not {"f", "l", "t"} <= fields.keys():
            raise SystemExit(f"coverage: point without file, line or type in {path}: {line[:80]}")
        name = fields["f"]
        marker = TREE.as_posix() + "/"
        if name.startswith(marker):
            name = name[len(marker):]
        elif name.startswith(ROOT.as_posix() + "/"):
            name = name[len(ROOT.as_posix()) + 1:]
        count = int(match.group(2))

        # Keep cover points apart by label, which names the ordering cell, and by instance
        if fields["t"] == "user":
            key = (name, int(fields["l"]), fields.get("o", ""), fields.get("h", ""))
            covers[key] = covers.get(key, 0) + count
            continue

        # Merge instances and parameter sets of a module into one point per source location
        key = (name, int(fields["l"]), fields["t"], fields.get("o", ""), fields.get("n", ""))
        points[key] = points.get(key, 0) + count
    return points, covers


def read_exclusions(sources):
    """Place every exclusion on its statement in the sources, and list those that cannot be placed."""
    try:
        return load(EXCLUSIONS, sources)
    except ExclusionError as error:
        return [], [str(error)]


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
    """Print line and branch figures per unit, and return the units below target and the unused exclusions."""
    lines = {}
    branches = {}
    used = {}
    for (name, number, kind, comment, column), count in points.items():
        unit = unit_of(name)
        if unit is None:
            continue
        excluded = [entry for entry in exclusions if entry.file == name and entry.first <= number <= entry.last]
        if excluded:
            for entry in excluded:
                used[entry] = used.get(entry, 0) + 1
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
            print(f"{unit:8} {'no coverage data (no test built this unit)':>46}  not measured")
            below.append(unit)
            continue
        line_hit = sum(lines[unit].values())
        line_total = len(lines[unit])
        branch_hit = sum(branches.get(unit, {}).values())
        branch_total = len(branches.get(unit, {}))
        line_pct = 100.0 * line_hit / line_total
        # A unit without branch points is not measured, not fully covered
        if not branch_total:
            print(f"{unit:8} {line_hit:>6}/{line_total:<7} {line_pct:6.1f}% {'no branch points':>23}  not measured")
            below.append(unit)
            continue
        branch_pct = 100.0 * branch_hit / branch_total
        ok = line_pct >= TARGET and branch_pct >= TARGET
        if not ok:
            below.append(unit)
        print(f"{unit:8} {line_hit:>6}/{line_total:<7} {line_pct:6.1f}% {branch_hit:>6}/{branch_total:<7} "
              f"{branch_pct:7.1f}%  {'met' if ok else 'below ' + str(TARGET) + '%'}")

    # An exclusion that takes no point cannot be checked, so it fails the run
    print()
    unused = []
    for entry in exclusions:
        if entry in used:
            count = used[entry]
            print(f"coverage: excluded {entry.place()} ({count} point{'' if count == 1 else 's'}): {entry.reason}")
        else:
            print(f"coverage: exclusion of {EXCLUSIONS.name}:{entry.number} at {entry.place()} "
                  f"matched no coverage point: {entry.reason}")
            unused.append(f"{EXCLUSIONS.name}:{entry.number}")
    return below, unused


def missed(points, unit, limit):
    """List the first uncovered lines of a unit, to point at the gaps."""
    shown = 0
    for (name, number, _kind, comment, _column), count in sorted(points.items()):
        if unit_of(name) == unit and count == 0:
            print(f"coverage: missed {name}:{number} {comment}")
            shown += 1
            if shown == limit:
                break


def report_ordering(covers):
    """Print blocked and pass counts of every ordering cell and return the cells left unhit."""
    table = order_table()
    counts = {}
    ido_seen = False
    for (name, _line, label, _hierarchy), count in covers.items():
        if not name.endswith("ukv_txq_chk.sv"):
            continue
        match = CELL_PATTERN.match(label)
        if not match:
            raise SystemExit(f"coverage: txq cover point {label} names no ordering cell")
        kind = match.group(1)
        cell = (CLASSES.index(match.group(2).upper()), CLASSES.index(match.group(3).upper()))
        ido_seen |= kind == "pass_ido"
        counts.setdefault(cell, {}).setdefault(kind, 0)
        counts[cell][kind] += count
    if not counts:
        print("coverage: no ordering cover points in the data (no run of ukv_txq with its checker)")
        return ["ordering table"]

    # Each cell needs what the table lets it do: a pass, a wait, or both for a relaxed cell
    needs = {0: ["pass"], 1: ["blocked"], 2: ["pass_ro", "pass_ido", "blocked"]}
    print()
    print("ordering cells, rows later class, columns earlier class")
    print(f"{'later':6} {'earlier':8} {'rule':8} {'pass':>9} {'pass RO':>9} {'pass IDO':>9} {'blocked':>9}  result")
    unhit = []
    for later in range(3):
        for earlier in range(3):
            rule = table[later][earlier]
            seen = counts.get((later, earlier), {})
            wanted = [kind for kind in needs[rule] if kind != "pass_ido" or ido_seen]
            missing = [kind for kind in wanted if seen.get(kind, 0) == 0]
            if rule == 1 and seen.get("pass", 0):
                missing.append("no pass (a pass was counted)")

            def show(kind):
                return f"{seen[kind]:>9}" if kind in seen else f"{'-':>9}"
            result = "met" if not missing else "not hit: " + ", ".join(missing)
            print(f"{CLASSES[later]:6} {CLASSES[earlier]:8} {RULES[rule]:8} {show('pass')} {show('pass_ro')} "
                  f"{show('pass_ido')} {show('blocked')}  {result}")
            if missing:
                unhit.append(f"{CLASSES[later]} after {CLASSES[earlier]}")
    if not ido_seen:
        print("coverage: no build with IDO ran the transmit queue, so IDO passes were not measured")
        unhit.append("IDO passes")
    return unhit


def report_covers(covers):
    """Print the other cover points per source location and return those never hit."""
    merged = {}
    for (name, line, label, _hierarchy), count in covers.items():
        if name.endswith("ukv_txq_chk.sv"):
            continue
        merged[(name, line, label)] = merged.get((name, line, label), 0) + count
    unhit = []
    if merged:
        print()
        print("cover points of the other checkers")
    for (name, line, label), count in sorted(merged.items()):
        print(f"coverage: cover {name}:{line} {label} {count}")
        if count == 0:
            unhit.append(f"{name}:{line}")
    return unhit


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--report-only", action="store_true", help="merge and report the last run's data")
    parser.add_argument("--missed", type=int, default=0, help="list this many uncovered points per unit")
    parser.add_argument("--jobs", type=int, default=1, help="parallel test processes")
    parser.add_argument("--marks", default="", help="pytest mark expression of the tests to run")
    parser.add_argument("tests", nargs="*", default=["dv/unit", "dv/top"])
    parser.add_argument("--check-exclusions", action="store_true",
                        help="place the exclusions on the sources and print them, without data")
    parser.add_argument("--save-times", action="store_true",
                        help=f"write the last run's test times to {TIMES.relative_to(ROOT)}, without running")
    args = parser.parse_args()
    if args.save_times:
        return save_times()

    # Place the exclusions on the sources that the data will be read against
    sources = TREE if args.report_only and TREE.exists() else ROOT
    exclusions, errors = read_exclusions(sources)
    for error in errors:
        print(f"coverage: exclusion cannot be placed: {error}")
    if errors:
        print(f"coverage: {len(errors)} exclusion{'' if len(errors) == 1 else 's'} cannot be placed, so the run stops")
        return 1
    if args.check_exclusions:
        for entry in exclusions:
            print(f"coverage: exclusion {EXCLUSIONS.name}:{entry.number} at {entry.place()}: {entry.anchor()}")
        return 0

    status = 0
    if not args.report_only:
        status = run_tests(args.tests, args.jobs, args.marks)
        if status:
            print(f"coverage: pytest exited with {status}, some tests failed or did not run")

    runs = sorted(DATA.glob("*.dat")) if DATA.exists() else []
    failed = sorted(DATA.glob("*.failed")) if DATA.exists() else []
    missing = [path.read_text().strip() for path in sorted(DATA.glob("*.missing"))] if DATA.exists() else []
    if not runs:
        print("coverage: no coverage data was written")
        return 1
    print(f"coverage: merging {len(runs)} passing runs into {MERGED.relative_to(ROOT)}, "
          f"leaving out {len(failed)} failed runs")
    if MERGED.exists():
        MERGED.unlink()
    subprocess.run(["verilator_coverage", "--write", str(MERGED)] + [str(run) for run in runs], check=True)
    if not MERGED.exists():
        print(f"coverage: verilator_coverage wrote no {MERGED.relative_to(ROOT)}")
        return 1
    points, covers = read_points(MERGED)
    below, unused = report(points, exclusions)
    if args.missed:
        for unit in below:
            missed(points, unit, args.missed)
    cells = report_ordering(covers)
    others = report_covers(covers)
    print()
    if below:
        print(f"coverage: below {TARGET}% or not measured: {' '.join(below)}")
    if cells:
        print(f"coverage: ordering cells not hit as the table allows: {'; '.join(cells)}")
    if others:
        print(f"coverage: cover points never hit: {' '.join(others)}")
    if missing:
        print(f"coverage: runs that wrote no coverage file: {'; '.join(missing)}")
    if unused:
        print(f"coverage: exclusions that matched no coverage point: {' '.join(unused)}")
    return 1 if below or cells or others or missing or unused or status else 0


if __name__ == "__main__":
    sys.exit(main())
