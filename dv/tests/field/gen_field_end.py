#!/usr/bin/env python3
"""Field extract and insert generator for fields that end on the last byte of data memory"""

import sys

from field_text import join, run

DMEM_BYTES = 262144
REGION = 128


def program():
    top = DMEM_BYTES
    lines = [
        "; Every field width 1 to 32 at every bit offset 0 to 7, placed so that lane i",
        "; ends i bytes below the top of data memory, written by dv/tests/field/gen_field_end.py.",
        "; Lane 0 ends on the last byte, so the last bit of each field falls on every bit of",
        "; that byte and no access may raise RANGE; a byte offset in the position moves the",
        "; lane bases down by up to three bytes.",
        f";! data {top - REGION:#x} {REGION} random",
        ";! data 0x0 256 random",
        f";! check {top - REGION:#x} {REGION}",
        ";! expect halt",
    ]
    body = [
        "; lane offsets 0 to -15 and insert data",
        "viota.32 v30",
        "vbcst.32 v29, r0",
        "vsub.32 v30, v29, v30",
        "vld v28, 0(r0)",
        "vld v27, 64(r0)",
    ]

    # One extract, one insert and one extract of the inserted field per width and offset
    count = 0
    for width in range(1, 33):
        for bit in range(8):
            last = (bit + width - 1) // 8
            byte = (width + bit) % 4
            base = top - 1 - last - byte
            data = "v28" if count % 2 else "v27"
            body += [
                f"li r5, {base:#x}",
                "vbcst.32 v2, r5",
                "vadd.32 v3, v30, v2",
                f"vxtr v{10 + count % 16}, v3, {8 * byte + bit}, {width}",
                f"vins {data}, v3, {8 * byte + bit}, {width}",
                f"vxtr v{10 + (count + 8) % 16}, v3, {8 * byte + bit}, {width}",
            ]
            count += 1
    body.append("halt")
    return join(lines, body)


def main():
    return run(program, "Writes the program of fields that end on the last byte of memory.", "gen_field_end")


if __name__ == "__main__":
    sys.exit(main())
