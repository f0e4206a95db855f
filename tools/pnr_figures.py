#!/usr/bin/env python3
# Figures of one finished layout

import argparse
import json
import re
import sys
from pathlib import Path

ELAPSED = re.compile(r"Elapsed time: (?:(\d+):)?(\d+):([\d.]+)\[h:\]min:sec\..*Peak memory: (\d+)KB")


def read_pairs(path):
    pairs = {}
    for line in path.read_text().splitlines():
        words = line.split()
        if len(words) == 2:
            pairs[words[0]] = words[1]
    return pairs


def stage_times(logs):
    """Return the wall time in seconds and the peak memory in MB of each stage log."""
    stages = []
    for log in sorted(logs.glob("[0-9]_*.log")):
        for match in ELAPSED.finditer(log.read_text(errors="replace")):
            hours, minutes, seconds, peak = match.groups()
            wall = int(hours or 0) * 3600 + int(minutes) * 60 + float(seconds)
            stages.append((log.stem, wall, int(peak) / 1024))
    return stages


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("work_home", type=Path, help="WORK_HOME of the layout")
    parser.add_argument("design")
    args = parser.parse_args()
    logs = args.work_home / "logs/asap7" / args.design / "base"
    reports = args.work_home / "reports/asap7" / args.design / "base"
    rows = []
    missing = []

    # Print the run time of each stage as it went
    stages = stage_times(logs)
    for stage, wall, peak in stages:
        print(f"pnr: stage {stage}: {wall / 60:.1f} min, peak {peak / 1024:.1f} GB")
    if stages:
        rows.append(("flow wall time", f"{sum(wall for _, wall, _ in stages) / 60:.0f} min"))
        rows.append(("largest peak memory of a stage", f"{max(peak for _, _, peak in stages) / 1024:.1f} GB"))

    # Read the cells, area and power of the final report
    try:
        report = json.loads((logs / "6_report.json").read_text())
        cells = report["finish__design__instance__count__stdcell"] - report["finish__design__instance__count__class:tap_cell"]
        rows.append(("standard cells without fill and taps", f"{cells:,}"))
        rows.append(("macros", str(report["finish__design__instance__count__macros"])))
        rows.append(("die area", f"{report['finish__design__die__area']:,.0f} um2"))
        rows.append(("core area", f"{report['finish__design__core__area']:,.0f} um2"))
        rows.append(("cell and macro area", f"{report['finish__design__instance__area']:,.0f} um2"))
        rows.append(("utilization", f"{100 * report['finish__design__instance__utilization']:.1f}%"))
        rows.append(("total power", f"{1000 * report['finish__power__total']:.1f} mW"))
    except (OSError, KeyError, ValueError) as error:
        missing.append(f"final report ({error})")

    # Read the slack of each corner
    try:
        figures = read_pairs(reports / "signoff.txt")
        for corner in ("WC", "BC"):
            for check in ("setup", "hold"):
                rows.append((f"worst {check} slack {corner}", f"{float(figures[f'{check}_ws_{corner}']):+.1f} ps"))
        rows.append(("wiring faults", figures["wiring_faults"]))
    except (OSError, KeyError, ValueError) as error:
        missing.append(f"slack figures ({error})")

    # Read the router's violation count
    try:
        route = json.loads((logs / "5_2_route.json").read_text())
        rows.append(("router violations", str(int(route["detailedroute__route__drc_errors"]))))
    except (OSError, KeyError, ValueError) as error:
        missing.append(f"router violations ({error})")

    for name, value in rows:
        print(f"pnr: {name}: {value}")
    for what in missing:
        print(f"pnr: FAIL no {what}")
    sys.exit(1 if missing else 0)


if __name__ == "__main__":
    main()
