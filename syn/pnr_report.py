#!/usr/bin/env python3
"""Summarize a layout run from the flow's own metrics and reports."""

import argparse
import json
import re
import sys
from pathlib import Path

PLATFORM = "asap7"
DESIGN = "cal_top"
VARIANT = "base"
CORNERS = ("WC", "BC")

SLACK_LINE = re.compile(r"^\s*(-?\d+(?:\.\d+)?)\s+slack \((MET|VIOLATED)\)\s*$")
CORNER_LINE = re.compile(r"^Corner:\s*(\S+)\s*$")
HEADER_LINE = re.compile(r"^corner (\S+) path_delay (max|min)$")
DRC_LINE = re.compile(r"^\s*violation type:", re.IGNORECASE)
ROUTED_LINE = re.compile(r"^design routed ([01])$")
UNROUTED_COUNT = re.compile(r"^unrouted nets (over )?(\d+)$")
UNROUTED_NET = re.compile(r"^unrouted \S+$")
DETAIL_LINE = re.compile(r"^detail ")
NAMED_NET = re.compile(r"\bNet (\S+)")


class ReportError(Exception):
    pass


def read_json(path):
    if not path.is_file():
        raise ReportError(f"missing report {path}")
    try:
        return json.loads(path.read_text())
    except json.JSONDecodeError as error:
        raise ReportError(f"{path}: not JSON ({error})") from error


def metric(metrics, path, key):
    if key not in metrics:
        raise ReportError(f"{path}: no metric {key}")
    value = metrics[key]
    if isinstance(value, bool) or not isinstance(value, (int, float)):
        raise ReportError(f"{path}: metric {key} is not a number ({value!r})")
    return value


def corner_slack(path, corner, delay):
    """Worst slack of one corner and delay, from the paths the flow wrote."""
    if not path.is_file():
        raise ReportError(f"missing report {path}")
    lines = path.read_text().splitlines()
    if not lines or not HEADER_LINE.match(lines[0]):
        raise ReportError(f"{path}: no header line")
    header = HEADER_LINE.match(lines[0])
    if header.group(1) != corner or header.group(2) != delay:
        raise ReportError(f"{path}: header names {header.group(1)} {header.group(2)}")
    slacks = []
    for number, line in enumerate(lines[1:], start=2):
        if "slack" in line and not line.lstrip().startswith("Startpoint"):
            found = SLACK_LINE.match(line)
            if not found:
                raise ReportError(f"{path}:{number}: unparsed slack line: {line.strip()}")
            value = float(found.group(1))
            if (value < 0) != (found.group(2) == "VIOLATED"):
                raise ReportError(f"{path}:{number}: slack {value} marked {found.group(2)}")
            slacks.append(value)
        elif line.startswith("Corner:"):
            found = CORNER_LINE.match(line)
            if not found:
                raise ReportError(f"{path}:{number}: unparsed corner line: {line.strip()}")
            if found.group(1) != corner:
                raise ReportError(f"{path}:{number}: path of corner {found.group(1)}")
    if not slacks:
        raise ReportError(f"{path}: no path with a slack")
    return min(slacks)


def drc_count(path):
    if not path.is_file():
        raise ReportError(f"missing report {path}")
    return sum(1 for line in path.read_text().splitlines() if DRC_LINE.match(line))


def unrouted_count(path):
    """Unrouted and open nets as the router's check names them, and whether it found more."""
    if not path.is_file():
        raise ReportError(f"missing report {path}")
    lines = path.read_text().splitlines()
    routed = ROUTED_LINE.match(lines[0]) if lines else None
    found = UNROUTED_COUNT.match(lines[1]) if len(lines) > 1 else None
    if not routed or not found:
        raise ReportError(f"{path}: no verdict and count lines")
    names = []
    details = []
    for number, line in enumerate(lines[2:], start=3):
        if UNROUTED_NET.match(line):
            names.append(line)
        elif DETAIL_LINE.match(line):
            details.append(line[len("detail "):])
        else:
            raise ReportError(f"{path}:{number}: unparsed line: {line.strip()}")
    count = int(found.group(2))
    if count != len(names):
        raise ReportError(f"{path}: count {count}, {len(names)} nets listed")
    # A net that a detail line names, such as an open one, counts as unrouted too
    named = {found_net.group(1) for found_net in map(NAMED_NET.search, details) if found_net}
    count += len(named - {name.split(" ", 1)[1] for name in names})
    if routed.group(1) == "1" and count != 0:
        raise ReportError(f"{path}: routed, with {count} unrouted or open nets")
    if routed.group(1) == "0" and count == 0:
        shown = "; ".join(details[:3]) or "nothing"
        raise ReportError(f"{path}: the router finds the design not routed and names no net "
                          f"(it says: {shown})")
    return count, bool(found.group(1))


def summarize(work, design):
    """Figures of the run, and the reasons that any of them is missing."""
    logs = work / "logs" / PLATFORM / design / VARIANT
    reports = work / "reports" / PLATFORM / design / VARIANT
    results = work / "results" / PLATFORM / design / VARIANT
    summary = {}
    errors = []

    # ROUTING
    try:
        route_path = logs / "5_2_route.json"
        summary["drc"] = metric(read_json(route_path), route_path, "detailedroute__route__drc_errors")
        drc_path = reports / "5_route_drc.rpt"
        markers = drc_count(drc_path)
        if markers != summary["drc"]:
            raise ReportError(f"{drc_path}: {markers} markers, the router counted {summary['drc']}")
    except ReportError as error:
        errors.append(str(error))
    try:
        summary["unrouted"], summary["unrouted_more"] = unrouted_count(
            reports / "5_route_unrouted.rpt")
    except ReportError as error:
        errors.append(str(error))

    # FINAL DESIGN
    # Where the flow stopped before its end, the figures after global routing
    # are printed too, and the missing final reports still fail the summary.
    netlist = results / "6_final.v"
    if not netlist.is_file():
        errors.append(f"missing routed netlist {netlist}")
    stages = (("6", "end of the flow", logs / "6_report.json", "finish"),
              ("5", "global routing", logs / "5_1_grt.json", "globalroute"))
    for stage, label, metrics_path, prefix in stages:
        try:
            figures = read_stage(reports, stage, metrics_path, prefix)
        except ReportError as error:
            errors.append(str(error))
            continue
        summary.update(figures)
        summary["stage"] = label
        break
    return summary, errors


def read_stage(reports, stage, metrics_path, prefix):
    """Cells, area and the worst slack of each corner at one stage."""
    metrics = read_json(metrics_path)
    figures = {}
    for name, key in (
        ("cells", "design__instance__count"),
        ("stdcells", "design__instance__count__stdcell"),
        ("area", "design__instance__area"),
        ("stdcell_area", "design__instance__area__stdcell"),
        ("macros", "design__instance__count__macros"),
        ("die_area", "design__die__area"),
        ("utilization", "design__instance__utilization"),
    ):
        figures[name] = metric(metrics, metrics_path, f"{prefix}__{key}")

    slacks = {}
    for corner in CORNERS:
        for delay in ("max", "min"):
            path = reports / f"{stage}_corner_{corner}_{delay}.rpt"
            slacks[corner, delay] = corner_slack(path, corner, delay)
    figures["slacks"] = slacks

    # The flow's worst slack over both corners must match the worst corner
    for delay, side in (("max", "setup"), ("min", "hold")):
        overall = metric(metrics, metrics_path, f"{prefix}__timing__{side}__ws")
        worst = min(slacks[corner, delay] for corner in CORNERS)
        if abs(overall - worst) > 0.01 + 1e-3 * abs(worst):
            raise ReportError(
                f"{side} slack {overall} in {metrics_path} differs from the worst corner's {worst}")
    return figures


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("work", type=Path, help="WORK_HOME of the run")
    parser.add_argument("--design", default=DESIGN, help="DESIGN_NICKNAME of the run")
    parser.add_argument("--require-met", action="store_true",
                        help="fail unless every net is routed with no violation and no negative slack")
    args = parser.parse_args()

    summary, errors = summarize(args.work, args.design)

    if "stage" in summary:
        print(f"pnr: figures at the {summary['stage']}")
        print(f"pnr: {summary['cells']} cells ({summary['stdcells']} standard cells, "
              f"{summary['macros']} macros)")
        print(f"pnr: cell area {summary['area']:.1f} um2 (standard cells "
              f"{summary['stdcell_area']:.1f} um2), die {summary['die_area']:.1f} um2, "
              f"utilization {100 * summary['utilization']:.1f}%")
    for corner in CORNERS:
        for delay, side in (("max", "setup"), ("min", "hold")):
            if (corner, delay) in summary.get("slacks", {}):
                print(f"pnr: corner {corner} worst {side} slack "
                      f"{summary['slacks'][corner, delay]:+.2f} ps")
    if "unrouted" in summary:
        more = "over " if summary["unrouted_more"] else ""
        print(f"pnr: {more}{summary['unrouted']} unrouted or open nets")
    if "drc" in summary:
        print(f"pnr: {summary['drc']} router DRC violations")

    missed = []
    if summary.get("unrouted", 0) != 0:
        more = "over " if summary["unrouted_more"] else ""
        missed.append(f"{more}{summary['unrouted']} unrouted or open nets")
    if summary.get("drc", 0) != 0:
        missed.append(f"{summary['drc']} router DRC violations")
    for (corner, delay), slack in sorted(summary.get("slacks", {}).items()):
        if slack < 0:
            side = "setup" if delay == "max" else "hold"
            missed.append(f"{side} slack {slack:+.2f} ps at {corner}")

    for error in errors:
        print(f"pnr: {error}")
    if missed:
        print("pnr: missed: " + ", ".join(missed))
    if errors:
        return 1
    if missed:
        return 1 if args.require_met else 0
    print("pnr: every net routed, no DRC violation, no negative slack at WC and BC")
    return 0


if __name__ == "__main__":
    sys.exit(main())
