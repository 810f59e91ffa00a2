#!/usr/bin/env python3
"""Collect the throughput and latency lines of measurement runs and judge them against the targets."""

import argparse
import os
import re
import sys

LATENCY_TARGET = 32
LINE_GBPS = 400.0
PACING_SLACK_GBPS = 0.5
KINDS = {"throughput": ("THROUGHPUT",), "latency": ("LATENCY", "BURST_WAIT")}
FIELD = re.compile(r"(\w+)=(\S+)")
SIZES = re.compile(r"\+(?:burst_)?sizes=(\S+)")


def read_run(result_path):
    """Verdict, requested sizes and measurement lines of one run."""
    log_path = result_path[: -len(".result")] + ".log"
    verdict = "no result"
    if os.path.exists(result_path):
        with open(result_path, encoding="utf-8") as handle:
            fields = handle.read().rstrip("\n").split("\t")
        if len(fields) == 5:
            verdict = fields[2] + (f" ({fields[4]})" if fields[4] else "")
    lines = []
    sizes = {}
    if os.path.exists(log_path):
        with open(log_path, encoding="utf-8", errors="replace") as handle:
            for number, text in enumerate(handle):
                if number == 0:
                    for match in SIZES.finditer(text):
                        key = "BURST_WAIT" if match.group(0).startswith("+burst") else None
                        sizes.setdefault(key, []).extend(int(size) for size in match.group(1).split(","))
                words = text.split()
                if words and words[0] in ("THROUGHPUT", "LATENCY", "BURST_WAIT"):
                    lines.append(text.strip())
    return verdict, sizes, lines


def judge(line):
    """Faults of one line against its target."""
    kind = line.split()[0]
    values = dict(FIELD.findall(line))
    faults = []
    try:
        if int(values["lost"]) != 0:
            faults.append(f"{values['lost']} frames lost")
        if kind == "THROUGHPUT":
            if float(values["offered_gbps"]) < LINE_GBPS - PACING_SLACK_GBPS:
                faults.append("offered load below 400 Gb/s")
            window_in = int(values["window_in_cycles"])
            window_out = int(values["window_out_cycles"])
            if window_out == 0 or window_out > window_in + LATENCY_TARGET:
                faults.append("delivered below the offered rate")
        elif kind == "LATENCY":
            if int(values["max_cycles"]) > LATENCY_TARGET:
                faults.append(f"latency above {LATENCY_TARGET} cycles")
    except (KeyError, ValueError):
        faults.append("unreadable line")
    return faults


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("kind", choices=sorted(KINDS))
    parser.add_argument("--out", required=True, help="report file")
    parser.add_argument("results", nargs="+", help="result files of the runs, each beside its log")
    args = parser.parse_args()

    report = []
    faults = []
    for result in args.results:
        name = os.path.basename(result)[: -len(".result")]
        verdict, sizes, lines = read_run(result)
        if not verdict.startswith("PASS"):
            faults.append(f"{name}: run {verdict}")
        seen = {}
        for line in lines:
            if line.split()[0] not in KINDS[args.kind]:
                continue
            report.append(line)
            kind = line.split()[0]
            size = int(dict(FIELD.findall(line)).get("size", "-1"))
            seen.setdefault(kind, set()).add(size)
            faults.extend(f"{name}: {line.split()[0]} size {size}: {fault}" for fault in judge(line))
        for key, wanted in sizes.items():
            kinds = [key] if key else [kind for kind in KINDS[args.kind] if kind != "BURST_WAIT"]
            for kind in kinds:
                for size in wanted:
                    if size not in seen.get(kind, set()):
                        faults.append(f"{name}: no {kind} line for size {size}")
        if not lines:
            faults.append(f"{name}: no measurement in its log")

    os.makedirs(os.path.dirname(args.out) or ".", exist_ok=True)
    with open(args.out, "w", encoding="utf-8") as handle:
        for line in report + faults:
            handle.write(line + "\n")
        handle.write(f"{args.kind}: {'FAIL' if faults else 'PASS'}\n")
    for line in report + faults:
        print(line)
    print(f"{args.kind}: {'FAIL' if faults else 'PASS'}, report in {args.out}")
    sys.exit(1 if faults else 0)


if __name__ == "__main__":
    main()
