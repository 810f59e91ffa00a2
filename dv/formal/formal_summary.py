#!/usr/bin/env python3
import argparse
import os
import re
import sys

KINDS = {"prove": "full proof, k-induction at depth {}", "bmc": "bounded to depth {}", "cover": "cover, up to depth {}"}


def read(path):
    with open(path, encoding="utf-8", errors="replace") as handle:
        return handle.read()


# Verdict of the status file, and the mode, depth and engine of the task's own copy of the proof file
def task_row(folder, task):
    if not all(os.path.isfile(os.path.join(folder, name)) for name in ("status", "config.sby")):
        return task, "did not run", "-", "-", "-"
    verdict = (read(os.path.join(folder, "status")).split() or ["ERROR"])[0]
    sections = dict(re.findall(r"^\[(\w+)\]\n(.*?)(?=^\[|\Z)", read(os.path.join(folder, "config.sby")), re.M | re.S))
    options = dict((line.split() + [""])[:2] for line in sections.get("options", "").splitlines() if line.strip())
    engine = next((line.strip() for line in sections.get("engines", "").splitlines() if line.strip()), "?")
    mode = options.get("mode", "?")
    kind = KINDS[mode].format(options.get("depth", "?")) if mode in KINDS else mode
    log = os.path.join(folder, "logfile.txt")
    seconds = re.search(r"Elapsed clock time \[[^]]*\]: \S+ \((\d+)\)", read(log)) if os.path.isfile(log) else None
    return task, verdict, kind, engine, seconds.group(1) if seconds else "?"


def main():
    parser = argparse.ArgumentParser(description="Print the outcome of each proof task, and fail unless all passed.")
    parser.add_argument("--prefix", required=True, help="work folder prefix given to sby, {task} for the task's name")
    parser.add_argument("tasks", nargs="+")
    args = parser.parse_args()

    rows = [("task", "result", "kind", "engine", "seconds")]
    rows += [task_row(args.prefix.replace("{task}", task) + f"_{task}", task) for task in args.tasks]
    widths = [max(len(row[column]) for row in rows) for column in range(5)]
    for row in rows:
        print("  ".join(value.ljust(width) for value, width in zip(row, widths)).rstrip())
    failed = sum(row[1] != "PASS" for row in rows[1:])
    print(f"formal: {failed} of {len(args.tasks)} tasks did not pass" if failed else
          f"formal: all {len(args.tasks)} tasks passed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
