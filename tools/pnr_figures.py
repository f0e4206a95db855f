#!/usr/bin/env python3
# Figures of one layout, finished or stopped

import argparse
import json
import re
import sys
from pathlib import Path

ELAPSED = re.compile(r"Elapsed time: (?:(\d+):)?(\d+):([\d.]+)\[h:\]min:sec\..*Peak memory: (\d+)KB")
STDCELL = re.compile(r"^\s+\w+_ASAP7_75t_\w+ ")
BBOX = re.compile(r"bbox = \(\s*([\d.-]+),\s*([\d.-]+)\s*\) - \(\s*([\d.-]+),\s*([\d.-]+)\s*\) on Layer (\S+)")

# Stage metrics that hold the cells, area and power, latest first, with their key prefix
AREA_STAGES = (("6_report", "finish"), ("5_1_grt", "globalroute"), ("4_1_cts", "cts"), ("3_4_place_resized", "placeopt"))


def read_pairs(path):
    pairs = {}
    for line in path.read_text().splitlines():
        words = line.split()
        if len(words) == 2:
            pairs[words[0]] = words[1]
    return pairs


def stage_times(logs):
    """Return the stem, wall time in seconds, peak memory in MB and status of each stage log."""
    stages = []
    for log in sorted(logs.glob("[0-9]_*.log")):
        text = log.read_text(errors="replace")
        for match in ELAPSED.finditer(text):
            hours, minutes, seconds, peak = match.groups()
            wall = int(hours or 0) * 3600 + int(minutes) * 60 + float(seconds)
            failed = "Command exited with non-zero status" in text
            stages.append((log.stem, wall, int(peak) / 1024, failed))
    return stages


def macro_boxes(path):
    boxes = []
    for line in path.read_text().splitlines():
        words = line.split()
        if len(words) == 6:
            boxes.append((words[1], *(float(value) for value in words[2:])))
    return boxes


def router_violations(report, boxes, margin=1.0):
    """Count the router's violations by kind and layer, and those within a margin of each macro type."""
    kinds = {}
    at_macros = {}
    kind = None
    for line in report.read_text(errors="replace").splitlines():
        if line.startswith("violation type:"):
            kind = line.split(":", 1)[1].strip()
            continue
        match = BBOX.search(line)
        if not match or kind is None:
            continue
        x1, y1, x2, y2 = (float(value) for value in match.groups()[:4])
        name = f"{kind} on {match.group(5)}"
        kinds[name] = kinds.get(name, 0) + 1
        for master, left, bottom, right, top in boxes:
            if x1 <= right + margin and x2 >= left - margin and y1 <= top + margin and y2 >= bottom - margin:
                at_macros[master] = at_macros.get(master, 0) + 1
                break
        kind = None
    return kinds, at_macros


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("work_home", type=Path, help="WORK_HOME of the layout")
    parser.add_argument("design")
    args = parser.parse_args()
    logs = args.work_home / "logs/asap7" / args.design / "base"
    reports = args.work_home / "reports/asap7" / args.design / "base"
    results = args.work_home / "results/asap7" / args.design / "base"
    rows = []
    missing = []

    # Print the run time of each stage and where the flow stopped
    stages = stage_times(logs)
    for stage, wall, peak, failed in stages:
        print(f"pnr: stage {stage}: {wall / 60:.1f} min, peak {peak / 1024:.1f} GB{', FAILED' if failed else ''}")
    if stages:
        rows.append(("flow wall time", f"{sum(wall for _, wall, _, _ in stages) / 60:.0f} min"))
        rows.append(("largest peak memory of a stage", f"{max(peak for _, _, peak, _ in stages) / 1024:.1f} GB"))
    stopped = [stage for stage, _, _, failed in stages if failed]
    finished = (logs / "6_report.json").is_file()
    if stopped:
        rows.append(("stopped in stage", stopped[0]))
    elif not finished:
        rows.append(("stopped after stage", stages[-1][0] if stages else "none"))

    # Read the cells, area and power of the latest stage that has them
    for stem, prefix in AREA_STAGES:
        try:
            report = json.loads((logs / f"{stem}.json").read_text())
            cells = report[f"{prefix}__design__instance__count__stdcell"]
            taps = report.get(f"{prefix}__design__instance__count__class:tap_cell")
            netlist = results / f"{stem}.v"
            if taps is not None:
                rows.append((f"standard cells without fill and tap cells ({stem})", f"{cells - taps:,}"))
            elif netlist.is_file():
                logic = sum(1 for line in netlist.open() if STDCELL.match(line))
                rows.append((f"standard cells without tap cells ({stem} netlist)", f"{logic:,}"))
                rows.append((f"tap cells ({stem})", f"{cells - logic:,}"))
            else:
                rows.append((f"standard cells with tap cells ({stem})", f"{cells:,}"))
            rows.append(("macros", str(report[f"{prefix}__design__instance__count__macros"])))
            rows.append(("die area", f"{report[f'{prefix}__design__die__area']:,.0f} um2"))
            rows.append(("core area", f"{report[f'{prefix}__design__core__area']:,.0f} um2"))
            rows.append(("cell and macro area", f"{report[f'{prefix}__design__instance__area']:,.0f} um2"))
            rows.append(("utilization", f"{100 * report[f'{prefix}__design__instance__utilization']:.1f}%"))
            power = report.get(f"{prefix}__power__total", report.get(f"{prefix}__power__total__corner:WC"))
            rows.append((f"total power at WC ({stem})", f"{1000 * power:.1f} mW"))
            break
        except (OSError, KeyError, ValueError, TypeError):
            continue
    else:
        missing.append("cell and area figures")

    # Read the slack of each corner, routed if the flow finished, else on global route wires
    slack_file = reports / "signoff.txt" if finished else reports / "grt_slack.txt"
    try:
        figures = read_pairs(slack_file)
        for corner in ("WC", "BC"):
            for check in ("setup", "hold"):
                value = float(figures[f"{check}_ws_{corner}"])
                rows.append((f"worst {check} slack {corner} ({slack_file.stem})", f"{value:+.1f} ps"))
        if finished:
            rows.append(("wiring faults", figures["wiring_faults"]))
    except (OSError, KeyError, ValueError) as error:
        missing.append(f"slack figures ({error})")

    # Read the router's violations, and split them by kind and by whether they
    # lie at a RAM macro
    try:
        route = json.loads((logs / "5_2_route.json").read_text())
        violations = int(route["detailedroute__route__drc_errors"])
        rows.append(("router violations", str(violations)))
        if violations:
            kinds, at_macros = router_violations(reports / "5_route_drc.rpt", macro_boxes(reports / "macros.txt"))
            rows.append(("router violations within 1 um of a RAM macro", str(sum(at_macros.values()))))
            for master, count in sorted(at_macros.items()):
                rows.append((f"router violations within 1 um of a {master}", str(count)))
            for kind, count in sorted(kinds.items(), key=lambda item: -item[1])[:8]:
                rows.append((f"router violations, {kind}", str(count)))
    except (OSError, KeyError, ValueError) as error:
        missing.append(f"router violations ({error})")

    for name, value in rows:
        print(f"pnr: {name}: {value}")
    for what in missing:
        print(f"pnr: FAIL no {what}")
    sys.exit(1 if missing or not finished else 0)


if __name__ == "__main__":
    main()
