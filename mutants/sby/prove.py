#!/usr/bin/env python3
# Prove a mutant row equivalent with a SymbiYosys miter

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
TEMPLATES = ROOT / "mutants" / "sby"


def fail(message):
    print(f"FAIL sby: {message}", flush=True)
    return 1


def main():
    parser = argparse.ArgumentParser(description="Proves a mutant row equivalent to the design with a SymbiYosys miter.")
    parser.add_argument("id", help="row id in the mutant table")
    parser.add_argument("--build", default=os.environ.get("BUILD_DIR", "build"),
                        help="build folder that holds the mutant copy and the proof")
    parser.add_argument("--timeout", type=int, default=1800, help="wall-clock limit of the proof in seconds")
    args = parser.parse_args()

    with TABLE.open() as handle:
        rows = [row for row in csv.DictReader(handle) if row["id"] == args.id]
    if len(rows) != 1:
        return fail(f"row {args.id} is not in the table")
    row = rows[0]
    module = Path(row["file"]).stem
    template = TEMPLATES / f"{module}.sby.in"
    miter = TEMPLATES / f"{module}_miter.sv"
    for path in (template, miter):
        if not path.exists():
            return fail(f"no {path.name} for {module}")
    if shutil.which("sby") is None:
        return fail("sby is not installed")

    # Copy the row's file, apply the fault, and give the copy a module name of its own
    work = (ROOT / args.build / "sby" / f"m{row['id']}").resolve()
    if work.exists():
        shutil.rmtree(work)
    work.mkdir(parents=True)
    lines = (ROOT / row["file"]).read_text().split("\n")
    number = int(row["line"])
    if number > len(lines) or lines[number - 1] != row["old"]:
        return fail(f"line {number} of {row['file']} no longer reads as the row's old text")
    lines[number - 1] = row["new"]
    header = f"module {module}"
    heads = [index for index, line in enumerate(lines) if line.rstrip() == header]
    if len(heads) != 1:
        return fail(f"{row['file']} does not declare {module} on a line of its own")
    lines[heads[0]] = f"module {module}_mutant"
    mutant = work / f"{module}_mutant.sv"
    mutant.write_text("\n".join(lines))

    # Write the configuration from the module's template
    config = work / f"{module}.sby"
    text = template.read_text().replace("@RTL@", str(ROOT / "rtl")).replace("@MUTANT@", str(mutant))
    config.write_text(text.replace("@MITER@", str(miter)))

    print(f"sby: proving row {row['id']} ({row['file']}:{row['line']}, {row['operator']}) against {module}",
          flush=True)
    proc = subprocess.Popen(["sby", "-f", "-d", str(work / "run"), str(config)], cwd=work,
                            stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True, start_new_session=True)
    try:
        output, _ = proc.communicate(timeout=args.timeout)
    except subprocess.TimeoutExpired:
        # The solvers run in sessions of their own, so end the proof's session and then theirs
        os.killpg(proc.pid, signal.SIGKILL)
        for entry in Path("/proc").iterdir():
            if entry.name.isdigit():
                try:
                    if Path(f"/proc/{entry.name}/cwd").resolve().is_relative_to(work):
                        os.kill(int(entry.name), signal.SIGKILL)
                except (OSError, ValueError):
                    pass
        proc.communicate()
        return fail(f"no result within {args.timeout} s")
    (work / "sby.log").write_text(output)

    # Only a full proof passes: a failed or undecided step, or a crash, fails
    for line in [line for line in output.splitlines() if "summary:" in line or "DONE" in line][-6:]:
        print(f"  {line.split('] ', 1)[-1].strip()}")
    status_file = work / "run" / "status"
    status = status_file.read_text().split()[0] if status_file.exists() else "MISSING"
    if proc.returncode != 0 or status != "PASS":
        return fail(f"row {row['id']} not proved equivalent (status {status}, sby exit code {proc.returncode}, "
                    f"log {work / 'sby.log'})")
    print(f"PASS sby: row {row['id']} proved equivalent", flush=True)
    return 0


if __name__ == "__main__":
    sys.exit(main())
