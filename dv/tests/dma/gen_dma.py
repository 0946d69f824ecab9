#!/usr/bin/env python3
"""DMA test program generator: the alignment sweep and random DMA programs"""

import argparse
import random
import sys

# Data memory: sources (random, also stored to), destinations (zeroed and
# checked), and random words that only feed the lane offsets
SOURCE = 0x00000
SOURCE_BYTES = 0x4000
DEST = 0x10000
DEST_BYTES = 0x10000
RANDOM = 0x3F000
RANDOM_BYTES = 0x1000

# Host memory: sources above a 4 GB boundary, destinations across another
HOST_SOURCE = 0x1_2345_0000
HOST_SOURCE_BYTES = 0x20000
HOST_DEST = 0x6_FFFF_8000

ALIGN_HOST = [0, 1, 17, 63]
ALIGN_LOCAL = [0, 1, 2, 3, 62]
ALIGN_LENGTHS = [1, 3, 64, 65, 200]

# Scalar and vector registers of the generated code
HOST_LOW, HOST_HIGH, LOCAL, LENGTH, TEMP = 2, 3, 4, 5, 6
STATUS_BASE = 10
FILLER_SCALARS = list(range(18, 26))
LANE_INDEX, LANE_RANDOM, LANE_MASK, LANE_HOST, LANE_LOCAL, LANE_TEMP = 1, 2, 3, 4, 5, 6
FILLER_VECTORS = list(range(10, 16))


def split_host(address):
    return address & 0xFFFFFFFF, address >> 32


class Program:
    def __init__(self):
        self.lines = []

    def emit(self, text):
        self.lines.append("        " + text)

    def comment(self, text):
        self.lines.append("; " + text)

    def host(self, address):
        low, high = split_host(address)
        self.emit(f"li r{HOST_LOW}, {low:#x}")
        self.emit(f"li r{HOST_HIGH}, {high:#x}")

    def block(self, kind, tag, host, local, length):
        self.host(host)
        self.emit(f"li r{LOCAL}, {local:#x}")
        self.emit(f"li r{LENGTH}, {length}")
        self.emit(f"{kind} t{tag}, r{HOST_LOW}, r{LOCAL}, r{LENGTH}")

    def wait(self, tag, register=None):
        self.emit(f"dmwait r{STATUS_BASE + tag if register is None else register}, t{tag}")

    def text(self, header):
        return "\n".join(header + self.lines) + "\n"


def header(title, dest_bytes, extra=()):
    dest_bytes = (dest_bytes + 63) & ~63
    lines = [f"; {title}", "; Written by dv/tests/dma/gen_dma.py.",
             f";! data {SOURCE:#x} {SOURCE_BYTES:#x} random",
             f";! data {DEST:#x} {dest_bytes:#x} zero",
             f";! data {RANDOM:#x} {RANDOM_BYTES:#x} random",
             f";! check {SOURCE:#x} {SOURCE_BYTES:#x}",
             f";! check {DEST:#x} {dest_bytes:#x}",
             f";! host {HOST_SOURCE:#x} {HOST_SOURCE_BYTES:#x} random"]
    return lines + list(extra)


def align_program():
    """Block read then block write of every host offset, local offset and length class"""
    program = Program()
    combos = [(h, l, n) for h in ALIGN_HOST for l in ALIGN_LOCAL for n in ALIGN_LENGTHS]
    combos.append((0, 7, 0))
    for first in range(0, len(combos), 8):
        batch = combos[first:first + 8]
        program.comment(f"cases {first} to {first + len(batch) - 1}")
        for tag, (host_offset, local_offset, length) in enumerate(batch):
            slot = first + tag
            program.block("dmrd", tag, HOST_SOURCE + 512 * slot + host_offset, DEST + 512 * slot + local_offset,
                          length)
        for tag, (host_offset, local_offset, length) in enumerate(batch):
            slot = first + tag
            # The write takes the next host offset, so its relative alignment differs
            out_offset = ALIGN_HOST[(ALIGN_HOST.index(host_offset) + 1) % len(ALIGN_HOST)] if length else 9
            program.wait(tag)
            program.block("dmwr", tag, HOST_DEST + 512 * slot + out_offset, DEST + 512 * slot + local_offset, length)
        for tag in range(len(batch)):
            program.wait(tag)
    program.emit("halt")
    return program.text(header("Block read and write at every alignment class: host offsets "
                               + ", ".join(map(str, ALIGN_HOST)) + ", data memory offsets "
                               + ", ".join(map(str, ALIGN_LOCAL)) + ", lengths "
                               + ", ".join(map(str, ALIGN_LENGTHS)) + ", and length zero", 512 * len(combos)))


class RandomProgram:
    """Random DMA commands with independent work between them.

    Every destination range is used once, so no two commands share a
    destination byte, and no program access reads a destination. Stores go
    only to the source area, which the ordering rules make safe at any time.
    """

    def __init__(self, seed, profile, error_rate):
        self.rng = random.Random(seed)
        self.profile = profile
        self.error_rate = error_rate
        self.program = Program()
        self.dest_next = DEST
        self.host_next = HOST_DEST

    def take_dest(self, length):
        start = self.dest_next + self.rng.randrange(64)
        if start + length > DEST + DEST_BYTES:
            return None
        self.dest_next = start + length + self.rng.randrange(8)
        return start

    def take_host(self, length):
        start = self.host_next + self.rng.randrange(64)
        self.host_next = start + length + self.rng.randrange(8)
        return start

    def length(self):
        pick = self.rng.random()
        if pick < 0.15:
            return self.rng.randrange(0, 8)
        if pick < 0.45:
            return self.rng.randrange(8, 300)
        if pick < 0.85:
            return self.rng.randrange(300, 2500)
        return self.rng.randrange(2500, 9000)

    def lane_vector(self, target, stride_shift, random_mask, base_register=None):
        """target.lane[i] = (i << stride_shift) + (random & random_mask) [+ base]"""
        p = self.program
        p.emit(f"li r{TEMP}, {RANDOM + 64 * self.rng.randrange(RANDOM_BYTES // 64):#x}")
        p.emit(f"vld v{LANE_RANDOM}, 0(r{TEMP})")
        p.emit(f"li r{TEMP}, {random_mask:#x}")
        p.emit(f"vbcst.32 v{LANE_MASK}, r{TEMP}")
        p.emit(f"vand.32 v{LANE_RANDOM}, v{LANE_RANDOM}, v{LANE_MASK}")
        p.emit(f"vslli.32 v{LANE_TEMP}, v{LANE_INDEX}, {stride_shift}")
        p.emit(f"vadd.32 v{target}, v{LANE_TEMP}, v{LANE_RANDOM}")
        if base_register is not None:
            p.emit(f"vbcst.32 v{LANE_MASK}, r{base_register}")
            p.emit(f"vadd.32 v{target}, v{target}, v{LANE_MASK}")

    def lane_mask(self):
        """m1 from random lanes, or m0 for all lanes"""
        if self.rng.random() < 0.4:
            return 0
        bits = self.rng.randrange(1 << 16)
        self.program.emit(f"li r{TEMP}, {bits:#x}")
        self.program.emit(f"msetl m1, r{TEMP}")
        return 1

    def command(self):
        p = self.program
        tag = self.rng.randrange(8)
        kind = self.rng.choices(["dmrd", "dmwr", "dmtrd", "dmtwr"], [3, 3, 2, 2])[0]
        if kind == "dmrd":
            length = self.length()
            local = self.take_dest(length)
            if local is None:
                return False
            host = HOST_SOURCE + self.rng.randrange(HOST_SOURCE_BYTES - length)
            p.block("dmrd", tag, host, local, length)
        elif kind == "dmwr":
            length = self.length()
            local = SOURCE + self.rng.randrange(SOURCE_BYTES - length)
            p.block("dmwr", tag, self.take_host(length), local, length)
        elif kind == "dmtrd":
            # Lanes 128 bytes apart at a random offset, so lane destinations never meet
            local = self.take_dest(16 * 128 + 64)
            if local is None:
                return False
            p.emit(f"li r{LOCAL}, {local:#x}")
            self.lane_vector(LANE_LOCAL, 7, 63, LOCAL)
            if self.rng.random() < 0.5:
                self.lane_vector(LANE_HOST, 12, 0xFBF)
                base = HOST_SOURCE + self.rng.randrange(HOST_SOURCE_BYTES - 16 * 4096)
            else:
                self.lane_vector(LANE_HOST, 0, 0x1FEF)
                base = HOST_SOURCE + self.rng.randrange(HOST_SOURCE_BYTES - 0x2000 - 64)
            mask = self.lane_mask()
            p.host(base)
            p.emit(f"dmtrd t{tag}, r{HOST_LOW}, v{LANE_HOST}, v{LANE_LOCAL}, m{mask}")
        else:
            # One page or sixteen; lane destinations never meet
            if self.rng.random() < 0.5:
                self.lane_vector(LANE_HOST, 12, 0xFBF)
                base = self.take_host(16 * 4096)
            else:
                self.lane_vector(LANE_HOST, 7, 63)
                base = self.take_host(16 * 128 + 64)
            # Lane i adds i, so the random part leaves 15 bytes of room
            self.lane_vector(LANE_LOCAL, 0, 0x3F8F)
            mask = self.lane_mask()
            p.host(base)
            p.emit(f"dmtwr t{tag}, r{HOST_LOW}, v{LANE_HOST}, v{LANE_LOCAL}, m{mask}")
        return True

    def filler(self):
        p = self.program
        pick = self.rng.random()
        scalar = self.rng.choice(FILLER_SCALARS)
        vector = self.rng.choice(FILLER_VECTORS)
        if pick < 0.3:
            p.emit(f"li r{TEMP}, {SOURCE + 4 * self.rng.randrange(SOURCE_BYTES // 4):#x}")
            p.emit(f"sw r{scalar}, 0(r{TEMP}) | add r{scalar}, r{scalar}, r{self.rng.choice(FILLER_SCALARS)}")
        elif pick < 0.45:
            p.emit(f"li r{TEMP}, {SOURCE + self.rng.randrange(SOURCE_BYTES - 64):#x}")
            p.emit(f"vst v{vector}, 0(r{TEMP}), m{self.rng.choice([0, 1])}")
        elif pick < 0.65:
            p.emit(f"li r{TEMP}, {SOURCE + self.rng.randrange(SOURCE_BYTES - 64):#x}")
            other = self.rng.choice([v for v in FILLER_VECTORS if v != vector])
            p.emit(f"vld v{vector}, 0(r{TEMP}) | vadd.8 v{other}, v{other}, v{vector}")
        elif pick < 0.8:
            tag = self.rng.randrange(8)
            p.wait(tag)
        else:
            p.emit(f"xor r{scalar}, r{scalar}, r{self.rng.choice(FILLER_SCALARS)} | "
                   f"vxor.32 v{vector}, v{vector}, v{self.rng.choice(FILLER_VECTORS)}")

    def burst_of_reads(self):
        """Long block reads back to back on distinct tags, to fill the read IDs"""
        for tag in self.rng.sample(range(8), 4):
            length = self.rng.randrange(14000, 16384)
            local = self.take_dest(length)
            if local is None:
                return
            host = HOST_SOURCE + self.rng.randrange(HOST_SOURCE_BYTES - length)
            self.program.block("dmrd", tag, host, local, length)

    def build(self, commands):
        p = self.program
        p.emit(f"viota.32 v{LANE_INDEX}")
        for vector in FILLER_VECTORS:
            p.emit(f"li r{TEMP}, {SOURCE + 64 * vector:#x}")
            p.emit(f"vld v{vector}, 0(r{TEMP})")
        for scalar in FILLER_SCALARS:
            p.emit(f"li r{scalar}, {self.rng.randrange(1 << 32):#x}")
        if self.profile == "deep":
            self.burst_of_reads()
        for _ in range(commands):
            if self.profile == "deep" and self.rng.random() < 0.05:
                self.burst_of_reads()
            if not self.command():
                break
            for _ in range(self.rng.randrange(4)):
                self.filler()
        for tag in range(8):
            p.wait(tag)
        p.emit("halt")
        extra = [f";! mem_profile {self.profile}"]
        if self.error_rate:
            extra.append(f";! mem_error_rate {self.error_rate}")
        if self.profile == "deep":
            extra.append(";! expect_reads_outstanding 32")
        return p.text(header("Random DMA commands in lockstep", self.dest_next - DEST + 64, extra))


def main():
    parser = argparse.ArgumentParser(description="Writes a DMA test program.")
    parser.add_argument("--align", action="store_true", help="the alignment sweep")
    parser.add_argument("--seed", type=int, help="a random program")
    parser.add_argument("--commands", type=int, default=40)
    parser.add_argument("--profile", default=None, help="memory slave profile (default from the seed)")
    parser.add_argument("--error-rate", type=int, default=None, help="injected errors per million")
    parser.add_argument("-o", "--output")
    args = parser.parse_args()
    if args.align:
        text = align_program()
    elif args.seed is not None:
        # The seed picks the slave behaviour unless it is given
        profile = args.profile or ["deep", "random", "slow"][args.seed % 3]
        error_rate = args.error_rate if args.error_rate is not None else (20000 if args.seed % 2 else 0)
        text = RandomProgram(args.seed, profile, error_rate).build(args.commands)
    else:
        parser.error("give --align or --seed")
    if args.output:
        with open(args.output, "w", encoding="utf-8") as output:
            output.write(text)
    else:
        sys.stdout.write(text)
    return 0


if __name__ == "__main__":
    sys.exit(main())
