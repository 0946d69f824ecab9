#!/usr/bin/env python3
"""Field extract and insert generator for a frame that arrives slowly"""

import sys

from field_text import join, run

FRAME_BYTES = 2200
BEAT_BYTES = 64
BEAT_GAP = 300
BOUNDARIES = 32
LOW_DATA = 0x4000
BELOW_RING = 0x1FFC0

# Fields that start in the last byte of a word and end in the next one, with
# a start bit above the width, lead each boundary's group
LEADERS = [(7, 2), (7, 3), (7, 4), (7, 5), (7, 6), (6, 3), (6, 4), (6, 5), (5, 4), (0, 12), (3, 20), (1, 9)]


def combos():
    """Every width 1 to 32 at every bit offset 0 to 7, with a byte offset that varies"""
    result = []
    for width in range(1, 33):
        for bit in range(8):
            byte = (width + 3 * bit) % 4
            result.append((byte, bit, width))
    return result


def program():
    lines = [
        "; Field extracts and inserts across the 64-byte beats of a frame that is still",
        "; arriving, written by dv/tests/field/gen_field_ring.py. Lanes 0 to 7 start in the",
        "; eight bytes below a beat that is not yet written, so that every field that runs",
        "; into the next word must wait for that beat, and a byte offset in the position",
        "; moves them up to three bytes into it. After tlast, fields that cross words",
        "; outside the ring must not wait for the ring's free space.",
        f";! frame {FRAME_BYTES}",
        f";! rx_beat_gap {BEAT_GAP}",
        f";! data {LOW_DATA:#x} 1024 random",
        f";! data {BELOW_RING:#x} 64 random",
        f";! data {LOW_DATA + 0x1000:#x} 64 random",
        "; r7 frame start, v30 lane offsets (lanes 0 to 7 from -8, lanes 8 to 15 a beat lower)",
    ]
    body = [
        "li r1, 0x1",
        "msetl m1, r1",
        "li r2, 0x3FFFF",
        "li r3, 0xFF00",
        "msetl m2, r3",
        "li r4, 72",
        "viota.32 v30",
        "vbcst.32 v29, r4",
        "vsub.32 v30, v30, v29, m2",
        f"li r4, {LOW_DATA + 0x1000:#x}",
        "vld v28, 0(r4)",
        "; wait for the first beat",
        "spin: rxpop v1, m1",
        "vext r5, v1, 0",
        "beq r5, r0, spin",
        "and r7, r5, r2",
    ]

    # Each group starts with a leader and then takes a stride of the sweep, so
    # that every group mixes short and long fields
    ordered = combos()
    sweep = [ordered[(index * 37) % len(ordered)] for index in range(len(ordered))]
    per_group = (len(sweep) + BOUNDARIES - 1) // BOUNDARIES
    destination = 0
    for group in range(BOUNDARIES):
        boundary = BEAT_BYTES * (group + 2)
        leader_bit, leader_width = LEADERS[group % len(LEADERS)]
        entries = [(0, leader_bit, leader_width)] + sweep[group * per_group:(group + 1) * per_group]
        body.append(f"; beat {group + 2} at byte {boundary}")
        base = "v3" if group % 2 else "v4"
        body += [
            f"li r5, {boundary - 8}",
            "add r6, r7, r5",
            "vbcst.32 v2, r6",
            f"vadd.32 {base}, v30, v2",
        ]
        for byte, bit, width in entries:
            body.append(f"vxtr v{10 + destination % 18}, {base}, {8 * byte + bit}, {width}")
            destination += 1

        # One insert across the boundary, read back at once
        byte, bit, width = 0, (group * 3) % 8, 1 + (group * 7) % 32
        body.append(f"li r5, {boundary - 8}")
        body.append("add r6, r7, r5")
        body.append("vbcst.32 v2, r6")
        body.append("vadd.32 v5, v30, v2")
        body.append(f"vins v28, v5, {bit}, {width}")
        body.append(f"vxtr v{10 + destination % 18}, v5, {bit}, {width}")
        destination += 1

    # Wait for tlast, then fields in the frame's last words
    body += [
        "; wait for tlast, then fields in the frame's last words",
        "wait: rxstat v6, v1, m1",
        "vext r8, v6, 0",
        "bge r8, r0, wait",
        f"li r5, {FRAME_BYTES - 13}",
        "add r6, r7, r5",
        "vbcst.32 v2, r6",
        "vadd.32 v5, v30, v2",
    ]
    for bit, width in [(7, 2), (0, 32), (5, 17), (3, 29), (6, 11), (1, 24), (7, 26), (2, 8)]:
        body.append(f"vxtr v{10 + destination % 18}, v5, {bit}, {width}")
        destination += 1

    # Fields that cross words outside the ring, with ring bytes still unwritten
    body.append("; fields that cross words outside the ring while its free space is unwritten")
    for address in (LOW_DATA + 0x100, LOW_DATA + 0x1F8, BELOW_RING + 8):
        body += [
            f"li r6, {address:#x}",
            "vbcst.32 v2, r6",
            "viota.32 v5",
            "vadd.32 v5, v5, v2",
        ]
        for bit, width in [(7, 2), (0, 32), (4, 13), (6, 27), (2, 30), (7, 9)]:
            body.append(f"vxtr v{10 + destination % 18}, v5, {bit}, {width}")
            destination += 1
    body += [
        f"li r6, {LOW_DATA + 0x200:#x}",
        "vbcst.32 v2, r6",
        "viota.32 v5",
        "vslli.32 v5, v5, 2",
        "vadd.32 v5, v5, v2",
        "vins v28, v5, 21, 19",
        "vxtr v10, v5, 16, 32",
        "halt",
    ]
    return join(lines, body)


def main():
    return run(program, "Writes the field program for a frame that arrives slowly.", "gen_field_ring")


if __name__ == "__main__":
    sys.exit(main())
