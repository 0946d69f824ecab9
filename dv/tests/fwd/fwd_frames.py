#!/usr/bin/env python3
"""Forwarding test frames and their expected egress, built with scapy"""

import random
import struct
import sys
import zlib
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent.parent / "parse"))
from parse_ref import layers  # noqa: E402

NATIVE_VLAN = 100
LARGEST_FRAME = 9216
VXLAN_PORT = 4789
FCS_BYTES = 4
ETHERNET_MINIMUM = 64

# Frame classes: what the generator builds, and how the program must treat it
KINDS = ["ipv4_tcp", "ipv4_udp", "ipv6_tcp", "ipv6_udp", "vlan_ipv4", "vlan_ipv6", "native_ipv4", "native_ipv6",
         "vxlan_ipv4", "vxlan_ipv6", "arp", "native_arp"]


def fcs(data):
    return struct.pack("<I", zlib.crc32(data) & 0xFFFFFFFF)


def random_mac(rng):
    return "02:" + ":".join(f"{rng.randrange(256):02x}" for _ in range(5))


def random_ipv4(rng):
    return "10." + ".".join(str(rng.randrange(1, 255)) for _ in range(3))


def random_ipv6(rng):
    return "2001:db8:" + ":".join(f"{rng.randrange(65536):x}" for _ in range(6))


def network(rng, family, ttl):
    sc = layers()
    if family == 4:
        return sc.IP(src=random_ipv4(rng), dst=random_ipv4(rng), ttl=ttl, id=rng.randrange(65536),
                     tos=rng.randrange(256))
    return sc.IPv6(src=random_ipv6(rng), dst=random_ipv6(rng), hlim=ttl, fl=rng.randrange(1 << 20))


def transport(rng, proto):
    sc = layers()
    sport = rng.randrange(1024, 65536)
    dport = rng.choice([80, 443, 5001, 8080, 9000])
    if proto == "tcp":
        return sc.TCP(sport=sport, dport=dport, seq=rng.randrange(1 << 32), flags="PA", window=rng.randrange(65536))
    return sc.UDP(sport=sport, dport=dport)


def head_of(rng, kind, ttl):
    """Headers of one frame class, without payload"""
    sc = layers()
    eth = sc.Ether(src=random_mac(rng), dst=random_mac(rng))
    if kind.startswith("vlan_"):
        vid = rng.randrange(NATIVE_VLAN + 1, 4095)
        eth = eth / sc.Dot1Q(vlan=vid, prio=rng.randrange(8))
    elif kind.startswith("native_"):
        eth = eth / sc.Dot1Q(vlan=NATIVE_VLAN, prio=rng.randrange(8))
    if kind.endswith("arp"):
        return eth / sc.ARP(psrc=random_ipv4(rng), pdst=random_ipv4(rng))
    if kind.startswith("vxlan_"):
        family = 4 if kind.endswith("ipv4") else 6
        inner = (sc.Ether(src=random_mac(rng), dst=random_mac(rng)) / network(rng, 4, rng.randrange(2, 256))
                 / transport(rng, rng.choice(["tcp", "udp"])))
        return (eth / network(rng, family, ttl) / sc.UDP(sport=rng.randrange(49152, 65536), dport=VXLAN_PORT)
                / sc.VXLAN(vni=rng.randrange(1 << 24)) / inner)
    family = 6 if "ipv6" in kind else 4
    proto = "udp" if kind.endswith("udp") or kind.startswith(("vlan_ipv4", "native_ipv4")) else "tcp"
    return eth / network(rng, family, ttl) / transport(rng, proto)


def build(rng, kind, length, ttl):
    """A frame of the class with exactly length bytes including its FCS, or the shortest that holds the headers"""
    sc = layers()
    head = head_of(rng, kind, ttl)
    room = max(0, length - FCS_BYTES - len(bytes(head)))
    packet = head / sc.Raw(bytes(rng.randrange(256) for _ in range(room))) if room else head
    data = bytes(packet)
    if len(data) < length - FCS_BYTES:
        data += bytes(length - FCS_BYTES - len(data))
    return data


def metadata(rng):
    # Bit 0 stays clear, because a one-beat frame carries its error flag there
    return rng.randrange(1 << 64) & ~1


def frame_record(rng, kind, length, ttl=None, error=None):
    """One ingress frame: bytes with FCS, metadata, upstream error flag, and its class"""
    if ttl is None:
        ttl = rng.randrange(2, 256)
    body = build(rng, kind, length, ttl)
    wire = body + fcs(body)
    if error == "fcs":
        wire = wire[:-1] + bytes([wire[-1] ^ 0x5A])
    return {"kind": kind if error is None else f"{kind}_{error}", "data": wire, "meta": metadata(rng),
            "upstream": error == "upstream"}


def lengths_for(rng, kind):
    """Lengths with FCS, spread from 64 to the largest frame, with frames ending 1 to 5 bytes into a beat"""
    low = 68 if kind.startswith("native_") else ETHERNET_MINIMUM
    pick = rng.random()
    if pick < 0.3:
        return max(low, 64 * rng.randrange(2, 40) + rng.randrange(1, 6))
    if pick < 0.4:
        return max(low, 64 * rng.randrange(100, 144) + rng.randrange(1, 4))
    if pick < 0.5:
        return rng.choice([low, 65, 66, 67, 127, 128, 129, 130, 131, LARGEST_FRAME - 1, LARGEST_FRAME])
    return rng.randrange(low, 1519)


def corpus(seed, count):
    """Every class in turn at mixed lengths, with expiring TTLs, bad FCS, upstream errors and overlong frames"""
    rng = random.Random(seed)
    frames = []
    for index in range(count):
        kind = KINDS[index % len(KINDS)]
        length = max(lengths_for(rng, kind), 68 if kind.startswith("native_") else 64)
        ttl = rng.choice([0, 1]) if index % 17 == 9 and not kind.endswith("arp") else None
        error = None
        if index % 19 == 4:
            error = "fcs"
        elif index % 19 == 11:
            error = "upstream"
        elif index % 61 == 30:
            error = "overlong"
            length = LARGEST_FRAME + rng.randrange(1, 300)
        frames.append(frame_record(rng, kind, length, ttl, error))
    return frames


def line_rate(seed, count, length=128):
    """Frames of one length, IPv4 and IPv6, tagged or not"""
    rng = random.Random(seed)
    kinds = ["ipv4_tcp", "ipv4_udp", "ipv6_tcp", "ipv6_udp", "vlan_ipv4", "vlan_ipv6", "native_ipv4", "native_ipv6"]
    return [frame_record(rng, kinds[index % len(kinds)], length) for index in range(count)]


def ring_fill(seed, count):
    """Largest frames, which fill the ring within a few frames"""
    rng = random.Random(seed)
    kinds = ["ipv4_udp", "ipv6_tcp", "native_ipv4", "vlan_ipv6"]
    return [frame_record(rng, kinds[index % len(kinds)], rng.choice([LARGEST_FRAME, LARGEST_FRAME - 63, 4097]))
            for index in range(count)]


def ethertype_and_offset(data):
    """The network type and header offset behind at most one 802.1Q tag"""
    outer = int.from_bytes(data[12:14], "big")
    if outer == 0x8100:
        return int.from_bytes(data[16:18], "big"), 18, int.from_bytes(data[14:16], "big") & 0xFFF
    return outer, 14, None


def forward(frame):
    """Expected egress of one ingress frame, or None when the program drops it.

    The rules are those of the forwarding program's guide; checksums come from scapy."""
    sc = layers()
    kept = frame["data"][:LARGEST_FRAME]
    bad = frame["upstream"] or len(frame["data"]) > LARGEST_FRAME or zlib.crc32(frame["data"]) != 0x2144DF1C
    body = bytearray(kept[:-FCS_BYTES])
    ethertype, offset, vid = ethertype_and_offset(body)
    version = body[offset] >> 4
    if ethertype == 0x0800 and version == 4:
        ttl = body[offset + 8]
        if ttl < 2:
            return None
        ihl = 4 * (body[offset] & 0x0F)
        header = sc.IP(bytes(body[offset:offset + ihl]))
        header.ttl = ttl - 1
        del header.chksum
        rebuilt = bytes(header)
        body[offset + 8] = ttl - 1
        body[offset + 10:offset + 12] = rebuilt[10:12]
    elif ethertype == 0x86DD and version == 6:
        if body[offset + 7] < 2:
            return None
        body[offset + 7] -= 1
    if vid == NATIVE_VLAN:
        body = body[:12] + body[16:]
    sent = bytes(body)
    check = fcs(sent)
    if bad:
        check = bytes(byte ^ 0xFF for byte in check)
    return {"data": sent + check, "meta": frame["meta"], "error": bad, "kind": frame["kind"]}


def write_frames(path, frames):
    """One line per frame: metadata, upstream error flag, bytes with FCS, in hex"""
    with open(path, "w") as out:
        for frame in frames:
            out.write(f"{frame['meta']:016x} {int(frame['upstream'])} {frame['data'].hex()}\n")


def read_egress(path):
    """Frames the testbench collected, and the index of the first ingress frame they answer"""
    frames = []
    first = 0
    with open(path) as source:
        for number, line in enumerate(source):
            words = line.split()
            if number == 0 and len(words) == 2 and words[0] == "from":
                first = int(words[1])
                continue
            if len(words) != 3:
                raise ValueError(f"{path}: unparsed line {line.strip()[:60]}")
            frames.append({"meta": int(words[0], 16), "error": words[1] == "1", "data": bytes.fromhex(words[2])})
    return first, frames
