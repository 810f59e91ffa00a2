#!/usr/bin/env python3
import argparse
import re
import sys
from pathlib import Path

RESULT_RE = re.compile(
    r"\[FLOW-040\] (\d+) cells, (\d+) of them registers, area ([\d.]+); "
    r"the clock of ([\d.]+) ps is (?:met with ([\d.]+) ps to spare|missed by ([\d.]+) ps)"
)
HEADROOM_RE = re.compile(r"\[FLOW-041\] .*? a build for speed would have some ([\d.]+) ps to spare")
ESTIMATE_PATH_RE = re.compile(
    r"^Path from (\S+) to (\S+): starts at \S+, arrives at \S+, is needed at \S+, slack (\S+)$"
)
ENDPOINT_RE = re.compile(r"^Endpoint (\S+), slack (\S+)")
STARTPOINT_RE = re.compile(r"^Startpoint (\S+),")
ARC_RE = re.compile(r"\S+/\S+ -> \S+ \((\S+)\)")
MACRO_RE = re.compile(r"^\s*(\d+)\s+[\d.]+\s+(fake\S+)\s*$")
REGISTER_PIN_RE = re.compile(r"\$_[A-Z0-9_]+_/(?:D|QN?|CLK)$")
CONSTRAINT_RE = re.compile(r"^\S+ \[SDC-00[26]\] .*$", re.MULTILINE)


class MissingSection(Exception):
    pass


def read(folder, name):
    path = folder / name
    if not path.is_file() or path.stat().st_size == 0:
        raise MissingSection(f"{name} is missing or empty")
    return path.read_text(errors="replace")


def field(text, name, source):
    match = re.search(rf"^{name} (.+)$", text, re.MULTILINE)
    if not match:
        raise MissingSection(f"no '{name}' in {source}")
    return match.group(1)


# Register pins lose their cell tag, so paths read as register names
def short(name):
    return REGISTER_PIN_RE.sub("", name)


def family(name):
    return re.sub(r"\[\d+\]", "[]", short(name))


def estimate_paths(text):
    paths = []
    current = None
    for line in text.splitlines():
        match = ESTIMATE_PATH_RE.match(line)
        if match:
            current = {
                "start": short(match.group(1)),
                "end": short(match.group(2)),
                "slack": float(match.group(3)),
                "rows": 0,
            }
            paths.append(current)
        elif current is not None and line.strip() and not line.lstrip().startswith("arrival"):
            current["rows"] += 1
        elif not line.strip():
            current = None
    for path in paths:
        # The first row is the launching register or the port driver
        path["levels"] = max(path.pop("rows") - 1, 0)
    return paths


def family_paths(text):
    paths = []
    current = None
    for line in text.splitlines():
        match = ENDPOINT_RE.match(line)
        if match:
            current = {"end": short(match.group(1)), "slack": float(match.group(2)),
                       "start": "?", "cells": []}
            paths.append(current)
            continue
        if current is None:
            continue
        match = STARTPOINT_RE.match(line)
        if match:
            current["start"] = short(match.group(1))
            continue
        match = ARC_RE.search(line)
        if match and "/CLK -> " not in line:
            current["cells"].append(match.group(1))
    for path in paths:
        path["levels"] = len(path["cells"])
    return paths


def summarize(folder):
    log = read(folder, "synth.log")
    match = RESULT_RE.search(log)
    if not match:
        raise MissingSection("no result note in synth.log")
    cells, registers, area, period, spare, missed = match.groups()
    # A failed SDC line is only a warning, and a port left without a delay is not timed
    problem = CONSTRAINT_RE.search(log)
    if problem:
        raise MissingSection(f"constraints not applied, {problem.group(0)}")
    slack = float(spare) if spare is not None else -float(missed)
    # Only given when the clock is loose, because a balanced build spends spare time on area
    headroom = HEADROOM_RE.search(log)

    results = read(folder, "results.rpt")
    worst = field(results, "worst slack", "results.rpt")
    total = field(results, "total negative slack", "results.rpt")
    cpu = field(results, "cpu", "results.rpt")

    usage = read(folder, "cells.rpt")
    if not re.search(r"^\s*\d+\s+[\d.]+ cells$", usage, re.MULTILINE):
        raise MissingSection("no cell total in cells.rpt")
    macros = sum(int(m.group(1)) for m in map(MACRO_RE.match, usage.splitlines()) if m)

    estimate = estimate_paths(read(folder, "estimate.rpt"))
    if not estimate:
        raise MissingSection("no timed path in estimate.rpt")
    families = family_paths(read(folder, "families.rpt"))
    if not families:
        raise MissingSection("no endpoint in families.rpt")
    read(folder, "paths.rpt")
    if not (folder / "netlist.v").is_file():
        raise MissingSection("no netlist.v")

    return {
        "config": folder.name,
        "cells": int(cells),
        "registers": int(registers),
        "macros": macros,
        "area": float(area),
        "period": float(period),
        "slack": slack,
        "headroom": float(headroom.group(1)) if headroom else None,
        "worst": worst,
        "total": total,
        "cpu": cpu,
        "estimate": estimate,
        "families": families,
    }


def main():
    parser = argparse.ArgumentParser(
        description="One line per synthesis configuration, from the reports of tools/synth.tcl")
    parser.add_argument("folders", nargs="+", type=Path)
    parser.add_argument("--require-met", action="store_true",
                        help="fail when a configuration misses the clock by the layout estimate")
    parser.add_argument("--paths", type=int, default=0,
                        help="also list the worst path families, so many of them")
    args = parser.parse_args()

    status = 0
    for folder in args.folders:
        try:
            summary = summarize(folder)
        except MissingSection as error:
            print(f"{folder.name}: report incomplete, {error}")
            status = 1
            continue

        verdict = "met" if summary["slack"] >= 0 else "MISSED"
        headroom = summary["headroom"]
        speed = f", speed headroom about {headroom:.0f} ps" if headroom is not None else ""
        print(
            f"{summary['config']}: {verdict}, estimated slack {summary['slack']:+.0f} ps at "
            f"{summary['period']:.0f} ps{speed}, {summary['cells']} cells ({summary['registers']} registers, "
            f"{summary['macros']} macros), area {summary['area']:.1f} um2, "
            f"unrepaired worst slack {summary['worst']} ps (total {summary['total']} ps), "
            f"{summary['cpu']} CPU"
        )
        if summary["slack"] < 0 and args.require_met:
            print(f"{summary['config']}: misses the clock, see estimate.rpt and families.rpt")
            status = 1

        if args.paths:
            print("  estimate (buffered, with wires):")
            for path in sorted(summary["estimate"], key=lambda p: p["slack"])[: args.paths]:
                print(f"    {path['slack']:+8.0f} ps {path['levels']:3d} levels  "
                      f"{path['start']} -> {path['end']}")
            print("  worst endpoint of each family (unbuffered, ideal clock):")
            for path in summary["families"][: args.paths]:
                print(f"    {path['slack']:+8.0f} ps {path['levels']:3d} levels  "
                      f"{family(path['start'])} -> {family(path['end'])}")

    return status


if __name__ == "__main__":
    sys.exit(main())
