#!/usr/bin/env python3
"""Assembling a test source and building the model's memory image from its data directives"""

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
