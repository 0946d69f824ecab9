#!/usr/bin/env python3
"""Stimulus and expected results for the CRC unit testbench"""

import argparse
import concurrent.futures
import os
import random
import sys
import zlib

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "asm"))
import bmt_crcctx  # noqa: E402

DMEM_BYTES = 262144
RING_BASE = DMEM_BYTES // 2
BLOCK = 64
MODE_CRC, MODE_CSUM, MODE_BOTH = 1, 2, 3
FAULT_NONE, FAULT_RANGE, FAULT_COMMAND = 0, 3, 7

# Named CRCs: width, poly, reflect, init, xorout
CRC32 = (32, 0x04C11DB7, True, 0xFFFFFFFF, 0xFFFFFFFF)
CRC32C = (32, 0x1EDC6F41, True, 0xFFFFFFFF, 0xFFFFFFFF)
CRC64_NVME = (64, 0xAD93D23594C93659, True, (1 << 64) - 1, (1 << 64) - 1)
CRC64_ECMA = (64, 0x42F0E1EBA9EA3693, False, 0, 0)
CRC64_WE = (64, 0x42F0E1EBA9EA3693, False, (1 << 64) - 1, (1 << 64) - 1)
CRC16_CCITT = (16, 0x1021, False, 0xFFFF, 0)
CRC16_T10DIF = (16, 0x8BB7, False, 0, 0)

# Guard command limits
GUARD_MAX_COUNT = 8
GUARD_MAX_SIZE = 65535
GUARD_CHECKS = (
    ("CRC-64/NVME", CRC64_NVME, 0xAE8B14860A799888),
    ("CRC-32C", CRC32C, 0xE3069283),
    ("CRC-16/T10-DIF", CRC16_T10DIF, 0xD0DB),
)


def reverse_bits(value, width):
    return int(format(value, f"0{width}b")[::-1], 2)


class TableCrc:
    """Byte-at-a-time CRC of the parametrized model, checked against the bitwise one"""

    def __init__(self, params):
        self.width, self.poly, self.reflect, self.init, self.xorout = params
        self.mask = (1 << self.width) - 1
        self.top_shift = max(self.width - 8, 0)
        self.table = []
        for byte in range(256):
            register = 0
            for bit in range(7, -1, -1):
                feedback = bool(register >> (self.width - 1) & 1) ^ bool(byte >> bit & 1)
                register = (register << 1) & self.mask
                if feedback:
                    register ^= self.poly
            self.table.append(register)
        self.reversed_byte = [reverse_bits(b, 8) for b in range(256)]

    def compute(self, data):
        register = self.init
        if self.width >= 8:
            for byte in data:
                if self.reflect:
                    byte = self.reversed_byte[byte]
                index = (register >> self.top_shift) ^ byte
                register = ((register << 8) & self.mask) ^ self.table[index]
        else:
            for byte in data:
                if self.reflect:
                    byte = self.reversed_byte[byte]
                for bit in range(7, -1, -1):
                    feedback = bool(register >> (self.width - 1) & 1) ^ bool(byte >> bit & 1)
                    register = (register << 1) & self.mask
                    if feedback:
                        register ^= self.poly
        if self.reflect:
            register = reverse_bits(register, self.width)
        return register ^ self.xorout

    def prefixes(self, data):
        """CRC of every prefix data[:n], n from 0 to len(data), for widths of 8 and more"""
        register = self.init
        values = []
        for index in range(len(data) + 1):
            final = reverse_bits(register, self.width) if self.reflect else register
            values.append(final ^ self.xorout)
            if index < len(data):
                byte = self.reversed_byte[data[index]] if self.reflect else data[index]
                register = ((register << 8) & self.mask) ^ self.table[(register >> self.top_shift) ^ byte]
        return values


def internet_checksum(data, seed, zero_ffff):
    padded = data + (b"\x00" if len(data) % 2 else b"")
    total = sum(int.from_bytes(padded[i:i + 2], "big") for i in range(0, len(padded), 2))
    total += (seed >> 16) + (seed & 0xFFFF)
    while total >> 16:
        total = (total & 0xFFFF) + (total >> 16)
    result = ~total & 0xFFFF
    if zero_ffff and result == 0:
        result = 0xFFFF
    return result


def guard_fault(count, start, size, distance, width):
    """Fault of a guard command, COMMAND ahead of RANGE, with the end formed without wrap"""
    if not 1 <= count <= GUARD_MAX_COUNT or not 1 <= size <= GUARD_MAX_SIZE or distance < size:
        return FAULT_COMMAND
    if not 1 <= width <= 64:
        return FAULT_COMMAND
    if start + (count - 1) * distance + size > DMEM_BYTES:
        return FAULT_RANGE
    return FAULT_NONE


def incremental_update(old_sum, old_field, new_field):
    total = (~old_sum & 0xFFFF) + (~old_field & 0xFFFF) + new_field
    while total >> 16:
        total = (total & 0xFFFF) + (total >> 16)
    return ~total & 0xFFFF


class Test:
    def __init__(self, name, seed, fast_fill=False, **knobs):
        self.name = name
        self.rng = random.Random(seed)
        self.knobs = dict(stall=0, lat_min=3, lat_max=3, lsu=0, ring=0, gap=0, rate=0, serial=0,
                          watchdog=2000000)
        self.knobs.update(knobs)
        if fast_fill:
            self.memory = bytearray(self.rng.randbytes(DMEM_BYTES))
        else:
            self.memory = bytearray(self.rng.getrandbits(8) for _ in range(DMEM_BYTES))
        self.lines = []
        self.contexts = [None] * 4
        self.widths = [0] * 4
        self.crc_models = {}
        self.ring = None

    def load_context(self, index, params):
        width, poly, reflect, init, xorout = params
        for field, value in enumerate(bmt_crcctx.context_fields(width, poly, reflect, init, xorout)):
            self.lines.append(f"ctx {index} {field} {value:x}")
        # Plain parameters for the testbench's comparison with the reference model
        self.lines.append(f"crc {index} {width} {poly:x} {int(reflect)} {init:x} {xorout:x}")
        self.contexts[index] = params
        self.widths[index] = width

    def load_config_width(self, index, width, params):
        """Context of params with another width in CONFIG, for the width faults"""
        fields = bmt_crcctx.context_fields(*params)
        fields[0] = width | (fields[0] & ~0x7F)
        for field, value in enumerate(fields):
            self.lines.append(f"ctx {index} {field} {value:x}")
        self.contexts[index] = None
        self.widths[index] = width

    def model(self, params):
        if params not in self.crc_models:
            self.crc_models[params] = TableCrc(params)
        return self.crc_models[params]

    def crc(self, params, data):
        value = self.model(params).compute(data)
        if params == CRC32:
            reference = zlib.crc32(data)
            if reference != value:
                raise SystemExit(f"testbench CRC-32 disagrees with zlib: {value:#x} {reference:#x}")
        return value

    def command(self, mode, dst, start, length, seed=0, ctx=0, zero=False, commit=True, data=None, crc=None):
        fault = FAULT_NONE
        if length > 65535:
            fault = FAULT_COMMAND
        elif start + length > DMEM_BYTES:
            fault = FAULT_RANGE
        events = (0, 0, 0, 0)
        if fault == FAULT_NONE and commit:
            # Take a CRC given by the caller, computed from a reference of its own
            region = b""
            if crc is None or mode & MODE_CSUM:
                region = bytes(data if data is not None else self.memory[start:start + length])
            if crc is None:
                crc = self.crc(self.contexts[ctx], region) if mode & MODE_CRC else 0
            csum = internet_checksum(region, seed, zero) if mode & MODE_CSUM else 0
            width = self.contexts[ctx][0] if mode & MODE_CRC else 0
            if mode == MODE_CSUM:
                events = (1, csum, 0, 0)
            elif mode == MODE_BOTH:
                events = (1, crc & 0xFFFFFFFF, 1, csum)
            elif width > 32:
                events = (1, crc & 0xFFFFFFFF, 1, crc >> 32)
            else:
                events = (1, crc, 0, 0)
        self.lines.append(f"cmd {mode} {dst} {start} {length} {seed:x} {ctx} {int(zero)} {fault} "
                          f"{int(commit)} {events[0]} {events[1]:x} {events[2]} {events[3]:x}")

    def guard(self, dst, ctx, count, start, size, distance, commit=True, data=None, crcs=None):
        fault = guard_fault(count, start, size, distance, self.widths[ctx])
        if fault != FAULT_NONE or not commit:
            crcs = []
        elif crcs is None:
            source = data if data is not None else self.memory
            blocks = (bytes(source[start + k * distance:start + k * distance + size]) for k in range(count))
            crcs = [self.crc(self.contexts[ctx], block) for block in blocks]
        width = self.widths[ctx]
        self.lines.append(f"guard {dst} {ctx} {count} {start} {size} {distance} {fault} {int(commit)} {width} "
                          + " ".join(f"{value:x}" for value in crcs))

    def core_reset(self, stage, block=0, delay=0, hold=4):
        """Core reset once the last guard command reaches stage, which clears every context"""
        self.lines.append(f"reset {stage} {block} {delay} {hold}")
        self.contexts = [None] * 4
        self.widths = [0] * 4

    def drain(self):
        self.lines.append("drain")

    def vcupd(self, dst, exec_mask, mask, vd, va):
        data = 0
        byte_en = 0
        for lane in range(16):
            lane_vd = vd >> (32 * lane) & 0xFFFFFFFF
            lane_va = va >> (32 * lane) & 0xFFFFFFFF
            active = (exec_mask >> lane & 1) and (mask >> (4 * lane) & 1)
            value = incremental_update(lane_vd & 0xFFFF, lane_va & 0xFFFF, lane_va >> 16)
            data |= ((lane_vd & 0xFFFF0000) | value) << (32 * lane)
            if active:
                byte_en |= 0x3 << (4 * lane)
        self.lines.append(f"vcupd {dst} {exec_mask:x} {mask:x} {vd:x} {va:x} {data:x} {byte_en:x}")

    def write(self, directory):
        with open(os.path.join(directory, f"{self.name}.mem"), "wb") as handle:
            handle.write(self.memory)
        with open(os.path.join(directory, f"{self.name}.txt"), "w") as handle:
            handle.write("knobs " + " ".join(f"{k}={v}" for k, v in self.knobs.items()) + "\n")
            if self.ring:
                handle.write("ring " + " ".join(str(v) for v in self.ring) + "\n")
            handle.write("\n".join(self.lines) + "\n")


# Swept CRCs with their catalogue check values over "123456789"
SWEEP_CRCS = (
    ("crc32", CRC32, 0xCBF43926),
    ("crc32c", CRC32C, 0xE3069283),
    ("crc64_nvme", CRC64_NVME, 0xAE8B14860A799888),
    ("crc64_ecma", CRC64_ECMA, 0x6C40DF5F0B497347),
)
SWEEP_LENGTHS = 2052
SWEEP_OFFSETS = 64
SWEEP_OFFSETS_PER_RUN = 8
SWEEP_PAGE = 4096

# Memory behaviours of the sweep runs, taken in turn by the offset groups
SWEEP_MEMORY = (
    dict(stall=100, lat_min=5, lat_max=9),
    dict(stall=300, lat_min=1, lat_max=40),
    dict(stall=50, lat_min=5, lat_max=20, gap=100),
)


def sweep_values(name, params, data):
    """Expected CRC of every prefix of data, CRC-32 from zlib and the others from the table CRC

    The testbench compares every value with the reference model's bitwise CRC before the run starts.
    """
    if name == "crc32":
        values = [zlib.crc32(b"")]
        running = values[0]
        for index in range(len(data)):
            running = zlib.crc32(data[index:index + 1], running)
            values.append(running)
        return values
    model = TableCrc(params)
    values = model.prefixes(data)
    for length in (0, 1, 63, 64, 65, len(data)):
        if values[length] != model.compute(data[:length]):
            raise SystemExit(f"sweep: prefix CRC of {length} bytes differs from the whole-buffer CRC")
    return values


def sweep_runs():
    """(context index, offset group) of every sweep run"""
    return [(ctx, group) for ctx in range(len(SWEEP_CRCS)) for group in range(SWEEP_OFFSETS // SWEEP_OFFSETS_PER_RUN)]


def build_sweep_test(ctx, group):
    name, params, check = SWEEP_CRCS[ctx]
    if TableCrc(params).compute(b"123456789") != check:
        raise SystemExit(f"sweep: the table CRC of {name} misses its check value {check:#x}")
    blocks = SWEEP_OFFSETS_PER_RUN * sum((length + BLOCK - 1) // BLOCK for length in range(SWEEP_LENGTHS))
    commands = SWEEP_OFFSETS_PER_RUN * SWEEP_LENGTHS
    first = group * SWEEP_OFFSETS_PER_RUN
    memory = SWEEP_MEMORY[(group + ctx) % len(SWEEP_MEMORY)]
    test = Test(f"ccu_sweep_{name}_o{first:02d}", 300 + 10 * ctx + group, fast_fill=True,
                watchdog=4 * blocks + 16 * commands, **memory)
    test.load_context(ctx, params)
    pair = params[0] > 32

    # One page per offset, lengths in random order
    for offset in range(first, first + SWEEP_OFFSETS_PER_RUN):
        start = SWEEP_PAGE * offset + offset
        values = sweep_values(name, params, bytes(test.memory[start:start + SWEEP_LENGTHS - 1]))
        lengths = list(range(SWEEP_LENGTHS))
        test.rng.shuffle(lengths)
        for length in lengths:
            test.command(MODE_CRC, random_dst(test.rng, pair), start, length, ctx=ctx, crc=values[length])
    return test


def write_sweep_test(job):
    """Builds and writes one sweep run in a worker; returns its name and line count"""
    ctx, group, directory = job
    test = build_sweep_test(ctx, group)
    test.write(directory)
    return test.name, len(test.lines)


def random_params(rng):
    width = rng.randint(1, 64)
    return (width, rng.getrandbits(width), rng.random() < 0.5, rng.getrandbits(width), rng.getrandbits(width))


def random_dst(rng, pair):
    return rng.randint(1, 30 if pair else 31)


def length_choice(rng, long_share=0.05):
    roll = rng.random()
    if roll < long_share:
        return rng.randint(2049, 9216)
    if roll < 0.15:
        return rng.randint(0, 8)
    return rng.randint(0, 2048)


def crc_stream(test, count, params_list, modes=(MODE_CRC,), long_share=0.05, fixed_len=None):
    rng = test.rng
    for index, params in enumerate(params_list):
        test.load_context(index, params)
    for number in range(count):
        ctx = rng.randrange(len(params_list))
        mode = rng.choice(modes)
        if mode == MODE_BOTH and test.contexts[ctx][0] > 32:
            mode = MODE_CRC
        length = fixed_len if fixed_len is not None else length_choice(rng, long_share)
        start = rng.randint(0, DMEM_BYTES - length)
        if number % 3 == 0:
            start = (start & ~63) + number % 64
            start = min(start, DMEM_BYTES - length)
        pair = mode == MODE_BOTH or (mode == MODE_CRC and test.contexts[ctx][0] > 32)
        test.command(mode, random_dst(rng, pair), start, length, seed=rng.getrandbits(32) if mode & 2 else 0,
                     ctx=ctx, zero=rng.random() < 0.5)


def build_tests():
    tests = []

    test = Test("ccu_crc32_zlib", 101)
    crc_stream(test, 300, [CRC32])
    tests.append(test)

    test = Test("ccu_crc32c", 102)
    crc_stream(test, 300, [CRC32C])
    tests.append(test)

    test = Test("ccu_crc64_nvme", 103)
    crc_stream(test, 250, [CRC64_NVME])
    tests.append(test)

    test = Test("ccu_crc64_normal", 104)
    crc_stream(test, 250, [CRC64_ECMA, CRC64_WE])
    tests.append(test)

    test = Test("ccu_random_poly", 105)
    params = [random_params(test.rng) for _ in range(4)]
    crc_stream(test, 150, params, modes=(MODE_CRC, MODE_BOTH))
    for _ in range(6):
        ctx = test.rng.randrange(4)
        test.load_context(ctx, random_params(test.rng))
        for _ in range(40):
            c = test.rng.randrange(4)
            length = test.rng.choice((0, 1, 2, 3, 5, 7, 8, test.rng.randint(0, 300)))
            start = test.rng.randint(0, DMEM_BYTES - length)
            pair = test.contexts[c][0] > 32
            test.command(MODE_CRC, random_dst(test.rng, pair), start, length, ctx=c)
    tests.append(test)

    test = Test("ccu_offsets", 106)
    test.load_context(0, CRC32C)
    test.load_context(1, CRC64_NVME)
    test.load_context(2, CRC64_ECMA)
    test.load_context(3, (7, 0x09, False, 0x55, 0x11))
    for offset in range(64):
        for length in (0, 1, 3, 7, 8, 9, 63, 64, 65, 127, 128, 129):
            ctx = (offset + length) % 4
            pair = test.contexts[ctx][0] > 32
            test.command(MODE_CRC, random_dst(test.rng, pair), 4096 * (offset % 8) + 640 + offset, length, ctx=ctx)
    tests.append(test)

    test = Test("ccu_long", 107)
    crc_stream(test, 60, [CRC32C, CRC64_NVME], modes=(MODE_CRC, MODE_BOTH, MODE_CSUM), long_share=0.6)
    test.command(MODE_BOTH, 4, 1, 9216, seed=0x1234, ctx=0)
    test.command(MODE_CRC, 6, DMEM_BYTES - 65535, 65535, ctx=1)
    tests.append(test)

    test = Test("ccu_short_back_to_back", 108, lat_min=1, lat_max=1)
    params = [CRC32, CRC32C, CRC64_NVME, (12, 0x80F, False, 0, 0)]
    for index, p in enumerate(params):
        test.load_context(index, p)
    for number in range(600):
        ctx = number % 4
        length = test.rng.randint(0, 64)
        mode = MODE_CRC if test.contexts[ctx][0] > 32 else test.rng.choice((MODE_CRC, MODE_BOTH, MODE_CSUM))
        pair = mode == MODE_BOTH or test.contexts[ctx][0] > 32
        test.command(mode, random_dst(test.rng, pair), test.rng.randint(0, DMEM_BYTES - 64), length,
                     seed=test.rng.getrandbits(16), ctx=ctx)
    tests.append(test)

    test = Test("ccu_memory_stalls", 109, stall=400, lat_min=1, lat_max=40)
    crc_stream(test, 200, [CRC32, CRC64_NVME, CRC64_ECMA, CRC32C], modes=(MODE_CRC, MODE_BOTH, MODE_CSUM))
    tests.append(test)

    test = Test("ccu_queue_full", 110, stall=850, lat_min=20, lat_max=60, expect_full=1)
    crc_stream(test, 120, [CRC32C, CRC16_CCITT], modes=(MODE_CRC, MODE_CSUM), long_share=0.0)
    tests.append(test)

    test = Test("ccu_checksum", 111)
    test.load_context(0, CRC32C)
    # Regions whose checksum is zero, placed before any other command reads memory, with and without the zero option
    for zero in (False, True, False, True):
        start = test.rng.randint(0, DMEM_BYTES - 64) | 1
        region = bytearray(test.rng.getrandbits(8) for _ in range(40))
        region[38:40] = b"\x00\x00"
        total = internet_checksum(bytes(region), 0, False)
        region[38:40] = total.to_bytes(2, "big")
        test.memory[start:start + 40] = region
        if internet_checksum(bytes(region), 0, False) != 0:
            raise SystemExit("testbench could not build a zero checksum")
        test.command(MODE_CSUM, 9, start, 40, zero=zero)
    for number in range(300):
        length = test.rng.choice((0, 1, 2, 3, 19, 20, 21, 63, 64, 65, test.rng.randint(0, 2048)))
        start = test.rng.randint(0, DMEM_BYTES - length)
        if number % 2:
            start |= 1
            start = min(start, DMEM_BYTES - length)
        test.command(test.rng.choice((MODE_CSUM, MODE_BOTH)), random_dst(test.rng, True), start, length,
                     seed=test.rng.choice((0, test.rng.getrandbits(32), 0xFFFFFFFF)), zero=test.rng.random() < 0.5)
    tests.append(test)

    test = Test("ccu_vcupd", 112)
    for _ in range(200):
        test.vcupd(test.rng.randint(0, 31), test.rng.getrandbits(16) | (0xFFFF if test.rng.random() < 0.3 else 0),
                   test.rng.getrandbits(64), test.rng.getrandbits(512), test.rng.getrandbits(512))
    for special in (0x0000, 0xFFFF):
        vd = sum(((0xABCD0000 | special) << (32 * lane)) for lane in range(16))
        va = sum(((test.rng.getrandbits(16) << 16 | test.rng.getrandbits(16)) << (32 * lane)) for lane in range(16))
        test.vcupd(3, 0xFFFF, (1 << 64) - 1, vd, va)
    tests.append(test)

    test = Test("ccu_faults", 113)
    test.load_context(0, CRC32)
    for _ in range(100):
        kind = test.rng.randrange(4)
        if kind == 0:
            test.command(MODE_CRC, 5, test.rng.randint(0, 1000), test.rng.randint(65536, 1 << 32 - 1))
        elif kind == 1:
            length = test.rng.randint(1, 5000)
            test.command(MODE_CSUM, 5, test.rng.randint(DMEM_BYTES - length + 1, (1 << 32) - 1 - length), length)
        elif kind == 2:
            test.command(MODE_CRC, 5, DMEM_BYTES - 100, 100)
        else:
            length = test.rng.randint(0, 200)
            test.command(MODE_CRC, 7, test.rng.randint(0, DMEM_BYTES - length), length,
                         commit=test.rng.random() < 0.5)
    tests.append(test)

    test = Test("ccu_lsu_order", 114, lsu=1, lat_min=2, lat_max=12, stall=200)
    crc_stream(test, 200, [CRC32, CRC32C], modes=(MODE_CRC, MODE_CSUM, MODE_BOTH), long_share=0.0)
    tests.append(test)

    test = Test("ccu_ring", 115, ring=1, lat_min=2, lat_max=8)
    test.load_context(0, CRC32)
    test.load_context(1, CRC32C)
    shadow = bytearray(test.memory)
    # Frames placed ahead of the write pointer, stored only as ingress reaches them
    position = RING_BASE + RING_BASE // 2
    wr_ptr = position
    for number in range(60):
        length = test.rng.randint(0, 1600)
        start = position + test.rng.randint(0, 63)
        if start + length >= DMEM_BYTES:
            break
        test.command(test.rng.choice((MODE_CRC, MODE_BOTH)), random_dst(test.rng, True), start, length,
                     seed=test.rng.getrandbits(32), ctx=number % 2)
        position = start + length + 8
    for address in range(wr_ptr, DMEM_BYTES):
        test.memory[address] = shadow[address] ^ 0xA5
    test.ring = (wr_ptr, RING_BASE + 4096, 64, 3)
    test.shadow_note = True
    tests.append((test, shadow))

    test = Test("ccu_latency", 116, serial=1, lat_min=5, lat_max=5)
    test.load_context(0, CRC32C)
    test.load_context(1, CRC64_NVME)
    for length in (0, 1, 8, 64, 65, 128, 512, 1500):
        for ctx in (0, 1):
            test.command(MODE_CRC, 2, test.rng.randint(0, DMEM_BYTES - length), length, ctx=ctx)
    tests.append(test)

    return tests


def build_rate_tests():
    tests = []
    lengths = [512, 1500, 4096, 9216] + [512, 513, 520, 527, 528, 544, 560, 575, 576]
    for index, length in enumerate(lengths):
        target = 60 if index < 4 else 0
        test = Test(f"ccu_rate_{length}{'' if index < 4 else '_sweep'}", 200 + index, rate=1, lat_min=5, lat_max=5,
                    target=target)
        test.load_context(0, CRC32C)
        count = max(24, 240000 // length)
        rng = test.rng
        for number in range(count):
            start = rng.randint(0, DMEM_BYTES - length)
            test.command(MODE_BOTH, 1 + 2 * (number % 15), start, length, seed=rng.getrandbits(32))
        tests.append(test)

    test = Test("ccu_rate_mix", 230, rate=1, lat_min=5, lat_max=5, target=60)
    test.load_context(0, CRC32C)
    for number in range(60):
        length = test.rng.randint(512, 9216)
        test.command(MODE_BOTH, 1 + 2 * (number % 15), test.rng.randint(0, DMEM_BYTES - length), length,
                     seed=test.rng.getrandbits(32))
    tests.append(test)
    return tests


# Guard sweep: every block size at every start offset, two offsets a run
GUARD_SWEEP_SIZES = 4160
GUARD_SWEEP_OFFSETS_PER_RUN = 2
GUARD_SWEEP_STEP = 4032


def check_guard_crcs():
    """Stops the generator unless the guard CRCs give their catalogue check values"""
    for name, params, check in GUARD_CHECKS:
        value = TableCrc(params).compute(b"123456789")
        if value != check:
            raise SystemExit(f"gen: the table CRC of {name} gives {value:#x}, not its check value {check:#x}")


def guard_sweep_runs():
    return list(range(SWEEP_OFFSETS // GUARD_SWEEP_OFFSETS_PER_RUN))


def build_guard_sweep_test(group):
    first = group * GUARD_SWEEP_OFFSETS_PER_RUN
    offsets = range(first, first + GUARD_SWEEP_OFFSETS_PER_RUN)
    beats = len(offsets) * sum((size + BLOCK - 1) // BLOCK for size in range(1, GUARD_SWEEP_SIZES + 1))
    commands = len(offsets) * GUARD_SWEEP_SIZES
    memory = SWEEP_MEMORY[group % len(SWEEP_MEMORY)]
    test = Test(f"ccu_guard_sweep_o{first:02d}", 400 + group, fast_fill=True, watchdog=4 * beats + 16 * commands,
                **memory)
    test.load_context(0, CRC64_NVME)
    model = TableCrc(CRC64_NVME)
    rng = test.rng

    # One region per offset, sizes in random order, distances that count 1 never uses
    for offset in offsets:
        start = GUARD_SWEEP_STEP * offset + offset
        data = bytes(test.memory[start:start + GUARD_SWEEP_SIZES])
        values = model.prefixes(data)
        for size in (1, 63, 64, 65, 512, GUARD_SWEEP_SIZES):
            if values[size] != model.compute(data[:size]):
                raise SystemExit(f"gen: prefix CRC of {size} bytes differs from the whole-block CRC")
        sizes = list(range(1, GUARD_SWEEP_SIZES + 1))
        rng.shuffle(sizes)
        for size in sizes:
            roll = rng.random()
            if roll < 0.4:
                distance = size
            elif roll < 0.8:
                distance = size + rng.randint(1, 64)
            else:
                distance = rng.randint(size, 0xFFFFFFFF)
            test.guard(rng.randint(0, 31), 0, 1, start, size, distance, crcs=[values[size]])
    return test


def write_guard_sweep_test(job):
    group, directory = job
    test = build_guard_sweep_test(group)
    test.write(directory)
    return test.name, len(test.lines)


def guard_shape(rng, count=None, size=None, max_gap=2000):
    """Random count, start, size and distance of a guard command that fits in memory"""
    if count is None:
        count = rng.randint(1, GUARD_MAX_COUNT)
    if size is None:
        size = rng.choice((rng.randint(1, 64), rng.randint(65, 700), rng.randint(1, 4160), 512, 520, 4096))
    distance = size + rng.choice((0, 0, rng.randint(1, 63), 16, rng.randint(64, max_gap)))
    span = (count - 1) * distance + size
    start = rng.randint(0, DMEM_BYTES - span)
    if rng.random() < 0.3:
        start = min((start & ~63) + rng.randrange(64), DMEM_BYTES - span)
    return count, start, size, distance


def random_ccrc(test, ctx):
    rng = test.rng
    mode = rng.choice((MODE_CRC, MODE_CRC, MODE_CSUM, MODE_BOTH))
    if mode == MODE_BOTH and test.contexts[ctx][0] > 32:
        mode = MODE_CRC
    length = length_choice(rng, 0.02)
    pair = mode == MODE_BOTH or (mode == MODE_CRC and test.contexts[ctx][0] > 32)
    test.command(mode, random_dst(rng, pair), rng.randint(0, DMEM_BYTES - length), length,
                 seed=rng.getrandbits(32) if mode & MODE_CSUM else 0, ctx=ctx, zero=rng.random() < 0.5)


def guard_stream(test, count, params_list, ccrc_share=0.3, max_size=None, kill_share=0.0):
    rng = test.rng
    for index, params in enumerate(params_list):
        test.load_context(index, params)
    for number in range(count):
        ctx = rng.randrange(len(params_list))
        if rng.random() < ccrc_share:
            random_ccrc(test, ctx)
            continue
        size = rng.randint(1, max_size) if max_size else None
        blocks, start, size, distance = guard_shape(rng, count=1 + number % GUARD_MAX_COUNT, size=size)
        test.guard(rng.randint(0, 31), ctx, blocks, start, size, distance, commit=rng.random() >= kill_share)


def build_guard_tests():
    tests = []

    test = Test("ccu_guard_counts", 501, stall=150, lat_min=1, lat_max=30, gap=50)
    guard_stream(test, 160, [CRC64_NVME, CRC32C, CRC16_T10DIF, CRC32])
    tests.append(test)

    test = Test("ccu_guard_stalls", 502, stall=400, lat_min=1, lat_max=60, gap=150)
    guard_stream(test, 100, [CRC64_NVME, CRC64_ECMA, CRC32C, CRC16_T10DIF], ccrc_share=0.4)
    tests.append(test)

    # Narrow CRCs take the first bytes of their element; elements past the count are zero
    test = Test("ccu_guard_widths", 503, stall=100, lat_min=2, lat_max=12)
    guard_stream(test, 60, [CRC32C, CRC16_T10DIF, CRC64_NVME, (7, 0x09, False, 0x55, 0x11)], ccrc_share=0.1,
                 max_size=700)
    for width in (1, 8, 9, 15, 16, 17, 24, 31, 33, 40, 48, 56, 57, 63, 64) + tuple(test.rng.randint(1, 64)
                                                                                    for _ in range(10)):
        ctx = width % 4
        params = (width, test.rng.getrandbits(width), test.rng.random() < 0.5, test.rng.getrandbits(width),
                  test.rng.getrandbits(width))
        test.load_context(ctx, params)
        for count in (1, test.rng.randint(2, 7), 8):
            blocks, start, size, distance = guard_shape(test.rng, count=count, size=test.rng.randint(1, 300))
            test.guard(test.rng.randint(0, 31), ctx, blocks, start, size, distance)
    tests.append(test)

    tests.append(build_guard_fault_test())

    # Back-to-back updates around every guard write, so that one meets each cycle from three before to three after
    test = Test("ccu_guard_vcupd", 505, lat_min=3, lat_max=3, expect_meet=1)
    test.load_context(0, CRC64_NVME)
    test.load_context(1, CRC32C)
    rng = test.rng
    for number in range(80):
        for _ in range(1 if number % 5 else 2):
            blocks, start, size, distance = guard_shape(rng, count=rng.randint(1, 3), size=rng.randint(1, 200),
                                                        max_gap=100)
            test.guard(rng.randint(16, 31), number % 2, blocks, start, size, distance)
        for _ in range(rng.randint(20, 60)):
            test.vcupd(rng.randint(0, 15), rng.getrandbits(16) | (0xFFFF if rng.random() < 0.3 else 0),
                       rng.getrandbits(64), rng.getrandbits(512), rng.getrandbits(512))
    tests.append(test)

    test = Test("ccu_guard_queue_full", 506, stall=850, lat_min=20, lat_max=60, expect_full=1)
    guard_stream(test, 80, [CRC64_NVME, CRC16_T10DIF], ccrc_share=0.1, max_size=600)
    tests.append(test)

    tests.append(build_guard_ring_test())

    test = Test("ccu_guard_kill", 508, stall=100, lat_min=2, lat_max=15)
    guard_stream(test, 120, [CRC64_NVME, CRC32C], ccrc_share=0.2, max_size=800, kill_share=0.4)
    for _ in range(10):
        blocks, start, size, distance = guard_shape(test.rng, size=100)
        test.guard(4, 0, blocks, start, size, distance, commit=False)
        test.load_context(0, CRC64_NVME)
        test.guard(5, 0, blocks, start, size, distance)
    tests.append(test)

    tests.append(build_guard_reset_test())

    test = Test("ccu_guard_unread", 510, lsu=1, lat_min=2, lat_max=12, stall=200, gap=30)
    test.load_context(0, CRC64_NVME)
    test.load_context(1, CRC32)
    for number in range(100):
        if number % 4 == 3:
            random_ccrc(test, 1)
            continue
        blocks, start, size, distance = guard_shape(test.rng, size=test.rng.randint(1, 1200), max_gap=6000)
        test.guard(test.rng.randint(0, 31), 0, blocks, start, size, distance)
    tests.append(test)

    # Runs of eight blocks placed as PI blocks with their tuples, so that beats are not 64-byte aligned
    for index, (size, runs) in enumerate(((512, 40), (4096, 8))):
        test = Test(f"ccu_guard_rate_{size}", 520 + index, rate=2, lat_min=5, lat_max=5, watchdog=200000)
        test.load_context(0, CRC64_NVME)
        distance = size + 16
        for number in range(runs):
            start = test.rng.randint(0, DMEM_BYTES - 7 * distance - size)
            test.guard(1 + number % 2, 0, GUARD_MAX_COUNT, start, size, distance)
        tests.append(test)
    return tests


def build_guard_fault_test():
    test = Test("ccu_guard_faults", 504, lat_min=2, lat_max=6)
    rng = test.rng

    # A context never loaded has width zero
    test.guard(3, 2, 1, 0, 64, 64)
    test.load_context(0, CRC64_NVME)
    test.load_context(1, CRC32C)
    test.load_config_width(2, 0, CRC32C)
    test.load_config_width(3, 65, CRC64_NVME)
    top = DMEM_BYTES
    cases = [
        # count
        (0, 0, 1000, 100, 100), (0, 9, 1000, 100, 100), (0, 15, 1000, 100, 100), (0, 1, 1000, 100, 100),
        (0, 8, 1000, 100, 100),
        # size
        (0, 1, 1000, 0, 0), (0, 1, 1000, 0, 64), (0, 1, 1000, 65535, 65535), (0, 1, 1000, 65536, 65536),
        (0, 2, 0, 65535, 65535), (1, 1, 0, 65536, 70000), (0, 4, 0, 65535, 65535), (0, 8, 0, 65535, 65535),
        # distance
        (0, 2, 1000, 100, 99), (0, 1, 1000, 100, 99), (0, 2, 1000, 100, 100), (0, 8, 1000, 64, 63),
        (0, 8, 1000, 65, 65),
        # width
        (2, 1, 1000, 100, 100), (3, 1, 1000, 100, 100), (2, 8, 1000, 100, 100),
        # end of the last block
        (0, 8, top - 7 * 600 - 512, 512, 600), (0, 8, top - 7 * 600 - 512 + 1, 512, 600),
        (0, 1, top - 100, 100, 100), (0, 1, top - 99, 100, 100), (1, 2, top - 65535 - 65536, 65535, 65536),
        (1, 2, top - 65535 - 65535, 65535, 65536),
        # ends that wrap on 32 to 35 bits
        (0, 8, 0x100, 0x100, 0x49249249), (0, 8, 0, 1, 0x49249249), (0, 8, 0, 1, 0x92492493),
        (0, 8, 0xFFFFFFFF, 0xFFFF, 0xFFFFFFFF), (0, 1, 0xFFFFFFFF, 1, 1), (0, 2, 0xFFFFFF00, 0x80, 0x80),
        (0, 4, 0, 0x40, 0x55555556),
        # COMMAND ahead of RANGE
        (0, 9, top, 100, 100), (0, 0, top, 100, 100), (0, 1, top, 0, 0), (0, 2, top, 100, 99),
        (0, 1, top, 65536, 65536), (2, 1, top, 100, 100), (3, 8, 0xFFFFFFFF, 0xFFFF, 0xFFFFFFFF),
    ]
    for number, (ctx, count, start, size, distance) in enumerate(cases):
        test.guard(rng.randint(0, 31), ctx, count, start, size, distance)
        if number % 3 == 0:
            blocks, start, size, distance = guard_shape(rng, size=rng.randint(1, 300))
            test.guard(rng.randint(0, 31), rng.randrange(2), blocks, start, size, distance)
        if number % 3 == 1:
            random_ccrc(test, 1)

    # Faults in a row, more than the queue holds, then a context write right behind one
    for number in range(40):
        count, start, size, distance = guard_shape(rng, size=rng.randint(1, 300))
        kind = number % 4
        if kind == 0:
            count = rng.choice((0, 9, 10, 15))
        elif kind == 1:
            distance = size - 1
        elif kind == 2:
            start = DMEM_BYTES - (count - 1) * distance - size + rng.randint(1, 5000)
        else:
            size = rng.randint(65536, 0xFFFFFFFF)
        test.guard(rng.randint(0, 31), rng.randrange(2), count, start, size, distance)
    test.guard(7, 0, 9, 0, 100, 100)
    test.load_context(0, CRC64_NVME)
    test.load_config_width(3, 127, CRC32C)
    test.guard(8, 3, 1, 0, 100, 100)
    for _ in range(4):
        blocks, start, size, distance = guard_shape(rng, size=rng.randint(1, 300))
        test.guard(rng.randint(0, 31), 0, blocks, start, size, distance)
    return test


def build_guard_ring_test():
    test = Test("ccu_guard_ring", 507, ring=1, lat_min=2, lat_max=8, expect_ring_mid=1)
    test.load_context(0, CRC64_NVME)
    test.load_context(1, CRC16_T10DIF)
    shadow = bytearray(test.memory)
    rng = test.rng

    # Runs placed ahead of the write pointer, whose later blocks ingress has not yet stored
    position = RING_BASE + RING_BASE // 2
    wr_ptr = position
    for number in range(40):
        count = rng.randint(2, GUARD_MAX_COUNT)
        size = rng.randint(1, 600)
        distance = size + rng.choice((0, 16, rng.randint(1, 200)))
        start = position + rng.randint(0, 63)
        end = start + (count - 1) * distance + size
        if end >= DMEM_BYTES:
            break
        test.guard(rng.randint(0, 31), number % 2, count, start, size, distance)
        if number % 3 == 2:
            random_ccrc(test, 0)
        position = end + rng.randint(0, 64)
    for address in range(wr_ptr, DMEM_BYTES):
        test.memory[address] = shadow[address] ^ 0xA5
    test.ring = (wr_ptr, RING_BASE + 4096, 64, 3)
    return test, shadow


def build_guard_reset_test():
    test = Test("ccu_guard_reset", 509, stall=100, lat_min=4, lat_max=8)
    rng = test.rng
    stages = (("queue", 0, 3), ("read", 0, 0), ("read", 3, 1), ("read", 7, 0), ("reduce", 0, 1), ("reduce", 0, 3),
              ("due", 0, 0))
    for number, (stage, block, delay) in enumerate(stages * 3):
        test.drain()
        test.load_context(0, CRC64_NVME)
        test.load_context(1, CRC32C)
        if stage == "queue":
            test.command(MODE_CRC, 9, rng.randint(0, DMEM_BYTES - 9000), 9000, ctx=1)
        start = rng.randint(0, DMEM_BYTES - 7 * 528 - 512)
        test.guard(rng.randint(0, 31), 0, GUARD_MAX_COUNT, start, 512, 528)
        test.core_reset(stage, block, delay, hold=rng.randint(1, 16))

        # First access after the reset: a guard on the cleared context, a context write, or a checksum
        variant = number % 3
        if variant == 0:
            test.guard(rng.randint(0, 31), 0, 1, 1000, 64, 64)
        elif variant == 1:
            test.load_context(0, CRC64_NVME)
        else:
            test.command(MODE_CSUM, 11, rng.randint(0, DMEM_BYTES - 200), 200, seed=rng.getrandbits(32))
        test.load_context(0, CRC64_NVME)
        test.load_context(1, CRC32C)
        blocks, start, size, distance = guard_shape(rng, size=rng.randint(1, 600))
        test.guard(rng.randint(0, 31), 0, blocks, start, size, distance)
        random_ccrc(test, 1)
    return test


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("out_dir")
    parser.add_argument("--jobs", type=int, default=1, help="sweep runs written at once")
    parser.add_argument("--no-sweep", action="store_true", help="leave out the every-length sweep")
    args = parser.parse_args()
    os.makedirs(args.out_dir, exist_ok=True)
    names = []

    check_guard_crcs()

    # Write the sweep runs side by side, then the other tests
    jobs = [] if args.no_sweep else [(ctx, group, args.out_dir) for ctx, group in sweep_runs()]
    guard_jobs = [] if args.no_sweep else [(group, args.out_dir) for group in guard_sweep_runs()]
    with concurrent.futures.ProcessPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        for name, count in pool.map(write_sweep_test, jobs):
            names.append(name)
            print(f"gen: {name}: {count} lines", flush=True)
        for name, count in pool.map(write_guard_sweep_test, guard_jobs):
            names.append(name)
            print(f"gen: {name}: {count} lines", flush=True)
    for entry in build_tests() + build_rate_tests() + build_guard_tests():
        if isinstance(entry, tuple):
            test, shadow = entry
            test.write(args.out_dir)
            with open(os.path.join(args.out_dir, f"{test.name}.shadow"), "wb") as handle:
                handle.write(shadow)
        else:
            test = entry
            test.write(args.out_dir)
        names.append(test.name)
        print(f"gen: {test.name}: {len(test.lines)} lines", flush=True)
    with open(os.path.join(args.out_dir, "tests.lst"), "w") as handle:
        handle.write("\n".join(names) + "\n")


if __name__ == "__main__":
    main()
