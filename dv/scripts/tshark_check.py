#!/usr/bin/env python3

import argparse
import shutil
import subprocess
import sys
import tempfile
from pathlib import Path

from scapy.utils import wrpcap

PROJECT = Path(__file__).resolve().parents[2]
FLAG_NO_ID = 0x2
FLAG_PUNT = 0x4
EXIT_MISMATCH = 1
EXIT_UNUSABLE = 2
FIELDS = (
    "frame.number",
    "frame.protocols",
    "eth.type",
    "vlan.etype",
    "ieee8021ah.etype",
    "mpls.label",
    "mpls.exp",
    "mpls.bottom",
    "mpls.ttl",
)
TAG_FIELDS = {"vlan": "vlan.etype", "ieee8021ad": "ieee8021ah.etype"}
STANDARD_TAGS = (0x8100, 0x88A8, 0x9100)


class Unusable(Exception):
    pass


# INPUT FILES
def read_frames(path):
    frames = []
    for number, line in enumerate(path.read_text().splitlines(), 1):
        words = line.split()
        if not words:
            continue
        try:
            if len(words) != 3:
                raise ValueError
            flags, port, data = int(words[0], 16), int(words[1]), bytes.fromhex(words[2])
            if len(data) < 4:
                raise ValueError
        except ValueError:
            raise Unusable("%s:%d: not a frame line" % (path, number))
        frames.append((flags, port, data, "%s:%d" % (path, number)))
    return frames


def read_expected(path):
    expected = {}
    for number, line in enumerate(path.read_text().splitlines(), 1):
        words = line.split()
        if not words:
            continue
        try:
            frame_id = int(words[0], 16)
            output = words[1]
            if output not in ("M", "P", "D") or (output != "D" and len(words) < 3):
                raise ValueError
            etype = int(words[2], 16) if output != "D" else None
            stack = []
            for word in words[3:]:
                entry = tuple(int(field) for field in word.split("/"))
                if len(entry) != 4:
                    raise ValueError
                stack.append(entry)
        except (ValueError, IndexError):
            raise Unusable("%s:%d: not an expected stack line" % (path, number))
        if frame_id in expected:
            raise Unusable("%s:%d: frame %08x expected twice" % (path, number, frame_id))
        expected[frame_id] = (output, etype, stack)
    return expected


# DECODE
def decode(frames, work, etype, tag_types):
    pcap = work / "frames.pcap"
    wrpcap(str(pcap), [data for _, _, data, _ in frames], linktype=1)
    # Only the Ethernet, tag and label layers are read. The payload behind the stack is left
    # undissected, because a fault in a deeper dissector can leave frame.protocols empty.
    command = ["tshark", "-n", "-r", str(pcap), "-T", "fields"]
    command += ["--disable-protocol", "ip", "--disable-protocol", "ipv6"]
    command += ["-E", "separator=/t", "-E", "occurrence=a", "-E", "aggregator=,"]
    if etype != 0x8847:
        command += ["-d", "ethertype==0x%04x,mpls" % etype]
    for tag_type in tag_types:
        if tag_type not in STANDARD_TAGS:
            command += ["-d", "ethertype==0x%04x,vlan" % tag_type]
    for field in FIELDS:
        command += ["-e", field]
    result = subprocess.run(command, capture_output=True, text=True)
    if result.returncode != 0:
        raise Unusable("tshark failed: " + result.stderr.strip())
    rows = [line.split("\t") for line in result.stdout.splitlines()]
    if len(rows) != len(frames):
        raise Unusable("tshark decoded %d frames of %d" % (len(rows), len(frames)))
    return rows


def numbers(text):
    return [int(value, 0) for value in text.split(",") if value != ""]


def decoded_stack(row):
    """Ethertype after the outer tags and the outer label stack, as tshark reads them."""
    fields = dict(zip(FIELDS, row + [""] * (len(FIELDS) - len(row))))
    layers = [name for name in fields["frame.protocols"].split(":") if name != "ethertype"]

    # Outer tags, each giving the type that follows it
    types = numbers(fields["eth.type"])[:1]
    used = {name: 0 for name in TAG_FIELDS}
    tags = 0
    while tags + 1 < len(layers) and layers[tags + 1] in TAG_FIELDS:
        name = layers[tags + 1]
        tag_types = numbers(fields[TAG_FIELDS[name]])
        if used[name] >= len(tag_types):
            return None, []
        types = [tag_types[used[name]]]
        used[name] += 1
        tags += 1
    if not types:
        return None, []

    # Outer labels down to the first with S set
    stack = []
    if tags + 1 < len(layers) and layers[tags + 1] == "mpls":
        columns = [numbers(fields[name]) for name in ("mpls.label", "mpls.exp", "mpls.bottom", "mpls.ttl")]
        for entry in zip(*columns):
            stack.append(entry)
            if entry[2]:
                break
    return types[0], stack


def describe(etype, stack):
    labels = " ".join("/".join(str(field) for field in entry) for entry in stack)
    return ("none" if etype is None else "%04x" % etype) + (" " + labels if labels else "")


# COMPARISON
def compare(frames, rows, expected, allow_missing, mpls_type):
    faults = []
    seen = set()
    for (flags, _, data, where), row in zip(frames, rows):
        if flags & FLAG_NO_ID:
            continue
        frame_id = int.from_bytes(data[-4:], "big")
        if frame_id not in expected:
            faults.append("%s: frame %08x has no expected line" % (where, frame_id))
            continue
        if frame_id in seen:
            faults.append("%s: frame %08x seen twice" % (where, frame_id))
            continue
        seen.add(frame_id)
        output, want_type, want_stack = expected[frame_id]
        got_output = "P" if flags & FLAG_PUNT else "M"
        if output != got_output:
            faults.append("%s: frame %08x left on %s, expected %s" % (where, frame_id, got_output, output))
            continue
        got_type, got_stack = decoded_stack(row)

        # The model reads no labels behind another ethertype
        if want_type != mpls_type:
            got_stack = []
        if got_type != want_type or got_stack != want_stack:
            faults.append(
                "%s: frame %08x decodes as [%s], expected [%s]"
                % (where, frame_id, describe(got_type, got_stack), describe(want_type, want_stack))
            )
    if not allow_missing:
        for frame_id, (output, _, _) in sorted(expected.items()):
            if output != "D" and frame_id not in seen:
                faults.append("frame %08x expected on %s never left" % (frame_id, output))
    return faults, len(seen)


def main():
    parser = argparse.ArgumentParser(description="Compare the label stacks that tshark decodes from output frames with the model's.")
    parser.add_argument("frames", type=Path, help="output frames: <flags hex> <port> <hex bytes>, flags bit 2 for the punt port")
    parser.add_argument("expected", type=Path, help="expected stack lines of the model")
    parser.add_argument("--etype", type=lambda text: int(text, 0), default=0x8847)
    parser.add_argument("--tag-types", type=lambda text: [int(value, 0) for value in text.split(",")], default=[0x8100, 0x88A8])
    parser.add_argument("--allow-missing", action="store_true", help="expected frames may be absent from the output")
    parser.add_argument("--keep", action="store_true", help="keep the pcap in build/tshark")
    args = parser.parse_args()

    try:
        if shutil.which("tshark") is None:
            raise Unusable("tshark is not on PATH")
        for path in (args.frames, args.expected):
            if not path.is_file():
                raise Unusable("%s: no such file" % path)
        frames = read_frames(args.frames)
        expected = read_expected(args.expected)
        if not frames:
            raise Unusable("%s holds no frame" % args.frames)
        base = PROJECT / "build" / "tshark"
        base.mkdir(parents=True, exist_ok=True)
        work = Path(tempfile.mkdtemp(dir=base))
        try:
            rows = decode(frames, work, args.etype, args.tag_types)
        finally:
            if not args.keep:
                shutil.rmtree(work, ignore_errors=True)
    except (Unusable, OSError) as error:
        print("tshark_check: %s" % error, file=sys.stderr)
        return EXIT_UNUSABLE

    faults, checked = compare(frames, rows, expected, args.allow_missing, args.etype)
    for fault in faults[:50]:
        print(fault)
    if len(faults) > 50:
        print("... %d more" % (len(faults) - 50))
    print("tshark_check: %d frames, %d checked, %d faults" % (len(frames), checked, len(faults)))
    return EXIT_MISMATCH if faults else 0


if __name__ == "__main__":
    sys.exit(main())
