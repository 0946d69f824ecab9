#!/usr/bin/env python3
"""Protection information test generator"""

import argparse
import json
import random
import struct
import sys
from pathlib import Path

import pi_ref

DMEM_BYTES = 262144
CONST_BASE = 0x400
STATUS_BASE = 0x800
COUNT_ADDR = 0xA00
LOG_ADDR = 0xA40
LOG_ENTRIES = 32
DATA_BASE = 0x1000
TIMED_ORG = 160
WHOLE_CHECK_BYTES = 65536
RUN_BLOCKS = 8
LANES = 16

CONTEXTS = {
    "guard64": "crcctx ctx0, 64, 0xAD93D23594C93659, 0xFFFFFFFFFFFFFFFF, 0xFFFFFFFFFFFFFFFF, 1, r28, r29",
    "guard16": "crcctx ctx0, 16, 0x8BB7, 0, 0, 0, r28, r29",
}

# Constant vectors, in table order
CONSTANTS = ("guard_offsets", "tag_offsets", "index_high", "index_low", "index_app", "step", "ref_ones",
             "escape", "zero", "block_index", "odd_lanes", "guard_ones")
CONSTANT_REGISTERS = {
    "guard_offsets": "v20", "tag_offsets": "v21", "index_high": "v22", "index_low": "v23", "index_app": "v24",
    "step": "v25", "ref_ones": "v26", "escape": "v27", "zero": "v28", "block_index": "v29",
    "odd_lanes": "v9", "guard_ones": "v8",
}


class Layout:
    """Where blocks and tuples lie, and the passes needed to cover the blocks"""

    def __init__(self, fmt, name, size, blocks, offset, pass_blocks):
        self.fmt = fmt
        self.name = name
        self.size = size
        self.blocks = blocks
        self.tuple_size = fmt.size
        if name not in ("extended", "separate"):
            raise SystemExit(f"generator: unknown layout {name}")
        self.extended = name == "extended"
        self.distance = size + fmt.size if self.extended else size
        self.block_base = DATA_BASE + offset
        per_pass = min(blocks, pass_blocks)
        while self._end(per_pass) > DMEM_BYTES:
            per_pass //= 2
        if per_pass < RUN_BLOCKS or per_pass % RUN_BLOCKS or blocks % per_pass:
            raise SystemExit(f"generator: {blocks} blocks of {size} bytes do not make whole runs in data memory")
        self.per_pass = per_pass
        self.passes = blocks // per_pass
        self.meta_base = (self.block_base + per_pass * self.distance + 63) & ~63
        self.end = self._end(per_pass)
        if self.tuple_addr(0) % 4 or self.tuple_stride() % 4:
            raise SystemExit("generator: the tuples must be 4-byte aligned for the gathers and scatters")

    def _end(self, count):
        data_end = self.block_base + count * self.distance
        if self.extended:
            return data_end
        return ((data_end + 63) & ~63) + count * self.tuple_size

    def block_addr(self, index):
        return self.block_base + (index % self.per_pass) * self.distance

    def tuple_addr(self, index):
        index %= self.per_pass
        if self.extended:
            return self.block_base + index * self.distance + self.size
        return self.meta_base + index * self.tuple_size

    def tuple_base(self):
        return self.block_base if self.extended else self.meta_base

    def tuple_stride(self):
        return self.distance if self.extended else self.tuple_size

    def tuple_offset(self):
        return self.size if self.extended else 0


def vector(words):
    return struct.pack(f"<{LANES}I", *words)


def constant_table(fmt, layout, pi_type):
    """Constant vectors of the program; element k (bytes 8k to 8k+7) belongs to block k of a run"""
    stride = layout.tuple_stride()
    first = layout.tuple_offset()
    guard_offsets = []
    tag_offsets = []
    for block in range(RUN_BLOCKS):
        base = block * stride + first
        guard_offsets += [base, base + 4]
        tag_offsets += [base + 8, base + 12]

    # Element bytes of the tag vector: 64b guard holds tuple bytes 8-15, 16b guard the whole tuple
    app = 0 if fmt is pi_ref.GUARD64 else 2
    ref_first = app + 2
    index_high = []
    index_low = []
    index_app = []
    ref_ones = []
    escape = []
    guard_ones = []
    for block in range(RUN_BLOCKS):
        zero = 8 * block
        high = [zero] * 8
        low = [zero] * 8
        apps = [2] * 8
        if fmt is pi_ref.GUARD64:
            high[2], high[3] = zero + 5, zero + 4
        for byte in range(4):
            low[4 + byte] = zero + 7 - byte
        apps[app], apps[app + 1] = 1, 0
        index_high += high
        index_low += low
        index_app += apps
        ones = [0xFF if ref_first <= byte < 8 else 0 for byte in range(8)]
        ref_ones += ones if pi_type in (1, 2) else [0] * 8
        app_ones = [0xFF if app <= byte < app + 2 else 0 for byte in range(8)]
        if pi_type == 3:
            escape += [app_ones[byte] | ones[byte] for byte in range(8)]
        else:
            escape += app_ones
        guard_ones += [0xFF if byte < fmt.guard_bytes else 0 for byte in range(8)]
    step = [0, RUN_BLOCKS] * RUN_BLOCKS
    block_index = [value for block in range(RUN_BLOCKS) for value in (0, block)]
    odd_lanes = [0, 0xFFFFFFFF] * RUN_BLOCKS
    table = {
        "guard_offsets": vector(guard_offsets),
        "tag_offsets": vector(tag_offsets),
        "index_high": bytes(index_high),
        "index_low": bytes(index_low),
        "index_app": bytes(index_app),
        "step": vector(step),
        "ref_ones": bytes(ref_ones),
        "escape": bytes(escape),
        "zero": bytes(64),
        "block_index": vector(block_index),
        "odd_lanes": vector(odd_lanes),
        "guard_ones": bytes(guard_ones),
    }
    return b"".join(table[name] for name in CONSTANTS)


class Program:
    """Bundles of one program, one per line"""

    def __init__(self):
        self.lines = []
        self.pending = None

    def add(self, *syllables, label=None):
        text = " | ".join(syllable for syllable in syllables if syllable)
        label = label or self.pending
        self.pending = None
        prefix = f"{label}: " if label else "        "
        self.lines.append(prefix + (text or "nop"))
        return len(self.lines) - 1

    def label_next(self, label):
        self.pending = label


def setup_lines(fmt, layout, params):
    lines = [f"        {CONTEXTS[fmt.name]}", f"        li r20, {CONST_BASE:#x}"]
    for index, name in enumerate(CONSTANTS):
        lines.append(f"        vld {CONSTANT_REGISTERS[name]}, {64 * index}(r20)")
    initial = params["initial"]
    for register, value in (("r7", params["app_tag"]), ("r8", params["app_mask"]), ("r9", initial & 0xFFFFFFFF),
                            ("r10", initial >> 32), ("r2", layout.size), ("r3", layout.distance),
                            ("r5", RUN_BLOCKS * layout.distance), ("r6", RUN_BLOCKS * layout.tuple_stride()),
                            ("r16", layout.block_base), ("r17", layout.tuple_base()), ("r14", STATUS_BASE)):
        lines.append(f"        li {register}, {value:#x}")
    lines += [
        # Application tag and its compare mask in tuple byte order
        "        vbcst.32 v1, r7",
        "        vshuf.8 v30, v1, v24",
        "        vbcst.32 v1, r8",
        "        vshuf.8 v31, v1, v24",
        "        vor.32 v31, v31, v26",

        # Reference tags of the first run: low words plus the block index, carry into the high part
        "        vbcst.32 v2, r9",
        "        vand.32 v2, v2, v9",
        "        vadd.32 v10, v2, v29",
        "        vcmp.ltu.32 m4, v10, v2",
        "        vbcst.32 v3, r10",
        "        vand.32 v11, v3, v9",
        "        vaddi.32 v11, v11, 1, m4",
        "        vor.32 v12, v10, v10",
        "        vor.32 v13, v11, v11",
        "        vcmp.ne.8 m5, v8, v28",
        "        or r1, r16, r0",
        "        or r4, r17, r0",
        "        addi r15, r0, 0",
    ]
    return lines


def build_tags():
    """Tag vector v17 of the current run from the high and low reference tag words"""
    return [
        ("vshuf.8 v17, v11, v22",),
        ("vshuf.8 v19, v10, v23",),
        ("vor.32 v17, v17, v19",),
        ("vor.32 v17, v17, v30",),
    ]


def next_tags(wraps):
    """Slot-2 syllables that move the reference tags on to the next run, or back to the first at a new pass"""
    if wraps:
        return ["vor.32 v10, v12, v12", "vor.32 v11, v13, v13"]
    return ["vadd.32 v10, v10, v25", "vcmp.ltu.32 m4, v10, v25", "vaddi.32 v11, v11, 1, m4"]


def run_program(fmt, layout, params, kind):
    """Straight-line program over every run; returns (lines, first timed PC, last timed PC)"""
    runs = layout.blocks // RUN_BLOCKS
    runs_per_pass = layout.per_pass // RUN_BLOCKS
    guard = ["v14", "v15"]
    wide = fmt is pi_ref.GUARD64
    prog = Program()
    handlers = []

    def issue(run):
        """vguard of a run, with the block address moved on to the run after it"""
        wraps = (run + 1) % runs_per_pass == 0
        step = "or r1, r16, r0" if wraps else "add r1, r1, r5"
        return f"vguard {guard[run % 2]}, r1, r2, r3, ctx0, {RUN_BLOCKS}", step

    first = prog.add(*issue(0))
    last = None
    for run in range(runs):
        wraps = (run + 1) % runs_per_pass == 0
        tuple_step = "or r4, r17, r0" if wraps else "add r4, r4, r6"
        advance = next_tags(wraps)
        current = guard[run % 2]
        if run + 1 < runs:
            prog.add(*issue(run + 1))
        tags = build_tags()
        if kind == "generate":
            for bundle in tags:
                prog.add(*bundle)
            if wide:
                prog.add("vsts v17, r4, v21", advance[0])
                last = prog.add(f"vsts {current}, r4, v20", advance[1])
                prog.add(advance[2] if len(advance) > 2 else "", tuple_step)
            else:
                prog.add(f"vsel v19, {current}, v17, m5")
                last = prog.add("vsts v19, r4, v20", advance[0])
                prog.add(advance[1], tuple_step)
                if len(advance) > 2:
                    prog.add(advance[2])
            continue

        # Stored tuples and the checks that need no guard, made while the guards are still due
        stored_tags = "v18" if wide else "v16"
        prog.add("vldg v16, r4, v20", tags[0][0])
        prog.add("vldg v18, r4, v21" if wide else "", tags[1][0])
        prog.add(tags[2][0], tuple_step)
        prog.add(tags[3][0])
        prog.add(f"vxor.32 v19, {stored_tags}, v17")
        prog.add("vand.32 v19, v19, v31")
        prog.add("vcmp.ne.32 m2, v19, v28")
        prog.add(f"vand.32 v19, {stored_tags}, v27")
        prog.add("vcmp.ne.32 m3, v19, v27")
        prog.add("mgetl r12, m3")
        prog.add("mgetl r18, m2")
        prog.add("srli r13, r12, 1", advance[0])
        prog.add("or r12, r12, r13", advance[1])
        prog.add("andi r12, r12, 0x5555", advance[2] if len(advance) > 2 else "")
        prog.add("srli r13, r18, 1", "vand.32 v16, v16, v8" if not wide else "")
        prog.add("or r18, r18, r13")
        prog.add("and r18, r18, r12")

        # Preset m1 in both lanes of a block that failed its tags, and compare guards only in both
        # lanes of the other blocks that are not escaped, so that only the pair fold follows the
        # guard write
        prog.add("slli r13, r12, 1")
        prog.add("or r12, r12, r13")
        prog.add("slli r13, r18, 1")
        prog.add("or r18, r18, r13")
        prog.add("xor r13, r12, r18", "msetl m1, r18")
        prog.add("msetl m6, r13")

        # Guards, then either lane of a block sets its even bit
        prog.add(f"vcmp.ne.32 m1, {current}, v16, m6")
        prog.add("mgetl r11, m1")
        prog.add("srli r13, r11, 1")
        prog.add("or r11, r11, r13")
        prog.add("andi r11, r11, 0x5555")
        last = prog.add(f"bne r11, r0, failed_{run}", f"sw r11, {4 * run}(r14)")
        handlers.append(run)
        prog.label_next(f"resume_{run}")

    if kind == "verify":
        prog.add("sw r15, 0(r20)")
    prog.add("halt")

    # Log each run with a failed block: its number in bits 15:8 and one bit per block below
    for run in handlers:
        prog.add("srli r13, r11, 1", label=f"failed_{run}")
        prog.add("or r11, r11, r13")
        prog.add("andi r11, r11, 0x3333")
        prog.add("srli r13, r11, 2")
        prog.add("or r11, r11, r13")
        prog.add("andi r11, r11, 0x0f0f")
        prog.add("srli r13, r11, 4")
        prog.add("or r11, r11, r13")
        prog.add("andi r11, r11, 0xff")
        prog.add(f"ori r11, r11, {run << 8:#x}")
        prog.add("slli r13, r15, 2")
        prog.add("add r13, r13, r20")
        prog.add("addi r15, r15, 1", f"sw r11, {LOG_ADDR - COUNT_ADDR}(r13)")
        prog.add(f"jmp resume_{run}")
    return prog.lines, first, last


def status_word(bitmap):
    """Status word of a run as the program stores it: bit 2k for block k"""
    return sum(1 << 2 * block for block in range(RUN_BLOCKS) if bitmap >> block & 1)


def parse_number(text):
    return int(text, 0)


def random_blocks(rng, count, size):
    return [bytes(rng.getrandbits(8) for _ in range(size)) for _ in range(count)]


def flip_bit(rng, data):
    data = bytearray(data)
    bit = rng.randrange(8 * len(data))
    data[bit // 8] ^= 1 << (bit % 8)
    return bytes(data)


def set_fields(fmt, tuple_bytes, app_tag=None, ref_tag=None, guard=None):
    data = bytearray(tuple_bytes)
    if guard is not None:
        data[:fmt.guard_bytes] = guard.to_bytes(fmt.guard_bytes, "big")
    if app_tag is not None:
        data[fmt.app_offset:fmt.app_offset + 2] = app_tag.to_bytes(2, "big")
    if ref_tag is not None:
        data[fmt.ref_offset:fmt.ref_offset + fmt.ref_bytes] = ref_tag.to_bytes(fmt.ref_bytes, "big")
    return bytes(data)


def inject(fmt, rng, pi_type, blocks, tuples, params, faults):
    """Applies the listed faults to distinct random blocks; returns a list of (block, fault)"""
    kinds = []
    for name, count in faults.items():
        kinds += [name] * count
    if len(kinds) > len(blocks):
        raise SystemExit("generator: more faults than blocks")
    chosen = rng.sample(range(len(blocks)), len(kinds))
    app_tag = params["app_tag"]
    app_mask = params["app_mask"]
    notes = []
    for block, kind in zip(chosen, kinds):
        guard, stored_app, stored_ref = pi_ref.split_tuple(fmt, tuples[block])
        bad_guard = guard ^ (1 << rng.randrange(8 * fmt.guard_bytes))
        if kind == "guard":
            tuples[block] = set_fields(fmt, tuples[block], guard=bad_guard)
        elif kind == "data":
            blocks[block] = flip_bit(rng, blocks[block])
        elif kind == "app":
            if not app_mask:
                raise SystemExit("generator: an application tag fault needs a mask")
            bit = rng.choice([bit for bit in range(16) if app_mask >> bit & 1])
            tuples[block] = set_fields(fmt, tuples[block], app_tag=app_tag ^ (1 << bit))
        elif kind == "app_unmasked":
            bits = [bit for bit in range(16) if not app_mask >> bit & 1]
            if not bits:
                raise SystemExit("generator: an unmasked application tag change needs a mask with a zero bit")
            tuples[block] = set_fields(fmt, tuples[block], app_tag=app_tag ^ (1 << rng.choice(bits)))
        elif kind == "ref":
            tuples[block] = set_fields(fmt, tuples[block], ref_tag=stored_ref ^ (1 << rng.randrange(8 * fmt.ref_bytes)))
        elif kind == "escape":
            ref = fmt.ref_mask if pi_type == 3 else stored_ref
            tuples[block] = set_fields(fmt, tuples[block], app_tag=pi_ref.TAG_ESCAPE, ref_tag=ref, guard=bad_guard)
        elif kind == "escape_app_only":
            tuples[block] = set_fields(fmt, tuples[block], app_tag=pi_ref.TAG_ESCAPE, guard=bad_guard)
        elif kind == "ref_ones":
            tuples[block] = set_fields(fmt, tuples[block], ref_tag=fmt.ref_mask, guard=bad_guard)
        else:
            raise SystemExit(f"generator: unknown fault {kind}")
        notes.append((block, kind))
    return sorted(notes)


class Image:
    """Data memory bytes from CONST_BASE to the end of the tuples, written as one file"""

    def __init__(self, end):
        self.bytes = bytearray(end - CONST_BASE)

    def put(self, addr, data):
        offset = addr - CONST_BASE
        if offset < 0 or offset + len(data) > len(self.bytes):
            raise SystemExit(f"generator: {len(data)} bytes at {addr:#x} fall outside the image")
        self.bytes[offset:offset + len(data)] = data

    def get(self, addr, length):
        return bytes(self.bytes[addr - CONST_BASE:addr - CONST_BASE + length])

    def write(self, path):
        size = (len(self.bytes) + 7) & ~7
        Path(path).write_bytes(bytes(self.bytes) + bytes(size - len(self.bytes)))
        return size


def gen_case(name, kind, params, out):
    fmt = pi_ref.FORMATS[params.get("format", "guard64")]
    size = parse_number(params.get("size", "512"))
    blocks_total = parse_number(params.get("blocks", "16"))
    if blocks_total % RUN_BLOCKS:
        raise SystemExit(f"generator: {name}: the block count must be a multiple of {RUN_BLOCKS}")
    layout = Layout(fmt, params.get("layout", "extended"), size, blocks_total, parse_number(params.get("offset", "0")),
                    parse_number(params.get("pass_blocks", str(blocks_total))))
    pi_type = parse_number(params.get("type", "1"))
    values = {
        "app_tag": parse_number(params.get("app", "0x5A3C")),
        "app_mask": parse_number(params.get("mask", "0xFFFF")),
        "initial": parse_number(params.get("ref", "0x1000")) & ((1 << 48) - 1),
    }
    rng = random.Random(parse_number(params.get("seed", "1")))

    # Blocks of one pass; later passes read the same blocks again
    blocks = random_blocks(rng, layout.per_pass, size)
    image = Image((layout.end + 63) & ~63)
    image.put(CONST_BASE, constant_table(fmt, layout, pi_type))
    expect_regions = []
    notes = []
    if kind == "verify":
        tuples = pi_ref.generate_tuples(fmt, blocks, values["app_tag"], values["initial"])
        faults = {key[len("fault_"):]: parse_number(value) for key, value in params.items() if key.startswith("fault_")}
        notes = inject(fmt, rng, pi_type, blocks, tuples, values, faults)
        flags = pi_ref.verify_blocks(fmt, pi_type, blocks, tuples, values["app_tag"], values["app_mask"],
                                     values["initial"])
        flags = flags * layout.passes
        bitmaps = pi_ref.run_bitmaps(flags)
        words = [status_word(bitmap) for bitmap in bitmaps]
        log = [run << 8 | bitmap for run, bitmap in enumerate(bitmaps) if bitmap]
        if len(log) > LOG_ENTRIES:
            raise SystemExit(f"generator: {name}: more than {LOG_ENTRIES} runs with a failed block")
        expect_regions.append(("run status words", STATUS_BASE, struct.pack(f"<{len(words)}I", *words)))
        expect_regions.append(("failed-run count", COUNT_ADDR, struct.pack("<I", len(log))))
        expect_regions.append(("failed-run log", LOG_ADDR, struct.pack(f"<{LOG_ENTRIES}I", *log,
                                                                       *[0] * (LOG_ENTRIES - len(log)))))
    else:
        tuples = [bytes(rng.getrandbits(8) for _ in range(fmt.size)) for _ in blocks]
    for index, data in enumerate(blocks):
        image.put(layout.block_addr(index), data)
        image.put(layout.tuple_addr(index), tuples[index])
    if kind == "generate":
        written = pi_ref.generate_tuples(fmt, blocks, values["app_tag"], values["initial"])
        expected = Image((layout.end + 63) & ~63)
        expected.bytes[:] = image.bytes
        for index, tuple_bytes in enumerate(written):
            expected.put(layout.tuple_addr(index), tuple_bytes)
        if layout.extended:
            region = (layout.block_base, layout.per_pass * layout.distance)
        else:
            region = (layout.meta_base, layout.per_pass * fmt.size)
        expect_regions.append(("tuples", region[0], expected.get(*region)))
    data_file = out / f"{name}.bin"
    image_size = image.write(data_file)

    lines, first, last = run_program(fmt, layout, values, kind)
    setup = setup_lines(fmt, layout, values)
    if kind == "verify":
        setup.append(f"        li r20, {COUNT_ADDR:#x}")
    bytes_total = blocks_total * size
    header = [
        f"; PI {kind}, {fmt.name}, type {pi_type}, {blocks_total} blocks of {size} bytes, {layout.name} layout"
        + (f", {layout.passes} passes over {layout.per_pass} blocks" if layout.passes > 1 else ""),
        f"; Generated by dv/tests/pi/gen_pi.py from dv/tests/pi/pi_list.txt",
        ";! expect halt",
        f";! data {CONST_BASE:#x} {image_size} file:{data_file.name}",
    ]
    for _, addr, data in expect_regions:
        if len(data) <= WHOLE_CHECK_BYTES:
            header.append(f";! check {addr:#x} {len(data)}")

    # Read back only the tuples of a large extended region, which saves most of the read time
    if kind == "generate" and len(expect_regions[0][2]) > WHOLE_CHECK_BYTES:
        header += [f";! check {layout.tuple_addr(index):#x} {fmt.size}" for index in range(layout.per_pass)]

    # Timed code starts at a fixed PC, after the set-up
    header.append(f";! measure {name} {TIMED_ORG + first} {TIMED_ORG + last}")
    source = header + setup + [f"        .org {TIMED_ORG}"] + lines
    (out / f"{name}.s").write_text("\n".join(source) + "\n")
    meta = {
        "name": name,
        "kind": kind,
        "source": str(out / f"{name}.s"),
        "format": fmt.name,
        "type": pi_type,
        "size": size,
        "blocks": blocks_total,
        "layout": layout.name,
        "passes": layout.passes,
        "per_pass": layout.per_pass,
        "block_base": layout.block_base,
        "distance": layout.distance,
        "bytes": bytes_total,
        "faults": notes,
        "expect": [{"what": what, "addr": addr, "hex": data.hex()} for what, addr, data in expect_regions],
    }
    return meta


def parse_list(path):
    tests = []
    for number, line in enumerate(Path(path).read_text().splitlines(), start=1):
        line = line.split("#", 1)[0].strip()
        if not line:
            continue
        words = line.split()
        if len(words) < 2:
            raise SystemExit(f"{path}:{number}: expected 'name kind key=value ...'")
        params = {}
        for word in words[2:]:
            key, _, value = word.partition("=")
            if not value:
                raise SystemExit(f"{path}:{number}: '{word}' is not key=value")
            params[key] = value
        tests.append({"name": words[0], "kind": words[1], "params": params})
    return tests


def main():
    parser = argparse.ArgumentParser(description="Writes the protection information tests.")
    parser.add_argument("--list", required=True)
    parser.add_argument("--out", required=True)
    parser.add_argument("--only", nargs="*")
    args = parser.parse_args()

    problems = pi_ref.self_check()
    if problems:
        for problem in problems:
            print(f"gen-pi: {problem}")
        return 1
    print("gen-pi: CRC-64/NVME, CRC-16/T10-DIF and CRC-32C match their check values", flush=True)
    out = Path(args.out)
    out.mkdir(parents=True, exist_ok=True)
    manifest = []
    for test in parse_list(args.list):
        if args.only and test["name"] not in args.only:
            continue
        kind = test["kind"]
        base_kind = kind[len("rate_"):] if kind.startswith("rate_") else kind
        if base_kind not in ("verify", "generate"):
            raise SystemExit(f"generator: unknown test kind {kind}")
        print(f"gen-pi: {test['name']}", flush=True)
        meta = gen_case(test["name"], base_kind, test["params"], out)
        meta["rate"] = kind.startswith("rate_")
        manifest.append(meta)
    (out / "manifest.json").write_text(json.dumps(manifest, indent=1))
    return 0


if __name__ == "__main__":
    sys.exit(main())
