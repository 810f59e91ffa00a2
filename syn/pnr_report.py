#!/usr/bin/env python3
import argparse
import json
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
SIDES = (("max", "setup"), ("min", "hold"))
FIGURES = ("instance__count", "instance__count__stdcell", "instance__count__macros", "instance__area",
           "instance__area__stdcell", "die__area", "instance__utilization")
SLACK_LINE = re.compile(r"\s*(-?\d+(?:\.\d+)?)\s+slack \((MET|VIOLATED)\)\s*")
UNROUTED_HEAD = re.compile(r"design routed ([01])\nunrouted nets (over )?(\d+)\n")


class ReportError(Exception):
    pass


def read(path):
    if not path.is_file():
        raise ReportError(f"missing report {path}")
    return path.read_text()


def metrics(path, *keys):
    try:
        values = json.loads(read(path))
    except json.JSONDecodeError as error:
        raise ReportError(f"{path}: not JSON ({error})") from None
    for key in keys:
        if isinstance(values.get(key), bool) or not isinstance(values.get(key), (int, float)):
            raise ReportError(f"{path}: no number for metric {key}")
    return [values[key] for key in keys]


# Worst slack of the paths that the corner hook wrote for one corner and delay
def corner_slack(path, corner, delay):
    lines = read(path).splitlines()
    if not lines or lines[0] != f"corner {corner} path_delay {delay}":
        raise ReportError(f"{path}: the header line does not name corner {corner} path_delay {delay}")
    slacks = []
    for number, line in enumerate(lines[1:], 2):
        found = SLACK_LINE.fullmatch(line)
        if ("slack" in line and not line.lstrip().startswith("Startpoint") and not found) or \
                (line.startswith("Corner:") and line.split()[1:] != [corner]):
            raise ReportError(f"{path}:{number}: unparsed line: {line.strip()}")
        if found and (float(found.group(1)) < 0) != (found.group(2) == "VIOLATED"):
            raise ReportError(f"{path}:{number}: slack {found.group(1)} marked {found.group(2)}")
        slacks += [float(found.group(1))] if found else []
    if not slacks:
        raise ReportError(f"{path}: no path with a slack")
    return min(slacks)


# Unrouted and open nets as the router's own check names them, and whether it named more
def unrouted(path):
    text = read(path)
    head = UNROUTED_HEAD.match(text)
    if not head:
        raise ReportError(f"{path}: no verdict and count lines")
    names, named = set(), set()
    for number, line in enumerate(text[head.end():].splitlines(), 3):
        if re.fullmatch(r"unrouted \S+", line):
            names.add(line.split()[1])
        elif line.startswith("detail "):
            # A net that a detail line names, such as an open one, counts as unrouted too
            named.update(re.findall(r"\bNet (\S+)", line))
        else:
            raise ReportError(f"{path}:{number}: unparsed line: {line.strip()}")
    if int(head.group(3)) != len(names):
        raise ReportError(f"{path}: count {head.group(3)}, {len(names)} nets listed")
    count = len(names | named)
    if head.group(1) == "1" and count:
        raise ReportError(f"{path}: routed, with {count} unrouted or open nets")
    if head.group(1) == "0" and not count:
        raise ReportError(f"{path}: the router finds the design not routed and names no net")
    return ("over " if head.group(2) else "") + str(count), count


def main():
    parser = argparse.ArgumentParser(description="Summarize a layout run from the flow's own metrics and reports.")
    parser.add_argument("work", type=Path, help="WORK_HOME of the run")
    parser.add_argument("--design", default="cal_top", help="DESIGN_NICKNAME of the run")
    parser.add_argument("--require-met", action="store_true",
                        help="fail unless every net is routed with no violation and no negative slack")
    args = parser.parse_args()
    logs, reports, results = (args.work / kind / "asap7" / args.design / "base"
                              for kind in ("logs", "reports", "results"))
    errors, missed = [], []

    # Figures at the end of the flow, or after global routing where it stopped early, which still fails
    if not (results / "6_final.v").is_file():
        errors.append(f"missing routed netlist {results / '6_final.v'}")
    for stage, label, path, prefix in (("6", "end of the flow", logs / "6_report.json", "finish"),
                                       ("5", "global routing", logs / "5_1_grt.json", "globalroute")):
        try:
            cells, stdcells, macros, area, stdcell_area, die, utilization = \
                metrics(path, *(f"{prefix}__design__{key}" for key in FIGURES))
            slacks = {(corner, side): corner_slack(reports / f"{stage}_corner_{corner}_{delay}.rpt", corner, delay)
                      for corner in CORNERS for delay, side in SIDES}
            for side in ("setup", "hold"):
                overall = metrics(path, f"{prefix}__timing__{side}__ws")[0]
                worst = min(slacks[corner, side] for corner in CORNERS)
                if abs(overall - worst) > 0.01 + 1e-3 * abs(worst):
                    raise ReportError(f"{side} slack {overall} in {path} differs from the worst corner's {worst}")
        except ReportError as error:
            errors.append(str(error))
            continue
        print(f"pnr: figures at the {label}\npnr: {cells} cells ({stdcells} standard cells, {macros} macros)")
        print(f"pnr: cell area {area:.1f} um2 (standard cells {stdcell_area:.1f} um2), die {die:.1f} um2, "
              f"utilization {100 * utilization:.1f}%")
        for (corner, side), slack in slacks.items():
            print(f"pnr: corner {corner} worst {side} slack {slack:+.2f} ps")
            missed += [f"{side} slack {slack:+.2f} ps at {corner}"] if slack < 0 else []
        break

    # Routing
    try:
        text, count = unrouted(reports / "5_route_unrouted.rpt")
        print(f"pnr: {text} unrouted or open nets")
        missed += [f"{text} unrouted or open nets"] if count else []
    except ReportError as error:
        errors.append(str(error))
    try:
        drc = metrics(logs / "5_2_route.json", "detailedroute__route__drc_errors")[0]
        markers = len(re.findall(r"^\s*violation type:", read(reports / "5_route_drc.rpt"), re.M | re.I))
        if markers != drc:
            raise ReportError(f"{reports / '5_route_drc.rpt'}: {markers} markers, the router counted {drc}")
        print(f"pnr: {drc} router DRC violations")
        missed += [f"{drc} router DRC violations"] if drc else []
    except ReportError as error:
        errors.append(str(error))

    for error in errors:
        print(f"pnr: {error}")
    if missed:
        print("pnr: missed: " + ", ".join(missed))
    if not errors and not missed:
        print("pnr: every net routed, no DRC violation, no negative slack at WC and BC")
    return 1 if errors or (missed and args.require_met) else 0


if __name__ == "__main__":
    sys.exit(main())
