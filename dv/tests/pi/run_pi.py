#!/usr/bin/env python3
"""Protection information test runner"""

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
sys.path.insert(0, str(HERE.parent.parent))
from program_files import assemble, model_image, run_testbench, testbench_verdict  # noqa: E402
from run_suites import KNOWN_FILE, ROOT, load_known  # noqa: E402

GENERATOR = HERE / "gen_pi.py"
TIMEOUT_SECONDS = 600
RUN_SEED = 5

# Bytes of block data per cycle over back-to-back runs of eight blocks
TARGET_BYTES_PER_CYCLE = 60.0

MEASURE = re.compile(r"^\s*measure (\S+): (\d+) cycles from PC (\d+) to PC (\d+)")
DUMP = re.compile(r"^([0-9a-f]{8}):((?: [0-9a-f]{2})+)$")


def run_model(test, hex_path, model, logs):
    """Runs the program on the reference model alone and compares its results with the Python reference"""
    try:
        image = model_image(test["source"])
    except (RuntimeError, OSError) as error:
        return f"no data image for the model: {error}"
    command = [str(model), str(hex_path), "--dmem", str(image), "--quiet", "--max-steps", "2000000"]
    for region in test["expect"]:
        command += ["--dump", f"{region['addr']:#x}:{len(region['hex']) // 2}"]
    try:
        result = subprocess.run(command, capture_output=True, text=True, timeout=TIMEOUT_SECONDS)
    except subprocess.TimeoutExpired:
        return f"the model's runner did not end within {TIMEOUT_SECONDS} s"
    output = result.stdout + result.stderr
    (logs / f"{test['name']}.model.log").write_text(" ".join(command) + "\n" + output)
    lines = output.splitlines()
    if result.returncode != 0:
        return f"the model's runner ended with code {result.returncode} ({lines[0] if lines else 'no output'})"

    # Dumped bytes in the order of the regions asked for
    seen = bytearray()
    for line in lines[1:]:
        match = DUMP.match(line)
        if not match:
            return f"unparsed line of the model's runner: {line[:80]}"
        seen += bytes(int(byte, 16) for byte in match.group(2).split())
    offset = 0
    for region in test["expect"]:
        expect = bytes.fromhex(region["hex"])
        got = bytes(seen[offset:offset + len(expect)])
        offset += len(expect)
        if len(got) != len(expect):
            return f"the model's runner printed {len(got)} of {len(expect)} bytes at {region['addr']:#x}"
        if got != expect:
            first = next(index for index in range(len(expect)) if got[index] != expect[index])
            return describe(region, first, got, expect)
    return ""


def describe(region, first, got, expect):
    """A difference from the reference, as run bitmaps or tuple bytes"""
    if region["what"] != "tuples":
        words = len(expect) // 4
        seen = [int.from_bytes(got[4 * index:4 * index + 4], "little") for index in range(words)]
        want = [int.from_bytes(expect[4 * index:4 * index + 4], "little") for index in range(words)]
        return (f"{region['what']}: program {' '.join(f'{word:#04x}' for word in seen)}, "
                f"reference {' '.join(f'{word:#04x}' for word in want)}")
    where = region["addr"] + first
    return (f"stored tuples differ from the reference from {where:#x}: program {got[first:first + 16].hex()}, "
            f"reference {expect[first:first + 16].hex()}")


def run_one(test, binary, model, logs):
    """Returns the test with its reasons, cycle counts and seconds filled in"""
    start = time.time()
    test["reasons"] = []
    test["cycles"] = []
    try:
        hex_path, _ = assemble(test["source"])
    except (RuntimeError, OSError) as error:
        test["reasons"].append(f"could not build the program: {error}")
        test["seconds"] = 0.0
        return test
    model_reason = run_model(test, hex_path, model, logs)
    test["model_reason"] = model_reason
    if model_reason:
        test["reasons"].append(f"model: {model_reason}")

    output, code = run_testbench(binary, f"pi.{test['name']}", hex_path, test["source"], RUN_SEED,
                                 logs / f"{test['name']}.log", TIMEOUT_SECONDS)
    passed, reason = testbench_verdict(output, code, TIMEOUT_SECONDS)
    if not passed:
        test["reasons"].append(f"design: {reason}")
    for line in output.splitlines():
        match = MEASURE.match(line)
        if match:
            test["cycles"].append(int(match.group(2)))
    test["seconds"] = time.time() - start
    return test


def rate_line(test):
    """Returns (line to print, reason the rate fails or cannot be given)"""
    label = (f"{test['kind']}, {test['size']}-byte blocks, {test['layout']} layout, {test['format']}: "
             f"{test['blocks']} blocks")
    if test["passes"] > 1:
        label += f" as {test['passes']} passes over the same {test['per_pass']} blocks"
    if len(test["cycles"]) != 1:
        return f"rate {test['name']}: {label}, no cycle count", f"{len(test['cycles'])} cycle counts printed, 1 expected"
    cycles = test["cycles"][0]
    rate = test["bytes"] / cycles
    line = f"rate {test['name']}: {label}, {test['bytes']} bytes in {cycles} cycles, {rate:.2f} bytes per cycle"
    if rate < TARGET_BYTES_PER_CYCLE:
        return line, f"{rate:.2f} bytes per cycle, below the target of {TARGET_BYTES_PER_CYCLE:.0f}"
    return line, ""


def main():
    parser = argparse.ArgumentParser(description="Runs the protection information tests.")
    parser.add_argument("--bin", required=True)
    parser.add_argument("--model", required=True, help="the reference model's runner")
    parser.add_argument("--list", required=True)
    parser.add_argument("--build", required=True)
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 1)
    parser.add_argument("--only", nargs="*", help="run only these test names")
    args = parser.parse_args()

    binary = Path(args.bin).resolve()
    model = Path(args.model).resolve()
    for path, what in ((binary, "testbench"), (model, "model runner")):
        if not path.exists():
            print(f"FAIL pi.suite: {what} {path} is missing", flush=True)
            return 2
    build = Path(args.build).resolve()
    cases = build / "cases"
    logs = build / "logs"
    logs.mkdir(parents=True, exist_ok=True)

    # The generator checks the reference's CRCs first, then writes every program and data file
    command = [sys.executable, str(GENERATOR), "--list", args.list, "--out", str(cases)]
    if args.only:
        command += ["--only"] + args.only
    if subprocess.run(command).returncode != 0:
        print("FAIL pi.suite: the generator or the reference's check values failed", flush=True)
        return 2
    tests = json.loads((cases / "manifest.json").read_text())
    print(f"test-pi: {len(tests)} tests on {args.jobs} jobs, logs in {logs}", flush=True)

    # Rate tests take longest, so they start first
    order = sorted(tests, key=lambda test: (not test["rate"], -test["bytes"]))
    failures = []
    figures = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        futures = [pool.submit(run_one, test, binary, model, logs) for test in order]
        for future in concurrent.futures.as_completed(futures):
            test = future.result()
            reasons = list(test["reasons"])
            if test.get("model_reason") == "" and test["kind"] == "verify":
                print(f"test-pi: {test['name']}: status words, failed-run count and log of the model equal the "
                      f"reference ({len(test['faults'])} faults injected)", flush=True)
            elif test.get("model_reason") == "":
                print(f"test-pi: {test['name']}: tuples stored on the model equal the reference", flush=True)
            if test["rate"]:
                line, missed = rate_line(test)
                figures.append(line)
                print(f"test-pi: {line}", flush=True)
                if missed:
                    reasons.append(missed)
            name = f"pi.{test['name']}"
            if reasons:
                failures.append(name)
                print(f"FAIL {name}: {'; '.join(reasons)} ({test['seconds']:.1f} s)", flush=True)
            else:
                print(f"PASS {name} ({test['seconds']:.1f} s)", flush=True)

    for line in sorted(figures):
        print(f"test-pi: {line}", flush=True)
    print(f"test-pi: target {TARGET_BYTES_PER_CYCLE:.0f} bytes of block data per cycle, timed from the commit of "
          f"the first vguard to the commit of the last run's last store", flush=True)
    print(f"test-pi: {len(tests) - len(failures)} passed, {len(failures)} failed", flush=True)

    # Fail on a test that the known issues do not list
    known = load_known()
    unlisted = [name for name in failures if name not in known]
    if unlisted:
        print(f"test-pi: {len(unlisted)} failed tests not listed in {KNOWN_FILE.relative_to(ROOT)}", flush=True)
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
