#!/usr/bin/env python3
import argparse
import os
import re
import sys

LATENCY_TARGET = 32
LINE_GBPS = 400.0
PACING_SLACK_GBPS = 0.5
KINDS = {"throughput": ("THROUGHPUT",), "latency": ("LATENCY", "BURST_WAIT")}
FIELD = re.compile(r"(\w+)=(\S+)")


# Faults of one measurement line against its target
def judge(kind, values):
    try:
        faults = [f"{values['lost']} frames lost"] if int(values["lost"]) != 0 else []
        if kind == "THROUGHPUT":
            if float(values["offered_gbps"]) < LINE_GBPS - PACING_SLACK_GBPS:
                faults.append("offered load below 400 Gb/s")
            if not 0 < int(values["window_out_cycles"]) <= int(values["window_in_cycles"]) + LATENCY_TARGET:
                faults.append("delivered below the offered rate")
        elif kind == "LATENCY" and int(values["max_cycles"]) > LATENCY_TARGET:
            faults.append(f"latency above {LATENCY_TARGET} cycles")
        return faults
    except (KeyError, ValueError):
        return ["unreadable line"]


def main():
    parser = argparse.ArgumentParser(description="Collect the measurements of runs and judge them against the targets.")
    parser.add_argument("kind", choices=sorted(KINDS))
    parser.add_argument("--out", required=True, help="report file")
    parser.add_argument("results", nargs="+", help="result files of the runs, each beside its log")
    args = parser.parse_args()

    report, faults = [], []
    for result in args.results:
        name, log = os.path.basename(result)[:-len(".result")], result[:-len(".result")] + ".log"
        fields = open(result, encoding="utf-8").read().rstrip("\n").split("\t") if os.path.isfile(result) else []
        if len(fields) != 5 or fields[2] != "PASS":
            faults.append(f"{name}: run " + (f"{fields[2]} ({fields[4]})" if len(fields) == 5 else "no result"))
        lines = open(log, encoding="utf-8", errors="replace").read().splitlines() if os.path.isfile(log) else []
        measured = [line.strip() for line in lines if line.split()[:1] and line.split()[0] in KINDS[args.kind]]
        if not measured:
            faults.append(f"{name}: no measurement in its log")

        # Every size that the command line asks for must have its line
        seen = set()
        for line in measured:
            kind, values = line.split()[0], dict(FIELD.findall(line))
            seen.add((kind, values.get("size")))
            report.append(line)
            faults += [f"{name}: {kind} size {values.get('size', '-1')}: {fault}" for fault in judge(kind, values)]
        for option, sizes in re.findall(r"\+((?:burst_)?sizes)=(\S+)", lines[0] if lines else ""):
            kinds = ["BURST_WAIT"] if option == "burst_sizes" else [kind for kind in KINDS[args.kind]
                                                                      if kind != "BURST_WAIT"]
            faults += [f"{name}: no {kind} line for size {size}" for kind in kinds for size in sizes.split(",")
                       if (kind, size) not in seen]

    verdict = f"{args.kind}: {'FAIL' if faults else 'PASS'}"
    os.makedirs(os.path.dirname(args.out) or ".", exist_ok=True)
    with open(args.out, "w", encoding="utf-8") as handle:
        handle.write("\n".join(report + faults + [verdict]) + "\n")
    print("\n".join(report + faults))
    print(f"{verdict}, report in {args.out}")
    sys.exit(1 if faults else 0)


if __name__ == "__main__":
    main()
