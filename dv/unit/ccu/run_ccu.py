#!/usr/bin/env python3
"""CRC unit test runner"""

import argparse
import concurrent.futures
import os
import re
import subprocess
import sys
import time
from pathlib import Path

TIMEOUT_SECONDS = 1800
VERDICT = re.compile(r"^(PASS|FAIL) (\S+?)(:.*)?$")


def run_one(sim, tests, logs, name, suffix):
    """Runs one test in a simulation of its own; returns (name, passed, reason, seconds, output)"""
    start = time.time()
    command = [str(sim), str(tests), name]
    try:
        result = subprocess.run(command, capture_output=True, text=True, timeout=TIMEOUT_SECONDS)
        output, code = result.stdout + result.stderr, result.returncode
    except subprocess.TimeoutExpired as error:
        output = error.stdout.decode(errors="replace") if isinstance(error.stdout, bytes) else (error.stdout or "")
        code = None
    seconds = time.time() - start
    (logs / f"{name}{suffix}.log").write_text(" ".join(command) + "\n" + output)

    # Take the simulation's own verdict for this test, and fail a run that gave none
    verdicts = [VERDICT.match(line.strip()) for line in output.splitlines()]
    verdicts = [match for match in verdicts if match and match.group(2) == name]
    if code is None:
        return name, False, f"wall-clock time-out after {TIMEOUT_SECONDS} s", seconds, output
    if len(verdicts) != 1:
        tail = output.strip().splitlines()[-1] if output.strip() else "no output"
        return name, False, f"simulation ended with code {code} and {len(verdicts)} results ({tail})", seconds, output
    verdict = verdicts[0]
    if verdict.group(1) == "PASS" and code == 0:
        return name, True, "", seconds, output
    if verdict.group(1) == "PASS":
        return name, False, f"simulation ended with code {code} after its PASS", seconds, output
    return name, False, (verdict.group(3) or ": failed")[1:].strip(), seconds, output


def main():
    parser = argparse.ArgumentParser(description="Runs the CRC unit tests side by side, one simulation each.")
    parser.add_argument("--sim", required=True)
    parser.add_argument("--tests", required=True, help="folder of the generated tests and their tests.lst")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 1)
    parser.add_argument("--suffix", default="", help="added to every test name in the results, for a second build")
    parser.add_argument("names", nargs="*", help="run only these tests")
    args = parser.parse_args()

    sim = Path(args.sim).resolve()
    tests = Path(args.tests).resolve()
    if not sim.exists():
        print(f"test-ccu: simulation {sim} is missing")
        return 2
    listed = (tests / "tests.lst").read_text().split()
    unknown = [name for name in args.names if name not in listed]
    if unknown:
        print(f"test-ccu: no such test: {' '.join(unknown)}")
        return 2
    names = args.names or listed
    logs = tests.parent / "logs"
    logs.mkdir(parents=True, exist_ok=True)
    jobs = max(1, args.jobs)
    print(f"test-ccu: {len(names)} tests on {jobs} jobs, logs in {logs}", flush=True)

    # The sweeps come first in the list and take longest
    start = time.time()
    cpu_start = os.times()
    failures = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=jobs) as pool:
        futures = [pool.submit(run_one, sim, tests, logs, name, args.suffix) for name in names]
        for done, future in enumerate(concurrent.futures.as_completed(futures), start=1):
            name, passed, reason, seconds, output = future.result()
            name += args.suffix
            for line in output.splitlines():
                if line.startswith("  "):
                    print(f"test-ccu: {name}:{line[1:]}", flush=True)
            if passed:
                print(f"PASS {name}", flush=True)
            else:
                failures += 1
                print(f"FAIL {name}: {reason}", flush=True)
            print(f"test-ccu: {done} of {len(names)} done, {name} took {seconds:.1f} s", flush=True)

    cpu = os.times()
    cpu_seconds = cpu.children_user + cpu.children_system - cpu_start.children_user - cpu_start.children_system
    print(f"test-ccu: {len(names) - failures} passed, {failures} failed in {time.time() - start:.0f} s, "
          f"{cpu_seconds:.0f} s of simulation CPU time", flush=True)
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
