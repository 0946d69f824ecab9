#!/usr/bin/env python3
"""Constrained-random program generator"""

import argparse
import random
import sys

LOAD_BASE = 0x0000      # random data, read only
STORE_BASE = 0x8000     # zeroed, written and checked
REGION = 0x1000
SIZES = ["8", "16", "32"]
VECTOR_FUNCTIONS = ["add", "sub", "and", "or", "xor", "andn", "sll", "srl", "sra",
                    "min", "max", "minu", "maxu"]
COMPARES = ["eq", "ne", "lt", "le", "ltu", "leu"]
ALU = ["add", "sub", "and", "or", "xor", "sll", "srl", "sra", "slt", "sltu",
       "min", "max", "minu", "maxu"]
BRANCHES = ["beq", "bne", "blt", "bge", "bltu", "bgeu"]

# r1 and r2 hold the region bases, r3 and r4 the command lengths and r5 the
# EXEC value; only their set-up writes them
SCALARS = list(range(6, 32))

# Guard programs keep r26 to r28 for the guard's start, block size and
# distance, fill data memory up to the end of the store region so that every
# guard reads written bytes, and may end one guard on a fault, after which the
# run resumes at RESUME_PC and jumps back behind the faulting bundle
GUARD_REGISTERS = (26, 27, 28)
GUARD_END = 0x9000
DMEM_BYTES = 0x40000
RESUME_PC = 3968
GUARD_FAULTS = ["count0", "count9", "size0", "size64k", "distance", "range", "wrap", "priority"]


# Divergent programs keep v22 as the per-lane trip limit and v23 to v30 as
# the counters of per-lane loops, one per nesting level
LIMIT_VECTOR = 22
COUNTER_BASE = 23
MAX_NESTING = 8


class Generator:
    def __init__(self, seed, crc, field=False, divergent=False, guard=False):
        self.rng = random.Random(seed)
        self.crc = crc or guard
        self.field = field
        self.divergent = divergent
        self.guard = guard
        self.scalars = [r for r in SCALARS if not (guard and r in GUARD_REGISTERS)]
        # Index of the top-level step that holds the faulting guard, if any
        self.fault_at = None
        self.fault = None
        # v31 is the gather index and v30 the field insert base
        self.reserved = {30, 31} if field else {31}
        if divergent:
            self.reserved |= set(range(LIMIT_VECTOR, 31))
        # Per-lane loops do not nest, which keeps a program to a few thousand bundles
        self.in_lane_loop = False
        self.lines = []
        self.labels = 0

    def scalar(self):
        return self.rng.choice(self.scalars)

    def vector(self):
        return self.rng.randrange(32)

    def mask(self):
        return self.rng.randrange(8)

    def label(self):
        self.labels += 1
        return f"l{self.labels}"

    # One syllable per slot, destinations kept apart to avoid CONFLICT
    def slot0(self, used):
        choice = self.rng.random()
        rd = self.scalar()
        if rd in used:
            return None
        used.add(rd)
        ra, rb = self.rng.randrange(32), self.rng.randrange(32)
        if choice < 0.45:
            return f"{self.rng.choice(ALU)} r{rd}, r{ra}, r{rb}"
        if choice < 0.75:
            op = self.rng.choice(["addi", "slti", "sltiu"])
            if op == "addi" or self.rng.random() < 0.5:
                return f"{op} r{rd}, r{ra}, {self.rng.randint(-32768, 32767)}"
            return f"{op} r{rd}, r{ra}, {self.rng.randint(-5, 5)}"
        if choice < 0.85:
            op = self.rng.choice(["andi", "ori", "xori"])
            return f"{op} r{rd}, r{ra}, {self.rng.randint(0, 0xFFFF)}"
        if choice < 0.95:
            op = self.rng.choice(["slli", "srli", "srai"])
            return f"{op} r{rd}, r{ra}, {self.rng.randint(0, 31)}"
        return f"lui r{rd}, {self.rng.randint(0, 0xFFFF)}"

    def field_op(self, vused):
        pos = self.rng.randrange(128)
        width = self.rng.randint(1, 32)
        mask = self.mask()
        if self.rng.random() < 0.5:
            return f"vins v{self.vector()}, v30, {pos}, {width}, m{mask}"
        vd = self.vector()
        if vd in vused or vd in self.reserved:
            return None
        vused.add(vd)
        return f"vxtr v{vd}, v{self.rng.choice([30, 31])}, {pos}, {width}, m{mask}"

    def slot1(self, used, vused):
        if self.field and self.rng.random() < 0.3:
            return self.field_op(vused)
        choice = self.rng.random()
        if choice < 0.3:
            rd = self.scalar()
            if rd in used:
                return None
            used.add(rd)
            op, align = self.rng.choice([("lb", 1), ("lbu", 1), ("lh", 2), ("lhu", 2), ("lw", 4)])
            base = self.rng.choice([1, 2])
            offset = self.rng.randrange(0, REGION - 4, align)
            return f"{op} r{rd}, {offset}(r{base})"
        if choice < 0.5:
            op, align = self.rng.choice([("sb", 1), ("sh", 2), ("sw", 4)])
            offset = self.rng.randrange(0, REGION - 4, align)
            return f"{op} r{self.rng.randrange(32)}, {offset}(r2)"
        if choice < 0.7:
            vd = self.vector()
            if vd in vused or vd in self.reserved:
                return None
            vused.add(vd)
            base = self.rng.choice([1, 2])
            return f"vld v{vd}, {self.rng.randint(0, REGION - 64)}(r{base}), m{self.mask()}"
        if choice < 0.85:
            return f"vst v{self.vector()}, {self.rng.randint(0, REGION - 64)}(r2), m{self.mask()}"
        if choice < 0.93:
            vd = self.vector()
            if vd in vused or vd in self.reserved:
                return None
            vused.add(vd)
            return f"vldg v{vd}, r{self.rng.choice([1, 2])}, v31, m{self.mask()}"
        return f"vsts v{self.vector()}, r2, v31, m{self.mask()}"

    def slot2(self, used, vused, mused):
        choice = self.rng.random()
        vd, va, vb, mk = self.vector(), self.vector(), self.vector(), self.mask()
        size = self.rng.choice(SIZES)
        if choice < 0.12:
            md = self.rng.randrange(1, 8)
            if md in mused:
                return None
            mused.add(md)
            if self.rng.random() < 0.8:
                return f"vcmp.{self.rng.choice(COMPARES)}.{size} m{md}, v{va}, v{vb}, m{mk}"
            op = self.rng.choice(["mand", "mor", "mxor", "mandn"])
            return f"{op} m{md}, m{self.mask()}, m{self.mask()}"
        if choice < 0.16:
            rd = self.scalar()
            if rd in used:
                return None
            used.add(rd)
            if self.rng.random() < 0.5:
                return f"vext r{rd}, v{va}, {self.rng.randrange(16)}"
            return f"mgetl r{rd}, m{mk}"
        # Keep v31 as the gather index: only the index set-up writes it
        if vd in vused or vd in self.reserved:
            return None
        vused.add(vd)
        if choice < 0.5:
            return f"v{self.rng.choice(VECTOR_FUNCTIONS)}.{size} v{vd}, v{va}, v{vb}, m{mk}"
        if choice < 0.62:
            return f"v{self.rng.choice(VECTOR_FUNCTIONS)}i.{size} v{vd}, v{va}, {self.rng.randrange(32)}, m{mk}"
        if choice < 0.68:
            return f"vsel v{vd}, v{va}, v{vb}, m{mk}"
        if choice < 0.74:
            return f"vbcst.{size} v{vd}, r{self.rng.randrange(32)}, m{mk}"
        if choice < 0.8:
            return f"vshuf.{size} v{vd}, v{va}, v{vb}, m{mk}"
        if choice < 0.86:
            return f"vcomp.{size} v{vd}, v{va}, m{mk}"
        if choice < 0.92:
            return f"vfshi v{vd}, v{va}, v{vb}, {self.rng.randrange(64)}, m{mk}"
        if choice < 0.96:
            return f"vfsh v{vd}, v{va}, v{vb}, r{self.rng.randrange(32)}, m{mk}"
        return f"viota.{size} v{vd}, m{mk}"

    def slot3(self, used, vused):
        if self.crc and self.rng.random() < (0.25 if self.guard else 0.3):
            rd = self.scalar()
            if rd in used:
                return None
            used.add(rd)
            # Start and length come from r1 plus small constants set up front
            mode = self.rng.random()
            if mode < 0.4:
                # Guard programs add the 16-bit ctx3 here; the 64-bit ctx2 would need a second result register
                length = self.rng.choice([3, 4])
                ctx = self.rng.choice([0, 1, 3]) if self.guard else self.rng.randrange(2)
                return f"ccrc r{rd}, r1, r{length}, ctx{ctx}"
            if mode < 0.8:
                return f"csum r{rd}, r1, r{self.rng.choice([3, 4])}, r{self.rng.randrange(32)}"
            return None
        vd = self.vector()
        if vd in vused or vd in self.reserved:
            return None
        vused.add(vd)
        return f"vcupd v{vd}, v{self.vector()}, m{self.mask()}"

    def bundle(self, guard=None):
        used, vused, mused = set(), set(), set()
        parts = []
        for slot in range(4):
            if slot == 3 and guard:
                vd = self.vector()
                while vd in vused or vd in self.reserved:
                    vd = self.vector()
                parts.append(guard.format(vd=vd))
                continue
            if self.rng.random() < 0.35:
                continue
            if slot == 0:
                text = self.slot0(used)
            elif slot == 1:
                text = self.slot1(used, vused)
            elif slot == 2:
                text = self.slot2(used, vused, mused)
            else:
                text = self.slot3(used, vused)
            if text:
                parts.append(text)
        return " | ".join(parts) if parts else "nop"

    def emit(self, text):
        self.lines.append("        " + text)

    def prologue(self):
        self.emit(f"li r1, {LOAD_BASE:#x}")
        self.emit(f"li r2, {STORE_BASE:#x}")
        # Every vector and mask register is written before any use
        for vd in range(32):
            self.emit(f"vld v{vd}, {64 * vd}(r1)")
        for md in range(1, 8):
            self.emit(f"vcmp.{self.rng.choice(COMPARES)}.{self.rng.choice(SIZES)} m{md}, v{md}, v{md + 8}")
        # Gather index: words 0 to 31 apart by 128 bytes, within one region
        self.emit("vandi.32 v31, v30, 31")
        self.emit("vslli.32 v31, v31, 7")
        if self.field:
            # Insert bases from 0x8078: half of them reach across a 128-byte row
            self.emit(f"li r6, {STORE_BASE + 120:#x}")
            self.emit("vbcst.32 v30, r6")
            self.emit("vsrli.32 v29, v31, 1")
            self.emit("vadd.32 v30, v30, v29")
        if self.crc:
            self.emit("crcctx ctx0, 32, 0x04C11DB7, 0xFFFFFFFF, 0xFFFFFFFF, 1, r20, r21")
            self.emit("crcctx ctx1, 16, 0x1021, 0xFFFF, 0, 0, r20, r21")
        if self.guard:
            self.emit("crcctx ctx2, 64, 0xAD93D23594C93659, 0xFFFFFFFFFFFFFFFF, 0xFFFFFFFFFFFFFFFF, 1, r20, r21")
            self.emit("crcctx ctx3, 16, 0x8BB7, 0, 0, 0, r20, r21")
        self.emit(f"li r3, {self.rng.randint(0, 600)}")
        self.emit(f"li r4, {self.rng.randint(0, 600)}")
        if self.divergent:
            # Trip limits of 1 to 16 per lane
            self.emit(f"vandi.32 v{LIMIT_VECTOR}, v29, 15")
            self.emit(f"vaddi.32 v{LIMIT_VECTOR}, v{LIMIT_VECTOR}, 1")

    # Start, block size and distance of a guard that reads only written bytes
    def guard_operands(self):
        count = self.rng.randint(1, 8)
        pick = self.rng.random()
        if pick < 0.3:
            size = self.rng.randint(1, 80)
        elif pick < 0.7:
            size = self.rng.randint(64, 600)
        elif pick < 0.9:
            size = 512
        else:
            size = self.rng.choice([4096, self.rng.randint(600, 5000)])
        gap = self.rng.choice([0, 0, 8, 16, self.rng.randint(0, 64), self.rng.randint(0, 300)])
        distance = size + gap
        while count > 1 and (count - 1) * distance + size > GUARD_END:
            count -= 1
        span = (count - 1) * distance + size
        if span <= REGION and self.rng.random() < 0.4:
            # Over the store region, where younger stores of the program land
            start = STORE_BASE + self.rng.randint(0, REGION - span)
        else:
            start = self.rng.randint(0, GUARD_END - span)
        return start, size, distance, count

    # Operands of a guard that faults, and the fault it raises
    def faulting_guard(self, kind):
        start, size, distance, count = self.guard_operands()
        cause = "COMMAND"
        if kind == "count0":
            count = 0
        elif kind == "count9":
            count = self.rng.randint(9, 15)
        elif kind == "size0":
            size = 0
        elif kind == "size64k":
            size, distance = 65536, 65536 + self.rng.randint(0, 16)
        elif kind == "distance":
            size = max(size, 2)
            distance = size - 1
            count = max(count, 2)
        elif kind == "range":
            cause = "RANGE"
            start = DMEM_BYTES - ((count - 1) * distance + size) + self.rng.randint(1, 64)
        elif kind == "wrap":
            cause = "RANGE"
            start, size, distance, count = self.rng.randint(0, 64), self.rng.randint(1, 512), 0x49249249, 8
        else:
            start, count = DMEM_BYTES + self.rng.randint(0, 0x1000), self.rng.randint(9, 15)
        return start, size, distance, count, cause

    def guard_group(self, faulting=False):
        if faulting:
            self.fault = self.rng.choice(GUARD_FAULTS)
            start, size, distance, count, cause = self.faulting_guard(self.fault)
            self.fault_cause = cause
        else:
            start, size, distance, count = self.guard_operands()
        ra, rb, rc = GUARD_REGISTERS
        if faulting:
            self.lines.append(f"; guard that faults ({self.fault}), resumed behind it")
        self.emit(f"li r{ra}, {start:#x}")
        self.emit(f"li r{rb}, {size}")
        self.emit(f"li r{rc}, {distance:#x}")
        text = f"vguard v{{vd}}, r{ra}, r{rb}, r{rc}, ctx{self.rng.randrange(4)}, {count}"
        self.emit(self.bundle(text))
        if faulting:
            self.lines.append("guard_resume:")

    def block(self, count, hardware_loops=True):
        index = 0
        while index < count:
            choice = self.rng.random()
            if self.guard and self.fault_at is not None and index >= self.fault_at and self.fault is None:
                self.guard_group(faulting=True)
                index += 4
                continue
            if self.guard and choice < 0.1:
                self.guard_group()
                index += 4
                continue
            if self.guard:
                choice = (choice - 0.1) / 0.9
            if not hardware_loops and 0.08 <= choice < 0.12:
                choice = 0.5
            if choice < 0.08:
                # Forward branch over a few bundles, either hint
                target = self.label()
                hint = ".t" if self.rng.random() < 0.5 else ""
                op = self.rng.choice(BRANCHES)
                self.emit(f"{op}{hint} r{self.rng.randrange(32)}, r{self.rng.randrange(32)}, {target}")
                for _ in range(self.rng.randint(1, 3)):
                    self.emit(self.bundle())
                self.lines.append(f"{target}:")
                index += 4
            elif choice < 0.12:
                # A short loop; the end bundle holds no control transfer
                end = self.label()
                self.emit(f"loopi {self.rng.randint(0, 4)}, {end}")
                body = self.rng.randint(1, 5)
                for _ in range(body - 1):
                    self.emit(self.bundle())
                self.lines.append(f"{end}: {self.bundle()}")
                index += body + 1
            elif choice < 0.14:
                self.emit(f"li r5, {self.rng.randint(1, 0xFFFF)}")
                self.emit("exsetr r5")
                index += 2
            elif choice < 0.15:
                self.emit("li r5, 0xFFFF")
                self.emit("exsetr r5")
                index += 2
            elif choice < 0.16:
                self.emit(f"exset m{self.mask()}")
                index += 1
            elif choice < 0.17:
                self.emit(f"dbset r{self.rng.randrange(32)}")
                index += 1
            else:
                self.emit(self.bundle())
                index += 1

    # Structured divergent code: if-else, if-then, per-lane loops and hardware
    # loops around them, nested up to eight stack entries deep
    def condition(self, level, chain=False):
        md = self.rng.randrange(1, 8)
        if chain:
            # Every level of a chain splits off one more lane
            self.emit(f"li r5, {0xFFFF & ~(1 << (level - 1)):#x}")
            self.emit(f"msetl m{md}, r5")
        elif self.rng.random() < 0.2:
            self.emit(f"vcmp.{self.rng.choice(COMPARES)}.{self.rng.choice(SIZES)} m{md}, "
                      f"v{self.rng.randrange(22)}, v{self.rng.randrange(22)}")
        else:
            # Mostly ones, so that splits stay possible deep in the nest
            value = self.rng.getrandbits(16) | self.rng.getrandbits(16) | self.rng.getrandbits(16)
            self.emit(f"li r5, {value:#x}")
            self.emit(f"msetl m{md}, r5")
        return md

    def region(self, level, size, loops):
        index = 0
        while index < size:
            choice = self.rng.random()
            inner = max(3, size // 2)
            room = len(self.lines) < self.budget
            if room and level == 1 and choice < 0.1:
                index += self.if_else(level, inner, loops, chain=True)
            elif room and level < MAX_NESTING and choice < 0.45:
                index += self.if_else(level, inner, loops)
            elif room and level < MAX_NESTING and not self.in_lane_loop and choice < 0.55:
                index += self.lane_loop(level, inner, loops)
            elif room and loops == 0 and choice < 0.60:
                index += self.hardware_loop(level, inner)
            elif choice < 0.67:
                self.emit(f"li r5, {self.rng.randint(1, 0xFFFF) | self.rng.getrandbits(16):#x}")
                self.emit("exsetr r5")
                index += 2
            else:
                self.block(self.rng.randint(1, 3) if loops < 2 else 1, hardware_loops=loops == 0)
                index += 2

    # A chain nests the next if-else directly in the taken path, down to the
    # deepest level
    def if_else(self, level, size, loops, chain=False):
        if chain and level == 1:
            self.emit("li r5, 0xFFFF")
            self.emit("exsetr r5")
        md = self.condition(level, chain)
        then, join = self.label(), self.label()
        op = self.rng.choice(["dbany", "dball"])
        hint = ".t" if self.rng.random() < 0.5 else ""
        self.emit(f"{op}{hint} m{md}, {then}")
        if self.rng.random() < 0.7:
            self.block(1, hardware_loops=loops == 0)
            self.emit(f"jmp {join}")
        self.lines.append(f"{then}:")
        if chain and level < MAX_NESTING:
            self.if_else(level + 1, size, loops, chain=True)
            self.block(1, hardware_loops=loops == 0)
        else:
            self.region(level + 1, size, loops)
        self.lines.append(f"{join}:")
        return size + 3

    def lane_loop(self, level, size, loops):
        counter = COUNTER_BASE + level - 1
        head = self.label()
        md = self.rng.randrange(1, 8)
        self.emit(f"vxor.32 v{counter}, v{counter}, v{counter}")
        self.lines.append(f"{head}:")
        self.in_lane_loop = True
        self.region(level + 1, size, loops)
        self.in_lane_loop = False
        self.emit(f"vaddi.32 v{counter}, v{counter}, 1")
        self.emit(f"vcmp.ltu.32 m{md}, v{counter}, v{LIMIT_VECTOR}")
        self.emit(f"{self.rng.choice(['dball', 'dbany'])}.t m{md}, {head}")
        return size + 4

    def hardware_loop(self, level, size):
        end = self.label()
        self.emit(f"loopi {self.rng.randint(0, 3)}, {end}")
        self.region(level, size, 1)
        self.lines.append(f"{end}: {self.bundle()}")
        return size + 2

    def program(self, seed, count, options=""):
        header = [f"; Random program, seed {seed}, written by gen_random.py{options}",
                  f";! data {LOAD_BASE:#x} {2 * REGION} random",
                  f";! data {STORE_BASE:#x} {REGION} zero",
                  f";! check {STORE_BASE:#x} {REGION}"]
        if self.guard:
            header.insert(2, f";! data {2 * REGION:#x} {STORE_BASE - 2 * REGION:#x} random")
            if self.rng.random() < 0.75:
                self.fault_at = self.rng.randint(count // 4, 3 * count // 4)
        self.prologue()
        if self.divergent:
            self.budget = len(self.lines) + count
            while len(self.lines) < self.budget:
                self.region(1, 24, 0)
        else:
            self.block(count)
        self.emit("halt")
        if self.fault is None:
            header.append(";! expect halt")
        else:
            header.append(f";! expect fault {self.fault_cause} 3")
            header.append(f";! resume {RESUME_PC}")
            # A pseudo-instruction takes at most two bundles, and a crcctx 48
            crcctx = sum(1 for line in self.lines if "crcctx" in line)
            assert 2 * len(self.lines) + 46 * crcctx < RESUME_PC, "program too long for the resume bundle"
            self.lines.append(f"        .org {RESUME_PC}")
            self.emit("jmp guard_resume")
        return "\n".join(header + self.lines) + "\n"


def main():
    parser = argparse.ArgumentParser(description="Writes a constrained-random test program.")
    parser.add_argument("--seed", type=int, required=True)
    parser.add_argument("--bundles", type=int, default=500)
    parser.add_argument("--no-crc", action="store_true", help="leave out CRC and checksum commands")
    parser.add_argument("--field", action="store_true", help="add field extracts and inserts")
    parser.add_argument("--divergent", action="store_true",
                        help="structured divergent code: if-else, per-lane loops, nesting to eight")
    parser.add_argument("--guard", action="store_true",
                        help="add guards among CRC commands, vcupd and stores, one of them perhaps faulting")
    parser.add_argument("-o", "--output")
    args = parser.parse_args()
    if args.guard and (args.no_crc or args.divergent):
        parser.error("--guard runs with the CRC commands and without --divergent")
    options = " --guard" if args.guard else ""
    generator = Generator(args.seed, not args.no_crc, args.field, args.divergent, args.guard)
    text = generator.program(args.seed, args.bundles, options)
    if args.output:
        with open(args.output, "w", encoding="utf-8") as output:
            output.write(text)
    else:
        sys.stdout.write(text)
    return 0


if __name__ == "__main__":
    sys.exit(main())
