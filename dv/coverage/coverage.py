#!/usr/bin/env python3
import argparse
import os
import re
import shutil
import subprocess
import sys

POINT = re.compile(r"C '(.*)' (\d+)\n?")
KEY_FIELD = re.compile("\x01([^\x02]*)\x02([^\x01]*)")
POINT_KINDS = ("block", "if", "else", "elsif", "case", "cond_then", "cond_else")
SPECIALIZATION = re.compile(r"__pi\d+$")
SUMMARY_ROW = re.compile(r"\s+(line|branch)\s*:\s*[\d.]+%\s*\(\s*(\d+)/\s*(\d+)\)\s*")


def read_rows(path):
    with open(path, encoding="utf-8") as handle:
        rows = [(number, line.split()) for number, line in enumerate(handle, 1)]
    return [(f"{path}:{number}", words) for number, words in rows if words and not words[0].startswith("#")]


def read_lists(args):
    exclusions, cover_points = {}, {}
    for where, words in read_rows(args.exclusions):
        place = words[0].split(":")
        place = place if len(place) == 3 else [""] + place
        if len(place) != 3 or not place[2].isdigit() or len(words) < 3 or words[1] not in POINT_KINDS:
            sys.exit(f"coverage: {where}: expected [BLOCK:]FILE:LINE KIND REASON, with KIND one of "
                     f"{' '.join(POINT_KINDS)}")
        key = (place[0], place[1], place[2], words[1])
        if key in exclusions:
            sys.exit(f"coverage: {where}: {words[0]} {words[1]} is excluded twice")
        exclusions[key] = {"at": where, "reason": " ".join(words[2:]), "used": 0}
    for where, words in read_rows(args.cover_points):
        if len(words) < 2 or "." not in words[0]:
            sys.exit(f"coverage: {where}: expected MODULE.LABEL DESCRIPTION")
        cover_points[words[0]] = " ".join(words[1:])
    return exclusions, cover_points


def unreadable(path):
    with open(path, encoding="utf-8", errors="replace") as handle:
        for number, text in enumerate(handle, 1):
            if not text.startswith("#") and not POINT.fullmatch(text):
                return f"{path}:{number}: cannot read the coverage point"
    return None


# Keeps the RTL's line and branch points less the exclusions, and counts the hits of each cover property
def filter_points(merged, kept, exclusions, block):
    hits, problems = {}, []
    with open(merged, encoding="utf-8", errors="replace") as source, open(kept, "w", encoding="utf-8") as out:
        for number, text in enumerate(source, 1):
            point = POINT.fullmatch(text)
            if not text.startswith("C '"):
                out.write(text)
                continue
            if not point:
                sys.exit(f"coverage: {merged}:{number}: cannot read the coverage point")
            fields, count = dict(KEY_FIELD.findall(point.group(1))), int(point.group(2))
            # A parameterized checker's page carries the suffix of its specialization (__pi3)
            if fields.get("t") == "user":
                module = SPECIALIZATION.sub("", fields.get("page", "").split("/", 1)[-1])
                name = f"{module}.{fields.get('o', '')}"
                hits[name] = hits.get(name, 0) + count
            if not fields.get("f", "").startswith("rtl/") or fields.get("t") not in ("line", "branch"):
                continue
            place = (fields["f"], fields.get("l", "0"), fields.get("o", ""))
            exclusion = exclusions.get((block,) + place) or exclusions.get(("",) + place)
            if exclusion is None:
                out.write(text)
                continue
            exclusion["used"] += 1
            if count > 0:
                problems.append(f"excluded point was hit {count} times: {fields['f']}:{fields.get('l')} "
                                f"{fields.get('o')} ({exclusion['at']})")
    return hits, problems


def read_data(results):
    problems, data = [], []
    for result in results:
        path = result[:-len(".result")] + ".dat"
        fault = unreadable(path) if os.path.isfile(path) else None
        if fault:
            problems.append(fault)
        elif os.path.isfile(path):
            data.append(path)
        elif os.path.isfile(result) and "\tPASS\t" in open(result, encoding="utf-8").read():
            problems.append(f"{result}: the test passed and wrote no coverage data")
    return data, problems


# The tool's own merge, summary and annotation of the points kept
def measure(tool, out, data, exclusions, block):
    merged, kept, annotated = (os.path.join(out, name) for name in ("merged.dat", "rtl.dat", "annotated"))
    os.makedirs(out, exist_ok=True)
    subprocess.run([tool, "--write", merged] + data, check=True, stdout=subprocess.DEVNULL)
    hits, problems = filter_points(merged, kept, exclusions, block)
    report = subprocess.run([tool, "--report", "summary", kept], check=True, capture_output=True, text=True).stdout
    shutil.rmtree(annotated, ignore_errors=True)
    subprocess.run([tool, "--annotate", annotated, "--annotate-all", "--annotate-points", "--annotate-min", "1",
                    kept], check=True, stdout=subprocess.DEVNULL)
    return report, hits, problems


def figures(report):
    section = report.split("Coverage Summary:", 1)[1] if "Coverage Summary:" in report else ""
    return {row.group(1): (int(row.group(2)), int(row.group(3)))
            for row in map(SUMMARY_ROW.fullmatch, section.splitlines()) if row}


def main():
    parser = argparse.ArgumentParser(description="Line and branch coverage of the RTL from the data of the test runs.")
    for flag in ("--out", "--exclusions", "--cover-points"):
        parser.add_argument(flag, required=True)
    parser.add_argument("--min-line", type=float, default=90.0)
    parser.add_argument("--min-branch", type=float, default=90.0)
    parser.add_argument("--verilator-coverage", default="verilator_coverage")
    parser.add_argument("--block", nargs="+", action="append", required=True, metavar="NAME RESULT",
                        help="a block's name and the result files of its tests, each beside its .dat file")
    args = parser.parse_args()
    tool = args.verilator_coverage
    exclusions, cover_points = read_lists(args)
    blocks = [(words[0], words[1:]) for words in args.block]
    if len({name for name, _ in blocks}) != len(blocks):
        sys.exit("coverage: a block is named twice")

    # Each block from the data of its own tests, with one list of exclusions
    problems, lines, hits = [], [], {}
    for name, results in blocks:
        data, found = read_data(results)
        problems += [f"{name}: {problem}" for problem in found]
        report, block_hits = "", {}
        if data:
            report, block_hits, found = measure(tool, os.path.join(args.out, name), data, exclusions, name)
            problems += [f"{name}: {problem}" for problem in found]
        else:
            problems.append(f"{name}: no test wrote coverage data")
        for point, count in block_hits.items():
            hits.setdefault(point, {})[name] = count
        lines += [f"{name}: RTL line and branch points of {tool} from {len(data)} runs, less the exclusions",
                  ""] + report.splitlines() + [""]
        for figure, minimum in (("line", args.min_line), ("branch", args.min_branch)):
            hit, total = figures(report).get(figure, (0, 0))
            if total == 0:
                problems.append(f"{name}: no RTL {figure} points in the report of {tool}")
            elif 100.0 * hit / total < minimum:
                problems.append(f"{name}: RTL {figure} coverage {100.0 * hit / total:.1f}% is below {minimum:g}%")
    names = {name for name, _ in blocks}
    problems += [f"exclusion names no block: {block} ({exclusion['at']})"
                 for (block, _, _, _), exclusion in exclusions.items() if block and block not in names]
    problems += [f"exclusion matches no point: {file}:{line} {kind} ({exclusion['at']})"
                 for (_, file, line, kind), exclusion in exclusions.items() if not exclusion["used"]]

    # A cover property counts the hits of the runs of every block that binds its checker
    lines += [f"{'cover point':<44} {'hits':>10}  block"]
    for point in cover_points:
        counts = hits.get(point, {})
        lines.append(f"{point:<44} {sum(counts.values()):>10}  {' '.join(sorted(counts)) or '-'}")
    lines += ["", "excluded point and reason"]
    lines += [f"{block + ':' if block else ''}{file}:{line} {kind}: {exclusion['reason']}"
              for (block, file, line, kind), exclusion in exclusions.items()]
    with open(os.path.join(args.out, "summary.txt"), "w", encoding="utf-8") as handle:
        handle.write("\n".join(lines) + "\n")
    print("\n".join(lines) + "\n")
    for name, _ in blocks:
        print(f"coverage: annotated sources of the {name} in {os.path.join(args.out, name, 'annotated')}, "
              "uncovered points marked with %")

    # Verdict
    problems += [f"cover point {name} not hit ({text})" for name, text in cover_points.items()
                 if not sum(hits.get(name, {}).values())]
    for problem in problems:
        print(f"coverage: {problem}")
    return 1 if problems else 0


if __name__ == "__main__":
    try:
        sys.exit(main())
    except (OSError, subprocess.CalledProcessError) as error:
        sys.exit(f"coverage: {error}")
