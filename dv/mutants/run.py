#!/usr/bin/env python3
import argparse
import concurrent.futures
import glob
import os
import shutil
import subprocess
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
from draw import read_table  # noqa: E402

TREE = ["Makefile", "tools", "rtl", "dv"]
MAX_WAIVERS = 2
OUTCOMES = {
    "FAIL": "killed",
    "PASS": "survived",
    "TIMEOUT": "timeout",
    "BUILD": "does not build",
    "MISSING": "cannot run",
}


def read_words(path, what):
    if not os.path.isfile(path):
        sys.exit(f"mutants: missing {what} {path}")
    rows = []
    with open(path, encoding="utf-8") as handle:
        for number, text in enumerate(handle, 1):
            text = text.strip()
            if text and not text.startswith("#"):
                rows.append((number, text.split()))
    return rows


def read_waivers(path):
    waivers = {}
    if not os.path.exists(path):
        return waivers
    for number, words in read_words(path, "waiver list"):
        if len(words) < 2:
            sys.exit(f"{path}:{number}: a waiver needs a reason")
        waivers[words[0]] = " ".join(words[1:])
    if len(waivers) > MAX_WAIVERS:
        sys.exit(f"{path}: {len(waivers)} waivers, at most {MAX_WAIVERS} are allowed")
    return waivers


def copy_tree(destination):
    if os.path.exists(destination):
        shutil.rmtree(destination)
    os.makedirs(destination)
    ignore = shutil.ignore_patterns("build", "__pycache__", "*.pyc")
    for name in TREE:
        if os.path.isdir(name):
            shutil.copytree(name, os.path.join(destination, name), ignore=ignore)
        else:
            shutil.copy2(name, destination)


def plant(root, row):
    """Applies the row to the copy; returns the line changed or None if the line is gone."""
    path = os.path.join(root, row["file"])
    if not os.path.isfile(path):
        return None
    with open(path, encoding="utf-8") as handle:
        lines = handle.read().split("\n")
    wanted = int(row["line"]) - 1
    matches = [index for index, text in enumerate(lines) if text == row["old"]]
    if not matches:
        return None
    # The nearest copy of the old text, in case lines above it moved
    index = min(matches, key=lambda candidate: abs(candidate - wanted))
    lines[index] = row["new"]
    with open(path, "w", encoding="utf-8") as handle:
        handle.write("\n".join(lines))
    return index + 1


def run_test(root, test, timeout):
    for stale in glob.glob(os.path.join(root, "build", "test", "*", test + ".result")):
        os.remove(stale)
    command = [
        "make",
        "-C",
        root,
        "--no-print-directory",
        "test-one",
        f"TEST={test}",
        "BUILD=build",
        f"TEST_TIMEOUT={timeout}",
        f"PYTHON={sys.executable}",
    ]
    log_path = os.path.join(root, "mutant.log")
    with open(log_path, "w", encoding="utf-8") as log:
        try:
            subprocess.run(command, stdout=log, stderr=subprocess.STDOUT, timeout=timeout + 300)
        except subprocess.TimeoutExpired:
            return "TIMEOUT", "make did not end"
    results = glob.glob(os.path.join(root, "build", "test", "*", test + ".result"))
    if len(results) != 1:
        return "MISSING", f"no result for {test} (see {log_path})"
    with open(results[0], encoding="utf-8") as handle:
        fields = handle.read().rstrip("\n").split("\t")
    return fields[2], fields[4] if len(fields) > 4 else ""


def main():
    parser = argparse.ArgumentParser(description="Run each mutant of the table against its catching test.")
    parser.add_argument("--table", required=True, action="append", help="table of rows, given once a table")
    parser.add_argument("--enabled", required=True, help="units whose mutants run")
    parser.add_argument("--waivers", default="dv/mutants/waivers.txt")
    parser.add_argument("--out", required=True)
    parser.add_argument("--timeout", type=int, default=600, help="wall-clock seconds a test")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 1)
    parser.add_argument("ids", nargs="*", help="run these rows only")
    args = parser.parse_args()

    rows = []
    for table in args.table:
        if not os.path.isfile(table):
            sys.exit(f"mutants: missing table {table}")
        rows.extend(read_table(table))
    names = [row["id"] for row in rows]
    repeated = sorted({name for name in names if names.count(name) > 1})
    if repeated:
        sys.exit("mutants: ids in more than one row: " + " ".join(repeated))
    enabled = {words[0] for _, words in read_words(args.enabled, "list of enabled units")}
    waivers = read_waivers(args.waivers)
    rows = [row for row in rows if row["unit"] in enabled]
    if args.ids:
        rows = [row for row in rows if row["id"] in args.ids]
    if not rows:
        sys.exit("mutants: no rows to run")
    os.makedirs(args.out, exist_ok=True)

    # BASELINE
    # Each catching test must pass on the unchanged tree, or its kills mean nothing.
    baseline_root = os.path.join(args.out, "baseline")
    copy_tree(baseline_root)
    tests = sorted({row["test"] for row in rows if row["test"] != "-"})
    baseline = {}
    for test in tests:
        baseline[test] = run_test(baseline_root, test, args.timeout)

    # MUTANTS
    def one(row):
        if row["test"] == "-":
            return row, "no test", "no catching test named"
        verdict, note = baseline[row["test"]]
        if verdict != "PASS":
            return row, "test fails unchanged", f"{verdict} {note}".strip()
        root = os.path.join(args.out, row["id"])
        copy_tree(root)
        if plant(root, row) is None:
            return row, "line gone", ""
        verdict, note = run_test(root, row["test"], args.timeout)
        return row, OUTCOMES.get(verdict, "cannot run"), note

    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        outcomes = list(pool.map(one, rows))

    # REPORT
    failures = 0
    report_path = os.path.join(args.out, "report.tsv")
    print(f"{'id':<5} {'unit':<10} {'test':<24} outcome")
    with open(report_path, "w", encoding="utf-8") as report:
        report.write("id\tunit\ttest\toutcome\tnote\n")
        for row, outcome, note in outcomes:
            if outcome == "survived" and row["id"] in waivers:
                note = "waived: " + waivers[row["id"]]
            elif outcome != "killed":
                failures += 1
            report.write(f"{row['id']}\t{row['unit']}\t{row['test']}\t{outcome}\t{note}\n")
            print(f"{row['id']:<5} {row['unit']:<10} {row['test']:<24} {outcome}  {note}")
    killed = sum(1 for _, outcome, _ in outcomes if outcome == "killed")
    print(f"\n{len(outcomes)} mutants, {killed} killed, {failures} neither killed nor waived")
    sys.exit(1 if failures else 0)


if __name__ == "__main__":
    main()
