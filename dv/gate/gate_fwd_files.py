#!/usr/bin/env python3
"""Frames, expected egress and program image of the netlist forwarding test"""

import argparse
import random
import subprocess
import sys
from pathlib import Path

HERE = Path(__file__).resolve().parent
FWD = HERE.parent / "tests" / "fwd"
sys.path.insert(0, str(FWD))
sys.path.insert(0, str(FWD.parent))
import fwd_frames  # noqa: E402
from program_files import assemble  # noqa: E402

PROGRAM = FWD / "fwd.s"
BEAT_BYTES = 64
USER_BITS = 64
MODEL_STEPS = 200000

# Frames: class, length with FCS, TTL (None draws one from 2 up), fault
FRAMES = [
    ("ipv4_tcp", 64, None, None),
    ("ipv4_udp", 129, None, None),
    ("ipv6_tcp", 200, None, None),
    ("ipv6_udp", 131, None, None),
    ("vlan_ipv4", 300, None, None),
    ("vlan_ipv6", 127, None, None),
    ("native_ipv4", 128, None, None),
    ("native_ipv6", 260, None, None),
    ("vxlan_ipv4", 190, None, None),
    ("vxlan_ipv6", 333, None, None),
    ("arp", 64, None, None),
    ("native_arp", 68, None, None),
    ("ipv4_udp", 150, 1, None),
    ("ipv4_tcp", 166, None, "fcs"),
    ("ipv6_tcp", 97, None, "upstream"),
    ("native_ipv4", 140, 0, None),
    ("ipv4_udp", 400, None, None),
]


def make_frames(seed):
    rng = random.Random(seed)
    frames = []
    for kind, length, ttl, error in FRAMES:
        frames.append(fwd_frames.frame_record(rng, kind, length, ttl, error))
    return frames


def beats(data):
    """Byte chunks of one frame on the stream, byte 0 in the low bits"""
    return [data[index:index + BEAT_BYTES] for index in range(0, len(data), BEAT_BYTES)]


def beat_word(chunk, last, user, extra=()):
    """One memory line: extra 64-bit fields, then tuser, tlast, tkeep and tdata, most significant first"""
    word = 0
    for value in extra:
        word = (word << USER_BITS) | value
    word = (word << USER_BITS) | user
    word = (word << 1) | int(last)
    word = (word << BEAT_BYTES) | ((1 << len(chunk)) - 1)
    word = (word << 8 * BEAT_BYTES) | int.from_bytes(chunk.ljust(BEAT_BYTES, b"\0"), "little")
    bits = USER_BITS * (len(extra) + 1) + 1 + 9 * BEAT_BYTES
    return f"{word:0{(bits + 3) // 4}x}"


def ingress_lines(frames):
    lines = []
    for frame in frames:
        chunks = beats(frame["data"])
        for index, chunk in enumerate(chunks):
            last = index == len(chunks) - 1
            user = 0
            if index == 0 and last:
                user = (frame["meta"] & ~1) | int(frame["upstream"])
            elif index == 0:
                user = frame["meta"]
            elif last:
                user = int(frame["upstream"])
            lines.append(beat_word(chunk, last, user))
    return lines


def egress_lines(expected):
    """Each beat with the tuser bits the interface defines for it and a mask of them"""
    lines = []
    for frame in expected:
        chunks = beats(frame["data"])
        for index, chunk in enumerate(chunks):
            last = index == len(chunks) - 1
            if index == 0 and last:
                user, mask = (frame["meta"] & ~1) | int(frame["error"]), (1 << 64) - 1
            elif index == 0:
                user, mask = frame["meta"], (1 << 64) - 1
            elif last:
                user, mask = int(frame["error"]), 1
            else:
                user, mask = 0, 0
            lines.append(beat_word(chunk, last, user, (mask,)))
    return lines


def run_model(model, hex_path, frames_path, out):
    """Egress of the reference model for the same frames, or exits on its failure"""
    egress_path = out / "model.egress"
    result = subprocess.run([str(model), str(hex_path), str(frames_path), str(egress_path), str(MODEL_STEPS)],
                            capture_output=True, text=True, timeout=600)
    (out / "model.log").write_text(result.stdout + result.stderr)
    if result.returncode != 0:
        sys.exit(f"FAIL gate-program: the reference model ended with code {result.returncode}, see {out / 'model.log'}")
    return fwd_frames.read_egress(egress_path)[1]


def assemble_program(out):
    """Assembles the forwarding program in out and writes program.hex for the testbench, or exits"""
    source = out / PROGRAM.name
    source.write_text(PROGRAM.read_text())
    try:
        hex_path, bundles = assemble(source)
    except RuntimeError as error:
        sys.exit(f"FAIL gate-program: {error}")
    program_lines = [line.strip() for line in hex_path.read_text().splitlines() if line.strip()]
    (out / "program.hex").write_text("\n".join(program_lines) + "\n")
    return hex_path, bundles


def main():
    parser = argparse.ArgumentParser(description="Writes the files of the netlist forwarding test.")
    parser.add_argument("--out", required=True, help="folder for the files")
    parser.add_argument("--model", required=True, help="forwarding runner of the reference model")
    parser.add_argument("--seed", type=int, default=61)
    args = parser.parse_args()
    out = Path(args.out).resolve()
    out.mkdir(parents=True, exist_ok=True)

    hex_path, bundles = assemble_program(out)

    # Build the frames and the expected egress with scapy
    frames = make_frames(args.seed)
    frames_path = out / "frames.txt"
    fwd_frames.write_frames(frames_path, frames)
    expected = [item for item in (fwd_frames.forward(frame) for frame in frames) if item is not None]

    # Compare the model's egress with scapy's before the simulation
    model_egress = run_model(args.model, hex_path, frames_path, out)
    if len(model_egress) != len(expected):
        sys.exit(f"FAIL gate-program: the model sends {len(model_egress)} frames, scapy expects {len(expected)}")
    for index, (got, want) in enumerate(zip(model_egress, expected)):
        if (got["data"], got["meta"], got["error"]) != (want["data"], want["meta"], want["error"]):
            sys.exit(f"FAIL gate-program: model egress frame {index} ({want['kind']}) differs from scapy's")

    # Write the memory files and the plusargs of the testbench
    rx = ingress_lines(frames)
    tx = egress_lines(expected)
    (out / "rx_beats.hex").write_text("\n".join(rx) + "\n")
    (out / "tx_beats.hex").write_text("\n".join(tx) + "\n")
    plusargs = [f"+program={out / 'program.hex'}", f"+bundles={bundles}", f"+rx={out / 'rx_beats.hex'}",
                f"+rx_beats={len(rx)}", f"+rx_frames={len(frames)}", f"+tx={out / 'tx_beats.hex'}",
                f"+tx_beats={len(tx)}", f"+tx_frames={len(expected)}"]
    (out / "plusargs.f").write_text("\n".join(plusargs) + "\n")
    stomped = sum(1 for frame in expected if frame["error"])
    print(f"gate-program: {bundles} bundles, {len(frames)} frames in {len(rx)} beats "
          f"({sum(len(frame['data']) for frame in frames)} bytes), {len(expected)} expected out in {len(tx)} beats, "
          f"{stomped} of them stomped; the model's egress equals scapy's")
    return 0


if __name__ == "__main__":
    sys.exit(main())
