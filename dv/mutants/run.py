#!/usr/bin/env python3
import argparse
import concurrent.futures
import glob
import os
import shlex
import shutil
import subprocess
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
from draw import read_table  # noqa: E402

TREE = ["Makefile", "tools", "rtl", "dv"]
MAX_WAIVERS = 2
OUTCOMES = {"FAIL": "killed", "PASS": "survived", "TIMEOUT": "timeout", "BUILD": "does not build",
            "UNREPORTED": "failed with no error report"}


def read_words(path, what):
    if not os.path.isfile(path):
        sys.exit(f"mutants: missing {what} {path}")
    with open(path, encoding="utf-8") as handle:
        return [line.split() for line in handle if line.strip() and not line.strip().startswith("#")]


def copy_tree(root):
    shutil.rmtree(root, ignore_errors=True)
    os.makedirs(root)
    ignore = shutil.ignore_patterns("build", "__pycache__", "*.pyc")
    for name in TREE:
        if os.path.isdir(name):
            shutil.copytree(name, os.path.join(root, name), ignore=ignore)
        else:
            shutil.copy2(name, root)


def plant(root, row):
    path = os.path.join(root, row["file"])
    if not os.path.isfile(path):
        return False
    with open(path, encoding="utf-8") as handle:
        lines = handle.read().split("\n")
    index = int(row["line"]) - 1
    if not 0 <= index < len(lines) or lines[index] != row["old"]:
        return False
    lines[index] = row["new"]
    with open(path, "w", encoding="utf-8") as handle:
        handle.write("\n".join(lines))
    return True


# The test's own make rule in the copy, and the verdict of its result file. A resolver test is
# named suite/test, and its result file is the goal.
def run_test(root, test, timeout, reported_check):
    suite, _, name = test.rpartition("/")
    pattern = os.path.join(root, "build", "test", suite or "*", name + ".result")
    for stale in glob.glob(pattern):
        os.remove(stale)
    goal = [f"build/test/{suite}/{name}.result"] if suite else ["test-one", f"TEST={name}"]
    command = ["make", "-C", root, "--no-print-directory", *goal, "BUILD=build",
               f"TEST_TIMEOUT={timeout}", f"PYTHON={sys.executable}"]
    with open(os.path.join(root, "mutant.log"), "w", encoding="utf-8") as log:
        try:
            subprocess.run(command, stdout=log, stderr=subprocess.STDOUT, timeout=timeout + 300)
        except subprocess.TimeoutExpired:
            return "TIMEOUT", "make did not end"
    results = glob.glob(pattern)
    if len(results) != 1:
        return "MISSING", f"no result for {test} (see {root}/mutant.log)"
    with open(results[0], encoding="utf-8") as handle:
        fields = handle.read().rstrip("\n").split("\t") + [""] * 5

    # Only an assertion, the testbench's checks or its watchdog, or the output check kill a row
    if fields[2] == "FAIL" and not fields[4].startswith("output check") \
            and subprocess.call(shlex.split(reported_check) + [results[0][:-len("result")] + "status"]) != 0:
        return "UNREPORTED", fields[4]
    return fields[2], fields[4]


def main():
    parser = argparse.ArgumentParser(description="Run each mutant of the table against its catching test.")
    parser.add_argument("--table", required=True, action="append", help="table of rows, given once a table")
    parser.add_argument("--enabled", required=True, help="units whose mutants run")
    parser.add_argument("--waivers", default="dv/mutants/waivers.txt")
    parser.add_argument("--out", required=True)
    parser.add_argument("--timeout", type=int, default=600, help="wall-clock seconds a test")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 1)
    parser.add_argument("--reported-check", required=True,
                        help="command that exits 0 when the status file it is given shows a reported failure")
    parser.add_argument("ids", nargs="*", help="run these rows only")
    args = parser.parse_args()

    # Rows and waivers
    rows = [row for table in args.table for row in read_table(table)] if all(map(os.path.isfile, args.table)) else []
    if not rows:
        sys.exit("mutants: missing table or no rows in " + " ".join(args.table))
    repeated = sorted({row["id"] for row in rows if [other["id"] for other in rows].count(row["id"]) > 1})
    if repeated:
        sys.exit("mutants: ids in more than one row: " + " ".join(repeated))
    waivers = read_words(args.waivers, "waiver list") if os.path.exists(args.waivers) else []
    if any(len(words) < 2 for words in waivers) or len(waivers) > MAX_WAIVERS:
        sys.exit(f"mutants: {args.waivers} needs a reason for each waiver and allows at most {MAX_WAIVERS}")
    waivers = {words[0]: " ".join(words[1:]) for words in waivers}
    enabled = {words[0] for words in read_words(args.enabled, "list of enabled units")}
    idle = sorted(enabled - {row["unit"] for row in rows})
    if idle:
        sys.exit("mutants: enabled units with no rows: " + " ".join(idle))
    rows = [row for row in rows if row["unit"] in enabled and (not args.ids or row["id"] in args.ids)]
    if not rows:
        sys.exit("mutants: no rows to run")
    os.makedirs(args.out, exist_ok=True)

    # Each catching test must pass on the unchanged tree, or its kills mean nothing
    copy_tree(os.path.join(args.out, "baseline"))
    baseline = {test: run_test(os.path.join(args.out, "baseline"), test, args.timeout, args.reported_check)
                for test in sorted({row["test"] for row in rows if row["test"] != "-"})}

    def one(row):
        if row["test"] == "-":
            return "no test", "no catching test named"
        if baseline[row["test"]][0] != "PASS":
            return "test fails unchanged", " ".join(baseline[row["test"]]).strip()
        root = os.path.join(args.out, row["id"])
        copy_tree(root)
        if not plant(root, row):
            return "line gone", f"{row['file']}:{row['line']} does not hold the old text"
        verdict, note = run_test(root, row["test"], args.timeout, args.reported_check)
        return OUTCOMES.get(verdict, "cannot run"), note

    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        outcomes = list(pool.map(one, rows))

    # Report
    failures = 0
    print(f"{'id':<5} {'unit':<12} {'test':<32} outcome")
    with open(os.path.join(args.out, "report.tsv"), "w", encoding="utf-8") as report:
        report.write("id\tunit\ttest\toutcome\tnote\n")
        for row, (outcome, note) in zip(rows, outcomes):
            if outcome == "survived" and row["id"] in waivers:
                note = "waived: " + waivers[row["id"]]
            elif outcome != "killed":
                failures += 1
            report.write(f"{row['id']}\t{row['unit']}\t{row['test']}\t{outcome}\t{note}\n")
            print(f"{row['id']:<5} {row['unit']:<12} {row['test']:<32} {outcome}  {note}")
    killed = sum(outcome == "killed" for outcome, _ in outcomes)
    print(f"\n{len(outcomes)} mutants, {killed} killed, {failures} neither killed nor waived")
    sys.exit(1 if failures else 0)


if __name__ == "__main__":
    main()
