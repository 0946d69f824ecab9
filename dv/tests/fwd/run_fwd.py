#!/usr/bin/env python3
"""Forwarding and traffic test runner"""

import argparse
import concurrent.futures
import os
import re
import shutil
import struct
import subprocess
import sys
import time
from pathlib import Path

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE))
sys.path.insert(0, str(HERE.parent))
import fwd_frames  # noqa: E402
from program_files import assemble  # noqa: E402

PROGRAM = HERE / "fwd.s"
TIMEOUT_SECONDS = 1200
TSHARK_PREFERENCES = ["-o", "eth.fcs:Always", "-o", "eth.check_fcs:TRUE", "-o", "ip.check_checksum:TRUE",
                      "-o", "tcp.check_checksum:TRUE", "-o", "udp.check_checksum:TRUE"]
TSHARK_FIELDS = ["eth.fcs.status", "ip.checksum.status", "tcp.checksum.status", "udp.checksum.status"]
STATUS_GOOD = "1"
STATUS_BAD = "0"
FIGURE = re.compile(r"^\s*figure (\S+): (.*)$")


def read_list(path):
    """Each line: name, scenario, frame set, then key=value options"""
    tests = []
    for number, line in enumerate(Path(path).read_text().splitlines(), start=1):
        line = line.split("#", 1)[0].strip()
        if not line:
            continue
        words = line.split()
        if len(words) < 3:
            raise SystemExit(f"{path}:{number}: expected 'name scenario frames [key=value ...]'")
        options = dict(word.split("=", 1) for word in words[3:])
        tests.append({"name": words[0], "scenario": words[1], "frames": words[2], "options": options,
                      "group": options.pop("group", "ci")})
    return tests


def make_frames(test):
    options = test["options"]
    seed = int(options.get("seed", "1"))
    count = int(options.get("count", "100"))
    if test["frames"] == "corpus":
        return fwd_frames.corpus(seed, count)
    if test["frames"] == "line_rate":
        return fwd_frames.line_rate(seed, count, int(options.get("length", "128")))
    if test["frames"] == "ring_fill":
        return fwd_frames.ring_fill(seed, count)
    raise SystemExit(f"run_fwd: unknown frame set {test['frames']}")


def write_pcap(path, frames):
    with open(path, "wb") as out:
        out.write(struct.pack("<IHHiIII", 0xA1B2C3D4, 2, 4, 0, 0, 65535, 1))
        for index, frame in enumerate(frames):
            data = frame["data"]
            out.write(struct.pack("<IIII", index // 1000000, index % 1000000, len(data), len(data)))
            out.write(data)


def tshark_statuses(pcap):
    """Per frame, the FCS and checksum statuses tshark reports, or raises RuntimeError"""
    tshark = shutil.which("tshark")
    if tshark is None:
        raise RuntimeError("tshark is not installed")
    command = [tshark, "-r", str(pcap), "-n"] + TSHARK_PREFERENCES + ["-T", "fields", "-E", "separator=/t",
                                                                      "-E", "occurrence=a", "-e", "frame.number"]
    for field in TSHARK_FIELDS:
        command += ["-e", field]
    result = subprocess.run(command, capture_output=True, text=True, timeout=600)
    if result.returncode != 0:
        raise RuntimeError(f"tshark ended with code {result.returncode}: {result.stderr.strip()[-200:]}")
    rows = []
    for line in result.stdout.splitlines():
        cells = line.split("\t")
        if len(cells) != 1 + len(TSHARK_FIELDS):
            raise RuntimeError(f"tshark line not parsed: {line[:80]}")
        rows.append({field: [value for value in cell.split(",") if value] for field, cell in zip(TSHARK_FIELDS, cells[1:])})
    return rows


def tshark_check(build, name, egress, expected):
    """Good frames must show no bad FCS or checksum, stomped frames a bad FCS; returns (faults, summary)"""
    faults = []
    good = [frame for frame in egress if not frame["error"]]
    stomped = [frame for frame in egress if frame["error"]]
    summary = []
    for label, frames, want_fcs in (("good", good, STATUS_GOOD), ("stomped", stomped, STATUS_BAD)):
        if not frames:
            continue
        pcap = build / f"{name}.{label}.pcap"
        write_pcap(pcap, frames)
        rows = tshark_statuses(pcap)
        if len(rows) != len(frames):
            faults.append(f"tshark read {len(rows)} of the {len(frames)} {label} frames")
            continue
        good_sums = bad_sums = 0
        for number, row in enumerate(rows, start=1):
            if row["eth.fcs.status"] != [want_fcs]:
                faults.append(f"{label} frame {number}: FCS status {row['eth.fcs.status']}, expected {want_fcs}")
            for field in TSHARK_FIELDS[1:]:
                good_sums += row[field].count(STATUS_GOOD)
                bad_sums += row[field].count(STATUS_BAD)
                if label == "good" and STATUS_BAD in row[field]:
                    faults.append(f"good frame {number}: {field} bad")
        summary.append(f"{len(frames)} {label} frames with FCS {'good' if want_fcs == STATUS_GOOD else 'bad'}, "
                       f"IP, TCP and UDP checksums {good_sums} good and {bad_sums} bad")
    return faults, "; ".join(summary)


def compare_reference(egress, ingress):
    """Egress against scapy's expectation, in order"""
    expected = [frame for frame in (fwd_frames.forward(item) for item in ingress) if frame is not None]
    faults = []
    if len(egress) != len(expected):
        faults.append(f"{len(egress)} egress frames, scapy expects {len(expected)}")
    for index, (got, want) in enumerate(zip(egress, expected)):
        if got["data"] != want["data"]:
            length = min(len(got["data"]), len(want["data"]))
            first = next((i for i in range(length) if got["data"][i] != want["data"][i]), length)
            faults.append(f"egress frame {index} ({want['kind']}, {len(want['data'])} bytes): differs from byte "
                          f"{first}, length {len(got['data'])}")
        elif got["meta"] != want["meta"] or got["error"] != want["error"]:
            faults.append(f"egress frame {index} ({want['kind']}): metadata {got['meta']:#x} error {got['error']}, "
                          f"scapy expects {want['meta']:#x} error {want['error']}")
        if len(faults) > 8:
            break
    return faults, expected


def run_one(test, binaries, hex_path, build, seed):
    name = test["name"]
    start = time.time()
    frames = make_frames(test)
    frames_path = build / f"{name}.frames"
    egress_path = build / f"{name}.egress"
    fwd_frames.write_frames(frames_path, frames)
    if egress_path.exists():
        egress_path.unlink()
    if test["scenario"] == "model":
        command = [str(binaries["model"]), str(hex_path), str(frames_path), str(egress_path),
                   test["options"].get("steps", "5000000"), test["options"].get("digest", "0")]
    else:
        command = [str(binaries["testbench"]), "--test", f"fwd.{name}", "--scenario", test["scenario"], "--program",
                   str(hex_path), "--source", str(PROGRAM), "--seed", str(seed)]
    environment = dict(os.environ, BMT_FWD_FRAMES=str(frames_path), BMT_FWD_EGRESS=str(egress_path))
    environment["BMT_FWD_EXPECT"] = str(sum(1 for frame in frames if fwd_frames.forward(frame) is not None))
    for key, value in test["options"].items():
        environment[f"BMT_FWD_{key.upper()}"] = value
    try:
        result = subprocess.run(command, capture_output=True, text=True, timeout=TIMEOUT_SECONDS, env=environment)
        output, code = result.stdout + result.stderr, result.returncode
    except subprocess.TimeoutExpired as error:
        output = error.stdout.decode(errors="replace") if isinstance(error.stdout, bytes) else (error.stdout or "")
        code = None
    (build / f"{name}.log").write_text(" ".join(command) + "\n" + output)
    test["seconds"] = time.time() - start
    test["figures"] = [match.groups() for match in map(FIGURE.match, output.splitlines()) if match]
    verdict = [line for line in output.splitlines() if line.startswith(("PASS ", "FAIL "))]
    faults = []
    if code is None:
        faults.append(f"wall-clock time-out after {TIMEOUT_SECONDS} s")
    elif not verdict:
        tail = output.strip().splitlines()[-1] if output.strip() else "no output"
        faults.append(f"testbench ended with code {code} and no result ({tail})")
    elif verdict[-1].startswith("FAIL ") or code != 0:
        faults.append(verdict[-1].split(": ", 1)[-1])

    # Egress against scapy's expectation and tshark, for scenarios that keep every frame
    if not faults and test["options"].get("reference", "1") == "1":
        try:
            first, egress = fwd_frames.read_egress(egress_path)
            reference_faults, expected = compare_reference(egress, frames[first:])
            tshark_faults, summary = tshark_check(build, name, egress, expected)
            faults += tshark_faults[:2] + reference_faults
            test["figures"].append(("tshark", summary))
        except (OSError, ValueError, RuntimeError, subprocess.TimeoutExpired) as error:
            faults.append(f"egress check did not run: {error}")
    test["faults"] = faults
    return test


def main():
    parser = argparse.ArgumentParser(description="Runs the forwarding and traffic tests.")
    parser.add_argument("--bin", help="top-level testbench")
    parser.add_argument("--model", help="forwarding runner of the reference model")
    parser.add_argument("--list", required=True)
    parser.add_argument("--build", required=True)
    parser.add_argument("--group", default="ci")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 1)
    parser.add_argument("--seed", type=int, default=7)
    parser.add_argument("--only", nargs="*")
    args = parser.parse_args()
    build = Path(args.build).resolve()
    build.mkdir(parents=True, exist_ok=True)
    tests = [test for test in read_list(args.list) if test["group"] == args.group]
    if args.only:
        tests = [test for test in tests if test["name"] in args.only]
    binaries = {"testbench": Path(args.bin or "").resolve(), "model": Path(args.model or "").resolve()}
    for test in tests:
        role = "model" if test["scenario"] == "model" else "testbench"
        if not (getattr(args, "bin" if role == "testbench" else "model") and binaries[role].is_file()):
            print(f"test-fwd: {test['name']} needs the {role} binary, which is missing")
            return 2
    shutil.copy(PROGRAM, build / PROGRAM.name)
    try:
        hex_path, bundles = assemble(build / PROGRAM.name)
    except RuntimeError as error:
        print(f"FAIL fwd.program: {error}")
        return 1
    print(f"test-fwd: forwarding program of {bundles} bundles; {len(tests)} tests on {args.jobs} jobs, logs in {build}",
          flush=True)

    done = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        futures = [pool.submit(run_one, test, binaries, hex_path, build, args.seed) for test in tests]
        for future in concurrent.futures.as_completed(futures):
            test = future.result()
            done.append(test)
            print(f"test-fwd: {test['name']} ran in {test['seconds']:.0f} s", flush=True)

    failures = 0
    for test in sorted(done, key=lambda t: t["name"]):
        for figure, text in test["figures"]:
            print(f"test-fwd: {test['name']} {figure}: {text}", flush=True)
        if test["faults"]:
            failures += 1
            print(f"FAIL fwd.{test['name']}: {'; '.join(test['faults'][:4])}", flush=True)
        else:
            print(f"PASS fwd.{test['name']}", flush=True)
    print(f"test-fwd: {len(done) - failures} passed, {failures} failed", flush=True)
    return 0


if __name__ == "__main__":
    sys.exit(main())
