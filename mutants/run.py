#!/usr/bin/env python3
# Run each mutant on a copy of the tree against its test

import argparse
import csv
import shutil
import subprocess
import sys
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
TABLE = ROOT / "mutants" / "table.csv"
ENABLED = ROOT / "mutants" / "ci_units.txt"
WAIVED = ROOT / "mutants" / "waived.txt"
COPY = ["Makefile", "rtl", "dv", "tools", "lint", "include", "formal", "model", "syn"]


def listed(path):
    if not path.exists():
        return {}
    entries = {}
    for line in path.read_text().splitlines():
        line = line.strip()
        if line and not line.startswith("#"):
            key, _, reason = line.partition(" ")
            entries[key] = reason
    return entries


def run_one(row, timeout):
    work = ROOT / "build" / "mutants" / f"m{row['id']}"
    if work.exists():
        shutil.rmtree(work)
    work.mkdir(parents=True)
    for name in COPY:
        source = ROOT / name
        if source.is_dir():
            shutil.copytree(source, work / name, ignore=shutil.ignore_patterns("build"))
        elif source.exists():
            shutil.copy2(source, work / name)

    # Apply the one-line fault to the copy
    target = work / row["file"]
    lines = target.read_text().split("\n")
    number = int(row["line"])
    if number > len(lines) or lines[number - 1] != row["old"]:
        return row, "line-gone", ""
    lines[number - 1] = row["new"]
    target.write_text("\n".join(lines))

    try:
        proc = subprocess.run(["make", "--no-print-directory", "JOBS=4", row["test"]], cwd=work, capture_output=True,
                              text=True, timeout=timeout)
    except subprocess.TimeoutExpired:
        return row, "timeout", ""
    output = proc.stdout + proc.stderr
    failures = [line for line in output.splitlines() if line.startswith("FAIL ")]
    passes = [line for line in output.splitlines() if line.startswith("PASS ")]
    if failures:
        return row, "killed", failures[0]
    if proc.returncode != 0:
        # A suite that stops without a failing test could not run, which is no kill
        return row, "build-error", output.strip().splitlines()[-1] if output.strip() else ""
    if not passes:
        return row, "no-result", ""
    return row, "survived", ""


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--jobs", type=int, default=4)
    parser.add_argument("--timeout", type=int, default=1200)
    parser.add_argument("--all", action="store_true", help="run every row, not only units in CI")
    parser.add_argument("--units", default="", help="comma-separated units to run instead of the CI list")
    args = parser.parse_args()

    enabled = listed(ENABLED)
    waived = listed(WAIVED)
    with TABLE.open() as handle:
        rows = list(csv.DictReader(handle))
    if args.units:
        enabled = dict.fromkeys(args.units.split(","), "")
    rows = [row for row in rows if args.all or row["unit"] in enabled]
    print(f"mutants: {len(rows)} rows to run (these are deliberate test bugs, applied to copies)")

    bad = 0
    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        for row, outcome, detail in pool.map(lambda r: run_one(r, args.timeout), rows):
            label = f"mutant{row['id']}"
            print(f"mutant {row['id']} {row['unit']} {row['file']}:{row['line']} {row['operator']}: {outcome} {detail}",
                  flush=True)
            if outcome == "killed":
                print(f"PASS {label}")
            elif outcome == "survived" and label in waived:
                print(f"PASS {label}: waived, {waived[label]}")
            else:
                print(f"FAIL {label}: {outcome}")
                bad += 1
    return 1 if bad else 0


if __name__ == "__main__":
    sys.exit(main())
