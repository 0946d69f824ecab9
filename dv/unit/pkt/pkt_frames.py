#!/usr/bin/env python3
# Build the packet port's test frames with scapy, on fixed seeds
#
# Each output line is: class, metadata, frame bytes with FCS, all in hex.
# The FCS is zlib's CRC-32, least significant byte first, as on the wire.

import random
import struct
import sys
import zlib
from pathlib import Path

from scapy.all import IP, TCP, UDP, VXLAN, Dot1Q, Ether, IPv6, Raw

SEED = 20261220
BEAT = 64


def with_fcs(frame):
    return frame + struct.pack("<I", zlib.crc32(frame) & 0xFFFFFFFF)


def base_packet(rng, kind):
    mac_dst = "02:00:00:%02x:%02x:%02x" % tuple(rng.randrange(256) for _ in range(3))
    mac_src = "02:00:01:%02x:%02x:%02x" % tuple(rng.randrange(256) for _ in range(3))
    ip4 = dict(src="10.%d.%d.%d" % tuple(rng.randrange(256) for _ in range(3)),
               dst="192.168.%d.%d" % (rng.randrange(256), rng.randrange(1, 255)), ttl=rng.randrange(2, 255))
    ip6 = dict(src="2001:db8::%x" % rng.randrange(1, 65535), dst="2001:db8:1::%x" % rng.randrange(1, 65535),
               hlim=rng.randrange(2, 255))
    sport, dport = rng.randrange(1024, 65535), rng.choice([80, 443, 4791, 53, 8080])
    eth = Ether(dst=mac_dst, src=mac_src)
    if kind == "ipv4_tcp":
        return eth / IP(**ip4) / TCP(sport=sport, dport=dport, flags="PA", seq=rng.randrange(1 << 32))
    if kind == "ipv4_udp":
        return eth / IP(**ip4) / UDP(sport=sport, dport=dport)
    if kind == "ipv6_tcp":
        return eth / IPv6(**ip6) / TCP(sport=sport, dport=dport, flags="A")
    if kind == "ipv6_udp":
        return eth / IPv6(**ip6) / UDP(sport=sport, dport=dport)
    if kind == "vlan_ipv4":
        return eth / Dot1Q(vlan=rng.randrange(1, 4095)) / IP(**ip4) / UDP(sport=sport, dport=dport)
    if kind == "vlan_ipv6":
        return eth / Dot1Q(vlan=rng.randrange(1, 4095)) / IPv6(**ip6) / TCP(sport=sport, dport=dport)
    inner = Ether() / IP(src="172.16.0.1", dst="172.16.0.2") / TCP(sport=sport, dport=80)
    return eth / IP(**ip4) / UDP(sport=sport, dport=4789) / VXLAN(vni=rng.randrange(1 << 24)) / inner


KINDS = ["ipv4_tcp", "ipv4_udp", "ipv6_tcp", "ipv6_udp", "vlan_ipv4", "vlan_ipv6", "vxlan"]


def frame_of_length(rng, kind, total):
    # Pad the payload so that the frame with its FCS is exactly total bytes
    pkt = base_packet(rng, kind)
    head = len(bytes(pkt))
    pad = max(0, total - 4 - head)
    payload = bytes(rng.randrange(256) for _ in range(pad))
    frame = bytes(pkt / Raw(load=payload)) if pad else bytes(pkt)
    frame = frame[: total - 4] if len(frame) > total - 4 else frame
    return with_fcs(frame)


def main():
    out = Path(sys.argv[1])
    out.parent.mkdir(parents=True, exist_ok=True)
    rng = random.Random(SEED)
    lines = []

    def add(cls, frame):
        meta = rng.randrange(1 << 64)
        lines.append(f"{cls} {meta:016x} {frame.hex()}")

    # Mixed lengths, with every residue of the last beat seen several times
    for i in range(300):
        kind = KINDS[i % len(KINDS)]
        if i % 5 == 0:
            total = BEAT * rng.randrange(2, 24) + rng.choice([1, 2, 3, 4, 5])
        else:
            total = rng.randrange(64, 1519)
        add("mix", frame_of_length(rng, kind, total))

    # Line-rate frames of 128 bytes
    for i in range(200):
        add("small", frame_of_length(rng, KINDS[i % len(KINDS)], 128))

    # Jumbo frames up to the largest
    for total in [9216, 9215, 9153, 9000, 8193, 4097]:
        add("jumbo", frame_of_length(rng, "ipv4_udp", total))

    # Frames longer than the largest
    for total in [9217, 9280, 9300, 12000]:
        add("over", frame_of_length(rng, "ipv6_udp", total))

    out.write_text("\n".join(lines) + "\n")
    print(f"pkt_frames: wrote {len(lines)} frames to {out}")


if __name__ == "__main__":
    main()
