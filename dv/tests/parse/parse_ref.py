#!/usr/bin/env python3
"""Parse-and-rewrite corpus and expected results, built with scapy"""

import struct

FORWARD = 0
EXPIRED = 1
PUNT = 0xFF
VXLAN_PORT = 4789


class Layers:
    """The scapy names the corpus uses, imported on first use"""

    def __init__(self):
        from scapy.layers.inet import IP, TCP, UDP, ICMP, IPOption_NOP, IPOption_RR
        from scapy.layers.inet6 import IPv6, IPv6ExtHdrHopByHop
        from scapy.layers.l2 import ARP, Dot1Q, Ether
        from scapy.layers.vxlan import VXLAN
        from scapy.packet import Raw
        self.IP, self.TCP, self.UDP, self.ICMP = IP, TCP, UDP, ICMP
        self.IPOption_NOP, self.IPOption_RR = IPOption_NOP, IPOption_RR
        self.IPv6, self.IPv6ExtHdrHopByHop = IPv6, IPv6ExtHdrHopByHop
        self.ARP, self.Dot1Q, self.Ether, self.VXLAN, self.Raw = ARP, Dot1Q, Ether, VXLAN, Raw


_LAYERS = None


def layers():
    global _LAYERS
    if _LAYERS is None:
        _LAYERS = Layers()
    return _LAYERS


def random_ipv4(rng):
    return ".".join(str(rng.randrange(1, 255)) for _ in range(4))


def random_ipv6(rng):
    return ":".join(f"{rng.randrange(65536):x}" for _ in range(8))


def random_mac(rng):
    return ":".join(f"{rng.randrange(256):02x}" for _ in range(6))


def network(rng, family, ttl, options):
    sc = layers()
    if family == 4:
        chosen = []
        if options:
            chosen = [sc.IPOption_NOP()] * rng.choice([1, 2, 3]) + [sc.IPOption_RR(routers=[random_ipv4(rng)])]
        return sc.IP(src=random_ipv4(rng), dst=random_ipv4(rng), ttl=ttl, id=rng.randrange(65536),
                     tos=rng.randrange(256), options=chosen)
    return sc.IPv6(src=random_ipv6(rng), dst=random_ipv6(rng), hlim=ttl, fl=rng.randrange(1 << 20),
                   tc=rng.randrange(256))


def transport(rng, proto, dport=None):
    sc = layers()
    port = rng.randrange(65536) if dport is None else dport
    if port == VXLAN_PORT and dport is None:
        port += 1
    if proto == "tcp":
        return sc.TCP(sport=rng.randrange(65536), dport=port, seq=rng.randrange(1 << 32), flags="PA",
                      window=rng.randrange(65536))
    return sc.UDP(sport=rng.randrange(65536), dport=port)


def ethernet(rng, vlan):
    sc = layers()
    frame = sc.Ether(src=random_mac(rng), dst=random_mac(rng))
    if vlan:
        frame = frame / sc.Dot1Q(vlan=rng.randrange(4096), prio=rng.randrange(8))
    return frame


def payload(rng):
    sc = layers()
    return sc.Raw(bytes(rng.randrange(256) for _ in range(rng.randrange(0, 96))))


def build(rng, outer, vlan, vxlan, inner, proto, ttl, options, inner_options):
    sc = layers()
    if not vxlan:
        return ethernet(rng, vlan) / network(rng, outer, ttl, options) / transport(rng, proto) / payload(rng)
    inner_frame = (sc.Ether(src=random_mac(rng), dst=random_mac(rng)) / network(rng, inner, rng.randrange(2, 256), inner_options)
                   / transport(rng, proto) / payload(rng))
    return (ethernet(rng, vlan) / network(rng, outer, ttl, options)
            / sc.UDP(sport=rng.randrange(49152, 65536), dport=VXLAN_PORT) / sc.VXLAN(vni=rng.randrange(1 << 24))
            / inner_frame)


def unparseable(rng, which):
    """Frames the program must punt"""
    sc = layers()
    if which == "arp":
        return ethernet(rng, rng.random() < 0.5) / sc.ARP(psrc=random_ipv4(rng), pdst=random_ipv4(rng))
    if which == "icmp":
        return ethernet(rng, False) / network(rng, 4, rng.randrange(2, 256), False) / sc.ICMP() / payload(rng)
    if which == "ipv6_hop_by_hop":
        return (ethernet(rng, False) / network(rng, 6, rng.randrange(2, 256), False) / sc.IPv6ExtHdrHopByHop()
                / transport(rng, "udp") / payload(rng))
    if which == "inner_vlan":
        inner = ethernet(rng, True) / network(rng, 4, 64, False) / transport(rng, "tcp")
        return (ethernet(rng, False) / network(rng, 4, 64, False)
                / sc.UDP(sport=1234, dport=VXLAN_PORT) / sc.VXLAN(vni=7) / inner)
    if which == "inner_arp":
        inner = sc.Ether() / sc.ARP()
        return (ethernet(rng, True) / network(rng, 6, 64, False)
                / sc.UDP(sport=1234, dport=VXLAN_PORT) / sc.VXLAN(vni=9) / inner)
    raise ValueError(which)


def combinations():
    combos = []
    for outer in (4, 6):
        for vlan in (False, True):
            for proto in ("tcp", "udp"):
                combos.append((outer, vlan, False, None, proto))
                for inner in (4, 6):
                    combos.append((outer, vlan, True, inner, proto))
    return combos


def corpus(rng, count):
    """Every combination in turn, with TTL 0 and 1 and unparseable frames mixed in"""
    combos = combinations()
    special = ["arp", "icmp", "ipv6_hop_by_hop", "inner_vlan", "inner_arp"]
    packets = []
    while len(packets) < count:
        index = len(packets)
        if index % 13 == 7:
            packets.append(unparseable(rng, special[(index // 13) % len(special)]))
            continue
        outer, vlan, vxlan, inner, proto = combos[rng.randrange(len(combos))] if index >= len(combos) else combos[index]
        ttl = rng.choice([0, 1]) if index % 11 == 5 else rng.randrange(2, 256)
        packet = build(rng, outer, vlan, vxlan, inner, proto, ttl, outer == 4 and rng.random() < 0.4,
                       rng.random() < 0.4)
        packets.append(packet.__class__(bytes(packet)))
    rng.shuffle(packets)
    return packets


def ip_words(layer):
    sc = layers()
    if isinstance(layer, sc.IP):
        raw = bytes(12) + bytes(map(int, layer.src.split(".")))
        raw_dst = bytes(12) + bytes(map(int, layer.dst.split(".")))
    else:
        import socket
        raw = socket.inet_pton(socket.AF_INET6, layer.src)
        raw_dst = socket.inet_pton(socket.AF_INET6, layer.dst)
    return list(struct.unpack("!4I", raw)) + list(struct.unpack("!4I", raw_dst))


def l3_of(frame):
    """The network layer right behind an Ethernet header and at most one VLAN tag, or None"""
    sc = layers()
    layer = frame.payload
    if isinstance(layer, sc.Dot1Q):
        layer = layer.payload
    if isinstance(layer, (sc.IP, sc.IPv6)):
        return layer
    return None


def l4_of(l3):
    sc = layers()
    layer = l3.payload
    if isinstance(layer, (sc.TCP, sc.UDP)):
        return layer
    return None


def expect(packet):
    """Verdict, flow key words (None where the key leaves a word undefined) and the frame after the program"""
    sc = layers()
    frame = packet.__class__(bytes(packet))
    key = [None] * 10
    outer = l3_of(frame)
    outer_l4 = l4_of(outer) if outer is not None else None
    kind = "unparseable"
    key_l3, key_l4 = outer, outer_l4
    if outer_l4 is not None and isinstance(outer_l4, sc.UDP) and outer_l4.dport == VXLAN_PORT:
        inner_frame = outer_l4.payload.payload if isinstance(outer_l4.payload, sc.VXLAN) else None
        key_l3 = None
        if isinstance(inner_frame, sc.Ether) and not isinstance(inner_frame.payload, sc.Dot1Q):
            key_l3 = l3_of(inner_frame)
        key_l4 = l4_of(key_l3) if key_l3 is not None else None
    parsed = outer is not None and key_l3 is not None and key_l4 is not None
    verdict = PUNT
    rewritten = bytes(frame)
    if parsed:
        kind = f"ipv{4 if isinstance(outer, sc.IP) else 6}"
        kind += "_vlan" if isinstance(frame.payload, sc.Dot1Q) else ""
        if key_l3 is not outer:
            kind += f"_vxlan_ipv{4 if isinstance(key_l3, sc.IP) else 6}"
        kind += "_tcp" if isinstance(key_l4, sc.TCP) else "_udp"
        version = 4 if isinstance(key_l3, sc.IP) else 6
        proto = key_l3.proto if version == 4 else key_l3.nh
        key[0:8] = ip_words(key_l3)
        key[8] = (key_l4.sport << 16) | key_l4.dport
        ttl = outer.ttl if isinstance(outer, sc.IP) else outer.hlim
        verdict = FORWARD if ttl > 1 else EXPIRED
        if verdict == FORWARD:
            if isinstance(outer, sc.IP):
                outer.ttl = ttl - 1
                del outer.chksum
            else:
                outer.hlim = ttl - 1
            rewritten = bytes(frame)
        key[9] = (verdict << 24) | (version << 8) | proto
    else:
        key[9] = verdict << 24
    return {"verdict": verdict, "key": key, "frame": rewritten, "kind": kind}


def key_word_mask(word, verdict):
    """Bits of a key word that the specification defines"""
    if verdict == PUNT:
        return 0xFF000000 if word == 9 else 0
    return 0xFFFFFFFF


def check_frame(data):
    """Returns the checksum faults that scapy finds in a frame: IPv4 headers, TCP and UDP at every depth"""
    sc = layers()
    faults = []
    for layer_type, name in ((sc.IP, "IPv4 header"), (sc.TCP, "TCP"), (sc.UDP, "UDP")):
        depth = 1
        while True:
            rebuilt = sc.Ether(data)
            target = rebuilt.getlayer(layer_type, depth)
            if target is None:
                break
            stored = target.chksum
            if not (layer_type is sc.UDP and stored == 0):
                del target.chksum
                recomputed = sc.Ether(bytes(rebuilt)).getlayer(layer_type, depth).chksum
                if recomputed != stored:
                    faults.append(f"{name} {depth}: stored {stored:#06x}, scapy computes {recomputed:#06x}")
            depth += 1
    return faults
