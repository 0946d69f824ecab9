#!/usr/bin/env python3
# Test suite runner

import argparse
import os
import resource
import re
import subprocess
import sys
import threading
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
KNOWN_FILE = ROOT / "dv" / "known_issues.txt"
RESULT = re.compile(r"^(PASS|FAIL) (\S+?)(:.*?)?(?: \((\d+\.\d) s\))?$")

# Make variables that set how many simulations a suite runs at once. A suite
# not named here runs one simulation at a time.
SUITE_JOBS = {
    "test-top": "TB_JOBS",
    "test-top-lookaside": "TB_JOBS",
    "test-crc": "CRC_JOBS",
    "test-pi": "PI_JOBS",
    "test-parse": "PARSE_JOBS",
    "test-fwd": "FWD_JOBS",
    "test-ccu": "CCU_JOBS",
}

# Processor minutes of each suite in a full run on eight cores, rounded; the
# suites start in this order, longest first, and an unnamed suite starts last
SUITE_MINUTES = {
    "test-top-lookaside": 60,
    "test-top": 50,
    "test-fwd": 20,
    "test-crc": 15,
    "test-parse": 10,
    "test-ccu": 6,
    "test-pi": 2,
    "test-ldm": 2,
    "test-job": 2,
    "test-pkt": 1,
    "test-dma": 1,
    "test-model": 1,
}

# Seconds that a started suite gets to start its simulations before the slots are counted again
RAMP_SECONDS = 30

# Recipe lines of the build that run at least this long print their times
TIMED_SECONDS = 5.0

print_lock = threading.Lock()


def load_known():
    known = {}
    for line in KNOWN_FILE.read_text().splitlines():
        line = line.strip()
        if not line or line.startswith("#"):
            continue
        name, _, reason = line.partition(" ")
        known[name] = reason.strip()
    return known


def say(text):
    with print_lock:
        sys.stdout.write(text)
        sys.stdout.flush()


def runnable_below(pids):
    """Counts the running or runnable processes below the given processes, from /proc"""
    children = {}
    state = {}
    for entry in os.listdir("/proc"):
        if not entry.isdigit():
            continue
        try:
            fields = Path("/proc", entry, "stat").read_text().rsplit(")", 1)[1].split()
        except (OSError, IndexError):
            continue
        state[int(entry)] = fields[0]
        children.setdefault(int(fields[1]), []).append(int(entry))
    count = 0
    stack = list(pids)
    while stack:
        for child in children.get(stack.pop(), []):
            count += state[child] == "R"
            stack.append(child)
    return count


def recipe_name(command):
    """A short name for a recipe line: its log file, object folder or first words"""
    for pattern in (r">\s*(\S+\.log)", r"--?Mdir\s+(\S+)", r"-o\s+(\S+)"):
        match = re.search(pattern, command)
        if match:
            return match.group(1)
    return " ".join(command.split()[:3])[:80]


def timed_shell(command):
    """Runs one recipe line in bash, as make's shell, and prints its wall and processor time"""
    # Keep the makes that a recipe starts, such as Verilator's compile, on their own shell
    environment = dict(os.environ)
    environment["MAKEFLAGS"] = re.sub(r" ?(SHELL|\.SHELLFLAGS)=\S+", "", environment.get("MAKEFLAGS", ""))
    start = time.time()
    code = subprocess.run(["/bin/bash", "-c", command], env=environment).returncode
    wall = time.time() - start
    if wall >= TIMED_SECONDS:
        usage = resource.getrusage(resource.RUSAGE_CHILDREN)
        sys.stderr.write(f"build time: {recipe_name(command)}: {wall:.0f} s wall, "
                         f"{usage.ru_utime + usage.ru_stime:.0f} s processor\n")
    return code


def build(target, jobs):
    """Builds every suite's programs first, so that suites that share one do not build it together"""
    # One make runs every build, and their compile jobs share its job slots.
    # Every recipe line runs through this script, which times it.
    say(f"== build {target}: {jobs} job slots shared by every build\n")
    start = time.time()
    command = ["make", "--no-print-directory", f"-j{jobs}", target,
               f"SHELL={Path(__file__).resolve()}", ".SHELLFLAGS=--timed-shell"]
    proc = subprocess.Popen(command, cwd=ROOT, stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True)
    for line in proc.stdout:
        say(f"[build] {line}")
    proc.wait()
    say(f"== build {target}: exit {proc.returncode}, {time.time() - start:.0f} s\n")
    return proc.returncode == 0


def run_suite(target, jobs, results, record, running):
    # Stream the suite and collect its result lines
    variables = [f"{SUITE_JOBS[target]}={jobs}"] if target in SUITE_JOBS else []
    say(f"== suite {target} {' '.join(variables)}\n")
    start = time.time()
    proc = subprocess.Popen(["make", "--no-print-directory", target] + variables, cwd=ROOT,
                            stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True)
    running[target] = proc.pid
    found = []
    for line in proc.stdout:
        say(f"[{target} {time.time() - start:.0f} s] {line}")
        match = RESULT.match(line.strip())
        if match:
            found.append((target, match.group(1), match.group(2), (match.group(3) or "")[1:].strip()))
    proc.wait()
    running.pop(target, None)
    elapsed = time.time() - start
    say(f"== suite {target}: exit {proc.returncode}, {len(found)} results, {elapsed:.0f} s\n")
    if proc.returncode != 0:
        found.append((target, "FAIL", f"{target}.suite", f"suite exited with {proc.returncode}"))
    elif not found:
        found.append((target, "FAIL", f"{target}.suite", "suite reported no test"))
    with print_lock:
        results.extend(found)
        if record:
            with open(record, "a") as handle:
                handle.write(f"{target} exit {proc.returncode}, {len(found)} results, {elapsed:.0f} s\n")
    return elapsed


def run_pooled(order, jobs, results, record):
    """Starts the next suite whenever fewer simulations run than there are slots"""
    running = {}
    threads = []
    while order:
        busy = runnable_below(list(running.values()))
        if busy >= jobs:
            time.sleep(2)
            continue
        target = order.pop(0)
        say(f"== pool: {busy} of {jobs} slots busy, starting {target}\n")
        thread = threading.Thread(target=run_suite, args=(target, jobs, results, record, running))
        thread.start()
        threads.append(thread)

        # Give the suite time to start its simulations before counting again
        deadline = time.time() + RAMP_SECONDS
        while time.time() < deadline and thread.is_alive():
            time.sleep(1)
    for thread in threads:
        thread.join()


def main():
    if len(sys.argv) == 3 and sys.argv[1] == "--timed-shell":
        return timed_shell(sys.argv[2])
    parser = argparse.ArgumentParser(description="Runs test suites side by side and sums their results.")
    parser.add_argument("suites", nargs="+")
    parser.add_argument("--jobs", type=int, default=len(os.sched_getaffinity(0)), help="simulation slots to fill")
    parser.add_argument("--build", help="make target that builds every suite's programs first")
    parser.add_argument("--record", help="file that gets one line per finished suite")
    parser.add_argument("--serial", action="store_true", help="run the suites one after the other")
    args = parser.parse_args()

    known = load_known()
    results = []
    start = time.time()
    serial = args.serial
    if args.build and not build(args.build, args.jobs):
        # Let every suite report its own build failure, one at a time
        results.append(("build", "FAIL", "test-build", "the build of the suites failed"))
        serial = True

    # Start the longest suites first
    order = sorted(args.suites, key=lambda name: -SUITE_MINUTES.get(name, 0))
    if serial:
        for target in order:
            run_suite(target, args.jobs, results, args.record, {})
    else:
        run_pooled(order, args.jobs, results, args.record)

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
    print(f"{len(passed)} passed, {len(failed)} failed in {time.time() - start:.0f} s")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
