#!/usr/bin/env python3
"""Parse-and-rewrite loop body: operations, register allocation and bundle schedule"""

import random
import re

# Latencies the schedule assumes, from issue to the first bundle that may use the result;
# the scoreboard keeps the program correct if they differ. Extracts whose lanes start at
# different header offsets meet sub-bank conflicts, which delay their results; a cycle of
# slack for them gave the fewest stalls.
SCALAR_LATENCY = 1
MEMORY_LATENCY = 11
VECTOR_LATENCY = 3
CHECKSUM_UPDATE_LATENCY = 3
CONFLICT_SLACK = 1
LATENCY = {0: SCALAR_LATENCY, 1: MEMORY_LATENCY, 2: VECTOR_LATENCY, 3: CHECKSUM_UPDATE_LATENCY}
SLOT_OF = {"vld": 1, "vst": 1, "vxtr": 1, "vins": 1, "vcupd": 3, "addi": 0}

# The 32 zero bytes that IPv4 keys take their upper address words from lie at 0x8100,
# so that K8100 serves as their address too
CONSTANTS = [
    ("K8100", 0x8100), ("KV4", 0x08004), ("KV6", 0x86DD6), ("K4789", 4789), ("K17", 17), ("K6", 6),
    ("K40", 40), ("K1", 1), ("K1M", 0x01000000),
    ("K0100", 0x0100),
]
FIRST_CONSTANT = 32 - len(CONSTANTS)
CARRIED = ["P", "Y", "L3", "L4"]
TRIALS = 200
KEY_BLOCK = 640
KEYS = 0x9000

# One batch, in program order; capitals are vector values and m-names are masks. On
# entry Y holds the bytes from the batch's Ethernet type to its IHL, L3 and L4 the
# starts of its network and transport headers, and P the next batch's frame starts;
# the body leaves Y, L3 and L4 holding those of the next batch and P the frame starts
# of the batch after it
BATCH = """
vaddi.32 P4, P, 4
vxtr ETN, P, 96, 16
vaddi.32 L3N, P, 14
vcmp.eq.32 mVN, ETN, K8100
vaddi.32 L3N, L3N, 4, mVN
vxtr ZN, P, 96, 20
vxtr ZN, P4, 96, 20, mVN
vxtr IHLN, P, 116, 4
vxtr IHLN, P4, 116, 4, mVN
vsrli.32 Z, Y, 4
vcmp.eq.32 mO4, Z, KV4
vcmp.eq.32 mO6, Z, KV6
vxtr PR4, L3, 72, 8
vxtr PR6, L3, 48, 8
vxtr DP, L4, 16, 16
vaddi.32 IE, L4, 16
vaddi.32 IL3, L4, 30
vxtr IX, IE, 96, 24
vxtr TT4, L3, 64, 32
vxtr TV4, L3, 64, 8
vxtr TV6, L3, 56, 8
vsel PR, PR6, PR4, mO6
mor mVX, mO4, mO6
vcmp.eq.32 mVX, DP, K4789, mVX
vcmp.eq.32 mVX, PR, K17, mVX
vsel TV, TV6, TV4, mO6
vcmp.ltu.32 mO4, K1, TV, mO4
vcmp.ltu.32 mO6, K1, TV, mO6
vsel QY, IX, Y, mVX
vsel QL3, IL3, L3, mVX
vsrli.32 QZ, QY, 4
vandi.32 QIHL, QY, 15
vcmp.eq.32 mK4, QZ, KV4
vcmp.eq.32 mK6, QZ, KV6
vslli.32 QIHL, QIHL, 2
vaddi.32 SA6, QL3, 8
vadd.32 QL4, QL3, QIHL
vsel SAZ, SA6, K8100, mK6
vadd.32 QL4, QL3, K40, mK6
vaddi.32 DA, SAZ, 16
vxtr QPR4, QL3, 72, 8
vxtr QPR6, QL3, 48, 8
vxtr QPT, QL4, 0, 32
vxtr S0, SAZ, 0, 32
vxtr S1, SAZ, 32, 32
vxtr S2, SAZ, 64, 32
vxtr S3, SA6, 32, 32
vxtr S3, SAZ, 96, 32, mK6
vxtr D0, DA, 0, 32
vxtr D1, DA, 32, 32
vxtr D2, DA, 64, 32
vxtr D3, SA6, 64, 32
vxtr D3, DA, 96, 32, mK6
vsel QPR, QPR6, QPR4, mK6
vcmp.eq.32 mT, QPR, K6
vcmp.eq.32 mT2, QPR, K17
mor mT, mT, mT2
mor mP, mK4, mK6
mand mP, mP, mT
mand mFw4, mP, mO4
mand mFw6, mP, mO6
mor mFw, mFw4, mFw6
vsub.32 X, TT4, K1M
vcupd X, K0100, mFw4
vins X, L3, 64, 32, mFw4
vsub.32 HL1, TV, K1
vins HL1, L3, 56, 8, mFw6
vxtr Y, P, 96, 24
vxtr Y, P4, 96, 24, mVN
vld P, 128(r1)
vcmp.eq.32 mO6N, ZN, KV6
vslli.32 IHLN, IHLN, 2
vadd.32 L4, L3N, IHLN
vadd.32 L4, L3N, K40, mO6N
vor.32 L3, L3N, L3N
vxtr VER, QL3, 0, 4
vslli.32 VER, VER, 8
vor.32 VB, VER, QPR
vsub.32 W9, VB, K1M
vor.32 W9, VB, K1M, mP
vor.32 W9, VB, VB, mFw
vst S0, 0(r2)
vst S1, 64(r2)
vst S2, 128(r2)
vst S3, 192(r2)
vst D0, 256(r2)
vst D1, 320(r2)
vst D2, 384(r2)
vst D3, 448(r2)
vst QPT, 512(r2)
vst W9, 576(r2)
"""

NAME = re.compile(r"\b([A-Z][A-Z0-9]*|m[A-Z][A-Za-z0-9]*)\b")
SCALAR = re.compile(r"\br([0-9]+)\b")
UNMASKED = ("mand", "mor", "mandn", "mnot", "vsel")


class Op:
    def __init__(self, text):
        self.text = text
        mnemonic, _, rest = text.partition(" ")
        base = mnemonic.split(".")[0]
        self.slot = SLOT_OF.get(base, 2)
        self.conflicts = base == "vxtr" and NAME.findall(rest)[1] not in ("P", "P4")
        self.latency = LATENCY[self.slot] + (CONFLICT_SLACK if self.conflicts else 0)
        operands = [item.strip() for item in rest.split(",")]
        masked = len(operands) >= 2 and operands[-1].startswith("m") and base not in UNMASKED
        flat = [name for item in operands for name in NAME.findall(item)]
        scalars = ["r" + n for n in SCALAR.findall(rest)]
        if base == "addi":
            self.dests, self.sources = scalars[:1], scalars[1:]
        elif base in ("vst", "vins"):
            self.dests, self.sources = [], flat + scalars
        elif base == "vcupd":
            self.dests, self.sources = flat[:1], flat + scalars
        else:
            # A masked write keeps the inactive lanes, so it also reads its destination
            self.dests = flat[:1]
            self.sources = flat[1:] + (flat[:1] if masked else []) + scalars


def batch_ops():
    """One batch's operations in program order"""
    ops = [Op(line.strip()) for line in BATCH.strip().splitlines()]
    ops.append(Op("addi r1, r1, 64"))
    return ops


def dependences(ops):
    """For each operation, the earlier operations it must follow and by how many cycles"""
    last_writer = {}
    readers = {}
    extracts = []
    edges = []
    for index, op in enumerate(ops):
        after = {}

        def need(other, distance):
            after[other] = max(after.get(other, 0), distance)

        for name in op.sources:
            if name in last_writer:
                writer = last_writer[name]
                need(writer, ops[writer].latency)
        for name in op.dests:
            if name in last_writer:
                writer = last_writer[name]
                need(writer, ops[writer].latency)
            for reader in readers.get(name, []):
                need(reader, 0)
        if op.text.startswith("vins"):
            for extract in extracts:
                need(extract, 1)
        edges.append(after)
        for name in op.sources:
            readers.setdefault(name, []).append(index)
        for name in op.dests:
            last_writer[name] = index
            readers[name] = []
        if op.text.startswith("vxtr"):
            extracts.append(index)
    return edges


def schedule(ops, rng):
    """List schedule: each cycle, each slot takes the ready operation with the longest path to the end,
    with ties and near-ties broken by rng. An insert follows every earlier extract, because they may share
    bytes. Returns {(cycle, slot): op}."""
    edges = dependences(ops)
    height = [op.latency + rng.random() * 2 for op in ops]
    for index in range(len(ops) - 1, -1, -1):
        for earlier, distance in edges[index].items():
            height[earlier] = max(height[earlier], distance + height[index])
    placed = {}
    taken = {}
    cycle = 0
    while len(placed) < len(ops):
        for slot in range(4):
            ready = [index for index, op in enumerate(ops)
                     if index not in placed and op.slot == slot
                     and all(earlier in placed and placed[earlier] + distance <= cycle
                             for earlier, distance in edges[index].items())]
            if ready:
                chosen = max(ready, key=lambda index: (height[index], -index))
                placed[chosen] = cycle
                ops[chosen].cycle = cycle
                taken[(cycle, slot)] = ops[chosen]
        cycle += 1
    return taken


def sink(ops, taken):
    """Moves vector ALU operations as late as their readers allow, to shorten what is live at once"""
    for index in range(len(ops) - 1, -1, -1):
        op = ops[index]
        if op.slot != 2 or len(op.dests) != 1:
            continue
        name = op.dests[0]
        later = ops[index + 1:]
        if any(name in other.dests for other in later) or name in op.sources:
            continue
        readers = [other.cycle for other in later if name in other.sources]
        if not readers:
            continue
        limit = min(readers) - VECTOR_LATENCY
        for source in op.sources:
            writers = [other.cycle for other in later if source in other.dests]
            if writers:
                limit = min(limit, min(writers))
        for cycle in range(limit, op.cycle, -1):
            if (cycle, 2) not in taken:
                del taken[(op.cycle, 2)]
                taken[(cycle, 2)] = op
                op.cycle = cycle
                break


def allocate(ops, fixed):
    """Colours the live ranges of the scheduled values with the free registers"""
    first = {}
    last = {}
    for op in ops:
        for name in op.dests:
            first.setdefault(name, op.cycle)
            last[name] = max(last.get(name, 0), op.cycle + op.latency)
        for name in op.sources:
            last[name] = max(last.get(name, 0), op.cycle)
    mapping = dict(fixed)
    used = set(fixed.values())
    pools = {"v": [f"v{n}" for n in range(32) if f"v{n}" not in used],
             "m": [f"m{n}" for n in range(1, 8) if f"m{n}" not in used]}
    busy = {reg: -1 for pool in pools.values() for reg in pool}
    for name in sorted((n for n in first if n not in fixed and not n.startswith("r")), key=lambda n: first[n]):
        pool = pools["m" if name.startswith("m") else "v"]
        free = [reg for reg in pool if busy[reg] <= first[name]]
        if not free:
            raise SystemExit(f"schedule: no register for {name} at cycle {first[name]}")
        reg = min(free, key=lambda r: busy[r])
        mapping[name] = reg
        busy[reg] = last[name]
    return mapping


def expected_cycles(taken, mapping, length, rng, iterations=8):
    """Cycles of several passes of the body with in-order issue and a scoreboard, where extracts at
    per-lane header offsets take 0 to 3 extra cycles for sub-bank conflicts"""
    ready = {}
    cycle = 0
    for _ in range(iterations):
        for index in range(length):
            ops = [taken[(index, slot)] for slot in range(4) if (index, slot) in taken]
            for op in ops:
                for name in op.sources + op.dests:
                    cycle = max(cycle, ready.get(mapping.get(name, name), 0))
            for op in ops:
                extra = rng.randrange(4) if op.conflicts else 0
                for name in op.dests:
                    ready[mapping.get(name, name)] = cycle + LATENCY[op.slot] + extra
            cycle += 1
    return cycle


def rename(text, mapping):
    return NAME.sub(lambda match: mapping.get(match.group(1), match.group(1)), text)


def parse_loop():
    """Returns (loop body bundles, prologue lines, syllables beside the loop set-up, operations per slot and
    bundles per batch)"""
    fixed = {name: f"v{FIRST_CONSTANT + index}" for index, (name, _) in enumerate(CONSTANTS)}
    for index, name in enumerate(CARRIED):
        fixed[name] = f"v{FIRST_CONSTANT - 1 - index}"
    # Keep, of many list schedules whose values fit the registers, the one that runs
    # fastest when extracts meet sub-bank conflicts
    rng = random.Random(1)
    best = None
    for _ in range(TRIALS):
        ops = batch_ops()
        taken = schedule(ops, rng)
        sink(ops, taken)
        length = max(cycle for cycle, _ in taken) + 1
        try:
            mapping = allocate(ops, fixed)
        except SystemExit:
            continue
        cost = sum(expected_cycles(taken, mapping, length, random.Random(seed)) for seed in range(4))
        if best is None or cost < best[0]:
            best = (cost, length, taken, mapping, ops)
    if best is None:
        raise SystemExit("schedule: no schedule fits the registers")
    _, length, taken, mapping, ops = best

    # Advance the key pointer in the last bundle, after every store has read it
    if (length - 1, 0) in taken:
        raise SystemExit("schedule: slot 0 of the last bundle is taken")
    taken[(length - 1, 0)] = Op(f"addi r2, r2, {KEY_BLOCK}")
    body = []
    for cycle in range(length):
        parts = [rename(taken[(cycle, slot)].text, mapping) for slot in range(4) if (cycle, slot) in taken]
        body.append(" | ".join(parts) if parts else "nop")

    # Write every register once, then the constants and the first batch's carried values
    prologue = ["li r1, 0x1000", f"li r2, {KEYS:#x}"]
    prologue += [f"vbcst.32 v{index}, r0" for index in range(FIRST_CONSTANT - len(CARRIED))]
    for index, (name, value) in enumerate(CONSTANTS):
        register = fixed[name]
        if value is None:
            # Lane i holds the 16-bit element indices 2i and 2i, so that vshuf.16 copies element 2i into both halves
            prologue += [f"viota.32 {register}", f"vslli.32 {register}, {register}, 1",
                         f"vslli.32 v0, {register}, 16", f"vor.32 {register}, {register}, v0"]
            continue
        prologue += [f"li r5, {value:#x}", f"vbcst.32 {register}, r5"]
    start, first, network, transport = (fixed[name] for name in CARRIED)
    prologue += [f"vld {start}, 0(r1)", f"vaddi.32 v0, {start}, 4", f"vxtr v1, {start}, 96, 16",
                 f"vxtr v2, {start}, 96, 24", f"vxtr v3, v0, 96, 24", f"vaddi.32 {network}, {start}, 14",
                 f"vcmp.eq.32 m1, v1, {fixed['K8100']}", f"vsel {first}, v3, v2, m1",
                 f"vaddi.32 {network}, {network}, 4, m1", f"vsrli.32 v5, {first}, 4",
                 f"vandi.32 v4, {first}, 15", f"vcmp.eq.32 m2, v5, {fixed['KV6']}", "vslli.32 v4, v4, 2",
                 f"vadd.32 {transport}, {network}, v4", f"vadd.32 {transport}, {network}, {fixed['K40']}, m2"]

    # Load the second batch's frame starts beside the loop set-up, inside the timed code
    loop_setup = [f"vld {start}, 64(r1)"]
    stats = {f"slot{slot}": sum(1 for op in ops if op.slot == slot) for slot in range(4)}
    stats["slot0"] += 1
    stats["bundles"] = length
    return body, prologue, loop_setup, stats
