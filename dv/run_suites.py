#!/usr/bin/env python3
# Test suite runner

import re
import subprocess
import sys
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
KNOWN_FILE = ROOT / "dv" / "known_issues.txt"
RESULT = re.compile(r"^(PASS|FAIL) (\S+?)(:.*)?$")


def load_known():
    known = {}
    for line in KNOWN_FILE.read_text().splitlines():
        line = line.strip()
        if not line or line.startswith("#"):
            continue
        name, _, reason = line.partition(" ")
        known[name] = reason.strip()
    return known


def run_suite(target, results):
    # Stream the suite and collect its result lines
    print(f"== suite {target}", flush=True)
    start = time.time()
    proc = subprocess.Popen(["make", "--no-print-directory", target], cwd=ROOT,
                            stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True)
    count = 0
    for line in proc.stdout:
        sys.stdout.write(f"[{target}] {line}")
        sys.stdout.flush()
        match = RESULT.match(line.strip())
        if match:
            results.append((target, match.group(1), match.group(2), (match.group(3) or "")[1:].strip()))
            count += 1
    proc.wait()
    elapsed = time.time() - start
    print(f"== suite {target}: exit {proc.returncode}, {count} results, {elapsed:.0f} s", flush=True)
    if proc.returncode != 0:
        results.append((target, "FAIL", f"{target}.suite", f"suite exited with {proc.returncode}"))
    elif count == 0:
        results.append((target, "FAIL", f"{target}.suite", "suite reported no test"))


def main():
    targets = sys.argv[1:]
    if not targets:
        print("no suites given")
        return 2
    known = load_known()
    results = []
    for target in targets:
        run_suite(target, results)

    passed = [r for r in results if r[1] == "PASS"]
    failed = [r for r in results if r[1] == "FAIL" and r[2] not in known]
    known_failed = [r for r in results if r[1] == "FAIL" and r[2] in known]
    known_passed = [r for r in passed if r[2] in known]

    print()
    for suite, _, name, reason in failed:
        print(f"failed: {name} ({suite}): {reason}")
    for suite, _, name, reason in known_failed:
        print(f"known issue, still failing: {name} ({suite}): {known[name]}")
    for suite, _, name, _ in known_passed:
        print(f"known issue now passes, remove it from the list: {name} ({suite})")
    print(f"{len(known_failed)} listed known issues failed and do not fail the run")
    print(f"{len(passed)} passed, {len(failed)} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
