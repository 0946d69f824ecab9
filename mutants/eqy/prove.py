#!/usr/bin/env python3
# Prove a mutant row equivalent with eqy

import argparse
import csv
import os
import shutil
import signal
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent.parent
TABLE = ROOT / "mutants" / "table.csv"
TEMPLATES = ROOT / "mutants" / "eqy"
PROVED = "Successfully proved designs equivalent"


def descendants(root):
    children = {}
    for entry in Path("/proc").iterdir():
        if entry.name.isdigit():
            try:
                fields = (entry / "stat").read_text().rsplit(")", 1)[1].split()
            except OSError:
                continue
            children.setdefault(int(fields[1]), []).append(int(entry.name))
    found = []
    pending = [root]
    while pending:
        for child in children.get(pending.pop(), []):
            found.append(child)
            pending.append(child)
    return found


def fail(message):
    print(f"FAIL eqy: {message}", flush=True)
    return 1


def main():
    parser = argparse.ArgumentParser(description="Proves a mutant row equivalent to the design with eqy.")
    parser.add_argument("id", help="row id in the mutant table")
    parser.add_argument("--build", default=os.environ.get("BUILD_DIR", "build"),
                        help="build folder that holds the gold and gate copies")
    parser.add_argument("--timeout", type=int, default=1200, help="wall-clock limit of the proof in seconds")
    parser.add_argument("--jobs", type=int, default=2, help="partitions proved at once")
    args = parser.parse_args()

    with TABLE.open() as handle:
        rows = [row for row in csv.DictReader(handle) if row["id"] == args.id]
    if len(rows) != 1:
        return fail(f"row {args.id} is not in the table")
    row = rows[0]
    module = Path(row["file"]).stem
    template = TEMPLATES / f"{module}.eqy.in"
    if not template.exists():
        return fail(f"no eqy template for {module}")

    # Copy the RTL twice, and apply the row's fault to the gate copy only
    work = (ROOT / args.build / "eqy" / f"m{row['id']}").resolve()
    if work.exists():
        shutil.rmtree(work)
    for side in ("gold", "gate"):
        shutil.copytree(ROOT / "rtl", work / side / "rtl")
    target = work / "gate" / row["file"]
    lines = target.read_text().split("\n")
    number = int(row["line"])
    if number > len(lines) or lines[number - 1] != row["old"]:
        return fail(f"line {number} of {row['file']} no longer reads as the row's old text")
    lines[number - 1] = row["new"]
    target.write_text("\n".join(lines))

    # Write the configuration from the module's template
    config = work / f"{module}.eqy"
    text = template.read_text().replace("@GOLD@", str(work / "gold")).replace("@GATE@", str(work / "gate"))
    config.write_text(text)

    print(f"eqy: proving row {row['id']} ({row['file']}:{row['line']}, {row['operator']}) against {module}",
          flush=True)
    try:
        proc = subprocess.Popen(["eqy", "-f", "-j", str(args.jobs), "-d", str(work / "run"), str(config)], cwd=work,
                                stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True)
    except FileNotFoundError:
        return fail("eqy is not installed")
    try:
        output, _ = proc.communicate(timeout=args.timeout)
    except subprocess.TimeoutExpired:
        # eqy starts its solvers in sessions of their own, so end every descendant by id
        for pid in [proc.pid] + descendants(proc.pid):
            try:
                os.kill(pid, signal.SIGKILL)
            except ProcessLookupError:
                pass
        proc.communicate()
        return fail(f"no result within {args.timeout} s")
    (work / "eqy.log").write_text(output)

    # Only a full proof passes: a failed or undecided partition, or a crash, fails
    keys = ("designs equivalent", "Failed", "unknown", "DONE")
    for line in [line for line in output.splitlines() if any(key in line for key in keys)][-6:]:
        print(f"  {line.split('] ', 1)[-1].strip()}")
    if proc.returncode != 0 or PROVED not in output:
        return fail(f"row {row['id']} not proved equivalent (eqy exit code {proc.returncode}, log {work / 'eqy.log'})")
    print(f"PASS eqy: row {row['id']} proved equivalent", flush=True)
    return 0


if __name__ == "__main__":
    sys.exit(main())
