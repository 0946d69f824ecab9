#!/usr/bin/env python3
# Unit testbench run against the known issues

import argparse
import subprocess
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))
from run_suites import KNOWN_FILE, RESULT, ROOT, load_known  # noqa: E402


def main():
    parser = argparse.ArgumentParser(
        description="Runs a testbench that prints PASS and FAIL lines and exits 1 on a failure, "
                    "and fails only when a failed test is not a listed known issue.")
    parser.add_argument("command", nargs=argparse.REMAINDER, help="the testbench and its arguments, after --")
    args = parser.parse_args()
    command = args.command[1:] if args.command[:1] == ["--"] else args.command
    if not command:
        parser.error("no testbench command given")

    # Pass every line on as it comes, and keep the results
    known = load_known()
    passed = []
    failed = []
    proc = subprocess.Popen(command, stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True)
    for line in proc.stdout:
        sys.stdout.write(line)
        sys.stdout.flush()
        match = RESULT.match(line.strip())
        if match:
            (passed if match.group(1) == "PASS" else failed).append(match.group(2))
    code = proc.wait()

    # A crash, an exit that the results do not explain, or no result at all fails the run
    label = Path(command[0]).name
    if not passed and not failed:
        print(f"{label}: no test result, exit {code}")
        return 1
    if code not in (0, 1) or (code == 1) != bool(failed):
        print(f"{label}: exit {code} with {len(failed)} failed tests")
        return 1
    unlisted = [name for name in failed if name not in known]
    for name in failed:
        if name in known:
            print(f"{label}: {name} is a listed known issue: {known[name]}")
    if unlisted:
        print(f"{label}: {len(unlisted)} failed tests not listed in {KNOWN_FILE.relative_to(ROOT)}: {' '.join(unlisted)}")
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
