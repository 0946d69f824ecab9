#!/usr/bin/env python3
"""CRC and checksum test generator"""

import argparse
import json
import random
import socket
import struct
import sys
import zlib
from pathlib import Path

import crc_ref

DATA_BASE = 0x1000
DMEM_BYTES = 262144
FAIL_SYLLABLE = 0xFC000000
TIMED_ORG = 160
SWEEP_LONGEST = 2051
SWEEP_BUFFER = 2176
SWEEP_LENGTH_TABLE = 0x1900
SWEEP_TABLE = 0x2000

CONTEXTS = {
    "crc32": (32, 0x04C11DB7, 0xFFFFFFFF, 0xFFFFFFFF, 1),
    "crc32c": (32, 0x1EDC6F41, 0xFFFFFFFF, 0xFFFFFFFF, 1),
    "crc64_nvme": (64, 0xAD93D23594C93659, (1 << 64) - 1, (1 << 64) - 1, 1),
    "crc64_ecma": (64, 0x42F0E1EBA9EA3693, 0, 0, 0),
}


class Image:
    """Data memory bytes from DATA_BASE, written as one file"""

    def __init__(self, size):
        self.bytes = bytearray(size)

    def put(self, addr, data):
        offset = addr - DATA_BASE
        if offset < 0 or offset + len(data) > len(self.bytes):
            raise SystemExit(f"generator: {len(data)} bytes at {addr:#x} fall outside the image")
        self.bytes[offset:offset + len(data)] = data

    def word(self, addr, value):
        self.put(addr, struct.pack("<I", value & 0xFFFFFFFF))

    def write(self, path):
        size = (len(self.bytes) + 7) & ~7
        Path(path).write_bytes(bytes(self.bytes) + bytes(size - len(self.bytes)))
        return size


def crcctx_line(name, low="r28", high="r29"):
    width, poly, init, xorout, reflect = CONTEXTS[name]
    return f"        crcctx ctx0, {width}, {poly:#x}, {init:#x}, {xorout:#x}, {reflect}, {low}, {high}"


def header(title, directives):
    lines = [f"; {title}", ";! expect halt"]
    lines += [f";! {line}" for line in directives]
    return lines


def fail_block():
    return ["        halt", f"fail:   .raw {FAIL_SYLLABLE:#x}, 0, 0, 0"]


def sweep_lengths(text):
    """Lengths of a sweep: a range LOW-HIGH, or block_edges for 0 to 65, every multiple of 64 up to 2,048 with
    the lengths one either side of it, and 2,051"""
    if text == "block_edges":
        lengths = set(range(66)) | {SWEEP_LONGEST}
        for multiple in range(128, 2049, 64):
            lengths |= {multiple - 1, multiple, multiple + 1}
        return sorted(lengths)
    low, _, high = text.partition("-")
    return list(range(int(low), int(high or low) + 1))


# CRC of a set of lengths at a few start offsets
def gen_sweep(name, crc_name, offsets, lengths, seed, out):
    crc = crc_ref.CATALOGUE[crc_name]
    wide = crc.width > 32
    stride = 32 if wide else 16
    rng = random.Random(seed)
    buffer = bytes(rng.randrange(256) for _ in range(SWEEP_BUFFER))
    if len(lengths) % 4 or max(lengths) > SWEEP_LONGEST:
        raise SystemExit(f"generator: a sweep needs a multiple of 4 lengths up to {SWEEP_LONGEST}")

    # Expected values, CRC-32 from zlib and the others from the table CRC
    table = bytearray()
    for offset in offsets:
        data = buffer[offset:offset + SWEEP_LONGEST]
        if crc_name == "crc32":
            values = [zlib.crc32(data[:length]) for length in lengths]
        else:
            prefixes = crc.prefixes(data)
            values = [prefixes[length] for length in lengths]
        for value in values:
            table += struct.pack("<Q" if wide else "<I", value)

    # Length table, padded for the reads of the group after the last
    length_table = struct.pack(f"<{len(lengths) + 4}I", *lengths, 0, 0, 0, 0)
    if SWEEP_LENGTH_TABLE + len(length_table) > SWEEP_TABLE - stride:
        raise SystemExit("generator: the sweep's length table runs into its result table")
    image = Image(SWEEP_TABLE - DATA_BASE + len(table))
    image.put(DATA_BASE, buffer)
    image.put(SWEEP_LENGTH_TABLE, length_table)
    image.put(SWEEP_TABLE, table)
    data_file = out / f"{name}.bin"
    image_size = image.write(data_file)

    lines = header(f"{crc_name} of {len(lengths)} lengths from {lengths[0]} to {lengths[-1]} "
                   f"at offsets {offsets[0]} to {offsets[-1]}", [
                       f"data {DATA_BASE:#x} {image_size} file:{data_file.name}",
                       f"check {SWEEP_TABLE:#x} {len(table)}",
                   ])
    lines += [
        crcctx_line(crc_name),
        f"        li r1, {DATA_BASE + offsets[0]:#x}",
        f"        li r3, {SWEEP_TABLE:#x}",
        f"        li r9, {SWEEP_LENGTH_TABLE:#x}",
        f"        loopi {len(offsets)}, outer_end",
        "        addi r8, r9, 0 | lw r4, 0(r9)",
        "        lw r5, 4(r9)",
        "        lw r6, 8(r9)",
        "        lw r7, 12(r9)",
        f"        loopi {len(lengths) // 4}, inner_end",
    ]

    # Rotate four results so that four commands are in flight; each command loads the length of its slot's next
    def compare(slot, back):
        if not wide:
            return [f"        bne r{10 + slot}, r{20 + slot}, fail | sw r{10 + slot}, {4 * slot - back}(r3)"]
        return [
            f"        bne r{10 + 2 * slot}, r{20 + 2 * slot}, fail | sw r{10 + 2 * slot}, {8 * slot - back}(r3)",
            f"        bne r{11 + 2 * slot}, r{21 + 2 * slot}, fail | sw r{11 + 2 * slot}, {8 * slot + 4 - back}(r3)",
        ]

    for slot in range(4):
        lines += compare(slot, stride)
        step = "addi r8, r8, 16 | " if slot == 3 else ""
        reload = f"lw r{4 + slot}, {16 + 4 * slot}(r8)"
        if wide:
            lines.append(f"        lw r{20 + 2 * slot}, {8 * slot}(r3)")
            lines.append(f"        lw r{21 + 2 * slot}, {8 * slot + 4}(r3)")
            lines.append(f"        {step}{reload} | ccrc r{10 + 2 * slot}, r1, r{4 + slot}, ctx0")
        else:
            lines.append(f"        lw r{20 + slot}, {4 * slot}(r3)")
            lines.append(f"        {step}{reload} | ccrc r{10 + slot}, r1, r{4 + slot}, ctx0")
    lines += [
        f"inner_end: addi r3, r3, {stride}",
        "outer_end: addi r1, r1, 1",
    ]
    for slot in range(4):
        lines += compare(slot, stride)
    lines += fail_block()
    cases = len(offsets) * len(lengths)
    reference = "zlib" if crc_name == "crc32" else "the table CRC"
    return lines, {"cases": cases, "reference": reference}


# Packets for the checksum sets
class Scapy:
    """The scapy names the generator uses, imported on first use"""

    def __init__(self):
        from scapy.layers.inet import IP, TCP, UDP, IPOption_NOP, IPOption_RR, in4_chksum
        from scapy.layers.inet6 import IPv6, in6_chksum
        from scapy.packet import Raw
        from scapy.utils import checksum
        self.IP, self.TCP, self.UDP, self.IPv6, self.Raw = IP, TCP, UDP, IPv6, Raw
        self.IPOption_NOP, self.IPOption_RR = IPOption_NOP, IPOption_RR
        self.in4_chksum, self.in6_chksum, self.checksum = in4_chksum, in6_chksum, checksum


def scapy_layers():
    return Scapy()


def random_ipv4(rng):
    return ".".join(str(rng.randrange(1, 255)) for _ in range(4))


def random_ipv6(rng):
    return ":".join(f"{rng.randrange(65536):x}" for _ in range(8))


def build_packet(sc, rng, family, proto, payload_len):
    payload = bytes(rng.randrange(256) for _ in range(payload_len))
    if family == 4:
        options = []
        if rng.random() < 0.3:
            options = [sc.IPOption_NOP()] * rng.choice([1, 3, 4]) + [sc.IPOption_RR(routers=[random_ipv4(rng)])]
        network = sc.IP(src=random_ipv4(rng), dst=random_ipv4(rng), ttl=rng.randrange(2, 256),
                        id=rng.randrange(65536), tos=rng.randrange(256), options=options)
    else:
        network = sc.IPv6(src=random_ipv6(rng), dst=random_ipv6(rng), hlim=rng.randrange(2, 256),
                          fl=rng.randrange(1 << 20))
    if proto == "tcp":
        transport = sc.TCP(sport=rng.randrange(65536), dport=rng.randrange(65536), seq=rng.randrange(1 << 32),
                           ack=rng.randrange(1 << 32), window=rng.randrange(65536), flags="PA")
    else:
        transport = sc.UDP(sport=rng.randrange(65536), dport=rng.randrange(65536))
    return network / transport / sc.Raw(payload)


def l4_parts(sc, packet):
    """Returns (segment with its checksum zeroed, pseudo-header, scapy checksum, checksum offset)"""
    built = packet.__class__(bytes(packet))
    network = built[sc.IP] if sc.IP in built else built[sc.IPv6]
    transport = built[sc.TCP] if sc.TCP in built else built[sc.UDP]
    segment = bytearray(bytes(transport))
    field = 16 if sc.TCP in built else 6
    segment[field:field + 2] = b"\0\0"
    proto = 6 if sc.TCP in built else 17
    if sc.IP in built:
        pseudo = socket.inet_aton(network.src) + socket.inet_aton(network.dst) + struct.pack("!BBH", 0, proto, len(segment))
    else:
        pseudo = (socket.inet_pton(socket.AF_INET6, network.src) + socket.inet_pton(socket.AF_INET6, network.dst)
                  + struct.pack("!IxxxB", len(segment), proto))
    return bytes(segment), pseudo, transport.chksum, field


def raw_l4_checksum(sc, packet):
    """scapy's checksum before the UDP rule that turns zero into 0xFFFF"""
    built = packet.__class__(bytes(packet))
    segment, _, _, field = l4_parts(sc, packet)
    proto = 6 if sc.TCP in built else 17
    if sc.IP in built:
        return sc.in4_chksum(proto, built[sc.IP], segment)
    return sc.in6_chksum(proto, built[sc.IPv6], segment)


def split_seed(rng, total):
    """A seed whose halves add up to total in one's complement, or total itself"""
    if rng.random() < 0.5:
        return total
    folded = total % 0xFFFF
    high = rng.randrange(65536)
    low = (folded - high) % 0xFFFF
    return high << 16 | low


class Placer:
    """Lays regions out one after another at chosen alignments"""

    def __init__(self, image, start):
        self.image = image
        self.next = start

    def place(self, data, alignment):
        base = (self.next + 63) & ~63
        addr = base + alignment
        self.image.put(addr, data)
        self.next = addr + len(data) + 1
        return addr


def place_tables(image, placer, tables):
    """Places the case tables after the regions; returns their addresses and the result address"""
    addr = (placer.next + 63) & ~63
    addrs = {}
    for label, entries in tables.items():
        image.put(addr, bytes(entries))
        addrs[label] = addr
        addr += len(entries)
    image.bytes = image.bytes[:addr - DATA_BASE]
    return addrs, (addr + 127) & ~63


def csum_cases(sc, rng, kind):
    """Returns a list of (region bytes, seed, expected, zero option, odd start)"""
    cases = []
    if kind == "ipv4_header":
        for _ in range(64):
            packet = build_packet(sc, rng, 4, rng.choice(["tcp", "udp"]), rng.randrange(0, 64))
            built = packet.__class__(bytes(packet))
            head = bytearray(bytes(built[sc.IP])[:built[sc.IP].ihl * 4])
            expected = built[sc.IP].chksum
            cases.append((bytes(head), 0, sc.checksum(bytes(head)), False, None))
            head[10:12] = b"\0\0"
            cases.append((bytes(head), 0, expected, False, None))
    elif kind in ("l4_ipv4", "l4_ipv6", "odd"):
        for index in range(64):
            family = 4 if kind == "l4_ipv4" else 6 if kind == "l4_ipv6" else rng.choice([4, 6])
            proto = "tcp" if index % 2 else "udp"
            limit = 1472 if family == 4 else 1452
            if kind == "odd":
                length = rng.choice([1, 3, 5]) if index < 6 else rng.randrange(0, limit // 2) * 2 + 1
            else:
                length = rng.randrange(0, limit)
            packet = build_packet(sc, rng, family, proto, length)
            segment, pseudo, expected, _ = l4_parts(sc, packet)
            seed = split_seed(rng, crc_ref.word_sum(pseudo))
            cases.append((segment, seed, expected, proto == "udp", True if kind == "odd" else None))
    elif kind == "udp_zero":
        for index in range(8):
            family = 4 if index % 2 else 6
            length = 2 * rng.randrange(1, 200)
            packet = build_packet(sc, rng, family, "udp", length)
            fixed = fix_udp_to_zero(sc, packet)
            segment, pseudo, expected, _ = l4_parts(sc, fixed)
            raw = raw_l4_checksum(sc, fixed)
            if expected != 0xFFFF or raw != 0:
                raise SystemExit(f"generator: UDP packet {index} does not sum to zero ({expected:#x}, {raw:#x})")
            seed = split_seed(rng, crc_ref.word_sum(pseudo))
            cases.append((segment, seed, expected, True, None))
            cases.append((segment, seed, raw, False, None))
    else:
        raise SystemExit(f"generator: unknown checksum set {kind}")
    return cases


def fix_udp_to_zero(sc, packet):
    """Sets the last payload word so that the UDP checksum computes to zero"""
    payload = bytearray(bytes(packet[sc.Raw].load))
    payload[-2:] = b"\0\0"
    packet[sc.Raw].load = bytes(payload)
    del packet[sc.UDP].chksum
    raw = raw_l4_checksum(sc, packet)

    # The complement of the checksum is the sum; the word that brings it to 0xFFFF is the checksum itself
    payload[-2:] = struct.pack("!H", raw)
    packet[sc.Raw].load = bytes(payload)
    del packet[sc.UDP].chksum
    return packet


def gen_csum(name, kind, seed, out):
    sc = scapy_layers()
    rng = random.Random(seed)
    cases = csum_cases(sc, rng, kind)
    plain = [case for case in cases if not case[3]]
    zero = [case for case in cases if case[3]]

    image = Image(0x30000)
    placer = Placer(image, DATA_BASE)
    entries = {}
    counts = {"plain": len(plain), "zero": len(zero)}
    for label, group in (("plain", plain), ("zero", zero)):
        entries[label] = bytearray()
        for region, seed_value, expected, _, odd in group:
            alignment = rng.randrange(64)
            if odd is True and alignment % 2 == 0:
                alignment += 1
            addr = placer.place(region, alignment)
            entries[label] += struct.pack("<IIII", addr, len(region), seed_value, expected)
    addrs, result_addr = place_tables(image, placer, entries)
    data_file = out / f"{name}.bin"
    image_size = image.write(data_file)

    lines = header(f"checksums of scapy's frames: {kind}", [
        f"data {DATA_BASE:#x} {image_size} file:{data_file.name}",
        f"check {result_addr:#x} {4 * len(cases)}",
    ])
    lines.append(f"        li r2, {result_addr:#x}")
    for label, suffix in (("plain", ""), ("zero", ".z")):
        lines += [
            f"        li r1, {addrs[label]:#x}",
            f"        li r3, {counts[label]}",
            f"        loop r3, {label}_end",
            "        lw r4, 0(r1)",
            "        lw r5, 4(r1)",
            "        lw r6, 8(r1)",
            f"        lw r7, 12(r1) | csum{suffix} r8, r4, r5, r6",
            "        bne r8, r7, fail | sw r8, 0(r2)",
            "        addi r1, r1, 16",
            f"{label}_end: addi r2, r2, 4",
        ]
    lines += fail_block()
    return lines, {"cases": len(cases), "reference": "scapy"}


# Pseudo-header summed by the unit and passed on as the seed
def gen_chain(name, seed, out):
    sc = scapy_layers()
    rng = random.Random(seed)
    image = Image(0x30000)
    placer = Placer(image, DATA_BASE)
    groups = {"plain": bytearray(), "zero": bytearray()}
    counts = {"plain": 0, "zero": 0}
    for index in range(48):
        family = 4 if index % 3 else 6
        proto = "tcp" if index % 2 else "udp"
        packet = build_packet(sc, rng, family, proto, rng.randrange(0, 1400))
        segment, pseudo, expected, _ = l4_parts(sc, packet)
        pseudo_addr = placer.place(pseudo, rng.randrange(64))
        segment_addr = placer.place(segment, rng.randrange(64))
        label = "zero" if proto == "udp" else "plain"
        groups[label] += struct.pack("<IIIIIxxxxxxxxxxxx", pseudo_addr, len(pseudo), segment_addr, len(segment),
                                     expected)
        counts[label] += 1
    addrs, result_addr = place_tables(image, placer, groups)
    total = counts["plain"] + counts["zero"]
    data_file = out / f"{name}.bin"
    image_size = image.write(data_file)

    lines = header("pseudo-header checksum chained into the segment checksum as its seed", [
        f"data {DATA_BASE:#x} {image_size} file:{data_file.name}",
        f"check {result_addr:#x} {4 * total}",
    ])
    lines.append(f"        li r2, {result_addr:#x}")
    for label, suffix in (("plain", ""), ("zero", ".z")):
        lines += [
            f"        li r1, {addrs[label]:#x}",
            f"        li r3, {counts[label]}",
            f"        loop r3, {label}_end",
            "        lw r4, 0(r1)",
            "        lw r5, 4(r1)",
            "        lw r6, 8(r1) | csum r8, r4, r5, r0",
            "        lw r7, 12(r1)",
            "        lw r9, 16(r1) | xori r8, r8, 0xffff",
            f"        csum{suffix} r10, r6, r7, r8",
            "        bne r10, r9, fail | sw r10, 0(r2)",
            "        addi r1, r1, 32",
            f"{label}_end: addi r2, r2, 4",
        ]
    lines += fail_block()
    return lines, {"cases": total, "reference": "scapy"}


# Incremental update after rewrites, 16 lanes at a time
REWRITES = ["ttl", "ipv4_src_header", "ipv4_dst_tcp", "ipv4_src_udp", "tcp_sport", "udp_dport",
            "ipv6_src_tcp", "ipv6_dst_udp", "ttl_dst_header"]


def words16(data):
    return [data[index] << 8 | data[index + 1] for index in range(0, len(data), 2)]


def rewrite_lane(sc, rng, kind):
    """Returns (old checksum, [(old word, new word)], scapy's checksum of the rewritten packet)"""
    while True:
        family = 6 if kind.startswith("ipv6") else 4
        proto = "tcp" if "tcp" in kind or kind in ("ttl", "ipv4_src_header", "ttl_dst_header") else "udp"
        packet = build_packet(sc, rng, family, proto, rng.randrange(0, 600))
        old = packet.__class__(bytes(packet))
        new = packet.copy()
        steps = []
        if kind in ("ttl", "ttl_dst_header"):
            steps.append(((old[sc.IP].ttl << 8) | old[sc.IP].proto, ((old[sc.IP].ttl - 1) << 8) | old[sc.IP].proto))
            new[sc.IP].ttl = old[sc.IP].ttl - 1
        if kind in ("ipv4_src_header", "ipv4_src_udp", "ipv4_dst_tcp", "ttl_dst_header"):
            field = "dst" if "dst" in kind else "src"
            address = random_ipv4(rng)
            before = words16(socket.inet_aton(getattr(old[sc.IP], field)))
            after = words16(socket.inet_aton(address))
            steps += list(zip(before, after))
            setattr(new[sc.IP], field, address)
        if kind.startswith("ipv6"):
            field = "dst" if "dst" in kind else "src"
            address = random_ipv6(rng)
            before = words16(socket.inet_pton(socket.AF_INET6, getattr(old[sc.IPv6], field)))
            after = words16(socket.inet_pton(socket.AF_INET6, address))
            steps += list(zip(before, after))
            setattr(new[sc.IPv6], field, address)
        if kind in ("tcp_sport", "udp_dport"):
            layer = sc.TCP if kind == "tcp_sport" else sc.UDP
            field = "sport" if kind == "tcp_sport" else "dport"
            port = rng.randrange(65536)
            steps.append((getattr(old[layer], field), port))
            setattr(new[layer], field, port)
        header_sum = kind in ("ttl", "ipv4_src_header", "ttl_dst_header")
        if sc.IP in new:
            del new[sc.IP].chksum
        if sc.TCP in new:
            del new[sc.TCP].chksum
        if sc.UDP in new:
            del new[sc.UDP].chksum
        rebuilt = new.__class__(bytes(new))
        if header_sum:
            return old[sc.IP].chksum, steps, rebuilt[sc.IP].chksum
        # The update has no zero option, so a UDP sum that computes to zero is drawn again
        if proto == "udp" and (raw_l4_checksum(sc, old) == 0 or raw_l4_checksum(sc, rebuilt) == 0):
            continue
        layer = sc.TCP if proto == "tcp" else sc.UDP
        return old[layer].chksum, steps, rebuilt[layer].chksum


def gen_vcupd(name, seed, out):
    sc = scapy_layers()
    rng = random.Random(seed)
    batches = 8
    image = Image(0x20000)
    result_addr = 0x18000
    lines_body = []
    addr = DATA_BASE
    for batch in range(batches):
        lanes = [rewrite_lane(sc, rng, REWRITES[(batch * 16 + lane) % len(REWRITES)]) for lane in range(16)]
        depth = max(len(steps) for _, steps, _ in lanes)
        keep = [rng.randrange(65536) for _ in range(16)]
        start = b"".join(struct.pack("<HH", old, keep[lane]) for lane, (old, _, _) in enumerate(lanes))
        expected = b"".join(struct.pack("<HH", new, keep[lane]) for lane, (_, _, new) in enumerate(lanes))
        image.put(addr, start)
        masks = []
        for step in range(depth):
            vector = bytearray()
            mask = 0
            for lane, (_, steps, _) in enumerate(lanes):
                before, after = steps[step] if step < len(steps) else (rng.randrange(65536), rng.randrange(65536))
                if step < len(steps):
                    mask |= 1 << lane
                vector += struct.pack("<HH", before, after)
            image.put(addr + 64 * (step + 1), bytes(vector))
            masks.append(mask)
        image.put(addr + 64 * (depth + 1), expected)
        lines_body += [f"        li r1, {addr:#x}", "        vld v1, 0(r1)"]
        for step, mask in enumerate(masks):
            lines_body += [
                f"        li r5, {mask:#x}",
                f"        msetl m1, r5 | vld v2, {64 * (step + 1)}(r1)",
                "        vcupd v1, v2, m1",
            ]
        lines_body += [
            f"        vld v3, {64 * (depth + 1)}(r1)",
            "        vcmp.ne.32 m2, v1, v3",
            f"        li r6, {result_addr + 64 * batch:#x}",
            "        bany m2, fail | vst v1, 0(r6)",
        ]
        addr += 64 * (depth + 2)
    data_file = out / f"{name}.bin"
    image.bytes = image.bytes[:addr - DATA_BASE]
    image_size = image.write(data_file)
    lines = header("incremental checksum update after TTL, address and port rewrites", [
        f"data {DATA_BASE:#x} {image_size} file:{data_file.name}",
        f"data {result_addr:#x} {64 * batches} zero",
        f"check {result_addr:#x} {64 * batches}",
    ])
    lines += lines_body + fail_block()
    return lines, {"cases": 16 * batches, "reference": "scapy"}


# CRC-32C and checksum together, against the table CRC and scapy
def gen_ccrcsum(name, seed, out):
    sc = scapy_layers()
    rng = random.Random(seed)
    buffer = bytes(rng.randrange(256) for _ in range(12288))
    image = Image(0x8000)
    image.put(DATA_BASE, buffer)
    table_addr = DATA_BASE + len(buffer)
    entries = bytearray()
    count = 160
    for index in range(count):
        length = rng.choice([0, 1, 2, 3, 63, 64, 65, 127, 128, 129]) if index < 20 else rng.randrange(0, 9300)
        start = rng.randrange(0, len(buffer) - length + 1)
        region = buffer[start:start + length]
        seed_value = 0 if index % 3 == 0 else rng.randrange(1 << 32)
        crc = crc_ref.CRC32C.compute(region)
        checksum = sc.checksum(struct.pack("!I", seed_value) + region)
        entries += struct.pack("<IIIIIxxxxxxxxxxxx", DATA_BASE + start, length, seed_value, crc, checksum)
    image.put(table_addr, bytes(entries))
    result_addr = (table_addr + len(entries) + 127) & ~63
    image.bytes = image.bytes[:result_addr + 8 * count - DATA_BASE]
    data_file = out / f"{name}.bin"
    image_size = image.write(data_file)
    lines = header("CRC-32C and checksum in one pass, seeded and unseeded", [
        f"data {DATA_BASE:#x} {image_size} file:{data_file.name}",
        f"check {result_addr:#x} {8 * count}",
    ])
    lines += [
        crcctx_line("crc32c"),
        f"        li r1, {table_addr:#x}",
        f"        li r2, {result_addr:#x}",
        f"        loopi {count}, check_end",
        "        lw r4, 0(r1)",
        "        lw r5, 4(r1)",
        "        lw r6, 8(r1)",
        "        lw r7, 12(r1) | ccrcsum r10, r4, r5, r6, ctx0",
        "        lw r8, 16(r1)",
        "        bne r10, r7, fail | sw r10, 0(r2)",
        "        bne r11, r8, fail | sw r11, 4(r2)",
        "        addi r1, r1, 32",
        "check_end: addi r2, r2, 8",
    ]
    lines += fail_block()
    return lines, {"cases": count, "reference": "the table CRC and scapy"}


# Throughput loop: descriptors in memory, eight result pairs in rotation
RATE_BUFFER = 16384 + 128
RATE_DESC = 0x6000
RATE_OUT = 0x18000


def rate_sections(spec, packets, rng):
    """Returns [(label, [lengths])]"""
    if spec["kind"] == "fixed":
        return [(str(spec["length"]), [spec["length"]] * packets)]
    if spec["kind"] == "mix":
        return [(f"{spec['low']}-{spec['high']}", [rng.randint(spec["low"], spec["high"]) for _ in range(packets)])]
    return [(str(length), [length] * packets) for length in range(spec["low"], spec["high"] + 1)]


def gen_rate(name, spec, packets, seed, out):
    if packets % 8:
        raise SystemExit("generator: the packet count of a rate test must be a multiple of 8")
    rng = random.Random(seed)
    sections = rate_sections(spec, packets, rng)
    buffer = bytes(rng.randrange(256) for _ in range(RATE_BUFFER))
    descriptors = bytearray()
    for _, lengths in sections:
        for length in lengths:
            start = DATA_BASE + rng.randrange(0, RATE_BUFFER - length + 1)
            descriptors += struct.pack("<II", start, length)
    descriptors += struct.pack("<II", DATA_BASE, 64) * 2
    out_bytes = 8 * packets * len(sections)
    if RATE_DESC + len(descriptors) > RATE_OUT - 64 or RATE_OUT + out_bytes > DMEM_BYTES:
        raise SystemExit("generator: the rate test does not fit in data memory")
    image = Image(RATE_DESC - DATA_BASE + len(descriptors))
    image.put(DATA_BASE, buffer)
    image.put(RATE_DESC, bytes(descriptors))
    data_file = out / f"{name}.bin"
    image_size = image.write(data_file)

    # Timed code starts at a fixed PC, one bundle per line
    timed = [f"        loopi {len(sections)}, section_end"]
    start_pc = TIMED_ORG + len(timed)
    timed += ["        lw r2, 0(r1)", "        lw r3, 4(r1)", "        lw r4, 8(r1)", "        lw r5, 12(r1)",
              f"        loopi {packets // 8}, body_end"]
    for slot in range(8):
        pair = slot % 4
        ahead = (slot + 2) % 4
        first = "addi r10, r10, 64 | " if slot == 0 else ""
        last = " | addi r1, r1, 64" if slot == 7 else ""
        label = "body_end: " if slot == 7 else "        "
        timed += [
            f"        {first}lw r{2 + 2 * ahead}, {8 * (slot + 2)}(r1)",
            f"        lw r{3 + 2 * ahead}, {8 * (slot + 2) + 4}(r1)",
            f"        sw r{17 + 2 * slot}, {8 * slot - 60}(r10)",
            f"{label}sw r{16 + 2 * slot}, {8 * slot - 64}(r10)"
            f" | ccrcsum r{16 + 2 * slot}, r{2 + 2 * pair}, r{3 + 2 * pair}, r0, ctx0{last}",
        ]
    for slot in range(8):
        timed.append(f"        sw r{16 + 2 * slot}, {8 * slot}(r10)")
        timed.append(f"        sw r{17 + 2 * slot}, {8 * slot + 4}(r10)")
    timed[-1] = "section_end:" + timed[-1][len("        ") - 1:]
    end_pc = TIMED_ORG + len(timed) - 1

    lines = header(f"CRC-32C and checksum loop, {len(sections)} section(s) of {packets} packets", [
        f"data {DATA_BASE:#x} {image_size} file:{data_file.name}",
        f"data {RATE_OUT - 64:#x} {64 + out_bytes} zero",
        f"check {RATE_OUT:#x} {out_bytes}",
        f"measure {name} {start_pc} {end_pc}",
    ])
    lines += [
        crcctx_line("crc32c"),
        f"        li r1, {RATE_DESC:#x}",
        f"        li r10, {RATE_OUT - 64:#x}",
        f"        .org {TIMED_ORG}",
    ]
    lines += timed
    lines.append("        halt")
    meta = {
        "sections": [{"label": label, "bytes": sum(lengths), "packets": len(lengths)} for label, lengths in sections],
        "start_pc": start_pc,
        "end_pc": end_pc,
    }
    return lines, meta


# Batched throughput loop: descriptors and results move through vector registers
BATCH = 16
BATCH_AHEAD = 2
BATCH_DELAY = 7
BATCH_DESC = 0x6000
BATCH_OUT = 0x18000


def internet_checksum(data):
    total = crc_ref.word_sum(data)
    while total > 0xFFFF:
        total = (total & 0xFFFF) + (total >> 16)
    return ~total & 0xFFFF


def batched_step(lane, issue):
    """Four bundles of one packet: extract ahead, set the lane, issue, collect the packet seven back"""
    ahead = (lane + BATCH_AHEAD) % 4
    collected = 16 + 2 * ((lane - BATCH_DELAY) % 8)
    onehot = 8 + lane % 2
    if issue:
        lines = [f"        vext r{1 + ahead}, v1, {lane}", f"        exsetr r{onehot} | vext r{11 + ahead}, v2, {lane}",
                 f"        vbcst.32 v3, r{collected} | ccrcsum r{16 + 2 * (lane % 8)}, r{1 + lane % 4},"
                 f" r{11 + lane % 4}, r0, ctx0"]
    else:
        lines = ["        nop", f"        exsetr r{onehot}", f"        vbcst.32 v3, r{collected}"]
    lines.append(f"        vbcst.32 v4, r{collected + 1}")
    return lines


def batched_steps(count, issue):
    """Steps of lanes 0 to count-1, each setting the next lane, then all lanes after the last"""
    lines = []
    for lane in range(count):
        step = batched_step(lane, issue)
        if lane < count - 1:
            step[3] += f" | ori r{8 + (lane + 1) % 2}, r0, {1 << (lane + 1)}"
        else:
            step[3] += " | exsetr r7"
        lines += step
    return lines


def gen_rate_batched(name, spec, packets, seed, out):
    if packets % BATCH:
        raise SystemExit(f"generator: the packet count of a batched rate test must be a multiple of {BATCH}")
    rng = random.Random(seed)
    (label, lengths), = rate_sections(spec, packets, rng)
    buffer = bytes(rng.randrange(256) for _ in range(RATE_BUFFER))
    starts = [DATA_BASE + rng.randrange(0, RATE_BUFFER - length + 1) for length in lengths]
    batches = packets // BATCH

    # Descriptor block k holds packets 16k+2 to 16k+17, from block -1 to the one past the last
    dummy = [(DATA_BASE, 64)] * (BATCH + BATCH_AHEAD)
    padded = dummy[:BATCH - BATCH_AHEAD] + list(zip(starts, lengths)) + dummy
    descriptors = bytearray()
    for block in range(batches + 2):
        entries = padded[BATCH * block:BATCH * block + BATCH]
        descriptors += struct.pack(f"<{BATCH}I", *[start for start, _ in entries])
        descriptors += struct.pack(f"<{BATCH}I", *[length for _, length in entries])

    # Result block k holds packets 16k-7 to 16k+8; the lanes outside the run stay zero
    crcs = [0] * BATCH_DELAY
    sums = [0] * BATCH_DELAY
    for start, length in zip(starts, lengths):
        region = buffer[start - DATA_BASE:start - DATA_BASE + length]
        crcs.append(crc_ref.CRC32C.compute(region))
        sums.append(internet_checksum(region))
    blocks = batches + 1
    crcs += [0] * (BATCH * blocks - len(crcs))
    sums += [0] * (BATCH * blocks - len(sums))
    expected = bytearray()
    for block in range(blocks):
        expected += struct.pack(f"<{BATCH}I", *crcs[BATCH * block:BATCH * block + BATCH])
        expected += struct.pack(f"<{BATCH}I", *sums[BATCH * block:BATCH * block + BATCH])
    expect_addr = (BATCH_DESC + len(descriptors) + 63) & ~63
    out_bytes = 2 * 4 * BATCH * blocks
    if expect_addr + len(expected) > BATCH_OUT or BATCH_OUT + out_bytes > DMEM_BYTES:
        raise SystemExit("generator: the batched rate test does not fit in data memory")
    image = Image(expect_addr - DATA_BASE + len(expected))
    image.put(DATA_BASE, buffer)
    image.put(BATCH_DESC, bytes(descriptors))
    image.put(expect_addr, bytes(expected))
    data_file = out / f"{name}.bin"
    image_size = image.write(data_file)

    # Take packets 0 and 1 from the lead block, then load block 0
    timed = [
        "        vld v1, 0(r5)",
        "        vld v2, 64(r5)",
        f"        vext r1, v1, {BATCH - 2}",
        f"        vext r2, v1, {BATCH - 1}",
        f"        vext r11, v2, {BATCH - 2} | vld v1, 128(r5) | ori r8, r0, 1",
        f"        vext r12, v2, {BATCH - 1} | vld v2, 192(r5) | addi r5, r5, 128",
        f"        loopi {batches}, batch_end",
    ]

    # One batch: each packet is issued two steps after its extract and collected seven steps after its issue
    timed += batched_steps(BATCH, True)
    timed += [
        "        vld v1, 128(r5) | ori r8, r0, 1",
        "        vld v2, 192(r5) | addi r5, r5, 128",
        "        vst v3, 0(r6)",
        "batch_end: vst v4, 64(r6) | addi r6, r6, 128",
    ]

    # Collect the last seven packets into the lead lanes of the final block
    timed += batched_steps(BATCH_DELAY, False)
    timed += ["        vst v3, 0(r6), m1", "        vst v4, 64(r6), m1"]
    start_pc = TIMED_ORG
    end_pc = TIMED_ORG + len(timed) - 1

    lines = header(f"CRC-32C and checksum loop in batches of {BATCH}, {packets} packets of {label} bytes", [
        f"data {DATA_BASE:#x} {image_size} file:{data_file.name}",
        f"data {BATCH_OUT:#x} {out_bytes} zero",
        f"check {BATCH_OUT:#x} {out_bytes}",
        f"measure {name} {start_pc} {end_pc}",
    ])
    lines += [crcctx_line("crc32c")]
    lines += [f"        addi r{register}, r0, 0" for register in range(16, 32)]
    lines += [
        f"        li r5, {BATCH_DESC:#x}",
        f"        li r6, {BATCH_OUT:#x}",
        "        li r7, 0xffff",
        f"        li r8, {(1 << BATCH_DELAY) - 1:#x}",
        "        msetl m1, r8",
        f"        .org {TIMED_ORG}",
    ]
    lines += timed

    # Compare every result block with the expected values
    lines += [
        f"        li r6, {BATCH_OUT:#x}",
        f"        li r10, {expect_addr:#x}",
        f"        loopi {blocks}, compare_end",
        "        vld v5, 0(r6)",
        "        vld v6, 64(r6)",
        "        vld v7, 0(r10)",
        "        vld v8, 64(r10) | addi r6, r6, 128",
        "        vcmp.ne.32 m2, v5, v7 | addi r10, r10, 128",
        "        vcmp.ne.32 m3, v6, v8",
        "        mor m2, m2, m3",
        "        bany m2, fail",
        "compare_end: nop",
    ]
    lines += fail_block()
    meta = {
        "sections": [{"label": label, "bytes": sum(lengths), "packets": packets}],
        "start_pc": start_pc,
        "end_pc": end_pc,
        "reference": "the table CRC and the generator's checksum",
    }
    return lines, meta


# List file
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


def parse_lengths(text):
    low, _, high = text.partition("-")
    return int(low), int(high) if high else None


def generate(test, out):
    """Writes the sources of one list entry; returns its runs"""
    name, kind, params = test["name"], test["kind"], test["params"]
    seed = int(params.get("seed", "1"), 0)
    runs = []

    def emit(run_name, lines, meta):
        source = out / f"{run_name}.s"
        source.write_text("\n".join(lines) + "\n")
        runs.append({"name": run_name, "source": str(source), "meta": meta})

    if kind == "sweep":
        per_run = int(params.get("offsets_per_run", "2"))
        low, high = parse_lengths(params.get("offsets", "0-63"))
        offsets = list(range(low, (high if high is not None else low) + 1))
        for first in range(0, len(offsets), per_run):
            chunk = offsets[first:first + per_run]
            run_name = f"{name}_o{chunk[0]:02d}"
            emit(run_name, *gen_sweep(run_name, params["crc"], chunk, sweep_lengths(params["lengths"]), seed, out))
    elif kind == "csum":
        emit(name, *gen_csum(name, params["set"], seed, out))
    elif kind == "chain":
        emit(name, *gen_chain(name, seed, out))
    elif kind == "vcupd":
        emit(name, *gen_vcupd(name, seed, out))
    elif kind == "ccrcsum":
        emit(name, *gen_ccrcsum(name, seed, out))
    elif kind in ("rate", "rate_sweep"):
        low, high = parse_lengths(params["lengths"])
        if kind == "rate_sweep":
            spec = {"kind": "sweep", "low": low, "high": high}
        elif high is None:
            spec = {"kind": "fixed", "length": low}
        else:
            spec = {"kind": "mix", "low": low, "high": high}
        emit(name, *gen_rate(name, spec, int(params["packets"]), seed, out))
    elif kind == "rate_batched":
        low, high = parse_lengths(params["lengths"])
        spec = {"kind": "fixed", "length": low} if high is None else {"kind": "mix", "low": low, "high": high}
        emit(name, *gen_rate_batched(name, spec, int(params["packets"]), seed, out))
    else:
        raise SystemExit(f"generator: unknown test kind {kind}")
    return runs


def main():
    parser = argparse.ArgumentParser(description="Writes the CRC and checksum tests.")
    parser.add_argument("--list", required=True)
    parser.add_argument("--out", required=True)
    parser.add_argument("--only", nargs="*")
    args = parser.parse_args()

    crc_ref.self_check()
    out = Path(args.out)
    out.mkdir(parents=True, exist_ok=True)
    manifest = []
    for test in parse_list(args.list):
        if args.only and test["name"] not in args.only:
            continue
        print(f"gen-crc: {test['name']}", flush=True)
        test["runs"] = generate(test, out)
        manifest.append(test)
    (out / "manifest.json").write_text(json.dumps(manifest, indent=1))
    return 0


if __name__ == "__main__":
    sys.exit(main())
