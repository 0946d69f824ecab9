#!/usr/bin/env python3
# Run each mutant on a copy of the tree against its test

import argparse
import csv
import os
import re
import shlex
import shutil
import signal
import subprocess
import sys
import threading
import time
from concurrent.futures import ThreadPoolExecutor, as_completed
from pathlib import Path

from draw import write_table

ROOT = Path(__file__).resolve().parent.parent
TABLE = ROOT / "mutants" / "table.csv"
ENABLED = ROOT / "mutants" / "ci_units.txt"
WAIVED = ROOT / "mutants" / "waived.txt"
PENDING = ROOT / "mutants" / "pending.txt"
KNOWN = ROOT / "dv" / "known_issues.txt"
TOP_LIST = ROOT / "dv" / "tests" / "test_list.txt"
COPY = ["Makefile", "rtl", "dv", "tools", "lint", "include", "formal", "model", "syn", "mutants"]
LOGS = ROOT / "build" / "mutants" / "logs"
TOP_PREFIX = "test-top:"
# Rows proved rather than run: the prover script and the line that it prints on a proof
PROOFS = {"proof-eqy": ("eqy", "mutants/eqy/prove.py"), "proof-sby": ("sby", "mutants/sby/prove.py")}

# Make variables that pick the tests of a unit testbench, for rows written TARGET:NAME,NAME. A
# job DMA row runs its tests on both builds of its testbench, and a data memory row runs one
# group of tests on one build of its testbench (build.mk).
UNIT_TESTS = {"test-ccu": ["CCU_TESTS"], "test-dma": ["DMA_TESTS"], "test-pkt": ["PKT_TESTS"],
              "test-job": ["JOB_TESTS", "JOB_MACRO_TESTS"]}
UNIT_MUTANT_TARGETS = {"test-ldm": "mutant-ldm"}

# Failing top-level tests of each surveyed row, quickest first
SURVEYS = {}

# Rough seconds of a row of each kind on two cores, from the build times of its simulations.
# The rows start longest first, so that the last rows to finish are short ones.
ROW_SECONDS = {"test-ldm": 450, "test-job": 250, "mutant-ldm": 150, "test-dma": 110, "test-top": 90, "test-pkt": 90,
               "test-ccu": 60, "test-ram": 60, "proof-eqy": 40, "proof-sby": 450}

# Top-level results that say the check could not run, which is no kill
NOT_RUN = ("wall-clock time-out", "could not build the program", "testbench ended with code", "testbench error:")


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


def top_tests(row):
    """Names of the row's top-level tests, or None when the row names a make target"""
    test = row["test"]
    if test.startswith(TOP_PREFIX):
        return [name for name in test[len(TOP_PREFIX):].split(",") if name]
    return None


def row_kind(row):
    """The make target that a row runs"""
    target, _, names = row["test"].partition(":")
    return UNIT_MUTANT_TARGETS[target] if target in UNIT_MUTANT_TARGETS and names else target


def command_for(row, args, survey):
    # Every suite builds with the mutant options; a top-level row runs only its own tests. The
    # row's make gets its own -j, because an outer make's -j1 reaches it through MAKEFLAGS
    # and would leave its builds at one compile job.
    make = ["make", "--no-print-directory", f"-j{args.build_jobs}", "-f", "Makefile", "-f", "mutants/build.mk",
            f"JOBS={args.build_jobs}",
            f"TB_BUILD_JOBS={args.build_jobs}", f"TB_JOBS={args.test_jobs}"]
    tests = top_tests(row)
    target, _, names = row["test"].partition(":")
    if target in UNIT_TESTS and names:
        # A named CRC unit test needs no stimulus of the every-length sweep
        sweep = ["CCU_SWEEP=0"] if target == "test-ccu" else []
        return make + [f"{variable}={' '.join(names.split(','))}" for variable in UNIT_TESTS[target]] + sweep + [target]
    if target in UNIT_MUTANT_TARGETS and names:
        return make + [f"MUTANT_TESTS={' '.join(names.split(','))}", UNIT_MUTANT_TARGETS[target]]
    if tests is None and row["test"] != "test-top":
        return make + [row["test"]]
    names = args.survey_tests if survey else ([] if tests is None else tests)
    return make + [f"MUTANT_TESTS={' '.join(names)}", "mutant-top"]


def copy_tree(work):
    if work.exists():
        shutil.rmtree(work)
    work.mkdir(parents=True)
    for name in COPY:
        source = ROOT / name
        if source.is_dir():
            shutil.copytree(source, work / name, ignore=shutil.ignore_patterns("build", "__pycache__"))
        elif source.exists():
            shutil.copy2(source, work / name)


def judge(output, returncode):
    """Returns (outcome, detail) from the suite's result lines"""
    failures = []
    not_run = []
    passes = 0
    for line in output.splitlines():
        if line.startswith("PASS "):
            passes += 1
        elif line.startswith("FAIL "):
            name, _, reason = line[len("FAIL "):].partition(": ")
            if reason.startswith(NOT_RUN):
                not_run.append(line)
            else:
                failures.append(line)
    if failures:
        names = sorted({line[len("FAIL "):].partition(": ")[0].rstrip(":") for line in failures})
        return "killed", f"by {' '.join(names)} ({failures[0].partition(': ')[2][:160]})"
    if not_run:
        return "not-run", not_run[0][:200]
    if returncode != 0:
        # A suite that stops without a failing test could not run, which is no kill
        tail = output.strip().splitlines()[-1] if output.strip() else "no output"
        return "build-error", tail[:200]
    if not passes:
        return "no-result", "the suite reported no test"
    return "survived", f"{passes} tests passed"


def top_list_names():
    return [line.split()[0] for line in TOP_LIST.read_text().splitlines() if line.split("#", 1)[0].strip()]


def kill_cycles(output, work):
    """(cycle, name) of each top-level test that failed, from its result line or else its log"""
    found = []
    for line in output.splitlines():
        if not line.startswith("FAIL top."):
            continue
        name, _, reason = line[len("FAIL top."):].partition(": ")
        if reason.startswith(NOT_RUN):
            continue
        cycles = re.findall(r"cycle (\d+)", reason)
        log = work / "build" / "tb" / "logs" / f"{name}.log"
        if not cycles and log.exists():
            cycles = re.findall(r"cycle (\d+)|(\d+) cycles", log.read_text())
            cycles = ["".join(pair) for pair in cycles]
        found.append((int(cycles[-1]) if cycles else None, name))
    # Tests that give no cycle go last, and tests that fail at the same cycle keep the order of the list
    order = {name: index for index, name in enumerate(top_list_names())}
    return sorted(found, key=lambda item: (item[0] is None, item[0] or 0, order.get(item[1], len(order))))


def run_proof(row, args):
    """Runs the row's equivalence proof, which passes only when the prover proves it whole"""
    start = time.time()
    prover, script = PROOFS[row["test"]]
    work = ROOT / "build" / "mutants" / f"m{row['id']}"
    command = shlex.split(args.wrap) + [sys.executable, str(ROOT / script), row["id"],
                                        "--build", str(work.relative_to(ROOT)), "--timeout", str(args.timeout)]
    print(f"mutant {row['id']}: proving equivalence with {prover}", flush=True)
    if work.exists():
        shutil.rmtree(work)
    work.mkdir(parents=True)
    try:
        proc = subprocess.run(command, cwd=ROOT, stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True,
                              timeout=args.timeout + 120)
    except subprocess.TimeoutExpired:
        return row, "timeout", f"wall-clock limit of {args.timeout} s", time.time() - start
    (work / "run.log").write_text(" ".join(command) + "\n" + proc.stdout)
    if proc.returncode == 0 and f"PASS {prover}: row {row['id']} proved equivalent" in proc.stdout:
        return row, "proved", f"equivalent by {prover}", time.time() - start
    failed = [line for line in proc.stdout.splitlines() if line.startswith("FAIL ")]
    detail = failed[-1] if failed else f"exit code {proc.returncode} without a result line"
    return row, "not-proved", detail[:200], time.time() - start


def stream(proc, lines, first_result):
    """Collects the row's output and the time of its first test result"""
    for line in proc.stdout:
        lines.append(line)
        if not first_result and line.startswith(("PASS ", "FAIL ")):
            first_result.append(time.time())


def finish(row, work, args, outcome):
    """Moves the row's log out of its copy and removes the copy of a killed row"""
    LOGS.mkdir(parents=True, exist_ok=True)
    log = work / "run.log"
    if log.exists():
        shutil.copy2(log, LOGS / f"m{row['id']}.log")
    if args.keep:
        return

    # A row that was not killed keeps its faulty copy and test logs for a look, without the objects
    if outcome in ("killed", "proved"):
        shutil.rmtree(work, ignore_errors=True)
        return
    for path in work.glob("build/**/*"):
        if path.is_file() and path.suffix in (".o", ".a", ".gch"):
            path.unlink()
    shutil.rmtree(work / "build" / "tb" / "obj", ignore_errors=True)


def run_one(row, args, survey):
    if row["test"] in PROOFS:
        result = run_proof(row, args)
        finish(row, ROOT / "build" / "mutants" / f"m{row['id']}", args, result[1])
        return result
    start = time.time()
    work = ROOT / "build" / "mutants" / f"m{row['id']}"
    copy_tree(work)
    copied = time.time() - start

    # Apply the one-line fault to the copy
    target = work / row["file"]
    lines = target.read_text().split("\n")
    number = int(row["line"])
    if number > len(lines) or lines[number - 1] != row["old"]:
        finish(row, work, args, "line-gone")
        return row, "line-gone", "", time.time() - start
    lines[number - 1] = row["new"]
    target.write_text("\n".join(lines))

    command = shlex.split(args.wrap) + command_for(row, args, survey)
    scope = f" ({len(args.survey_tests)} surveyed tests)" if survey and args.survey_tests else \
        " (every top-level test)" if survey else ""
    print(f"mutant {row['id']}: running {row['test']}{scope}", flush=True)
    # Run in a session of its own, so that a time-out ends the compilers and simulators too
    proc = subprocess.Popen(command, cwd=work, stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True,
                            start_new_session=True)
    collected = []
    first_result = []
    reader = threading.Thread(target=stream, args=(proc, collected, first_result))
    reader.start()
    try:
        proc.wait(timeout=args.timeout)
    except subprocess.TimeoutExpired:
        os.killpg(proc.pid, signal.SIGKILL)
        proc.wait()
        reader.join()
        (work / "run.log").write_text(" ".join(command) + "\n" + "".join(collected))
        finish(row, work, args, "timeout")
        return row, "timeout", f"wall-clock limit of {args.timeout} s", time.time() - start
    reader.join()
    output = "".join(collected)
    (work / "run.log").write_text(" ".join(command) + "\n" + output)
    if survey:
        # A listed test fails without the fault, so its failure kills nothing
        output = "\n".join(line for line in output.splitlines()
                           if not (line.startswith("FAIL ") and line[5:].partition(":")[0] in args.known))
    outcome, detail = judge(output, proc.returncode)
    if survey and (top_tests(row) is not None or row["test"] == "test-top"):
        ranked = kill_cycles(output, work) if outcome == "killed" else []
        quickest = ", ".join(f"{name} ({'cycle ' + str(cycle) if cycle is not None else 'no cycle'})"
                             for cycle, name in ranked[:6])
        print(f"mutant {row['id']} survey: {len(ranked)} top-level tests failed, quickest first: {quickest or 'none'}",
              flush=True)
        SURVEYS[row["id"]] = [name for cycle, name in ranked]
    build_log = work / "build" / "tb" / "build.log"
    if build_log.exists():
        walltime = [line for line in build_log.read_text().splitlines() if "Walltime" in line]
        if walltime:
            detail += f", build {walltime[-1].split('Walltime', 1)[1].split(';')[0].strip()}"

    # Time of the copy and of the build up to the first test result
    detail += f", copy {copied:.0f} s"
    if first_result:
        detail += f", first result at {first_result[0] - start:.0f} s"
    finish(row, work, args, outcome)
    return row, outcome, detail, time.time() - start


def main():
    parser = argparse.ArgumentParser(description="Runs the mutant rows, each on a copy of the tree.")
    parser.add_argument("--jobs", type=int, default=3, help="mutants built and run at once")
    parser.add_argument("--build-jobs", type=int, default=2, help="compile jobs of each mutant build")
    parser.add_argument("--test-jobs", type=int, default=2, help="top-level tests run at once in each mutant")
    parser.add_argument("--timeout", type=int, default=1800, help="wall-clock limit of one mutant in seconds")
    parser.add_argument("--all", action="store_true", help="run every row, not only units in CI")
    parser.add_argument("--units", default="", help="comma-separated units to run instead of the CI list")
    parser.add_argument("--ids", default="", help="comma-separated row ids to run instead")
    parser.add_argument("--survey", action="store_true",
                        help="run every top-level test on the top-level rows to find the tests that catch them")
    parser.add_argument("--survey-tests", default="",
                        help="comma-separated top-level tests that a survey runs instead of every test")
    parser.add_argument("--pick", type=int, default=0,
                        help="with --survey, name this many of the quickest failing tests in each killed row")
    parser.add_argument("--wrap", default="", help="command put in front of each mutant's make, such as a job slot")
    parser.add_argument("--keep", action="store_true", help="keep each mutant's simulation objects")
    args = parser.parse_args()

    # Every copy compiles through the cache of this tree, with paths taken relative to it
    os.environ.setdefault("CCACHE_DIR", str(ROOT / "build" / "ccache"))
    os.environ.setdefault("CCACHE_BASEDIR", str(ROOT))

    # Refuse a survey test that the top-level list does not hold, which would run nothing
    listed_tests = set(top_list_names())
    args.survey_tests = [name for name in args.survey_tests.split(",") if name]
    unknown = [name for name in args.survey_tests if name not in listed_tests]
    if unknown:
        print(f"FAIL mutants: survey tests {' '.join(unknown)} are not in {TOP_LIST.relative_to(ROOT)}")
        return 1

    enabled = listed(ENABLED)
    waived = listed(WAIVED)
    known = listed(KNOWN)
    args.known = known
    with TABLE.open() as handle:
        rows = list(csv.DictReader(handle))
    if args.units:
        enabled = dict.fromkeys(args.units.split(","), "")
    if args.ids:
        ids = set(args.ids.split(","))
        rows = [row for row in rows if row["id"] in ids]
    else:
        rows = [row for row in rows if args.all or row["unit"] in enabled]

        # Leave out drawn rows whose test is not chosen yet, and say so
        pending = listed(PENDING)
        for row in rows:
            label = f"mutant{row['id']}"
            if label in pending:
                print(f"SKIP {label}: not run, {pending[label]}", flush=True)
        rows = [row for row in rows if f"mutant{row['id']}" not in pending]
    print(f"mutants: {len(rows)} rows to run on {args.jobs} at once "
          f"(these are deliberate test bugs, applied to copies)", flush=True)

    # Refuse a row whose test fails without the fault
    bad = 0
    runnable = []
    for row in rows:
        stale = [name for name in (top_tests(row) or []) if f"top.{name}" in known]
        if stale:
            print(f"FAIL mutant{row['id']}: its test {' '.join(stale)} is a listed known issue, so it cannot judge")
            bad += 1
        else:
            runnable.append(row)

    # Start the longest rows first
    runnable.sort(key=lambda row: -ROW_SECONDS.get(row_kind(row), 0))

    start = time.time()
    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = [pool.submit(run_one, row, args, args.survey) for row in runnable]
        for future in as_completed(futures):
            row, outcome, detail, elapsed = future.result()
            label = f"mutant{row['id']}"
            print(f"mutant {row['id']} {row['unit']} {row['file']}:{row['line']} {row['operator']}: "
                  f"{outcome} {detail} [{elapsed:.0f} s]", flush=True)
            if outcome == "killed":
                print(f"PASS {label}", flush=True)
            elif outcome == "proved":
                print(f"PASS {label}: proved equivalent", flush=True)
            elif outcome == "survived" and label in waived:
                print(f"PASS {label}: waived, {waived[label]}", flush=True)
            else:
                print(f"FAIL {label}: {outcome}", flush=True)
                bad += 1
    print(f"mutants: {len(rows) - bad} of {len(rows)} rows killed, proved or waived in {time.time() - start:.0f} s", flush=True)

    # Name the quickest failing tests in the surveyed rows, leaving out tests that fail without a fault
    if args.survey and args.pick:
        with TABLE.open() as handle:
            table = list(csv.DictReader(handle))
        for row in table:
            names = SURVEYS.get(row["id"], [])[:args.pick]
            if names:
                row["test"] = TOP_PREFIX + ",".join(names)
                print(f"mutants: row {row['id']} now runs {row['test']}", flush=True)
        write_table(table)
    return 1 if bad else 0


if __name__ == "__main__":
    sys.exit(main())
