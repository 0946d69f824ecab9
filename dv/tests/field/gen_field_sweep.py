#!/usr/bin/env python3
"""Field extract and insert sweep generator"""

import argparse
import random
import sys

SOURCE = 0x1000
TARGET = 0x3000
REGION = 4096
ROW_BYTES = 128


def program(seed):
    rng = random.Random(seed)
    lines = [
        "; Every field width 1 to 32 at every bit offset 0 to 7, written by dv/tests/field/gen_field_sweep.py",
        f";! data {SOURCE:#x} {REGION} random",
        f";! data {TARGET:#x} {REGION} random",
        f";! check {TARGET:#x} {REGION}",
        ";! expect halt",
    ]
    body = []

    # Lane i starts 12 bytes before the end of a 128-byte row plus i mod 8, so
    # that fields cross a word and the sub-bank 31 to 0 boundary of the row
    body += [
        f"li r1, {SOURCE:#x}",
        f"li r2, {TARGET:#x}",
        f"li r3, {ROW_BYTES - 12}",
        "viota.32 v1",
        "vslli.32 v2, v1, 8",
        "vandi.32 v3, v1, 7",
        "vadd.32 v2, v2, v3",
        "vbcst.32 v3, r3",
        "vadd.32 v2, v2, v3",
        "vbcst.32 v4, r1",
        "vadd.32 v4, v4, v2",
        "vbcst.32 v5, r2",
        "vadd.32 v5, v5, v2",
        "vld v6, 0(r1)",
        "vld v7, 64(r1)",
        "vcmp.ltu.32 m1, v6, v7",
        "vld v8, 128(r1)",
        "vld v9, 192(r1)",
    ]
    for vd in range(10, 30):
        body.append(f"vld v{vd}, {256 + 64 * (vd - 10)}(r1)")

    # One extract and one insert per width and bit offset, at varying byte offsets
    count = 0
    for width in range(1, 33):
        for bit in range(8):
            byte = rng.randrange(16) if (width + bit) % 3 else 15 - (width + bit) % 8
            pos = 8 * byte + bit
            mask = ", m1" if count % 5 == 4 else ""
            destination = 10 + count % 20
            data = 8 if count % 2 else 9
            body.append(f"vxtr v{destination}, v4, {pos}, {width}{mask}")
            body.append(f"vins v{data}, v5, {pos}, {width}{mask}")
            if count % 7 == 0:
                body.append(f"vxtr v{10 + (count + 10) % 20}, v5, {pos}, {width}")
            count += 1
    body.append("halt")
    return "\n".join(lines + ["        " + line for line in body]) + "\n"


def main():
    parser = argparse.ArgumentParser(description="Writes the field extract and insert sweep program.")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("-o", "--output")
    args = parser.parse_args()
    text = program(args.seed)
    if args.output:
        with open(args.output, "w", encoding="utf-8") as output:
            output.write(text)
    else:
        sys.stdout.write(text)
    return 0


if __name__ == "__main__":
    sys.exit(main())
