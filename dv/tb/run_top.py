#!/usr/bin/env python3
"""Top-level test runner"""

import argparse
import concurrent.futures
import os
import subprocess
import sys
import time
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent.parent))
from run_suites import KNOWN_FILE, load_known  # noqa: E402

ROOT = Path(__file__).resolve().parent.parent.parent
ASSEMBLER = ROOT / "dv" / "asm" / "bmt_asm.py"
GENERATOR = ROOT / "dv" / "tests" / "gen_random.py"
CASES = ROOT / "dv" / "tests" / "cases"
DMA_GENERATOR = ROOT / "dv" / "tests" / "dma" / "gen_dma.py"
TIMEOUT_SECONDS = 600

# Wall seconds of the longest tests in a two-core run of make test, two suites
# side by side. These start first, longest first, so that none of them is left
# running alone on one core at the end of a suite.
LONG_TESTS = {
    "job_stream_crc": 374, "job_stream_fwd": 325, "mreset_dmwr": 146, "random_div_step_12": 119,
    "mreset_dmrd": 108, "random_dma_6": 99, "random_dma_3": 94, "random_dma_4": 91, "random_dma_10": 88,
    "random_dma_9": 86, "random_dma_step_4": 81, "random_dma_5": 79, "job_stream_resets": 79,
    "dma_resets": 79, "mreset_dmtwr": 76, "job_stream_resets_5": 72, "random_dma_1": 71,
    "queue_dma_write": 59, "cov_window_full": 59, "queue_dma_write_9": 58, "dma_align": 58,
    "random_dma_2": 56, "job_stream_stray": 55, "dma_4k": 54, "dma_age_wrap": 52, "mreset_dmtrd": 50,
}


def read_list(path):
    """Each line: name kind scenario source [seed] [bp=LEVEL]; '-' for no source"""
    tests = []
    for number, line in enumerate(Path(path).read_text().splitlines(), start=1):
        line = line.split("#", 1)[0].strip()
        if not line:
            continue
        words = line.split()
        options = {w.split("=", 1)[0]: w.split("=", 1)[1] for w in words[4:] if "=" in w}
        words = [w for w in words if "=" not in w]
        if len(words) not in (4, 5) or set(options) - {"bp"}:
            raise SystemExit(f"{path}:{number}: expected 'name kind scenario source [seed] [bp=LEVEL]'")
        name, kind, scenario, source = words[:4]
        seed = int(words[4], 0) if len(words) == 5 else None
        tests.append({"name": name, "kind": kind, "scenario": scenario, "source": source, "seed": seed,
                      "backpressure": options.get("bp")})
    return tests


def prepare(test, build, base_seed):
    """Returns (source, hex) paths, generating and assembling as needed"""
    source = test["source"]
    if source == "-":
        return None, None
    work = build / "cases"
    work.mkdir(parents=True, exist_ok=True)
    if source.startswith("random-dma:"):
        path = work / f"{test['name']}.s"
        command = [sys.executable, str(DMA_GENERATOR), "--seed", str(int(source.split(":", 1)[1], 0)), "-o", str(path)]
        subprocess.run(command, check=True, capture_output=True, text=True)
    elif source.startswith(("random:", "random-crc:", "random-field:", "random-div:")):
        kind, seed = source.split(":", 1)
        path = work / f"{test['name']}.s"
        command = [sys.executable, str(GENERATOR), "--seed", str(int(seed, 0)), "-o", str(path)]
        if kind in ("random", "random-div"):
            command.append("--no-crc")
        if kind == "random-field":
            command.append("--field")
        if kind == "random-div":
            command.append("--divergent")
        subprocess.run(command, check=True, capture_output=True, text=True)
    else:
        path = CASES / source
    hex_path = work / f"{test['name']}.hex"
    result = subprocess.run([sys.executable, str(ASSEMBLER), str(path), "-o", str(hex_path)],
                            capture_output=True, text=True)
    if result.returncode != 0:
        raise RuntimeError("assembler: " + (result.stderr.strip().splitlines() or ["failed"])[-1])
    return path, hex_path


def run_one(test, binary, build, base_seed, prefix="top"):
    name = f"{prefix}.{test['name']}"
    log_path = build / "logs" / f"{test['name']}.log"
    log_path.parent.mkdir(parents=True, exist_ok=True)
    start = time.time()
    try:
        source, hex_path = prepare(test, build, base_seed)
    except (RuntimeError, subprocess.CalledProcessError, OSError) as error:
        detail = getattr(error, "stderr", "") or str(error)
        detail = detail.strip().splitlines()[-1] if detail.strip() else error
        return [(name, False, f"could not build the program: {detail}", 0.0)]
    seed = test["seed"] if test["seed"] is not None else base_seed
    command = [str(binary), "--test", name, "--scenario", test["scenario"], "--seed", str(seed)]
    if hex_path:
        command += ["--program", str(hex_path), "--source", str(source)]
    if test["backpressure"] is not None:
        command += ["--backpressure", test["backpressure"]]
    try:
        result = subprocess.run(command, capture_output=True, text=True, timeout=TIMEOUT_SECONDS)
        output = result.stdout + result.stderr
        code = result.returncode
    except subprocess.TimeoutExpired as error:
        output = (error.stdout or b"").decode(errors="replace") if isinstance(error.stdout, bytes) else (error.stdout or "")
        code = None
    log_path.write_text(" ".join(command) + "\n" + output)
    elapsed = time.time() - start

    # Figure lines (NAME.rate) come first and the test's own line last
    verdict = [line for line in output.splitlines() if line.startswith(("PASS ", "FAIL "))]
    figures = []
    for line in verdict:
        figure, _, reason = line[len("PASS "):].partition(": ")
        if figure.startswith(name + "."):
            figures.append((figure, line.startswith("PASS "), (reason or "failed")[:400], None))
    figure_failed = any(not passed for _, passed, _, _ in figures)
    if code is None:
        return [(name, False, f"wall-clock time-out after {TIMEOUT_SECONDS} s", elapsed)] + figures
    if verdict and verdict[-1] == f"PASS {name}" and (code == 0 or (code == 1 and figure_failed)):
        return [(name, True, "", elapsed)] + figures
    if verdict and verdict[-1].startswith(f"FAIL {name}: "):
        return [(name, False, verdict[-1].split(": ", 1)[1][:400], elapsed)] + figures
    tail = output.strip().splitlines()[-1] if output.strip() else "no output"
    return [(name, False, f"testbench ended with code {code} and no result ({tail})", elapsed)] + figures


def main():
    parser = argparse.ArgumentParser(description="Runs the top-level tests.")
    parser.add_argument("--bin", required=True)
    parser.add_argument("--list", required=True, nargs="+", help="one or more test lists")
    parser.add_argument("--build", required=True)
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 1)
    parser.add_argument("--seed", type=int, default=7)
    parser.add_argument("--only", nargs="*", help="run only these test names")
    parser.add_argument("--prefix", default="top", help="prefix of the reported test names")
    parser.add_argument("--skip-kind", nargs="*", default=[], help="leave out the tests of these kinds")
    args = parser.parse_args()

    binary = Path(args.bin).resolve()
    if not binary.exists():
        print(f"test-top: testbench {binary} is missing")
        return 2
    build = Path(args.build).resolve()
    tests = [test for path in args.list for test in read_list(path)]
    if args.only:
        tests = [t for t in tests if t["name"] in args.only]
    tests = [t for t in tests if t["kind"] not in args.skip_kind]
    tests.sort(key=lambda test: -LONG_TESTS.get(test["name"], 0))
    label = "test-top" if args.prefix == "top" else f"test-top ({args.prefix})"
    print(f"{label}: {len(tests)} tests on {args.jobs} jobs, logs in {build / 'logs'}", flush=True)

    results = 0
    failures = 0
    unlisted = []
    known = load_known()
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        futures = {pool.submit(run_one, t, binary, build, args.seed, args.prefix): t for t in tests}
        for future in concurrent.futures.as_completed(futures):
            for name, passed, reason, elapsed in future.result():
                # Print the wall time of each test, which the CI logs keep, and none on a figure line
                took = "" if elapsed is None else f" ({elapsed:.1f} s)"
                if passed:
                    print(f"PASS {name}{took}", flush=True)
                else:
                    failures += 1
                    if name not in known:
                        unlisted.append(name)
                    print(f"FAIL {name}: {reason}{took}", flush=True)
                results += 1
    print(f"{label}: {results - failures} passed, {failures} failed", flush=True)

    # Fail on a result that the known issues do not list
    if unlisted:
        print(f"{label}: {len(unlisted)} failed results not listed in {KNOWN_FILE.relative_to(ROOT)}", flush=True)
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
