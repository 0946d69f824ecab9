#!/usr/bin/env python3
# Prove a mutant row equivalent with eqy

import argparse
import os
import shutil
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent.parent))
from prove_row import ROOT, apply_fault, load_row, run_bounded  # noqa: E402

TEMPLATES = ROOT / "mutants" / "eqy"
PROVED = "Successfully proved designs equivalent"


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

    row = load_row(args.id)
    if row is None:
        return fail(f"row {args.id} is not in the table")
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
    error = apply_fault(lines, row)
    if error:
        return fail(error)
    target.write_text("\n".join(lines))

    # Write the configuration from the module's template
    config = work / f"{module}.eqy"
    text = template.read_text().replace("@GOLD@", str(work / "gold")).replace("@GATE@", str(work / "gate"))
    config.write_text(text)

    print(f"eqy: proving row {row['id']} ({row['file']}:{row['line']}, {row['operator']}) against {module}",
          flush=True)
    if shutil.which("eqy") is None:
        return fail("eqy is not installed")
    result = run_bounded(["eqy", "-f", "-j", str(args.jobs), "-d", str(work / "run"), str(config)], work, args.timeout)
    if result is None:
        return fail(f"no result within {args.timeout} s")
    returncode, output = result
    (work / "eqy.log").write_text(output)

    # Only a full proof passes: a failed or undecided partition, or a crash, fails
    keys = ("designs equivalent", "Failed", "unknown", "DONE")
    for line in [line for line in output.splitlines() if any(key in line for key in keys)][-6:]:
        print(f"  {line.split('] ', 1)[-1].strip()}")
    if returncode != 0 or PROVED not in output:
        return fail(f"row {row['id']} not proved equivalent (eqy exit code {returncode}, log {work / 'eqy.log'})")
    print(f"PASS eqy: row {row['id']} proved equivalent", flush=True)
    return 0


if __name__ == "__main__":
    sys.exit(main())
