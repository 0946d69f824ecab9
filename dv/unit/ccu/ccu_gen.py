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
        self.crc_models = {}
        self.ring = None

    def load_context(self, index, params):
        width, poly, reflect, init, xorout = params
        for field, value in enumerate(bmt_crcctx.context_fields(width, poly, reflect, init, xorout)):
            self.lines.append(f"ctx {index} {field} {value:x}")
        # Plain parameters for the testbench's comparison with the reference model
        self.lines.append(f"crc {index} {width} {poly:x} {int(reflect)} {init:x} {xorout:x}")
        self.contexts[index] = params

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


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("out_dir")
    parser.add_argument("--jobs", type=int, default=1, help="sweep runs written at once")
    parser.add_argument("--no-sweep", action="store_true", help="leave out the every-length sweep")
    args = parser.parse_args()
    os.makedirs(args.out_dir, exist_ok=True)
    names = []

    # Write the sweep runs side by side, then the other tests
    jobs = [] if args.no_sweep else [(ctx, group, args.out_dir) for ctx, group in sweep_runs()]
    with concurrent.futures.ProcessPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        for name, count in pool.map(write_sweep_test, jobs):
            names.append(name)
            print(f"gen: {name}: {count} lines", flush=True)
    for entry in build_tests() + build_rate_tests():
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
