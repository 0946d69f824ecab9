#!/usr/bin/env python3
"""CRC reorder buffer stress test generator"""

import argparse
import random
import zlib
from pathlib import Path

ROUNDS = 8
SHORTS = 15
LONG_START = 0x1000
LONG_STEP = 0x505
LONG_LENGTH = 1000
LONG_LENGTH_STEP = 150
SHORT_START = 0x4040
SHORT_ROUND_STEP = 0x800
SHORT_STEP = 128
SHORT_LENGTH = 64
HEAD_START = 0x4000
HEAD_STEP = 0x800
RANDOM_START = 0x4000
RANDOM_BYTES = 0x4000
RANDOM_SEED = 2026
RESULTS = 0xC000
RESULT_STEP = 128


def ramp(start, length):
    """Bytes of the ramp fill, each the low byte of its address"""
    return bytes((start + index) & 0xFF for index in range(length))


def random_bytes():
    """Bytes of the file-filled region, the same on every run of the generator"""
    source = random.Random(RANDOM_SEED)
    return bytes(source.randrange(256) for _ in range(RANDOM_BYTES))


def region(start, length, memory):
    """Data memory bytes: the file region from memory, ramp elsewhere"""
    if RANDOM_START <= start and start + length <= RANDOM_START + RANDOM_BYTES:
        return memory[start - RANDOM_START:start - RANDOM_START + length]
    assert start + length <= RANDOM_START
    return ramp(start, length)


def checksum(data):
    """Internet checksum of big-endian 16-bit words, odd length padded with zero"""
    if len(data) % 2:
        data += b"\0"
    total = 0
    for index in range(0, len(data), 2):
        total += data[index] << 8 | data[index + 1]
        total = (total & 0xFFFF) + (total >> 16)
    return ~total & 0xFFFF


def expected_words(memory):
    words = []
    for round_index in range(ROUNDS):
        start = LONG_START + LONG_STEP * round_index
        length = LONG_LENGTH + LONG_LENGTH_STEP * round_index
        results = RESULTS + RESULT_STEP * round_index
        words.append((results, zlib.crc32(region(HEAD_START + HEAD_STEP * round_index, 64, memory))))
        for short in range(SHORTS):
            address = SHORT_START + SHORT_ROUND_STEP * round_index + SHORT_STEP * short
            words.append((results + 4 + 4 * short, zlib.crc32(region(address, SHORT_LENGTH, memory))))
        words.append((results + 64, checksum(region(start + 1, length - 3, memory))))
        words.append((results + 68, zlib.crc32(region(start, length, memory))))
    return words


HEADER = """\
; Written by dv/tests/queue/gen_crc_rob.py; edit the generator, not this file.
;
; CRC blocks answered out of order, round after round, so that the CRC
; reader's reorder buffer fills and drains. Six gathers with every lane in
; sub-bank 0 hold that sub-bank; a one-block CRC-32 on sub-banks 0 to 15 waits
; behind them while fifteen one-block CRC-32s on sub-banks 16 to 31 are
; answered first. A long CRC-32 and a checksum with an odd start and length
; follow, and every round moves the long CRC's start by 0x605 bytes and its
; length by 150. Each result is compared with the model as it is written and,
; from data memory at the end, with zlib's CRC-32 and an RFC 1071 checksum of
; the bytes: a ramp below 0x4000, and the generator's random bytes from
; queue_crc_rob.bin up to 0x8000.
;! data 0x0 0x4000 ramp
;! data 0x4000 0x4000 file:queue_crc_rob.bin
;! data 0x8000 0x2000 ramp
;! data 0xA000 0x800 random
;! data 0xC000 0x400 zero
;! check 0xC000 0x400
"""

PROGRAM = f"""\
        crcctx ctx0, 32, 0x04C11DB7, 0xFFFFFFFF, 0xFFFFFFFF, 1, r20, r21
        viota.32 v1
        vslli.32 v2, v1, 7
        li r1, 0xA000
        li r2, {LONG_LENGTH}
        li r3, {LONG_START:#x}
        li r4, {SHORT_START:#x}
        li r6, {SHORT_LENGTH}
        li r7, {RESULTS:#x}
        li r5, {HEAD_START:#x}
        li r11, 64

        loopi {ROUNDS}, round_end
        vldg v10, r1, v2 | addi r9, r3, 1
        vldg v11, r1, v2 | addi r10, r2, -3
        vldg v12, r1, v2
        vldg v13, r1, v2
        vldg v14, r1, v2
        vldg v15, r1, v2
        ccrc r16, r5, r11, ctx0 | addi r5, r5, {HEAD_STEP:#x}
""" + "".join(f"        ccrc r{17 + short}, r4, r6, ctx0 | addi r4, r4, {SHORT_STEP}\n" for short in range(SHORTS)) + f"""\
        ccrc r13, r3, r2, ctx0
        csum r15, r9, r10, r0
        sw r16, 0(r7)
""" + "".join(f"        sw r{17 + short}, {4 + 4 * short}(r7)\n" for short in range(SHORTS)) + f"""\
        sw r15, 64(r7) | addi r3, r3, {LONG_STEP:#x}
        sw r13, 68(r7)
        addi r2, r2, {LONG_LENGTH_STEP}
        addi r4, r4, {SHORT_ROUND_STEP - SHORT_STEP * SHORTS}
round_end: addi r7, r7, {RESULT_STEP}
        halt
"""


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("-o", "--output", default=str(Path(__file__).resolve().parent.parent / "cases" / "queue_crc_rob.s"))
    args = parser.parse_args()
    memory = random_bytes()
    Path(args.output).with_suffix(".bin").write_bytes(memory)
    lines = [HEADER]
    lines += [f";! expect_word {address:#x} {value:#010x}\n" for address, value in expected_words(memory)]
    lines.append(PROGRAM)
    Path(args.output).write_text("".join(lines))
    print(f"gen_crc_rob: wrote {args.output}")


if __name__ == "__main__":
    main()
