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
from concurrent.futures import FIRST_COMPLETED, ThreadPoolExecutor, wait
from pathlib import Path

import schema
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
# Copy that holds the guarded faults of the top-level rows, each behind its own selector value
SHARED = ROOT / "build" / "mutants" / "shared"
TOP_PREFIX = "test-top:"
# Rows proved rather than run: the prover script and the line that it prints on a proof
PROOFS = {"proof-eqy": ("eqy", "mutants/eqy/prove.py"), "proof-sby": ("sby", "mutants/sby/prove.py")}

# Make variables that pick the tests of a unit testbench, for rows written TARGET:NAME,NAME. A
# job DMA row runs its tests on both builds of its testbench, and a data memory row runs one
# group of tests on one build of its testbench (build.mk).
UNIT_TESTS = {"test-ccu": ["CCU_TESTS"], "test-dma": ["DMA_TESTS"], "test-pkt": ["PKT_TESTS"],
              "test-job": ["JOB_TESTS", "JOB_MACRO_TESTS"]}
UNIT_MUTANT_TARGETS = {"test-ldm": "mutant-ldm"}

SAY_LOCK = threading.Lock()

# Failing top-level tests of each surveyed row, quickest first
SURVEYS = {}

# Rough seconds of a row of each kind on two cores, from the build times of its simulations.
# The rows start longest first, so that the last rows to finish are short ones.
ROW_SECONDS = {"test-ldm": 450, "test-job": 250, "mutant-ldm": 150, "test-dma": 110, "test-top": 90, "test-pkt": 90,
               "test-ccu": 60, "test-ram": 60, "proof-eqy": 40, "proof-sby": 450}

# Top-level results that say the check could not run, which is no kill
NOT_RUN = ("wall-clock time-out", "could not build the program", "testbench ended with code", "testbench error:")


def say(text):
    """Prints a whole line at once, because the rows report from several threads"""
    with SAY_LOCK:
        sys.stdout.write(text + "\n")
        sys.stdout.flush()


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
    say(f"mutant {row['id']}: proving equivalence with {prover}")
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


def run_command(command, cwd, work, args, env=None):
    """Runs one command of a row and logs it in work/run.log, returning (output, code, first result time),
    with None as output on a time-out"""
    # Run in a session of its own, so that a time-out ends the compilers and simulators too
    proc = subprocess.Popen(command, cwd=cwd, stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True,
                            start_new_session=True, env=env)
    collected = []
    first_result = []
    reader = threading.Thread(target=stream, args=(proc, collected, first_result))
    reader.start()
    timed_out = False
    try:
        proc.wait(timeout=args.timeout)
    except subprocess.TimeoutExpired:
        os.killpg(proc.pid, signal.SIGKILL)
        proc.wait()
        timed_out = True
    reader.join()
    output = "".join(collected)
    with (work / "run.log").open("a") as log:
        log.write(" ".join(command) + "\n" + output)
    if timed_out:
        return None, None, None
    return output, proc.returncode, first_result[0] if first_result else None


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


def build_walltime(work):
    """Verilator's report of the top-level testbench build in a copy"""
    build_log = work / "build" / "tb" / "build.log"
    if build_log.exists():
        walltime = [line for line in build_log.read_text().splitlines() if "Walltime" in line]
        if walltime:
            return f", build {walltime[-1].split('Walltime', 1)[1].split(';')[0].strip()}"
    return ""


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
    say(f"mutant {row['id']}: running {row['test']}{scope}")
    output, returncode, first_result = run_command(command, work, work, args)
    if output is None:
        finish(row, work, args, "timeout")
        return row, "timeout", f"wall-clock limit of {args.timeout} s", time.time() - start
    if survey:
        # A listed test fails without the fault, so its failure kills nothing
        output = "\n".join(line for line in output.splitlines()
                           if not (line.startswith("FAIL ") and line[5:].partition(":")[0] in args.known))
    outcome, detail = judge(output, returncode)
    if survey and (top_tests(row) is not None or row["test"] == "test-top"):
        ranked = kill_cycles(output, work) if outcome == "killed" else []
        quickest = ", ".join(f"{name} ({'cycle ' + str(cycle) if cycle is not None else 'no cycle'})"
                             for cycle, name in ranked[:6])
        say(f"mutant {row['id']} survey: {len(ranked)} top-level tests failed, quickest first: {quickest or 'none'}")
        SURVEYS[row["id"]] = [name for cycle, name in ranked]
    detail += build_walltime(work)

    # Time of the copy and of the build up to the first test result
    detail += f", copy {copied:.0f} s"
    if first_result:
        detail += f", first result at {first_result - start:.0f} s"
    finish(row, work, args, outcome)
    return row, outcome, detail, time.time() - start


def guarded_errors(work, guards):
    """Rows whose guarded lines the failed build reports, or None when any error lies elsewhere"""
    build_log = work / "build" / "tb" / "build.log"
    text = build_log.read_text() if build_log.exists() else ""
    errors = re.findall(r"^%Error[^:]*: ([^:\s]+):(\d+):", text, re.M)
    if not errors:
        return None
    rows = set()
    for path, line in errors:
        file = path[len(str(work)) + 1:] if path.startswith(str(work) + "/") else path
        hit = [guard.row for guard in guards.values()
               if guard.file == file and guard.first_line <= int(line) <= guard.last_line]
        if not hit:
            return None
        rows.update(hit)
    return rows


def run_top_command(info, work, tests, args):
    return shlex.split(args.wrap) + [sys.executable, str(SHARED / "dv" / "tb" / "run_top.py"), "--bin", info["binary"],
                                     "--list", str(SHARED / "dv" / "tests" / "test_list.txt"), "--build", str(work),
                                     "--jobs", str(args.test_jobs), "--seed", info["seed"], "--only"] + tests


def run_tests_at(selector, work, tests, info, args):
    """Runs top-level tests of the shared copy with the given selector, in a folder of its own"""
    if work.exists():
        shutil.rmtree(work)
    work.mkdir(parents=True)
    (work / schema.SELECT_FILE).write_text(f"{selector}\n")
    # The row's runs add nothing to the coverage of the test build
    env = dict(os.environ, BMT_COVERAGE_DIR="")
    return run_command(run_top_command(info, work, tests, args), work, work, args, env)


def build_shared(rows, guards, args):
    """Builds the copy that holds every guarded fault, and runs the union of the rows' tests on it with
    the selector at 0. Returns the build, the rows that fall back to their own copies and a failure."""
    start = time.time()
    info = {"rows": [], "own": {}, "failure": None, "detail": ""}
    by_id = {row["id"]: row for row in rows}
    copy_tree(SHARED)
    make = ["make", "--no-print-directory", f"-j{args.build_jobs}", "-f", "Makefile", "-f", "mutants/build.mk",
            f"JOBS={args.build_jobs}", f"TB_BUILD_JOBS={args.build_jobs}", "mutant-top-build"]
    output = None
    while guards:
        shutil.rmtree(SHARED / "rtl")
        shutil.copytree(ROOT / "rtl", SHARED / "rtl", ignore=shutil.ignore_patterns("build", "__pycache__"))
        schema.apply(SHARED, guards)
        say(f"mutants: building the shared copy with {len(guards)} guarded top-level rows")
        output, code, _ = run_command(shlex.split(args.wrap) + make, SHARED, SHARED, args)
        if output is not None and code == 0:
            break

        # Drop the rows whose guarded lines fail to translate, and build again without them
        failing = guarded_errors(SHARED, guards) if output is not None else None
        if not failing:
            reason = "the shared copy timed out in its build" if output is None else \
                "the shared copy failed to build outside the guarded lines"
            say(f"mutants: {reason}, so every guarded row runs on its own copy")
            info["own"].update(dict.fromkeys(guards, reason))
            guards = {}
            break
        for row_id in sorted(failing, key=int):
            say(f"mutants: row {row_id} fails to translate on the shared copy and runs on its own copy")
            info["own"][row_id] = "its guarded line failed to translate on the shared copy"
            del guards[row_id]
    info["rows"] = [by_id[row_id] for row_id in guards]
    if not guards:
        return info
    found = re.search(r"^mutant-top-build: testbench (\S+) seed (\S+)$", output, re.M)
    if not found:
        info["failure"] = "the shared build named no testbench"
        return info
    info["binary"], info["seed"] = found.groups()
    info["detail"] = build_walltime(SHARED) + f", {time.time() - start:.0f} s with the copy"

    # With the selector at 0 the shared copy must pass every test that its rows name
    tests = sorted({name for row in info["rows"] for name in top_tests(row)})
    check = SHARED / "check"
    output, code, _ = run_tests_at(0, check, tests, info, args)
    passed = {line.split()[1][len("top."):] for line in (output or "").splitlines() if line.startswith("PASS top.")}
    failed = [line for line in (output or "").splitlines() if line.startswith("FAIL ")]
    if output is None:
        info["failure"] = f"its check at selector 0 ran past the wall-clock limit of {args.timeout} s"
    elif failed or set(tests) - passed:
        missing = sorted(set(tests) - passed)
        info["failure"] = f"its check at selector 0 did not pass ({(failed or ['no result for ' + ' '.join(missing)])[0][:200]})"
    else:
        say(f"mutants: the shared copy passes all {len(tests)} tests of its rows at selector 0")
    shutil.copy2(check / "run.log", SHARED / "check.log")
    return info


def run_shared(row, info, args):
    """Runs a guarded row's tests on the shared copy with its selector"""
    start = time.time()
    work = ROOT / "build" / "mutants" / f"m{row['id']}"
    say(f"mutant {row['id']}: running {row['test']} on the shared copy")
    output, returncode, first_result = run_tests_at(int(row["id"]), work, top_tests(row), info, args)
    if output is None:
        finish(row, work, args, "timeout")
        return row, "timeout", f"wall-clock limit of {args.timeout} s", time.time() - start
    outcome, detail = judge(output, returncode)
    detail += f", shared copy{info['detail']}"
    if first_result:
        detail += f", first result at {first_result - start:.0f} s"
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
    parser.add_argument("--own-copies", action="store_true",
                        help="give every top-level row its own copy instead of the shared one")
    args = parser.parse_args()

    # Every copy compiles through the cache of this tree, with paths taken relative to it
    os.environ.setdefault("CCACHE_DIR", str(ROOT / "build" / "ccache"))
    os.environ.setdefault("CCACHE_BASEDIR", str(ROOT))

    # Refuse a survey test that the top-level list does not hold, which would run nothing
    listed_tests = set(top_list_names())
    args.survey_tests = [name for name in args.survey_tests.split(",") if name]
    unknown = [name for name in args.survey_tests if name not in listed_tests]
    if unknown:
        say(f"FAIL mutants: survey tests {' '.join(unknown)} are not in {TOP_LIST.relative_to(ROOT)}")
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
                say(f"SKIP {label}: not run, {pending[label]}")
        rows = [row for row in rows if f"mutant{row['id']}" not in pending]
    say(f"mutants: {len(rows)} rows to run on {args.jobs} at once "
        f"(these are deliberate test bugs, applied to copies)")

    # Refuse a row whose test, or a figure line of it, fails without the fault
    bad = 0
    runnable = []
    for row in rows:
        stale = [name for name in (top_tests(row) or [])
                 if any(key == f"top.{name}" or key.startswith(f"top.{name}.") for key in known)]
        if stale:
            say(f"FAIL mutant{row['id']}: its test {' '.join(stale)} has a listed known issue, so it cannot judge")
            bad += 1
        else:
            runnable.append(row)

    # Guard the faults of the top-level rows in one shared copy, and give the rest their own copies
    guards = {}
    if not args.survey and not args.own_copies:
        top_rows = [row for row in runnable if top_tests(row)]
        guards, own = schema.plan(top_rows)
        for row in top_rows:
            if row["id"] in own:
                say(f"mutant {row['id']}: runs on its own copy, because {own[row['id']]}")
        say(f"mutants: {len(guards)} top-level rows share one copy, {len(top_rows) - len(guards)} have their own")
    shared_rows = [row for row in runnable if row["id"] in guards]
    own_rows = [row for row in runnable if row["id"] not in guards]

    # Start the shared build and then the longest rows
    own_rows.sort(key=lambda row: -ROW_SECONDS.get(row_kind(row), 0))

    start = time.time()
    shared_failed = False
    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = set()
        if guards:
            futures.add(pool.submit(build_shared, shared_rows, dict(guards), args))
        futures.update(pool.submit(run_one, row, args, args.survey) for row in own_rows)
        while futures:
            done, futures = wait(futures, return_when=FIRST_COMPLETED)
            for future in done:
                result = future.result()
                if isinstance(result, dict):
                    # The shared copy is built: run its rows, and give the dropped rows their own copies
                    info = result
                    rows_by_id = {row["id"]: row for row in shared_rows}
                    futures.update(pool.submit(run_one, rows_by_id[row_id], args, False) for row_id in info["own"])
                    if info["failure"]:
                        shared_failed = True
                        say(f"FAIL mutants: the shared copy of the top-level rows changed the design, because "
                            f"{info['failure']}, so none of its {len(info['rows'])} rows counts")
                        for row in info["rows"]:
                            say(f"FAIL mutant{row['id']}: not run, the shared copy failed its check")
                            bad += 1
                    else:
                        futures.update(pool.submit(run_shared, row, info, args) for row in info["rows"])
                    continue
                row, outcome, detail, elapsed = result
                label = f"mutant{row['id']}"
                say(f"mutant {row['id']} {row['unit']} {row['file']}:{row['line']} {row['operator']}: "
                    f"{outcome} {detail} [{elapsed:.0f} s]")
                if outcome == "killed":
                    say(f"PASS {label}")
                elif outcome == "proved":
                    say(f"PASS {label}: proved equivalent")
                elif outcome == "survived" and label in waived:
                    say(f"PASS {label}: waived, {waived[label]}")
                else:
                    say(f"FAIL {label}: {outcome}")
                    bad += 1
    say(f"mutants: {len(rows) - bad} of {len(rows)} rows killed, proved or waived in {time.time() - start:.0f} s")

    # Keep the shared copy's logs, and its faulty sources while a row of it failed
    if guards:
        LOGS.mkdir(parents=True, exist_ok=True)
        for name in ("run.log", "check.log"):
            if (SHARED / name).exists():
                shutil.copy2(SHARED / name, LOGS / f"shared-{name}")
        if not args.keep:
            if bad or shared_failed:
                shutil.rmtree(SHARED / "build" / "tb" / "obj", ignore_errors=True)
            else:
                shutil.rmtree(SHARED, ignore_errors=True)

    # Name the quickest failing tests in the surveyed rows, leaving out tests that fail without a fault
    if args.survey and args.pick:
        with TABLE.open() as handle:
            table = list(csv.DictReader(handle))
        for row in table:
            names = SURVEYS.get(row["id"], [])[:args.pick]
            if names:
                row["test"] = TOP_PREFIX + ",".join(names)
                say(f"mutants: row {row['id']} now runs {row['test']}")
        write_table(table)
    return 1 if bad else 0


if __name__ == "__main__":
    sys.exit(main())
