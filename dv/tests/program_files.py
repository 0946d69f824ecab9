#!/usr/bin/env python3
"""Test programs: assembling, the model's memory image and testbench runs"""

import re
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent.parent
ASSEMBLER = ROOT / "dv" / "asm" / "bmt_asm.py"
DATA = re.compile(r"^;! data (\S+) (\S+) (\S+)")


def assemble(source):
    """Returns (hex path, bundle count); raises RuntimeError with the assembler's message"""
    hex_path = Path(source).with_suffix(".hex")
    result = subprocess.run([sys.executable, str(ASSEMBLER), str(source), "-o", str(hex_path)],
                            capture_output=True, text=True)
    if result.returncode != 0:
        lines = result.stderr.strip().splitlines() or ["failed"]
        raise RuntimeError("assembler: " + lines[-1])
    return hex_path, sum(1 for line in hex_path.read_text().splitlines() if line.strip())


def model_image(source):
    """Data directives of a source as a memory image for the model's runner"""
    lines = []
    for line in Path(source).read_text().splitlines():
        match = DATA.match(line)
        if not match:
            continue
        addr, length, fill = int(match.group(1), 0), int(match.group(2), 0), match.group(3)
        if fill.startswith("file:"):
            data = (Path(source).parent / fill[5:]).read_bytes()
        elif fill == "zero":
            data = bytes(length)
        else:
            raise RuntimeError(f"fill {fill} has no fixed contents")
        lines.append(f"@{addr:x}")
        lines += [" ".join(f"{byte:02x}" for byte in data[index:index + 32]) for index in range(0, len(data), 32)]
    path = Path(source).with_suffix(".dmem")
    path.write_text("\n".join(lines) + "\n")
    return path


def run_testbench(binary, test_name, hex_path, source, seed, log_path, timeout):
    """Runs one program on the testbench and logs it; returns (output, exit code or None on a time-out)"""
    command = [str(binary), "--test", test_name, "--program", str(hex_path), "--source", str(source),
               "--seed", str(seed)]
    try:
        result = subprocess.run(command, capture_output=True, text=True, timeout=timeout)
        output, code = result.stdout + result.stderr, result.returncode
    except subprocess.TimeoutExpired as error:
        output = error.stdout.decode(errors="replace") if isinstance(error.stdout, bytes) else (error.stdout or "")
        code = None
    Path(log_path).write_text(" ".join(command) + "\n" + output)
    return output, code


def testbench_verdict(output, code, timeout):
    """Returns (passed, reason) from the testbench's last result line and exit code"""
    verdict = [line for line in output.splitlines() if line.startswith(("PASS ", "FAIL "))]
    if code is None:
        return False, f"wall-clock time-out after {timeout} s"
    if code == 0 and verdict and verdict[-1].startswith("PASS "):
        return True, ""
    if verdict and verdict[-1].startswith("FAIL "):
        return False, verdict[-1].split(": ", 1)[1] if ": " in verdict[-1] else "failed"
    tail = output.strip().splitlines()[-1] if output.strip() else "no output"
    return False, f"testbench ended with code {code} and no result ({tail})"
