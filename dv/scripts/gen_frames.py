#!/usr/bin/env python3
import argparse
import random
from pathlib import Path
from types import SimpleNamespace

from scapy.contrib.mpls import MPLS
from scapy.layers.inet import IP, UDP
from scapy.layers.inet6 import IPv6
from scapy.layers.l2 import Dot1AD, Dot1Q, Ether
from scapy.packet import Raw

MPLS_TYPE = 0x8847
TAG_TYPES = (0x8100, 0x88A8)
OTHER_TYPES = (0x0800, 0x86DD, 0x8848, 0x0806, 0x88CC)
OTHER_NIBBLES = (0, 1, 2, 5, 7, 8, 15)
MIN_FRAME = 33
MAX_FRAME = 9216
FLAG_MAC_ERROR = 0x1
FLAG_NO_ID = 0x2
FIXED_SIZES = (64, 65, 66, 89, 90, 96, 127, 128, 129, 160, 256, 1500, 1518, 1519, 4096, 9215, 9216)
MIX_KINDS = ("plain", "tags3", "deep", "reserved", "ttl", "outside", "other_type", "nibble", "mac_error")


def new_spec(length, port):
    return SimpleNamespace(length=length, port=port, tags=[], etype=MPLS_TYPE, labels=[], payload="ipv4", nibble=4,
                           flags=0)


# FRAME BYTES

def frame_bytes(spec, frame_id, rng):
    types = list(spec.tags) + [spec.etype]
    packet = Ether(dst="02:00:00:00:00:%02x" % spec.port, src="02:00:00:00:01:%02x" % spec.port, type=types[0])
    for position, tag_type in enumerate(spec.tags):
        tag = Dot1AD if tag_type == 0x88A8 else Dot1Q
        packet = packet / tag(vlan=rng.randint(1, 4094), prio=0, type=types[position + 1])
    for label, tc, bottom, ttl in spec.labels if spec.etype == MPLS_TYPE else []:
        packet = packet / MPLS(label=label, cos=tc, s=bottom, ttl=ttl)
    if spec.payload == "other":
        packet = packet / Raw(bytes([(spec.nibble << 4) | rng.getrandbits(4)]) + rng.randbytes(7))
    else:
        if spec.payload == "ipv4":
            packet = packet / IP(src="10.1.0.1", dst="10.2.0.2", ttl=rng.randint(1, 255), id=rng.getrandbits(16))
        else:
            packet = packet / IPv6(src="2001:db8::1", dst="2001:db8::2", hlim=rng.randint(1, 255), fl=0)
        packet = packet / UDP(sport=49152 + rng.getrandbits(10), dport=49152 + rng.getrandbits(10))

    # The identifier in the last four bytes never overlaps the bytes the parser reads
    parsed = 14 + 4 * len(spec.tags) + (4 * len(spec.labels) + 1 if spec.etype == MPLS_TYPE else 0)
    head = len(bytes(packet))
    identifier = frame_id.to_bytes(4, "big")
    if spec.length >= head + 4:
        data = bytes(packet / Raw(rng.randbytes(spec.length - head - 4) + identifier))
    else:
        data = bytes(packet)[:spec.length]
        data += rng.randbytes(spec.length - len(data))
        if spec.length >= parsed + 4:
            data = data[:-4] + identifier
    if spec.length < parsed + 4:
        spec.flags |= FLAG_NO_ID
    assert len(data) == spec.length
    return data


# LABELS AND PAYLOADS

def block_label(rng, args):
    return rng.randrange(max(args.block_base, 16), args.block_base + args.block_size)


def outside_label(rng, args):
    choices = []
    if args.block_base > 16:
        choices.append(rng.randrange(16, args.block_base))
    if args.block_base + args.block_size < (1 << 20):
        choices.append(rng.randrange(args.block_base + args.block_size, 1 << 20))
    return rng.choice(choices)


def stack(rng, depth, top=None, top_ttl=None):
    labels = []
    for position in range(depth):
        label = top if position == 0 and top is not None else rng.randrange(16, 1 << 20)
        ttl = top_ttl if position == 0 and top_ttl is not None else rng.randint(2, 255)
        labels.append((label, rng.getrandbits(3), 1 if position == depth - 1 else 0, ttl))
    return labels


def ip_payload(spec, rng, other_share=0.0):
    roll = rng.random()
    if roll < other_share:
        spec.payload, spec.nibble = "other", rng.choice(OTHER_NIBBLES)
    else:
        spec.payload, spec.nibble = ("ipv4", 4) if roll < other_share + (1 - other_share) / 2 else ("ipv6", 6)


def random_tags(rng, count):
    return [rng.choice(TAG_TYPES) for _ in range(count)]


# SETS

def plain_spec(rng, args, length, tags_max=2, labels_max=3):
    spec = new_spec(length, rng.randrange(4))
    spec.tags = random_tags(rng, rng.randint(0, tags_max))
    spec.labels = stack(rng, rng.randint(1, labels_max), top=block_label(rng, args))
    ip_payload(spec, rng)
    return spec


def mix_spec(rng, args, kind):
    spec = new_spec(rng.randint(64, 1518) if rng.random() < 0.9 else rng.randint(MIN_FRAME, 63), rng.randrange(4))
    spec.tags = random_tags(rng, rng.randint(0, 2))
    depth = rng.randint(1, 5)
    ip_payload(spec, rng, other_share=0.2)
    top, top_ttl = block_label(rng, args), None
    if kind == "tags3":
        spec.tags = random_tags(rng, 3)
    elif kind == "deep":
        depth = 5
    elif kind == "reserved":
        top = rng.randrange(16)
    elif kind == "ttl":
        top_ttl = rng.choice((0, 1))
    elif kind == "outside":
        top = outside_label(rng, args)
    elif kind == "other_type":
        spec.etype = rng.choice(OTHER_TYPES)
        spec.payload = {0x0800: "ipv4", 0x86DD: "ipv6"}.get(spec.etype, spec.payload)
    elif kind == "nibble":
        depth, spec.payload, spec.nibble = 1, "other", rng.choice(OTHER_NIBBLES)
    elif kind == "mac_error":
        spec.flags |= FLAG_MAC_ERROR
    if spec.etype == MPLS_TYPE:
        spec.labels = stack(rng, depth, top=top, top_ttl=top_ttl)
    if rng.random() < 0.02:
        spec.flags |= FLAG_MAC_ERROR
    return spec


SETS = {
    "swap": lambda rng, args: [plain_spec(rng, args, rng.randint(1519, MAX_FRAME) if rng.random() < 0.03
                                          else rng.randint(64, 1518)) for _ in range(args.count)],
    "mix": lambda rng, args: [mix_spec(rng, args, MIX_KINDS[index % len(MIX_KINDS)] if index < len(MIX_KINDS) * 4
                                       else rng.choice(MIX_KINDS)) for index in range(args.count)],
    "sizes": lambda rng, args: [plain_spec(rng, args, length, tags_max=0, labels_max=1) for length in FIXED_SIZES
                                for _ in range(max(1, args.count // len(FIXED_SIZES)))],
    "short": lambda rng, args: [plain_spec(rng, args, MIN_FRAME + index % (64 - MIN_FRAME), labels_max=4)
                                for index in range(args.count)],
    "jumbo": lambda rng, args: [plain_spec(rng, args, MAX_FRAME if index % 2 == 0 else rng.randint(8000, MAX_FRAME))
                                for index in range(max(4, args.count // 50))],
}


def main():
    parser = argparse.ArgumentParser(description="Write the input frame files of the testbench, one file a set.")
    parser.add_argument("folder", type=Path, help="output folder for <set>.txt")
    parser.add_argument("--sets", default=",".join(SETS), help="comma-separated names from: " + ", ".join(SETS))
    parser.add_argument("--count", type=int, default=1000, help="frames per set (sizes and jumbo derive theirs)")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--block-base", type=lambda text: int(text, 0), default=0)
    parser.add_argument("--block-size", type=lambda text: int(text, 0), default=4096)
    args = parser.parse_args()
    names = [name for name in args.sets.split(",") if name]
    unknown = [name for name in names if name not in SETS]
    if unknown:
        parser.error("unknown set: " + ", ".join(unknown))
    if args.block_base + args.block_size <= 16 or args.block_size < 1:
        parser.error("the block holds no usable label")

    args.folder.mkdir(parents=True, exist_ok=True)
    for name in names:
        number = list(SETS).index(name)
        rng = random.Random(args.seed * 1000 + number)
        lines = []
        for index, spec in enumerate(SETS[name](rng, args)):
            data = frame_bytes(spec, (number + 1) << 24 | index, rng)
            lines.append("%x %d %s\n" % (spec.flags, spec.port, data.hex()))
        (args.folder / (name + ".txt")).write_text("".join(lines))
        print("%s: %d frames" % (name, len(lines)))


if __name__ == "__main__":
    main()
