#!/usr/bin/env python3

import argparse
import random
import sys
from pathlib import Path

from scapy.contrib.mpls import MPLS
from scapy.layers.inet import ICMP, IP, TCP, UDP, IPOption_NOP
from scapy.layers.inet6 import IPv6
from scapy.layers.l2 import Dot1AD, Dot1Q, Ether
from scapy.packet import Raw

MPLS_TYPE = 0x8847
TAG_TYPES = (0x8100, 0x88A8)
OTHER_TYPES = (0x0806, 0x88CC, 0x8848, 0x88F7, 0x9000)
ELI = 7
MIN_FRAME = 29
MAX_FRAME = 9216
FLAG_MAC_ERROR = 0x1
FIXED_SIZES = (29, 30, 31, 32, 33, 60, 64, 65, 89, 95, 96, 97, 128, 1518, 9216)
SETS = ("mix", "mpls", "popped", "tags", "sizes", "flows")


# HEADERS
def tag_layer(tag_type, vlan, next_type):
    if tag_type == 0x88A8:
        return Dot1AD(vlan=vlan, type=next_type)
    return Dot1Q(vlan=vlan, type=next_type)


def ports(rng, protocol):
    sport, dport = rng.getrandbits(16), rng.getrandbits(16)
    if protocol == 6:
        return TCP(sport=sport, dport=dport, flags="S")
    return UDP(sport=sport, dport=dport)


def ipv4_layers(rng):
    roll = rng.random()
    protocol = rng.choice((6, 17)) if roll < 0.7 else rng.choice((1, 47, 50, 132))
    header = IP(src=ipv4_text(rng), dst=ipv4_text(rng), ttl=rng.randint(1, 255), id=rng.getrandbits(16))
    if rng.random() < 0.15:
        header.options = [IPOption_NOP()] * (4 * rng.randint(1, 3))
    if rng.random() < 0.15:
        if rng.random() < 0.5:
            header.flags = "MF"
        header.frag = rng.choice((0, rng.randint(1, 8191)))
    if protocol in (6, 17):
        return header / ports(rng, protocol)
    header.proto = protocol
    if protocol == 1:
        return header / ICMP()
    return header / Raw(rng.randbytes(8))


def ipv6_layers(rng):
    source = rng.getrandbits(128).to_bytes(16, "big")
    destination = rng.getrandbits(128).to_bytes(16, "big")
    header = IPv6(src=ipv6_text(source), dst=ipv6_text(destination), fl=rng.getrandbits(20), hlim=rng.randint(1, 255))
    protocol = rng.choice((6, 17, 6, 17, 58, 44, 0, 59))
    if protocol in (6, 17):
        return header / ports(rng, protocol)
    header.nh = protocol
    return header / Raw(rng.randbytes(8))


def ipv4_text(rng):
    return ".".join(str(byte) for byte in rng.randbytes(4))


def mac_text(rng):
    return ":".join("%02x" % byte for byte in rng.randbytes(6))


def ipv6_text(data):
    return ":".join("%x" % int.from_bytes(data[i : i + 2], "big") for i in range(0, 16, 2))


def payload_layers(rng, kind):
    if kind == "ipv4":
        return ipv4_layers(rng)
    if kind == "ipv6":
        return ipv6_layers(rng)
    return Raw(bytes([rng.choice((0, 1, 2, 5, 7, 8, 15)) << 4 | rng.getrandbits(4)]) + rng.randbytes(7))


def label_stack(rng, depth, entropy, reserved):
    labels = [rng.randrange(16, 1 << 20) for _ in range(depth)]
    if reserved:
        labels[rng.randrange(depth)] = rng.choice((0, 1, 2, 3, 7, 13, 14, 15))
    if entropy == "pair" and depth >= 2:
        position = rng.randrange(depth - 1)
        labels[position] = ELI
        labels[position + 1] = rng.randrange(16, 1 << 20)
    elif entropy == "bottom":
        labels[-1] = ELI
    return labels


def frame_bytes(rng, length, tags, etype, labels, bottom, payload):
    types = list(tags) + [etype]
    packet = Ether(dst=mac_text(rng), src=mac_text(rng), type=types[0])
    for position, tag_type in enumerate(tags):
        packet = packet / tag_layer(tag_type, rng.randint(1, 4094), types[position + 1])
    for position, label in enumerate(labels):
        last = bottom and position == len(labels) - 1
        packet = packet / MPLS(label=label, cos=rng.getrandbits(3), s=1 if last else 0, ttl=rng.randint(1, 255))
    if payload is not None:
        packet = packet / payload_layers(rng, payload)
    data = bytes(packet)
    if len(data) < length:
        data += rng.randbytes(length - len(data))
    return data[:length]


# FRAME KINDS
def frame_length(rng):
    roll = rng.random()
    if roll < 0.6:
        return rng.randint(MIN_FRAME, 160)
    if roll < 0.97:
        return rng.randint(161, 1518)
    return rng.randint(1519, MAX_FRAME)


def mpls_frame(rng, length, tags):
    depth = rng.randint(1, 8)
    entropy = rng.choice((None, None, "pair", "bottom"))
    labels = label_stack(rng, depth, entropy, rng.random() < 0.2)
    if rng.random() < 0.05:
        return frame_bytes(rng, length, tags, MPLS_TYPE, label_stack(rng, 8, None, False), False, None)
    payload = rng.choice(("ipv4", "ipv6", "ipv4", "ipv6", "other"))
    return frame_bytes(rng, length, tags, MPLS_TYPE, labels, True, payload)


def popped_frame(rng, length, tags):
    if rng.random() < 0.5:
        return frame_bytes(rng, length, tags, 0x0800, [], False, "ipv4")
    return frame_bytes(rng, length, tags, 0x86DD, [], False, "ipv6")


def other_frame(rng, length, tags):
    if rng.random() < 0.3 and len(tags) == 2:
        third = tags + [rng.choice(TAG_TYPES)]
        return frame_bytes(rng, length, third, MPLS_TYPE, [rng.randrange(16, 1 << 20)], True, "ipv4")
    return frame_bytes(rng, length, tags, rng.choice(OTHER_TYPES), [], False, None)


def random_tags(rng, most=2):
    return [rng.choice(TAG_TYPES) for _ in range(rng.randint(0, most))]


def mix_frame(rng, length):
    roll = rng.random()
    tags = random_tags(rng)
    if roll < 0.6:
        return mpls_frame(rng, length, tags)
    if roll < 0.85:
        return popped_frame(rng, length, tags)
    return other_frame(rng, length, tags)


def build_set(name, rng, count):
    frames = []
    for index in range(count):
        if name == "mix":
            frames.append(mix_frame(rng, frame_length(rng)))
        elif name == "mpls":
            frames.append(mpls_frame(rng, frame_length(rng), random_tags(rng)))
        elif name == "popped":
            frames.append(popped_frame(rng, frame_length(rng), random_tags(rng)))
        elif name == "tags":
            tags = [rng.choice(TAG_TYPES) for _ in range(index % 4)]
            if len(tags) < 3:
                frames.append(mpls_frame(rng, frame_length(rng), tags))
            else:
                frames.append(other_frame(rng, 128, tags[:2]))
        elif name == "sizes":
            fixed = index < 4 * len(FIXED_SIZES)
            length = FIXED_SIZES[index % len(FIXED_SIZES)] if fixed else rng.randint(MIN_FRAME, MAX_FRAME)
            frames.append(mix_frame(rng, length))
        elif name == "flows":
            frames.append(frame_bytes(rng, 64, [], 0x0800, [], False, "ipv4"))
    return frames


def next_hop(rng, args):
    if args.nh_limit < 65536 and rng.random() < 0.02:
        return rng.randrange(args.nh_limit, 65536)
    return rng.randrange(args.nh_span)


def main():
    parser = argparse.ArgumentParser(description="Write the resolver testbench's input frame files, one file per named set.")
    parser.add_argument("folder", type=Path, help="output folder for <set>.txt")
    parser.add_argument("--sets", default=",".join(SETS), help="comma-separated names from: " + ", ".join(SETS))
    parser.add_argument("--count", type=int, default=1000, help="frames per set")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--nh-span", type=int, default=16, help="next hops are drawn below this")
    parser.add_argument("--nh-limit", type=int, default=16384, help="NH_ENTRIES; a few next hops are drawn at or above it")
    parser.add_argument("--mac-errors", type=float, default=0.02, help="share of frames with in_error")
    args = parser.parse_args()

    names = [name for name in args.sets.split(",") if name]
    unknown = [name for name in names if name not in SETS]
    if unknown:
        parser.error("unknown set: " + ", ".join(unknown))
    if not 1 <= args.nh_span <= 65536:
        parser.error("--nh-span must be 1 to 65536")

    args.folder.mkdir(parents=True, exist_ok=True)
    for name in names:
        rng = random.Random(args.seed * 1000 + SETS.index(name))
        lines = []
        for data in build_set(name, rng, args.count):
            flags = FLAG_MAC_ERROR if rng.random() < args.mac_errors else 0
            ttl_valid = rng.getrandbits(1)
            ttl = rng.getrandbits(8) if ttl_valid else 0
            port = rng.randrange(4)
            lines.append("%x %d %x %d %x %s\n" % (flags, port, next_hop(rng, args), ttl_valid, ttl, data.hex()))
        (args.folder / (name + ".txt")).write_text("".join(lines))
        print("%s: %d frames" % (name, len(lines)))
    return 0


if __name__ == "__main__":
    sys.exit(main())
