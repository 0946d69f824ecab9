#!/usr/bin/env python3
# Prove a mutant row equivalent with a SymbiYosys miter

import argparse
import os
import shutil
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent.parent))
from prove_row import ROOT, apply_fault, load_row, run_bounded  # noqa: E402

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

    row = load_row(args.id)
    if row is None:
        return fail(f"row {args.id} is not in the table")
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
    error = apply_fault(lines, row)
    if error:
        return fail(error)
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
    result = run_bounded(["sby", "-f", "-d", str(work / "run"), str(config)], work, args.timeout)
    if result is None:
        return fail(f"no result within {args.timeout} s")
    returncode, output = result
    (work / "sby.log").write_text(output)

    # Only a full proof passes: a failed or undecided step, or a crash, fails
    for line in [line for line in output.splitlines() if "summary:" in line or "DONE" in line][-6:]:
        print(f"  {line.split('] ', 1)[-1].strip()}")
    status_file = work / "run" / "status"
    status = status_file.read_text().split()[0] if status_file.exists() else "MISSING"
    if returncode != 0 or status != "PASS":
        return fail(f"row {row['id']} not proved equivalent (status {status}, sby exit code {returncode}, "
                    f"log {work / 'sby.log'})")
    print(f"PASS sby: row {row['id']} proved equivalent", flush=True)
    return 0


if __name__ == "__main__":
    sys.exit(main())
