#!/usr/bin/env python3

import argparse
import struct
import subprocess
import sys
import tempfile
import xml.etree.ElementTree as ElementTree
from pathlib import Path

WINDOW = 96
KEY_BYTES = 64
PADDED = 256
LINKTYPE_ETHERNET = 1
# The IPv4 link type goes straight to the IP dissector, which hands version 6 to IPv6. Raw IP (101)
# would first look for PPP framing, and takes an IP header whose bytes 1 and 2 are ff 03 for it.
LINKTYPE_IP = 228
EXIT_MISMATCH = 1
EXIT_UNUSABLE = 2
KIND_NONE, KIND_IPV4, KIND_IPV6, KIND_MAC, KIND_ENTROPY = range(5)
LABELS, ADDRESSES, PROTOCOL, PORTS, MACS = (1, 2, 4, 8, 16)
KEY_FIELDS = (
    ("label0", 492, 20), ("label1", 472, 20), ("label2", 452, 20), ("label3", 432, 20),
    ("label4", 412, 20), ("label5", 392, 20), ("label6", 372, 20), ("label7", 352, 20),
    ("src", 224, 128), ("dst", 96, 128), ("flow", 76, 20), ("proto", 68, 8),
    ("sport", 52, 16), ("dport", 36, 16), ("kind", 32, 4), ("zero", 0, 32),
)


class Unusable(Exception):
    pass


class Missing(Exception):
    pass


# INPUT
def read_lines(path):
    frames = []
    for number, line in enumerate(path.read_text().splitlines(), 1):
        words = line.split()
        if not words:
            continue
        try:
            if len(words) != 2 or len(words[0]) != 2 * KEY_BYTES:
                raise ValueError
            key, data = bytes.fromhex(words[0]), bytes.fromhex(words[1])
            if len(data) < 14:
                raise ValueError
        except ValueError:
            raise Unusable("%s:%d: not a key line" % (path, number))
        frames.append((int.from_bytes(key, "big"), data, "%s:%d" % (path, number)))
    if not frames:
        raise Unusable("%s: no key lines" % path)
    return frames


# Short frames are padded with zeros in the capture, because tshark drops every field of a header
# that runs past the end of the frame. The window rule still uses the real length.
def write_pcap(path, payloads, linktype):
    with open(path, "wb") as pcap:
        pcap.write(struct.pack("<IHHiIII", 0xA1B2C3D4, 2, 4, 0, 0, 65535, linktype))
        for number, data in enumerate(payloads):
            data = data + bytes(max(0, PADDED - len(data)))
            pcap.write(struct.pack("<IIII", number, 0, len(data), len(data)))
            pcap.write(data)


# DECODE
def decode(payloads, work, linktype, etype, tag_types):
    pcap = work / "frames.pcap"
    write_pcap(pcap, payloads, linktype)
    command = ["tshark", "-n", "-r", str(pcap), "-T", "pdml"]
    if etype != 0x8847:
        command += ["-d", "ethertype==0x%04x,mpls" % etype]
    # Both tag types decode as plain VLAN tags, which show the type that follows them.
    for tag_type in tag_types:
        if tag_type != 0x8100:
            command += ["-d", "ethertype==0x%04x,vlan" % tag_type]
    result = subprocess.run(command, capture_output=True, text=True)
    if result.returncode != 0:
        raise Unusable("tshark failed: " + result.stderr.strip())
    packets = []
    for packet in ElementTree.fromstring(result.stdout).iter("packet"):
        fields = {}
        for field in packet.iter("field"):
            name, pos = field.get("name"), field.get("pos")
            if name and pos is not None and pos.isdigit():
                fields.setdefault((name, int(pos)), field)
        packets.append(fields)
    if len(packets) != len(payloads):
        raise Unusable("tshark decoded %d frames of %d" % (len(packets), len(payloads)))
    return packets


def stack_payload(frame, etype, tag_types):
    """Offset of the payload after the label with S set, when the parse reaches it."""
    at = 12
    kind_type = frame.number("eth.type", at)
    for _ in range(2):
        if kind_type not in tag_types:
            break
        at += 4
        kind_type = frame.number("vlan.etype", at)
    if kind_type != etype:
        return None
    for position in range(8):
        label = at + 2 + 4 * position
        if not frame.fits(label, 4):
            return None
        if frame.number("mpls.bottom", label):
            return label + 4 if frame.fits(label + 4, 1) else None
    return None


def decode_all(frames, work, etype, tag_types):
    """Decodes each frame, then decodes each label stack's payload again as raw IP.

    tshark picks the payload by the bottom label where it is reserved (explicit null, GAL, OAM
    alert), while the resolver picks it by the first nibble, as the IP dissector does.
    """
    datas = [data for _, data, _ in frames]
    decoded = decode(datas, work, LINKTYPE_ETHERNET, etype, tag_types)
    packets = [Frame(data, fields) for data, fields in zip(datas, decoded)]
    offsets = []
    for packet in packets:
        try:
            offsets.append(stack_payload(packet, etype, tag_types))
        except (Missing, ValueError):
            offsets.append(None)
    chosen = [(packet, offset) for packet, offset in zip(packets, offsets) if offset is not None]
    if chosen:
        payloads = decode([packet.data[offset:] for packet, offset in chosen], work, LINKTYPE_IP, etype, tag_types)
        for (packet, offset), fields in zip(chosen, payloads):
            packet.fields = splice(packet.fields, fields, offset)

    short = []
    for packet in packets:
        try:
            header = short_ip_header(packet, etype, tag_types)
        except (Missing, ValueError):
            header = None
        if header is not None:
            short.append((packet, header))
    if short:
        payloads = decode([made_whole(packet.data, *header) for packet, header in short], work, LINKTYPE_IP, etype,
                          tag_types)
        for (packet, (offset, _)), fields in zip(short, payloads):
            whole = splice(packet.fields, fields, offset)
            if ("ip.hdr_len", offset) in packet.fields:
                whole[("ip.hdr_len", offset)] = packet.fields[("ip.hdr_len", offset)]
            packet.whole = Frame(packet.data, whole)
    return packets


def splice(fields, payload_fields, offset):
    spliced = {key: value for key, value in fields.items() if key[1] < offset}
    for (name, pos), field in payload_fields.items():
        spliced[(name, pos + offset)] = field
    return spliced


def ip_header(frame, etype, tag_types):
    """Offset and version of the IP header that the hash parses, or None."""
    at = 12
    kind_type = frame.number("eth.type", at)
    for _ in range(2):
        if kind_type not in tag_types:
            break
        at += 4
        kind_type = frame.number("vlan.etype", at)
    if kind_type == 0x0800:
        return at + 2, 4
    if kind_type == 0x86DD:
        return at + 2, 6
    if kind_type == etype:
        offset = stack_payload(frame, etype, tag_types)
        if offset is not None and payload_kind(frame, offset) in (4, 6):
            return offset, payload_kind(frame, offset)
    return None


# tshark ends an IP header where its own length fields say it ends, and decodes nothing past that:
# every field after an IHL below 5, every field after a total length below the header length, and
# the ports when the total or payload length leaves no room for them. The hash reads none of these
# length fields, so such a header is decoded again with them made whole, and the IHL that tshark
# decoded at first still decides the ports.
def short_ip_header(frame, etype, tag_types):
    header = ip_header(frame, etype, tag_types)
    if header is None:
        return None
    offset, version = header
    if version == 4 and ("ip.hdr_len", offset) in frame.fields:
        header_length = frame.number("ip.hdr_len", offset)
        if header_length < 20:
            return header
        if ("ip.len", offset + 2) in frame.fields and frame.number("ip.len", offset + 2) < header_length + 4:
            return header
    if version == 6 and ("ipv6.plen", offset + 4) in frame.fields and frame.number("ipv6.plen", offset + 4) < 4:
        return header
    return None


def made_whole(data, offset, version):
    header = bytearray(data[offset:] + bytes(max(0, PADDED - len(data) + offset)))
    if version == 4:
        header[0] = (header[0] & 0xF0) | max(header[0] & 0xF, 5)
        header[2:4] = min(len(header), 0xFFFF).to_bytes(2, "big")
    else:
        header[4:6] = min(len(header) - 40, 0xFFFF).to_bytes(2, "big")
    return bytes(header)


class Frame:
    """Fields that tshark decoded, looked up by name and byte position."""

    def __init__(self, data, fields):
        self.data = data
        self.fields = fields
        self.window = min(len(data), WINDOW)
        self.whole = None

    def fits(self, pos, size):
        return pos + size <= self.window

    def field(self, name, pos):
        field = self.fields.get((name, pos))
        if field is None:
            raise Missing("%s at byte %d" % (name, pos))
        return field

    def number(self, name, pos):
        show = self.field(name, pos).get("show")
        if show in ("True", "False"):
            return int(show == "True")
        return int(show, 0)

    def raw(self, name, pos):
        return int(self.field(name, pos).get("value"), 16)


# EXPECTED KEY FROM THE DECODE
def put(key, low, width, value):
    return key | (value & ((1 << width) - 1)) << low


def ipv4_key(frame, o, fields, key):
    if fields & ADDRESSES and frame.fits(o + 12, 4):
        key = put(key, 224, 32, frame.raw("ip.src", o + 12))
    if fields & ADDRESSES and frame.fits(o + 16, 4):
        key = put(key, 96, 32, frame.raw("ip.dst", o + 16))
    if fields & PROTOCOL and frame.fits(o + 9, 1):
        key = put(key, 68, 8, frame.number("ip.proto", o + 9))
    if fields & PORTS and frame.fits(o, 10):
        ihl = frame.number("ip.hdr_len", o) // 4
        protocol = frame.number("ip.proto", o + 9)
        fragment = frame.number("ip.flags.mf", o + 6) or frame.number("ip.frag_offset", o + 6)
        ports = o + 4 * ihl
        if protocol in (6, 17) and ihl >= 5 and not fragment and frame.fits(ports, 4):
            name = "tcp" if protocol == 6 else "udp"
            key = put(key, 52, 16, frame.number(name + ".srcport", ports))
            key = put(key, 36, 16, frame.number(name + ".dstport", ports + 2))
    return key


def ipv6_key(frame, o, fields, key):
    if fields & PROTOCOL and frame.fits(o, 4):
        key = put(key, 76, 20, frame.raw("ipv6.flow", o + 1))
    if fields & PROTOCOL and frame.fits(o + 6, 1):
        key = put(key, 68, 8, frame.number("ipv6.nxt", o + 6))
    if fields & ADDRESSES and frame.fits(o + 8, 16):
        key = put(key, 224, 128, frame.raw("ipv6.src", o + 8))
    if fields & ADDRESSES and frame.fits(o + 24, 16):
        key = put(key, 96, 128, frame.raw("ipv6.dst", o + 24))
    if fields & PORTS and frame.fits(o + 6, 1) and frame.fits(o + 40, 4):
        protocol = frame.number("ipv6.nxt", o + 6)
        if protocol in (6, 17):
            name = "tcp" if protocol == 6 else "udp"
            key = put(key, 52, 16, frame.number(name + ".srcport", o + 40))
            key = put(key, 36, 16, frame.number(name + ".dstport", o + 42))
    return key


def payload_kind(frame, o):
    """IPv4 or IPv6 as tshark found it after the stack, by its version field."""
    if ("ip.version", o) in frame.fields:
        return frame.number("ip.version", o)
    if ("ipv6.version", o) in frame.fields:
        return frame.number("ipv6.version", o)
    return None


def mpls_key(frame, o, fields, key):
    labels_on = fields & LABELS
    for position in range(8):
        at = o + 4 * position
        if not frame.fits(at, 4):
            return key, KIND_NONE
        label = frame.number("mpls.label", at)
        bottom = frame.number("mpls.bottom", at)
        if labels_on and label == 7 and not bottom and position < 7 and frame.fits(at + 4, 4):
            return put(0, 492, 20, frame.number("mpls.label", at + 4)), KIND_ENTROPY
        if labels_on and label >= 16:
            key = put(key, 492 - 20 * position, 20, label)
        if bottom:
            payload = at + 4
            if not frame.fits(payload, 1):
                return key, KIND_NONE
            version = payload_kind(frame, payload)
            if version == 4:
                return ipv4_key(frame, payload, fields, key), KIND_IPV4
            if version == 6:
                return ipv6_key(frame, payload, fields, key), KIND_IPV6
            return key, KIND_NONE
    return key, KIND_NONE


def expected_key(frame, etype, tag_types, fields):
    at = 12
    kind_type = frame.number("eth.type", at)
    for _ in range(2):
        if kind_type not in tag_types:
            break
        at += 4
        kind_type = frame.number("vlan.etype", at)

    key = 0
    if kind_type == etype:
        key, kind = mpls_key(frame, at + 2, fields, key)
    elif kind_type == 0x0800:
        if payload_kind(frame, at + 2) != 4:
            raise Missing("IPv4 header at byte %d" % (at + 2))
        key, kind = ipv4_key(frame, at + 2, fields, key), KIND_IPV4
    elif kind_type == 0x86DD:
        if payload_kind(frame, at + 2) != 6:
            raise Missing("IPv6 header at byte %d" % (at + 2))
        key, kind = ipv6_key(frame, at + 2, fields, key), KIND_IPV6
    else:
        kind = KIND_MAC
        if fields & MACS:
            key = put(key, 224, 48, frame.raw("eth.src", 6))
            key = put(key, 96, 48, frame.raw("eth.dst", 0))
    return put(key, 32, 4, kind)


def differences(model, expected):
    text = []
    for name, low, width in KEY_FIELDS:
        mask = (1 << width) - 1
        if (model >> low) & mask != (expected >> low) & mask:
            text.append("%s model %x tshark %x" % (name, (model >> low) & mask, (expected >> low) & mask))
    return ", ".join(text)


def main():
    parser = argparse.ArgumentParser(description="Check the model's hash keys against tshark's decode of each frame.")
    parser.add_argument("keys", type=Path, help="key lines: <key hex> <frame hex>")
    parser.add_argument("--etype", type=lambda text: int(text, 0), default=0x8847)
    parser.add_argument("--tags", default="0x8100,0x88a8", help="the two TAG_TYPES values")
    parser.add_argument("--hash-fields", type=lambda text: int(text, 0), default=0x1F)
    parser.add_argument("--show", type=int, default=10, help="mismatches to print")
    args = parser.parse_args()

    try:
        tag_types = tuple(int(text, 0) for text in args.tags.split(","))
        if len(tag_types) != 2:
            raise ValueError
    except ValueError:
        parser.error("--tags takes two numbers")

    try:
        frames = read_lines(args.keys)
        with tempfile.TemporaryDirectory() as work:
            packets = decode_all(frames, Path(work), args.etype, tag_types)
    except (Unusable, ElementTree.ParseError, OSError) as error:
        print("tshark_nhr_check: %s" % error)
        return EXIT_UNUSABLE

    failed = 0
    made_whole_count = 0
    kinds = [0] * 5
    for (model, _, where), packet in zip(frames, packets):
        try:
            try:
                expected = expected_key(packet, args.etype, tag_types, args.hash_fields)
            except (Missing, ValueError, TypeError):
                if packet.whole is None:
                    raise
                expected = expected_key(packet.whole, args.etype, tag_types, args.hash_fields)
                made_whole_count += 1
        except (Missing, ValueError, TypeError) as error:
            message = "tshark did not decode %s" % error
        else:
            kinds[(expected >> 32) & 0xF if (expected >> 32) & 0xF < 5 else 0] += 1
            if expected == model:
                continue
            message = differences(model, expected)
        failed += 1
        if failed <= args.show:
            print("%s: %s" % (where, message))

    summary = "kinds none %d, IPv4 %d, IPv6 %d, MAC %d, entropy %d" % tuple(kinds)
    print("tshark_nhr_check: %d frames, %d failed (%s), %d decoded again with whole IP length fields"
          % (len(frames), failed, summary, made_whole_count))
    return EXIT_MISMATCH if failed else 0


if __name__ == "__main__":
    sys.exit(main())
