#!/usr/bin/env python3
"""Assembled programs on the model runner"""

import os
import random
import re
import subprocess
import sys
import tempfile
import zlib

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
sys.path.insert(0, os.path.join(ROOT, "dv", "asm"))
import bmt_asm  # noqa: E402

results = []


def check(name, condition, reason):
    results.append(condition)
    print(f"PASS {name}" if condition else f"FAIL {name}: {reason}", flush=True)


def run(runner, source, dmem=None, extra=()):
    """Assembles and runs a program; returns (exit status, output lines, final scalar registers)"""
    with tempfile.TemporaryDirectory() as folder:
        program = os.path.join(folder, "prog.hex")
        with open(program, "w", encoding="utf-8") as handle:
            handle.write("".join(line + "\n" for line in bmt_asm.to_hex_lines(bmt_asm.assemble(source))))
        command = [runner, program, *extra]
        if dmem is not None:
            image = os.path.join(folder, "dmem.hex")
            with open(image, "w", encoding="utf-8") as handle:
                for addr, data in dmem.items():
                    handle.write(f"@{addr:x}\n" + " ".join(f"{b:02x}" for b in data) + "\n")
            command += ["--dmem", image]
        done = subprocess.run(command, capture_output=True, text=True, timeout=60)
    lines = done.stdout.splitlines()
    registers = {}
    for line in lines:
        for index, value in re.findall(r" r(\d+)=([0-9a-f]{8})", line):
            registers[int(index)] = int(value, 16)
    return done.returncode, lines, registers


def test_sum_loop(runner):
    source = """
            li r1, 10
            loop r1, body_end
            add r2, r2, r1
    body_end: addi r1, r1, -1
            halt
    """
    status, lines, registers = run(runner, source)
    ok = status == 0 and registers.get(2) == 55 and lines[-1].startswith("halted after 23 bundles, pc 005")
    check("program_sum_loop", ok, f"status {status}, r2 {registers.get(2)}, last '{lines[-1] if lines else ''}'")


def test_checksum_and_crc(runner):
    data = bytes(range(1, 40))
    words = sum((data[i] << 8) | (data[i + 1] if i + 1 < len(data) else 0) for i in range(0, len(data), 2))
    while words >> 16:
        words = (words & 0xFFFF) + (words >> 16)
    expected_checksum = ~words & 0xFFFF
    source = f"""
            li r1, 0x400
            li r2, {len(data)}
            li r5, 0x120
            li r6, 0x04C11DB7
            li r7, -1
            cctx ctx0, 0, r5, r0
            cctx ctx0, 1, r6, r0
            cctx ctx0, 2, r7, r0
            cctx ctx0, 3, r7, r0
            ccrcsum r10, r1, r2, r0, ctx0
            halt
    """
    status, _, registers = run(runner, source, {0x400: data})
    ok = status == 0 and registers.get(10) == zlib.crc32(data) and registers.get(11) == expected_checksum
    check("program_crc_and_checksum", ok, f"status {status}, r10 {registers.get(10)}, r11 {registers.get(11)}")


def test_crcctx_pseudo(runner):
    data = b"123456789"
    source = """
            crcctx ctx2, 32, 0x1EDC6F41, 0xFFFFFFFF, 0xFFFFFFFF, 1, r20, r21
            li r1, 0x100
            li r2, 9
            ccrc r3, r1, r2, ctx2
            halt
    """
    try:
        status, _, registers = run(runner, source, {0x100: data})
    except bmt_asm.AsmError as error:
        check("program_crcctx_crc32c", False, str(error))
        return
    check("program_crcctx_crc32c", status == 0 and registers.get(3) == 0xE3069283,
          f"status {status}, r3 {registers.get(3)}")

    # A 64-bit context needs both halves of every field
    source = """
            crcctx ctx1, 64, 0xAD93D23594C93659, 0xFFFFFFFFFFFFFFFF, 0xFFFFFFFFFFFFFFFF, 1, r20, r21
            li r1, 0x100
            li r2, 9
            ccrc r4, r1, r2, ctx1
            halt
    """
    try:
        status, _, registers = run(runner, source, {0x100: data})
    except bmt_asm.AsmError as error:
        check("program_crcctx_crc64_nvme", False, str(error))
        return
    crc = (registers.get(5, 0) << 32) | registers.get(4, 0)
    check("program_crcctx_crc64_nvme", status == 0 and crc == 0xAE8B14860A799888, f"status {status}, crc {crc:#x}")


def test_fault_exit(runner):
    status, lines, _ = run(runner, "li r1, 0x102\nnop\nlw r2, 0(r1)\nhalt\n")
    ok = status == 1 and lines and lines[-1] == "2 pc 002 fault MISALIGNED slot 1"
    check("program_fault_exit", ok, f"status {status}, last '{lines[-1] if lines else ''}'")


def test_step_limit(runner):
    status, lines, _ = run(runner, "top: jmp top\n", extra=["--max-steps", "50", "--quiet"])
    ok = status == 2 and lines == ["50 step limit reached at pc 000"]
    check("program_step_limit", ok, f"status {status}, lines {lines}")


def test_decode_agreement(runner):
    # Compare the model's ILLEGAL decision with what the assembler can express
    rng = random.Random(5)
    cases = []
    for slot in range(4):
        for _ in range(120):
            op = rng.randrange(64) if rng.random() < 0.5 else rng.randrange(16)
            cases.append((slot, (op << 26) | rng.getrandbits(26)))
    disagreements = []
    with tempfile.TemporaryDirectory() as folder:
        program = os.path.join(folder, "prog.hex")
        with open(program, "w", encoding="utf-8") as handle:
            for slot, syllable in cases:
                handle.write(f"{syllable << (32 * slot):032x}\n")
        for pc, (slot, syllable) in enumerate(cases):
            done = subprocess.run([runner, program, "--pc", str(pc), "--max-steps", "1", "--quiet"],
                                  capture_output=True, text=True, timeout=60)
            model_illegal = f"fault ILLEGAL slot {slot}" in done.stdout
            text = bmt_asm.disassemble_syllable(slot, syllable, pc)
            try:
                expressible = text is not None and len(bmt_asm.assemble(f".org {pc}\n{text or 'nop'}\n")) == pc + 1
            except bmt_asm.AsmError:
                expressible = False
            if model_illegal == expressible:
                disagreements.append(f"slot {slot} {syllable:#010x}: model {done.stdout.strip()}, assembler {text}")
    check("program_decode_agreement", not disagreements,
          f"{len(disagreements)} of {len(cases)} differ: {disagreements[:4]}")


def main():
    runner = sys.argv[1]
    print("Running assembled programs on the model", flush=True)
    for test in (test_sum_loop, test_checksum_and_crc, test_crcctx_pseudo, test_fault_exit, test_step_limit,
                 test_decode_agreement):
        try:
            test(runner)
        except Exception as error:  # a crash is a failure of that test
            check(test.__name__, False, f"raised {type(error).__name__}: {error}")
    failed = results.count(False)
    print(f"programs: {len(results) - failed} passed, {failed} failed", flush=True)
    return 0


if __name__ == "__main__":
    sys.exit(main())
