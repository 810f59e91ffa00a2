#!/usr/bin/env python3
import argparse
import shutil
import subprocess
import sys
import tempfile
from pathlib import Path

from scapy.utils import wrpcap

FLAG_NO_ID = 0x2
FLAG_PUNT = 0x4
EXIT_MISMATCH = 1
EXIT_UNUSABLE = 2
FIELDS = ("frame.number", "frame.protocols", "eth.type", "vlan.etype", "ieee8021ah.etype", "mpls.label", "mpls.exp",
          "mpls.bottom", "mpls.ttl")
TAG_FIELDS = {"vlan": "vlan.etype", "ieee8021ad": "ieee8021ah.etype"}
STANDARD_TAGS = (0x8100, 0x88A8, 0x9100)


class Unusable(Exception):
    pass


# INPUT FILES

def read_lines(path, parse, what):
    rows = []
    for number, line in enumerate(path.read_text().splitlines(), 1):
        try:
            rows += [(f"{path}:{number}",) + parse(line.split())] if line.split() else []
        except (ValueError, IndexError):
            raise Unusable(f"{path}:{number}: not {what}") from None
    return rows


def frame_line(words):
    if len(words) != 3 or len(bytes.fromhex(words[2])) < 4:
        raise ValueError
    return int(words[0], 16), int(words[1]), bytes.fromhex(words[2])


def expected_line(words):
    if words[1] not in ("M", "P", "D") or (words[1] != "D" and len(words) < 3):
        raise ValueError
    stack = [tuple(int(field) for field in word.split("/")) for word in words[3:]]
    if any(len(entry) != 4 for entry in stack):
        raise ValueError
    return int(words[0], 16), words[1], int(words[2], 16) if words[1] != "D" else None, stack


# DECODE
# Only the Ethernet, tag and label layers are read. The payload behind the stack is left undissected,
# because a fault in a deeper dissector can leave frame.protocols empty.

def decode(frames, pcap, etype, tag_types):
    wrpcap(str(pcap), [frame[3] for frame in frames], linktype=1)
    command = ["tshark", "-n", "-r", str(pcap), "-T", "fields", "--disable-protocol", "ip", "--disable-protocol",
               "ipv6", "-E", "separator=/t", "-E", "occurrence=a", "-E", "aggregator=,"]
    if etype != 0x8847:
        command += ["-d", f"ethertype==0x{etype:04x},mpls"]
    for tag_type in tag_types:
        command += ["-d", f"ethertype==0x{tag_type:04x},vlan"] if tag_type not in STANDARD_TAGS else []
    for field in FIELDS:
        command += ["-e", field]
    result = subprocess.run(command, capture_output=True, text=True)
    if result.returncode != 0:
        raise Unusable("tshark failed: " + result.stderr.strip())
    rows = [line.split("\t") for line in result.stdout.splitlines()]
    if len(rows) != len(frames):
        raise Unusable(f"tshark decoded {len(rows)} frames of {len(frames)}")
    return rows


def numbers(text):
    return [int(value, 0) for value in text.split(",") if value != ""]


# Ethertype after the outer tags, each tag giving the type that follows it, and the labels down to the first
# with S set
def decoded_stack(row):
    fields = dict(zip(FIELDS, row + [""] * (len(FIELDS) - len(row))))
    layers = [name for name in fields["frame.protocols"].split(":") if name != "ethertype"]
    types = numbers(fields["eth.type"])[:1]
    used = dict.fromkeys(TAG_FIELDS, 0)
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
    stack = []
    if tags + 1 < len(layers) and layers[tags + 1] == "mpls":
        for entry in zip(*(numbers(fields[name]) for name in ("mpls.label", "mpls.exp", "mpls.bottom", "mpls.ttl"))):
            stack.append(entry)
            if entry[2]:
                break
    return types[0], stack


def describe(etype, stack):
    return " ".join(["none" if etype is None else f"{etype:04x}"] + ["/".join(map(str, entry)) for entry in stack])


# COMPARISON

def compare(args, frames, rows, expected):
    faults, seen = [], set()
    for (where, flags, _, data), row in zip(frames, rows):
        frame_id = int.from_bytes(data[-4:], "big")
        if flags & FLAG_NO_ID:
            continue
        if frame_id not in expected or frame_id in seen:
            problem = "seen twice" if frame_id in seen else "has no expected line"
            faults.append(f"{where}: frame {frame_id:08x} {problem}")
            continue
        seen.add(frame_id)
        output, want_type, want_stack = expected[frame_id]
        if output != ("P" if flags & FLAG_PUNT else "M"):
            faults.append(f"{where}: frame {frame_id:08x} left on {'MP'[flags & FLAG_PUNT != 0]}, expected {output}")
            continue
        got_type, got_stack = decoded_stack(row)

        # The model reads no labels behind another ethertype
        got_stack = got_stack if want_type == args.etype else []
        if (got_type, got_stack) != (want_type, want_stack):
            faults.append(f"{where}: frame {frame_id:08x} decodes as [{describe(got_type, got_stack)}], "
                          f"expected [{describe(want_type, want_stack)}]")
    if not args.allow_missing:
        faults += [f"frame {frame_id:08x} expected on {output} never left" for frame_id, (output, _, _)
                   in sorted(expected.items()) if output != "D" and frame_id not in seen]
    return faults, len(seen)


def main():
    parser = argparse.ArgumentParser(description="Compare the label stacks that tshark decodes with the model's.")
    parser.add_argument("frames", type=Path, help="output frames: <flags hex> <port> <hex bytes>, flags bit 2 for punt")
    parser.add_argument("expected", type=Path, help="expected stack lines of the model")
    parser.add_argument("--etype", type=lambda text: int(text, 0), default=0x8847)
    parser.add_argument("--tag-types", type=lambda text: [int(value, 0) for value in text.split(",")],
                        default=[0x8100, 0x88A8])
    parser.add_argument("--allow-missing", action="store_true", help="expected frames may be absent from the output")
    parser.add_argument("--keep", action="store_true", help="keep the pcap in a temporary folder")
    args = parser.parse_args()

    try:
        if shutil.which("tshark") is None:
            raise Unusable("tshark is not on PATH")
        for path in (args.frames, args.expected):
            if not path.is_file():
                raise Unusable(f"{path}: no such file")
        frames = read_lines(args.frames, frame_line, "a frame line")
        expected = {}
        for where, frame_id, *entry in read_lines(args.expected, expected_line, "an expected stack line"):
            if frame_id in expected:
                raise Unusable(f"{where}: frame {frame_id:08x} expected twice")
            expected[frame_id] = entry
        if not frames:
            raise Unusable(f"{args.frames} holds no frame")
        work = Path(tempfile.mkdtemp(prefix="tshark_check."))
        try:
            rows = decode(frames, work / "frames.pcap", args.etype, args.tag_types)
        finally:
            if args.keep:
                print(f"tshark_check: pcap kept in {work}")
            else:
                shutil.rmtree(work, ignore_errors=True)
    except (Unusable, OSError) as error:
        print(f"tshark_check: {error}", file=sys.stderr)
        return EXIT_UNUSABLE

    faults, checked = compare(args, frames, rows, expected)
    for fault in faults[:50] + ([f"... {len(faults) - 50} more"] if len(faults) > 50 else []):
        print(fault)
    print(f"tshark_check: {len(frames)} frames, {checked} checked, {len(faults)} faults")
    return EXIT_MISMATCH if faults else 0


if __name__ == "__main__":
    sys.exit(main())
