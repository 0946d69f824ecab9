#!/usr/bin/env python3
"""CRC and checksum test runner"""

import argparse
import concurrent.futures
import json
import os
import re
import subprocess
import sys
import time
from pathlib import Path

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parent))
from program_files import assemble, model_image, run_testbench, testbench_verdict  # noqa: E402

GENERATOR = HERE / "gen_crc.py"
TIMEOUT_SECONDS = 900
RUN_SEED = 5

# First target of the requirements: bytes per cycle of the CRC-32C and checksum loop
TARGET_BYTES_PER_CYCLE = 60.0

MEASURE = re.compile(r"^\s*measure (\S+): (\d+) cycles from PC (\d+) to PC (\d+)")
HALT_AT = re.compile(r"program expected to end on halt, it ended at PC (\d+)")


def run_model(run, hex_path, bundles, model, logs):
    """Runs the program on the reference model alone, where the self-check compares it with zlib or scapy"""
    try:
        image = model_image(run["source"])
    except (RuntimeError, OSError) as error:
        return False, f"no data image for the model: {error}"
    command = [str(model), str(hex_path), "--dmem", str(image), "--quiet", "--max-steps", "20000000"]
    try:
        result = subprocess.run(command, capture_output=True, text=True, timeout=TIMEOUT_SECONDS)
    except subprocess.TimeoutExpired:
        return False, f"the model's runner did not end within {TIMEOUT_SECONDS} s"
    output = (result.stdout + result.stderr).strip()
    (logs / f"{run['name']}.model.log").write_text(" ".join(command) + "\n" + output + "\n")
    last = output.splitlines()[-1] if output else "no output"
    if result.returncode == 0:
        return True, ""
    fault = re.search(r"pc ([0-9a-f]+) fault", last)
    if result.returncode == 1 and fault and int(fault.group(1), 16) == bundles - 1:
        reference = run["meta"].get("reference", "the expected values")
        return False, f"the model differs from {reference} (self-check fault at PC {bundles - 1})"
    return False, f"the model's runner ended with code {result.returncode} ({last})"


def run_one(run, binary, model, logs):
    """Returns the run with passed, reason, measures and seconds filled in"""
    start = time.time()
    run["measures"] = []
    try:
        hex_path, bundles = assemble(run["source"])
    except (RuntimeError, OSError) as error:
        reason = f"could not build the program: {error}"
        run.update(passed=False, reason=reason, model_passed=False, model_reason=reason, seconds=0.0)
        return run
    run["model_passed"], run["model_reason"] = run_model(run, hex_path, bundles, model, logs)
    output, code = run_testbench(binary, f"crc.{run['name']}", hex_path, run["source"], RUN_SEED,
                                 logs / f"{run['name']}.log", TIMEOUT_SECONDS)
    run["seconds"] = time.time() - start

    for line in output.splitlines():
        match = MEASURE.match(line)
        if match:
            run["measures"].append(int(match.group(2)))
    passed, reason = testbench_verdict(output, code, TIMEOUT_SECONDS)

    # The last bundle is the self-check's illegal syllable
    match = HALT_AT.search(reason)
    if match and int(match.group(1)) == bundles - 1:
        reference = run["meta"].get("reference", "the expected values")
        reason = f"design and model agree but differ from {reference} (self-check fault at PC {bundles - 1})"
    run.update(passed=passed, reason=reason)
    return run


def rate_figures(test, run):
    """Returns (lines to print, reason the target is missed or the figures are incomplete)"""
    sections = run["meta"]["sections"]
    lines = []
    if len(run["measures"]) != len(sections):
        return lines, f"{len(run['measures'])} cycle counts printed for {len(sections)} sections"
    worst = None
    for section, cycles in zip(sections, run["measures"]):
        rate = section["bytes"] / cycles
        lines.append(f"rate {test['name']} length {section['label']}: {section['packets']} packets, "
                     f"{section['bytes']} bytes in {cycles} cycles, {rate:.2f} bytes per cycle")
        worst = rate if worst is None else min(worst, rate)
    if test["kind"] in ("rate", "rate_batched") and worst < TARGET_BYTES_PER_CYCLE:
        return lines, f"{worst:.2f} bytes per cycle, below the target of {TARGET_BYTES_PER_CYCLE:.0f}"
    return lines, ""


def main():
    parser = argparse.ArgumentParser(description="Runs the CRC and checksum tests.")
    parser.add_argument("--bin", required=True)
    parser.add_argument("--model", required=True, help="the reference model's runner")
    parser.add_argument("--list", required=True)
    parser.add_argument("--build", required=True)
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 1)
    parser.add_argument("--only", nargs="*", help="run only these test names")
    args = parser.parse_args()

    binary = Path(args.bin).resolve()
    if not binary.exists():
        print(f"test-crc: testbench {binary} is missing")
        return 2
    model = Path(args.model).resolve()
    if not model.exists():
        print(f"test-crc: model runner {model} is missing")
        return 2
    build = Path(args.build).resolve()
    cases = build / "cases"
    logs = build / "logs"
    logs.mkdir(parents=True, exist_ok=True)

    # Generate every source and data file
    command = [sys.executable, str(GENERATOR), "--list", args.list, "--out", str(cases)]
    if args.only:
        command += ["--only"] + args.only
    if subprocess.run(command).returncode != 0:
        print("test-crc: the generator failed")
        return 2
    tests = json.loads((cases / "manifest.json").read_text())
    runs = [dict(run, test=test["name"], kind=test["kind"]) for test in tests for run in test["runs"]]
    print(f"test-crc: {len(tests)} tests in {len(runs)} runs on {args.jobs} jobs, logs in {logs}", flush=True)

    # Longest runs first: the rate sweep, then the CRC sweeps
    first = {"rate_sweep": 0, "sweep": 1}
    order = sorted(runs, key=lambda run: first.get(run["kind"], 2))
    done = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        futures = [pool.submit(run_one, run, binary, model, logs) for run in order]
        for future in concurrent.futures.as_completed(futures):
            run = future.result()
            done[run["name"]] = run
            state = "passed" if run["passed"] else "failed: " + run["reason"]
            model_state = "passed" if run["model_passed"] else "failed"
            print(f"test-crc: run {run['name']} {state}, on the model alone {model_state} "
                  f"({run['seconds']:.0f} s)", flush=True)

    # Tests with a self-check also run on the model alone, then every test on the design
    failures = 0
    figures = []
    checked = [test for test in tests if "reference" in test["runs"][0]["meta"]]
    for test in checked:
        test_runs = [done[run["name"]] for run in test["runs"]]
        failed = [run for run in test_runs if not run["model_passed"]]
        if failed:
            failures += 1
            print(f"FAIL crc.model.{test['name']}: {len(failed)} of {len(test_runs)} runs failed, "
                  f"first {failed[0]['name']}: {failed[0]['model_reason']}", flush=True)
        else:
            print(f"PASS crc.model.{test['name']}", flush=True)
    for test in tests:
        test_runs = [done[run["name"]] for run in test["runs"]]
        failed = [run for run in test_runs if not run["passed"]]
        reason = ""
        if failed:
            first = failed[0]
            reason = f"{len(failed)} of {len(test_runs)} runs failed, first {first['name']}: {first['reason']}"
        if test["kind"] in ("rate", "rate_sweep", "rate_batched"):
            lines, missed = rate_figures(test, test_runs[0])
            figures += lines
            if missed:
                reason = missed if not reason else f"{reason}; {missed}"
        if reason:
            failures += 1
            print(f"FAIL crc.{test['name']}: {reason}", flush=True)
        else:
            print(f"PASS crc.{test['name']}", flush=True)
    for line in figures:
        print(f"test-crc: {line}", flush=True)
    print(f"test-crc: target {TARGET_BYTES_PER_CYCLE:.0f} bytes per cycle for the rate tests", flush=True)
    print(f"test-crc: {len(checked) + len(tests) - failures} passed, {failures} failed", flush=True)
    return 0


if __name__ == "__main__":
    sys.exit(main())
