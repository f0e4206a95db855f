#!/usr/bin/env python3
# Sign-off figures of every unit

import argparse
import json
import sys
from pathlib import Path

STEPS = ("synth-unit", "pnr", "equiv-syn", "equiv-pnr")
COLUMNS = ("Unit", "Cells", "Macros", "Setup WC", "Setup BC", "Hold WC", "Hold BC", "DRC", "Equivalence", "Result")


def read_pairs(path):
    pairs = {}
    for line in path.read_text().splitlines():
        words = line.split()
        if len(words) != 2:
            raise ValueError(f"{path}: unparsed line '{line}'")
        pairs[words[0]] = words[1]
    return pairs


def unit_row(unit, pnr_dir, steps_dir):
    """Return the unit's row and the reasons it fails, if any."""
    problems = []
    design = f"ukv_{unit}"
    base = pnr_dir / unit
    row = {"Unit": unit}

    # Read which steps ran and how they ended
    steps = {}
    steps_file = steps_dir / f"{unit}.steps"
    if steps_file.is_file():
        steps = read_pairs(steps_file)
    for step in STEPS:
        if steps.get(step) != "pass":
            problems.append(f"{step} {steps.get(step, 'not run')}")

    # Read the cell counts of the final report
    try:
        report = json.loads((base / "logs/asap7" / design / "base/6_report.json").read_text())
        cells = report["finish__design__instance__count__stdcell"] - report["finish__design__instance__count__class:tap_cell"]
        row["Cells"] = f"{cells:,}"
        row["Macros"] = str(report["finish__design__instance__count__macros"])
    except (OSError, KeyError, ValueError) as error:
        problems.append(f"no cell count ({error})")

    # Read the slack at both corners
    try:
        figures = read_pairs(base / "reports/asap7" / design / "base/signoff.txt")
        for corner in ("WC", "BC"):
            for check in ("setup", "hold"):
                slack = float(figures[f"{check}_ws_{corner}"])
                row[f"{check.capitalize()} {corner}"] = f"{slack:+.1f}"
                if slack < 0:
                    problems.append(f"{check} slack {slack:.1f} ps at {corner}")
        if int(figures["wiring_faults"]) != 0:
            problems.append(f"{figures['wiring_faults']} wiring faults")
    except (OSError, KeyError, ValueError) as error:
        problems.append(f"no slack figures ({error})")

    # Read the router's violation count
    try:
        route = json.loads((base / "logs/asap7" / design / "base/5_2_route.json").read_text())
        violations = int(route["detailedroute__route__drc_errors"])
        row["DRC"] = str(violations)
        if violations:
            problems.append(f"{violations} router violations")
    except (OSError, KeyError, ValueError) as error:
        problems.append(f"no router violation count ({error})")

    proofs = [steps.get(step, "not run") for step in ("equiv-syn", "equiv-pnr")]
    row["Equivalence"] = "/".join(proofs)
    row["Result"] = "pass" if not problems else "FAIL"
    return row, problems


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--pnr", required=True, type=Path, help="layout folder of the units")
    parser.add_argument("--steps", required=True, type=Path, help="folder of the step records")
    parser.add_argument("units", nargs="+")
    args = parser.parse_args()

    rows = []
    failures = {}
    for unit in args.units:
        row, problems = unit_row(unit, args.pnr, args.steps)
        rows.append(row)
        if problems:
            failures[unit] = problems

    # Print the table, slack in ps, with a dash for a figure that is missing
    widths = {column: max(len(column), *(len(row.get(column, "-")) for row in rows)) for column in COLUMNS}
    print("  ".join(column.ljust(widths[column]) for column in COLUMNS))
    for row in rows:
        print("  ".join(row.get(column, "-").ljust(widths[column]) for column in COLUMNS))
    for unit, problems in failures.items():
        print(f"signoff: FAIL {unit}: {'; '.join(problems)}")
    sys.exit(1 if failures else 0)


if __name__ == "__main__":
    main()
