#!/usr/bin/env python3
"""Planted faults of the formal proofs"""

import argparse
import csv
import shutil
import subprocess
import sys
import tempfile
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
TABLE = ROOT / "formal" / "faults.csv"
COPIED = ("rtl", "formal")


def read_rows(only):
    lines = [line for line in TABLE.read_text().splitlines() if line and not line.startswith("#")]
    rows = list(csv.DictReader(lines))
    if only:
        wanted = set(only.split())
        rows = [row for row in rows if row["id"] in wanted]
        missing = wanted - {row["id"] for row in rows}
        if missing:
            sys.exit(f"formal faults: unknown ids {' '.join(sorted(missing))}")
    return rows


def plant(tree, row):
    path = tree / row["file"]
    text = path.read_text()
    found = text.count(row["old"])
    if found != 1:
        raise ValueError(f"old text found {found} times in {row['file']}")
    path.write_text(text.replace(row["old"], row["new"]))


# A fault counts as caught only when its proof reports a counterexample on the faulty copy
def run_row(row, timeout):
    with tempfile.TemporaryDirectory(prefix=f"ukv_fault_{row['id']}_") as work:
        tree = Path(work)
        for name in COPIED:
            shutil.copytree(ROOT / name, tree / name)
        plant(tree, row)
        command = ["sby", "-f", "-d", "run", row["proof"], row["task"]]
        try:
            result = subprocess.run(command, cwd=tree, capture_output=True, text=True,
                                    timeout=timeout)
        except subprocess.TimeoutExpired:
            return "timeout"
        status = (tree / "run" / "status").read_text().split() if (tree / "run" / "status").exists() else []
        if result.returncode == 2 and status[:1] == ["FAIL"]:
            return "caught"
        if status[:1] == ["PASS"]:
            return "missed"
        return f"error (rc {result.returncode}, status {' '.join(status) or 'none'})"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--only", default="", help="space-separated fault ids")
    parser.add_argument("--timeout", type=int, default=900, help="seconds per proof")
    args = parser.parse_args()

    rows = read_rows(args.only)
    caught = 0
    failed = 0
    for row in rows:
        start = time.monotonic()
        print(f"formal fault {row['id']}: {row['guards']} ({row['proof']} {row['task']})", flush=True)
        try:
            outcome = run_row(row, args.timeout)
        except ValueError as error:
            outcome = f"error ({error})"
        seconds = time.monotonic() - start
        print(f"formal fault {row['id']}: {outcome} in {seconds:.0f} s", flush=True)
        if outcome == "caught":
            caught += 1
        else:
            failed += 1
    print(f"{caught} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
