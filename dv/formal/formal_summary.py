#!/usr/bin/env python3
import argparse
import os
import re
import sys


def read_options(path):
    options = {}
    section = None
    with open(path, encoding="utf-8") as handle:
        for line in handle:
            line = line.strip()
            match = re.fullmatch(r"\[(\w+)\]", line)
            if match:
                section = match.group(1)
            elif section == "options" and line:
                words = line.split()
                options[words[0]] = words[1] if len(words) > 1 else ""
            elif section == "engines" and line:
                options.setdefault("engine", line)
    return options


def describe(options):
    mode = options.get("mode", "?")
    depth = options.get("depth", "?")
    if mode == "prove":
        return f"full proof, k-induction at depth {depth}"
    if mode == "bmc":
        return f"bounded to depth {depth}"
    if mode == "cover":
        return f"cover, up to depth {depth}"
    return mode


def main():
    parser = argparse.ArgumentParser(
        description="Print the outcome of each proof task and fail unless every one passed.")
    parser.add_argument("--prefix", required=True, help="work folder prefix given to sby")
    parser.add_argument("tasks", nargs="+")
    args = parser.parse_args()

    failed = 0
    rows = []
    for task in args.tasks:
        folder = f"{args.prefix}_{task}"
        status_path = os.path.join(folder, "status")
        config_path = os.path.join(folder, "config.sby")
        if not os.path.exists(status_path) or not os.path.exists(config_path):
            rows.append((task, "did not run", "-", "-", "-"))
            failed += 1
            continue
        with open(status_path, encoding="utf-8") as handle:
            words = handle.read().split()
        verdict = words[0] if words else "ERROR"
        seconds = "?"
        log_path = os.path.join(folder, "logfile.txt")
        if os.path.exists(log_path):
            with open(log_path, encoding="utf-8") as handle:
                match = re.search(r"Elapsed clock time \[[^]]*\]: \S+ \((\d+)\)", handle.read())
            if match:
                seconds = match.group(1)
        options = read_options(config_path)
        rows.append((task, verdict, describe(options), options.get("engine", "?"), seconds))
        if verdict != "PASS":
            failed += 1

    header = ("task", "result", "kind", "engine", "seconds")
    widths = [max(len(str(row[i])) for row in rows + [header])
              for i in range(5)]
    for row in [header] + rows:
        print("  ".join(str(value).ljust(width) for value, width in zip(row, widths)))
    if failed:
        print(f"formal: {failed} of {len(rows)} tasks did not pass")
        return 1
    print(f"formal: all {len(rows)} tasks passed")
    return 0


if __name__ == "__main__":
    sys.exit(main())
