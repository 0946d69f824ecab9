#!/usr/bin/env python3
"""Parse-and-rewrite, gather and extract rate test runner"""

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
sys.path.insert(0, str(HERE))
sys.path.insert(0, str(HERE.parent))
import parse_ref  # noqa: E402
from program_files import assemble, model_image, run_testbench, testbench_verdict  # noqa: E402

GENERATOR = HERE / "gen_parse.py"
TIMEOUT_SECONDS = 900
RUN_SEED = 5

# Targets of the requirements and of the data memory specification
TARGET_CYCLES_PER_PACKET = 4.0
TARGET_CYCLES_PER_GATHER = 3.0
TARGET_CYCLES_PER_EXTRACT = 1.0

MEASURE = re.compile(r"^\s*measure (\S+): (\d+) cycles from PC (\d+) to PC (\d+)")
DUMP_LINE = re.compile(r"^([0-9a-f]{8}):((?: [0-9a-f]{2})+)$")


def read_dump(text):
    memory = {}
    for line in text.splitlines():
        match = DUMP_LINE.match(line.strip())
        if match:
            base = int(match.group(1), 16)
            for offset, byte in enumerate(match.group(2).split()):
                memory[base + offset] = int(byte, 16)
    return memory


def check_parse_on_model(test, hex_path, model, logs):
    """Keys and rewritten frames of the model against scapy's expectation, and scapy's checksums"""
    source = test["source"]
    expect = json.loads(Path(source).with_suffix(".expect.json").read_text())
    command = [str(model), str(hex_path), "--dmem", str(model_image(source)), "--quiet", "--max-steps", "2000000"]
    for addr, length in test["meta"]["dump"]:
        command += ["--dump", f"{addr:#x}:{length}"]
    result = subprocess.run(command, capture_output=True, text=True, timeout=TIMEOUT_SECONDS)
    (logs / f"{test['name']}.model.log").write_text(" ".join(command) + "\n" + result.stdout + result.stderr)
    if result.returncode != 0:
        return [f"the model's runner ended with code {result.returncode}"]
    memory = read_dump(result.stdout)
    faults = []

    # Flow keys, word by word, in the bits the specification defines
    keys = bytes.fromhex(expect["key_bytes"])
    verdicts = expect["verdicts"]
    for offset in range(0, len(keys), 4):
        batch, rest = divmod(offset, 64 * 10)
        word, lane = divmod(rest, 64)
        lane //= 4
        verdict = verdicts[16 * batch + lane]
        defined = parse_ref.key_word_mask(word, verdict)
        want = int.from_bytes(keys[offset:offset + 4], "little")
        got = int.from_bytes(bytes(memory.get(expect["keys"] + offset + i, 0) for i in range(4)), "little")
        if (got ^ want) & defined:
            kind = expect["kinds"][16 * batch + lane]
            faults.append(f"batch {batch} lane {lane} ({kind}) key word {word}: model {got:#010x}, scapy {want:#010x}")

    # Rewritten frames byte for byte, then scapy's checksums over them
    ring_out = bytes.fromhex(expect["ring_out"])
    ring = expect["ring"]
    for index, (start, frame_hex) in enumerate(zip(expect["starts"], expect["frames"])):
        length = len(frame_hex) // 2
        got = bytes(memory.get(start + i, 0) for i in range(length))
        want = ring_out[start - ring:start - ring + length]
        if got != want:
            first = next(i for i in range(length) if got[i] != want[i])
            faults.append(f"frame {index} ({expect['kinds'][index]}) byte {first}: model {got[first]:#04x}, "
                          f"scapy {want[first]:#04x}")
        for fault in parse_ref.check_frame(got):
            faults.append(f"frame {index} ({expect['kinds'][index]}): {fault}")
    return faults


def run_one(test, binary, model, logs):
    start = time.time()
    test["measures"] = []
    test["model_faults"] = []
    try:
        hex_path, _ = assemble(test["source"])
    except (RuntimeError, OSError) as error:
        test.update(passed=False, reason=f"could not build the program: {error}", seconds=0.0)
        return test
    if test["kind"] == "parse":
        try:
            test["model_faults"] = check_parse_on_model(test, hex_path, model, logs)
        except (subprocess.TimeoutExpired, OSError, ValueError) as error:
            test["model_faults"] = [f"model check did not run: {error}"]
    output, code = run_testbench(binary, f"parse.{test['name']}", hex_path, test["source"], RUN_SEED,
                                 logs / f"{test['name']}.log", TIMEOUT_SECONDS)
    test["seconds"] = time.time() - start
    for line in output.splitlines():
        match = MEASURE.match(line)
        if match:
            test["measures"].append((match.group(1), int(match.group(2))))
    passed, reason = testbench_verdict(output, code, TIMEOUT_SECONDS)
    test.update(passed=passed, reason=reason)
    return test


def figures(test):
    """Returns (lines to print, reason the target is missed or the figure is missing)"""
    measures = dict()
    for name, cycles in test["measures"]:
        measures.setdefault(name, []).append(cycles)
    meta = test["meta"]
    name = test["name"]
    if test["kind"] == "parse":
        if name not in measures:
            return [], "no cycle count printed"
        cycles = measures[name][0]
        slots = meta["slots"]
        per_packet = cycles / meta["packets"]
        line = (f"parse {name}: {meta['packets']} packets in {meta['batches']} batches, {cycles} cycles, "
                f"{per_packet:.2f} cycles per packet (target at most {TARGET_CYCLES_PER_PACKET}); the loop body "
                f"holds {slots['bundles']} bundles per batch with {slots['slot0']}, {slots['slot1']}, {slots['slot2']} "
                f"and {slots['slot3']} syllables in slots 0 to 3")
        missed = per_packet > TARGET_CYCLES_PER_PACKET
        return [line], f"{per_packet:.2f} cycles per packet, above the target" if missed else ""
    if test["kind"] == "gather":
        lines = []
        missing = [key for key in (name, f"{name}_one_bank", f"{name}_one_sub_bank") if key not in measures]
        if missing:
            return lines, f"no cycle count printed for {', '.join(missing)}"
        per_gather = measures[name][0] / meta["gathers"]
        lines.append(f"gather {name}: {meta['gathers']} gathers in {measures[name][0]} cycles, {per_gather:.2f} "
                     f"cycles per gather (target at most {TARGET_CYCLES_PER_GATHER})")
        lines.append(f"gather {name}: all 16 lanes in one bank, {measures[name + '_one_bank'][0]} cycles from "
                     f"issue to the first use; in one sub-bank, {measures[name + '_one_sub_bank'][0]} cycles")
        missed = per_gather > TARGET_CYCLES_PER_GATHER
        return lines, f"{per_gather:.2f} cycles per gather, above the target" if missed else ""
    if name not in measures:
        return [], "no cycle count printed"
    worst = max(measures[name]) / meta["window"]
    line = (f"extract {name}: {len(measures[name])} runs of {meta['window'] + 1} back-to-back extracts, worst "
            f"{worst:.2f} cycles per extract (target {TARGET_CYCLES_PER_EXTRACT})")
    return [line], f"{worst:.2f} cycles per extract" if worst > TARGET_CYCLES_PER_EXTRACT else ""


def main():
    parser = argparse.ArgumentParser(description="Runs the parse-and-rewrite, gather and extract rate tests.")
    parser.add_argument("--bin", required=True)
    parser.add_argument("--model", required=True)
    parser.add_argument("--list", required=True)
    parser.add_argument("--build", required=True)
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 1)
    parser.add_argument("--only", nargs="*")
    args = parser.parse_args()
    binary = Path(args.bin).resolve()
    model = Path(args.model).resolve()
    for path, what in ((binary, "testbench"), (model, "model runner")):
        if not path.exists():
            print(f"test-parse: {what} {path} is missing")
            return 2
    build = Path(args.build).resolve()
    cases = build / "cases"
    logs = build / "logs"
    logs.mkdir(parents=True, exist_ok=True)
    if subprocess.run([sys.executable, str(GENERATOR), "--list", args.list, "--out", str(cases)]).returncode != 0:
        print("test-parse: the generator failed")
        return 2
    tests = json.loads((cases / "manifest.json").read_text())
    if args.only:
        tests = [test for test in tests if test["name"] in args.only]
    print(f"test-parse: {len(tests)} tests on {args.jobs} jobs, logs in {logs}", flush=True)

    done = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        futures = [pool.submit(run_one, test, binary, model, logs) for test in tests]
        for future in concurrent.futures.as_completed(futures):
            test = future.result()
            done.append(test)
            print(f"test-parse: {test['name']} ran in {test.get('seconds', 0):.0f} s", flush=True)

    failures = 0
    printed = []
    for test in sorted(done, key=lambda t: t["name"]):
        if test["kind"] == "parse":
            faults = test["model_faults"]
            if faults:
                failures += 1
                print(f"FAIL parse.model.{test['name']}: {len(faults)} differences from scapy, first: {faults[0]}",
                      flush=True)
            else:
                print(f"PASS parse.model.{test['name']}", flush=True)
        lines, missed = figures(test)
        printed += lines
        reason = test["reason"]
        if missed:
            reason = f"{reason}; {missed}" if reason else missed
        if reason:
            failures += 1
            print(f"FAIL parse.{test['name']}: {reason}", flush=True)
        else:
            print(f"PASS parse.{test['name']}", flush=True)
    for line in printed:
        print(f"test-parse: {line}", flush=True)
    total = len(done) + sum(1 for test in done if test["kind"] == "parse")
    print(f"test-parse: {total - failures} passed, {failures} failed", flush=True)
    return 0


if __name__ == "__main__":
    sys.exit(main())
