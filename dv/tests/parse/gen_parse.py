#!/usr/bin/env python3
"""Parse-and-rewrite, gather and extract rate program generator"""

import argparse
import json
import random
import struct
import sys
from pathlib import Path

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE))
import parse_ref  # noqa: E402
import schedule  # noqa: E402

DESCRIPTORS = 0x1000
ZERO_AREA = 0x8100
KEYS = schedule.KEYS
KEY_WORDS = 10
RING = 0x20000
RING_BYTES = 0x20000
LARGEST_FRAME = 9216
TIMED_ORG = 64
DMEM_BYTES = 262144


# Ring placement: a 128-byte boundary plus 64 x ((k / 8) mod 2) + 8 x (k mod 8)
def place_frames(frames):
    starts = []
    free = RING
    for index, frame in enumerate(frames):
        skew = 64 * ((index // 8) % 2) + 8 * (index % 8)
        start = ((free + 127) & ~127) + skew
        if start + len(frame) > RING + RING_BYTES - LARGEST_FRAME:
            raise SystemExit("generator: the corpus does not fit in the ring without wrapping")
        starts.append(start)
        free = start + len(frame)
    return starts, free


def image_bytes(size, regions):
    data = bytearray(size)
    for addr, payload in regions:
        data[addr:addr + len(payload)] = payload
    return bytes(data)


def write_region(out, name, base, data):
    data = data + bytes((-len(data)) % 8)
    path = out / f"{name}.bin"
    path.write_bytes(data)
    return f"data {base:#x} {len(data)} file:{path.name}"


def parse_program(name, batches, seed, out):
    rng = random.Random(seed)
    packets = parse_ref.corpus(rng, 16 * batches)
    frames = [bytes(packet) for packet in packets]
    starts, ring_end = place_frames(frames)
    expected = [parse_ref.expect(packet) for packet in packets]

    # Descriptors, the zero area and the ring as loaded, and as the program must leave them
    # The loop reads the descriptors of two batches past the last
    low = bytearray(DESCRIPTORS + 64 * (batches + 2))
    for index, start in enumerate(starts):
        struct.pack_into("<I", low, DESCRIPTORS + 4 * index, start)
    # Extracts of frames that are not parsed may read a few hundred bytes past the last frame
    ring_size = (ring_end - RING + 512 + 63) & ~63
    ring_in = bytearray(ring_size)
    ring_out = bytearray(ring_size)
    for start, frame, result in zip(starts, frames, expected):
        ring_in[start - RING:start - RING + len(frame)] = frame
        ring_out[start - RING:start - RING + len(frame)] = result["frame"]
    keys = bytearray(64 * KEY_WORDS * batches)
    defined = bytearray(len(keys))
    for index, result in enumerate(expected):
        batch, lane = divmod(index, 16)
        for word, value in enumerate(result["key"]):
            if value is None:
                continue
            offset = 64 * (KEY_WORDS * batch + word) + 4 * lane
            struct.pack_into("<I", keys, offset, value)
            defined[offset:offset + 4] = b"\xff" * 4

    lines = [
        f"; Parse and rewrite of {16 * batches} frames in batches of 16, written by dv/tests/parse/gen_parse.py",
        ";! expect halt",
        ";! " + write_region(out, f"{name}.low", 0, bytes(low)),
        ";! " + write_region(out, f"{name}.ring", RING, bytes(ring_in)),
        f";! data {ZERO_AREA:#x} 32 zero",
        f";! data {KEYS:#x} {len(keys)} zero",
        f";! check {KEYS:#x} {len(keys)}",
        f";! check {RING:#x} {ring_size}",
    ]
    body, prologue, loop_setup, stats = schedule.parse_loop()
    start_pc = TIMED_ORG
    end_pc = TIMED_ORG + 1 + len(body)
    lines.append(f";! measure {name} {start_pc} {end_pc}")
    lines += ["        " + line for line in prologue]
    lines.append(f"        .org {TIMED_ORG}")
    lines.append("        " + " | ".join([f"loopi {batches}, batch_end"] + loop_setup))
    for index, bundle in enumerate(body):
        label = "batch_end: " if index == len(body) - 1 else "        "
        lines.append(label + bundle)
    lines += ["        addi r3, r0, 1", "        halt"]

    (out / f"{name}.expect.json").write_text(json.dumps({
        "ring": RING, "ring_out": ring_out.hex(), "keys": KEYS, "key_bytes": keys.hex(),
        "key_defined": defined.hex(), "starts": starts, "frames": [f.hex() for f in frames],
        "verdicts": [r["verdict"] for r in expected], "kinds": [r["kind"] for r in expected],
    }))
    meta = {"packets": 16 * batches, "batches": batches, "slots": stats, "dump": [[KEYS, len(keys)], [RING, ring_size]]}
    return lines, meta


# Back-to-back gathers to random words, and gathers with every lane in one bank or sub-bank
def gather_program(name, gathers, seed, out):
    rng = random.Random(seed)
    region = 0x8000
    indices = bytearray()
    for _ in range(16 * 16):
        indices += struct.pack("<I", 4 * rng.randrange(region // 4))
    lines = [
        f"; {gathers} back-to-back 16-lane gathers to random words, written by dv/tests/parse/gen_parse.py",
        ";! expect halt",
        f";! data 0x0 {region} random",
        ";! " + write_region(out, f"{name}.index", 0x10000, bytes(indices)),
        f";! data 0x18000 {16 * 64} zero",
        f";! check 0x18000 {16 * 64}",
    ]
    prologue = ["li r1, 0x10000"]
    prologue += [f"vld v{16 + index}, {64 * index}(r1)" for index in range(16)]
    prologue += ["viota.32 v10", "vslli.32 v11, v10, 6", "vslli.32 v12, v10, 7", "li r2, 0x18000"]

    # Timed code from TIMED_ORG, one bundle per line; lane i of v11 is at 64 i, of v12 at 128 i
    timed = [f"loopi {gathers // 16}, gather_end"]
    timed += [f"vldg v{index % 8}, r0, v{16 + index}" for index in range(16)]
    timed[-1] = "gather_end: " + timed[-1]
    drained = len(timed)
    timed += ["vor.32 v8, v0, v1 | vst v7, 0(r2)", "vst v0, 64(r2)", "vst v1, 128(r2)"]
    one_bank = len(timed)
    timed += ["vldg v13, r0, v11", "vst v13, 192(r2)", "nop"]
    one_sub_bank = len(timed)
    timed += ["vldg v14, r0, v12", "vst v14, 256(r2)", "vst v8, 320(r2)", "halt"]
    lines += [
        f";! measure {name} {TIMED_ORG} {TIMED_ORG + drained}",
        f";! measure {name}_one_bank {TIMED_ORG + one_bank} {TIMED_ORG + one_bank + 1}",
        f";! measure {name}_one_sub_bank {TIMED_ORG + one_sub_bank} {TIMED_ORG + one_sub_bank + 1}",
    ]
    lines += ["        " + line for line in prologue]
    lines.append(f"        .org {TIMED_ORG}")
    lines += [("" if line.startswith("gather_end") else "        ") + line for line in timed]
    return lines, {"gathers": gathers}


# The same field of 16 frames at the ring placement, extracted back to back (DR-10)
def extract_program(name, extracts, seed, out):
    rng = random.Random(seed)
    frames = [bytes(rng.randrange(256) for _ in range(rng.randrange(64, 300))) for _ in range(16)]
    starts, ring_end = place_frames(frames)
    ring = bytearray((ring_end - RING + 64 + 63) & ~63)
    for start, frame in zip(starts, frames):
        ring[start - RING:start - RING + len(frame)] = frame
    low = bytearray(64)
    for index, start in enumerate(starts):
        struct.pack_into("<I", low, 4 * index, start)
    lines = [
        f"; {extracts} back-to-back extracts of one field of 16 frames at the ring placement, written by "
        "dv/tests/parse/gen_parse.py",
        ";! expect halt",
        ";! " + write_region(out, f"{name}.desc", DESCRIPTORS, bytes(low)),
        ";! " + write_region(out, f"{name}.ring", RING, bytes(ring)),
    ]
    prologue = [f"li r1, {DESCRIPTORS:#x}", "vld v1, 0(r1)"]
    fields = [(8 * rng.randrange(0, 14) + rng.randrange(8), rng.randint(1, 32)) for _ in range(16)]
    body = [f"vxtr v{2 + index % 16}, v1, {pos}, {width}" for index, (pos, width) in enumerate(fields)]
    start_pc = TIMED_ORG + 1
    end_pc = TIMED_ORG + len(body)
    lines.append(f";! measure {name} {start_pc} {end_pc}")
    lines += ["        " + line for line in prologue]
    lines.append(f"        .org {TIMED_ORG}")
    lines.append(f"        loopi {extracts // 16}, extract_end")
    lines += ["        " + line for line in body[:-1]]
    lines.append("extract_end: " + body[-1])
    lines.append("        halt")
    return lines, {"extracts": extracts, "window": len(body) - 1}


GENERATORS = {"parse": parse_program, "gather": gather_program, "extract": extract_program}


def main():
    parser = argparse.ArgumentParser(description="Writes the parse, gather and extract rate programs.")
    parser.add_argument("--list", required=True)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()
    out = Path(args.out)
    out.mkdir(parents=True, exist_ok=True)
    manifest = []
    for line in Path(args.list).read_text().splitlines():
        line = line.split("#", 1)[0].strip()
        if not line:
            continue
        name, kind, *options = line.split()
        params = dict(option.split("=", 1) for option in options)
        count = int(params["count"])
        seed = int(params["seed"])
        print(f"gen_parse: writing {name} ({kind}, count {count}, seed {seed})", flush=True)
        lines, meta = GENERATORS[kind](name, count, seed, out)
        source = out / f"{name}.s"
        source.write_text("\n".join(lines) + "\n")
        manifest.append({"name": name, "kind": kind, "source": str(source), "meta": meta})
    (out / "manifest.json").write_text(json.dumps(manifest, indent=1))
    return 0


if __name__ == "__main__":
    sys.exit(main())
