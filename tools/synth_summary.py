#!/usr/bin/env python3
import argparse
import re
import sys
from pathlib import Path

RESULT_NOTE = re.compile(r"\[FLOW-040\] (\d+) cells, (\d+) of them registers, area ([\d.]+); "
                         r"the clock of ([\d.]+) ps is (?:met with ([\d.]+) ps to spare|missed by ([\d.]+) ps)")
HEADROOM_NOTE = re.compile(r"\[FLOW-041\] .*? a build for speed would have some ([\d.]+) ps to spare")
TOTAL_ROW = re.compile(r"^\s*(\d+)\s+([\d.]+) cells$", re.MULTILINE)
MACRO_ROW = re.compile(r"^\s*(\d+)\s+[\d.]+\s+fake\S+\s*$", re.MULTILINE)
CONSTRAINT_NOTE = re.compile(r"^\S+ \[SDC-00[26]\] .*$", re.MULTILINE)
RESULTS = ("cells", "registers", "area", "worst slack", "total negative slack", "cpu")


class Incomplete(Exception):
    pass


def read(folder, name):
    path = folder / name
    if not path.is_file() or path.stat().st_size == 0:
        raise Incomplete(f"{name} is missing or empty")
    return path.read_text(errors="replace")


def summarize(folder, paths):
    note = RESULT_NOTE.search(read(folder, "synth.log"))
    if not note:
        raise Incomplete("no result note in synth.log")
    cells, registers, area, period, spare, missed = note.groups()
    # A failed SDC line is only a warning, and a port left without a delay is not timed
    problem = CONSTRAINT_NOTE.search(read(folder, "synth.log"))
    if problem:
        raise Incomplete(f"constraint not applied: {problem.group(0)}")
    slack = float(spare) if spare is not None else -float(missed)
    # Only given when the clock is loose, because a balanced build spends spare time on area
    headroom = HEADROOM_NOTE.search(read(folder, "synth.log"))

    results = {}
    for key in RESULTS:
        row = re.search(rf"^{key} (-?[\d.]+)( s)?$", read(folder, "results.rpt"), re.MULTILINE)
        if not row:
            raise Incomplete(f"no '{key}' in results.rpt")
        results[key] = row.group(1)
    usage = read(folder, "cells.rpt")
    if not TOTAL_ROW.search(usage):
        raise Incomplete("no cell total in cells.rpt")
    macros = sum(int(count) for count in MACRO_ROW.findall(usage))

    estimate = [line for line in read(folder, "estimate.rpt").splitlines() if line.startswith("Path from ")]
    families = [line for line in read(folder, "families.rpt").splitlines() if line.startswith("Endpoint ")]
    if not estimate or not families:
        raise Incomplete("no timed path in " + ("estimate.rpt" if not estimate else "families.rpt"))
    read(folder, "paths.rpt")
    read(folder, "netlist.v")

    print(f"{folder.name}: {'met' if slack >= 0 else 'MISSED'}, estimated slack {slack:+.0f} ps "
          f"at {float(period):.0f} ps" + (f", speed headroom about {float(headroom.group(1)):.0f} ps" if headroom else "")
          + f", {cells} cells ({registers} registers, {macros} macros), area {float(area):.1f} um2, "
          f"unrepaired worst slack {results['worst slack']} ps (total {results['total negative slack']} ps), "
          f"{results['cpu']} s CPU")
    if paths:
        print("  estimate (buffered, with wires):\n" + "\n".join("    " + line for line in estimate[:paths]))
        print("  worst endpoint of each family (unbuffered, ideal clock):\n"
              + "\n".join("    " + line for line in families[:paths]))
    return slack


def main():
    parser = argparse.ArgumentParser(description="One line per synthesis configuration, from its reports")
    parser.add_argument("folders", nargs="+", type=Path)
    parser.add_argument("--require-met", action="store_true", help="fail when the estimate misses the clock")
    parser.add_argument("--paths", type=int, default=0, help="also list this many worst paths")
    args = parser.parse_args()

    status = 0
    for folder in args.folders:
        try:
            slack = summarize(folder, args.paths)
        except Incomplete as error:
            print(f"{folder.name}: report incomplete, {error}")
            status = 1
            continue
        if slack < 0 and args.require_met:
            print(f"{folder.name}: misses the clock, see estimate.rpt and families.rpt")
            status = 1
    return status


if __name__ == "__main__":
    sys.exit(main())
