#!/usr/bin/env python3
"""Jobs, host memory and expected completions of the netlist job test"""

import argparse
import random
import subprocess
import sys
from pathlib import Path

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE))
import gate_fwd_files  # noqa: E402
from gate_fwd_files import fwd_frames  # noqa: E402

LINE = 64
JQ_BASE = 0x0000_0040_0000_0000
CQ_BASE = 0x0000_0040_0010_0000
PACKET_BASE = 0x0000_0041_0000_0000
RESULT_BASE = 0x0000_0042_0000_0000
BUFFER_STRIDE = 0x1000
JQ_LOG2 = 4
CQ_LOG2 = 4
DESC_BYTES = 64
CPL_BYTES = 16
SLVERR = 2
DECERR = 3
NO_RESULT = 1 << 6
MODEL_STEPS = 400000

# Jobs of each round: class, length, TTL (None draws one from 2 up), fault, result buffer size (None: length + 64).
# Faults: "malformed" sets a low address bit, "desc" fails the descriptor read, "read" the first packet beat,
# "write" the first result beat.
ROUNDS = [
    [
        ("ipv4_tcp", 64, None, None, None),
        ("ipv6_udp", 131, None, None, None),
        ("vlan_ipv4", 200, None, None, None),
        ("ipv4_udp", 150, 1, None, None),
        ("ipv4_tcp", 100, None, "malformed", None),
        ("native_ipv6", 260, None, "read", None),
        ("vxlan_ipv4", 190, None, None, None),
        ("arp", 64, None, None, None),
    ],
    [
        ("ipv6_tcp", 97, None, None, None),
        ("ipv4_udp", 120, None, "desc", None),
        ("native_ipv4", 140, 0, None, None),
        ("ipv4_udp", 400, None, "write", None),
        ("vlan_ipv6", 127, None, None, 100),
        ("vxlan_ipv6", 333, None, None, None),
        ("native_arp", 68, None, None, None),
        ("ipv4_tcp", 129, None, None, None),
    ],
]


def lines_of(image, addr, data):
    """Bytes into an image of 64-byte lines, keyed by line address"""
    for offset, byte in enumerate(data):
        line = (addr + offset) & ~(LINE - 1)
        image.setdefault(line, bytearray(LINE))[(addr + offset) % LINE] = byte


def build_round(rng, number, jobs, serial):
    """Host memory, error ranges and job records of one round"""
    image = {}
    errors = []
    records = []
    lines_of(image, CQ_BASE, bytes(CPL_BYTES << CQ_LOG2))
    for index, (kind, length, ttl, fault, size) in enumerate(jobs):
        frame = fwd_frames.frame_record(rng, kind, length, ttl)
        packet = PACKET_BASE + serial * BUFFER_STRIDE
        result = RESULT_BASE + serial * BUFFER_STRIDE
        serial += 1
        size = length + LINE if size is None else size
        meta = rng.randrange(1 << 64) & ~0xFFFF
        entry = JQ_BASE + DESC_BYTES * (index % (1 << JQ_LOG2))
        address = packet + 8 * rng.randrange(1, 8) if fault == "malformed" else packet
        descriptor = (address.to_bytes(8, "little") + result.to_bytes(8, "little")
                      + (len(frame["data"]) | size << 16).to_bytes(8, "little") + meta.to_bytes(8, "little"))
        lines_of(image, entry, descriptor.ljust(DESC_BYTES, b"\0"))
        lines_of(image, packet, frame["data"].ljust(-(-len(frame["data"]) // LINE) * LINE, b"\0"))

        # Result buffers start with random bytes, so that a stray write shows
        span = -(-max(size, len(frame["data"]) + 8) // LINE) * LINE + LINE
        lines_of(image, result, bytes(rng.randrange(256) for _ in range(span)))
        if fault == "desc":
            errors.append((number, "read", entry, entry + LINE - 1, SLVERR))
        elif fault == "read":
            errors.append((number, "read", packet, packet + LINE - 1, DECERR))
        elif fault == "write":
            errors.append((number, "write", result, result + LINE - 1, SLVERR))
        records.append({"frame": dict(frame, upstream=fault == "read"), "result": result, "span": span,
                        "fault": fault, "kind": kind})
    return image, errors, records, serial


def run_model(model, hex_path, rounds, out):
    """The model's end of every job, or exits on its failure"""
    setup = [f"rings {JQ_BASE:x} {JQ_LOG2} {CQ_BASE:x} {CQ_LOG2}"]
    for image, errors, records in rounds:
        setup.append("round")
        setup += [f"write {line:x} {data.hex()}" for line, data in sorted(image.items())]
        setup += [f"error {first:x} {last:x} {kind} {resp}" for _, kind, first, last, resp in errors]
        setup.append(f"jobs {len(records)}")
    setup_path = out / "model_setup.txt"
    ends_path = out / "model_ends.txt"
    setup_path.write_text("\n".join(setup) + "\n")
    result = subprocess.run([str(model), str(hex_path), str(setup_path), str(ends_path), str(MODEL_STEPS)],
                            capture_output=True, text=True, timeout=600)
    (out / "model.log").write_text(result.stdout + result.stderr)
    if result.returncode != 0:
        sys.exit(f"FAIL gate-program: the reference model ended with code {result.returncode}, see {out / 'model.log'}")
    ends = []
    for line in ends_path.read_text().splitlines():
        words = line.split()
        if words[0] == "round":
            ends.append([])
            continue
        ends[-1].append({"index": int(words[1], 16), "status": int(words[2], 16), "bytes": int(words[3], 16),
                         "meta": int(words[4], 16), "tagged": words[5] == "1", "address": int(words[6], 16),
                         "size": int(words[7], 16), "written": b"" if words[8] == "-" else bytes.fromhex(words[8])})
    return ends


def compare_scapy(records, ends, number):
    """Each result against the forwarding rules of scapy's frame, cut at the buffer size"""
    compared = 0
    for record, end in zip(records, ends):
        if not end["tagged"]:
            continue
        expected = fwd_frames.forward(record["frame"])
        if expected is None:
            sys.exit(f"FAIL gate-program: round {number} job {end['index']} has a result, scapy drops its frame")
        if expected["data"][:end["size"]] != end["written"]:
            sys.exit(f"FAIL gate-program: round {number} job {end['index']} ({record['kind']}): the model's result "
                     "differs from scapy's frame")
        compared += 1
    return compared


def hex_word(fields):
    """Fields of (value, bits), most significant first, as one hex word"""
    word = 0
    bits = 0
    for value, width in fields:
        word = word << width | (value & ((1 << width) - 1))
        bits += width
    return f"{word:0{(bits + 3) // 4}x}"


def check_lines(number, record, end, errors):
    """Every line of a job's result buffer: its expected bytes and the mask of those defined"""
    lines = []
    written = end["written"]
    undefined = [(first, last) for round_number, kind, first, last, _ in errors
                 if round_number == number and kind == "write"] if end["status"] & (1 << 3) else []
    for offset in range(0, record["span"], LINE):
        line = record["result"] + offset
        data = bytearray(record["image"][line])
        mask = (1 << LINE) - 1
        for byte in range(LINE):
            if offset + byte < len(written):
                data[byte] = written[offset + byte]
        if any(first <= line <= last for first, last in undefined):
            mask = 0
        lines.append(hex_word([(number, 8), (line, 64), (int.from_bytes(data, "little"), 8 * LINE), (mask, LINE)]))
    return lines


def main():
    parser = argparse.ArgumentParser(description="Writes the files of the netlist job test.")
    parser.add_argument("--out", required=True, help="folder for the files")
    parser.add_argument("--model", required=True, help="job runner of the reference model")
    parser.add_argument("--seed", type=int, default=71)
    args = parser.parse_args()
    out = Path(args.out).resolve()
    out.mkdir(parents=True, exist_ok=True)

    hex_path, bundles = gate_fwd_files.assemble_program(out)

    # Build the jobs of each round with scapy, then run them on the model
    rng = random.Random(args.seed)
    rounds = []
    serial = 0
    for number, jobs in enumerate(ROUNDS):
        image, errors, records, serial = build_round(rng, number, jobs, serial)
        for record in records:
            record["image"] = image
        rounds.append((image, errors, records))
    ends = run_model(args.model, hex_path, rounds, out)
    if len(ends) != len(rounds):
        sys.exit(f"FAIL gate-program: the model ended {len(ends)} rounds of {len(rounds)}")

    # Write the memory files and the plusargs of the testbench
    image_lines = []
    error_lines = []
    end_lines = []
    result_lines = []
    compared = 0
    for number, ((image, errors, records), round_ends) in enumerate(zip(rounds, ends)):
        if [end["index"] for end in round_ends] != list(range(len(records))):
            sys.exit(f"FAIL gate-program: the model's ends of round {number} are not one per job")
        compared += compare_scapy(records, round_ends, number)
        for line, data in sorted(image.items()):
            image_lines.append(hex_word([(number, 8), (line, 64), (int.from_bytes(data, "little"), 8 * LINE)]))
        for _, kind, first, last, resp in errors:
            error_lines.append(hex_word([(number, 8), (int(kind == "write"), 8), (first, 64), (last, 64), (resp, 8)]))
        for record, end in zip(records, round_ends):
            end_lines.append(hex_word([(number, 8), (end["index"], 16), (end["status"], 8), (end["bytes"], 16),
                                       (end["meta"], 64), (int(end["tagged"]), 8)]))
            result_lines += check_lines(number, record, end, errors)
    files = {"image": image_lines, "errors": error_lines, "ends": end_lines, "results": result_lines}
    plusargs = [f"+program={out / 'program.hex'}", f"+program_lines={bundles}", f"+rounds={len(rounds)}",
                f"+jq_base={JQ_BASE:x}", f"+jq_log2={JQ_LOG2}", f"+cq_base={CQ_BASE:x}", f"+cq_log2={CQ_LOG2}"]
    for name, lines in files.items():
        (out / f"{name}.hex").write_text("\n".join(lines) + "\n")
        plusargs += [f"+{name}={out / (name + '.hex')}", f"+{name}_lines={len(lines)}"]
    (out / "plusargs.f").write_text("\n".join(plusargs) + "\n")

    all_ends = [end for round_ends in ends for end in round_ends]
    statuses = {}
    for end in all_ends:
        statuses[end["status"]] = statuses.get(end["status"], 0) + 1
    print(f"gate-program: {bundles} bundles, {len(rounds)} rounds of {', '.join(str(len(e)) for e in ends)} jobs, "
          f"{sum(end['tagged'] for end in all_ends)} with a result ({compared} equal to scapy's frame), "
          f"{sum(bool(end['status'] & NO_RESULT) for end in all_ends)} released, statuses "
          + ", ".join(f"0x{status:02x} x{count}" for status, count in sorted(statuses.items())))
    return 0


if __name__ == "__main__":
    sys.exit(main())
