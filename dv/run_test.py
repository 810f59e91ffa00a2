#!/usr/bin/env python3
import argparse
import os
import re
import shlex
import signal
import subprocess
import sys
import time

VERDICTS = ("PASS", "FAIL", "TIMEOUT", "BUILD", "MISSING")
PASS_LINE = re.compile(r"\bPASS\b")
NAME = re.compile(r"[A-Za-z0-9_.-]+")


class ListError(Exception):
    pass


# LISTS

def read_rows(path):
    with open(path, encoding="utf-8") as handle:
        rows = [(number, text.split()) for number, text in enumerate(handle, 1)]
    return [(number, words) for number, words in rows if words and not words[0].startswith("#")]


def read_tests(paths):
    tests = {}
    for path in paths:
        for number, words in read_rows(path):
            if len(words) < 2 or not words[1].isdigit():
                raise ListError(f"{path}:{number}: expected a name and a seed")
            if not NAME.fullmatch(words[0]):
                raise ListError(f"{path}:{number}: test name {words[0]!r} has characters make cannot take")
            if words[0] in tests:
                raise ListError(f"{path}:{number}: test {words[0]} is listed twice")
            tests[words[0]] = (int(words[1]), words[2:])
    return tests


def read_known(path):
    rows = read_rows(path) if path and os.path.exists(path) else []
    for number, words in rows:
        if len(words) < 2:
            raise ListError(f"{path}:{number}: a known failure needs a reason")
    return {words[0]: " ".join(words[1:]) for _, words in rows}


def place_folders(plusargs, build, outdir):
    return [word.replace("{build}", build).replace("{outdir}", outdir) for word in plusargs]


# Missing files, following the -f lines of file lists
def missing_files(paths):
    missing, pending, seen = [], list(paths), set()
    while pending:
        path = pending.pop(0)
        if path not in seen and not os.path.isfile(path):
            missing.append(path)
        elif path not in seen and path.endswith(".f"):
            pending += [words[1] for _, words in read_rows(path) if words[0] == "-f" and len(words) > 1]
        seen.add(path)
    return missing


def read_text(path):
    if not os.path.isfile(path):
        return ""
    with open(path, encoding="utf-8", errors="replace") as handle:
        return handle.read()


def run_command(argv, log_path, timeout):
    with open(log_path, "w", encoding="utf-8") as log:
        log.write("$ " + shlex.join(argv) + "\n")
        log.flush()
        process = subprocess.Popen(argv, stdout=log, stderr=subprocess.STDOUT, start_new_session=True)
        try:
            return process.wait(timeout=timeout), False
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            return process.wait(), True


def passed(log_path):
    return any(PASS_LINE.search(line) for line in read_text(log_path).splitlines()[1:])


# COMMANDS

def command_run(args):
    os.makedirs(args.out, exist_ok=True)
    stem = os.path.join(args.out, args.name)
    for path in (stem + ".status", stem + ".result", stem + ".log"):
        if os.path.exists(path):
            os.remove(path)

    def finish(seed, verdict, seconds, note=""):
        with open(stem + ".result", "w", encoding="utf-8") as result:
            result.write(f"{args.name}\t{seed}\t{verdict}\t{seconds}\t{note}\n")

    if not os.path.isfile(args.list):
        return finish("-", "MISSING", "-", f"no test list {args.list}")
    try:
        tests = read_tests([args.list])
    except ListError as error:
        return finish("-", "FAIL", "-", str(error))
    if args.name not in tests:
        return finish("-", "FAIL", "-", f"not in {args.list}")
    seed, plusargs = tests[args.name][0], place_folders(tests[args.name][1], args.build, args.out)
    missing = missing_files(args.require)
    if missing:
        return finish(seed, "MISSING", "-", "missing " + " ".join(missing))

    start = time.monotonic()
    command = args.command.replace("{seed}", str(seed)).replace("{status}", stem + ".status")
    code, timed_out = run_command(shlex.split(command) + plusargs, stem + ".log", args.timeout)
    ok = passed(stem + ".log")

    # Output check of a passing run that wrote its frames under +outprefix
    prefix = next((word.split("=", 1)[1] for word in plusargs if word.startswith("+outprefix=")), None)
    check_code = 0
    if args.check and prefix is not None and not timed_out and code == 0 and ok:
        check = shlex.split(args.check.replace("{out}", prefix))
        with open(stem + ".log", "a", encoding="utf-8") as log:
            log.write("$ " + shlex.join(check) + "\n")
            log.flush()
            check_code = subprocess.call(check, stdout=log, stderr=subprocess.STDOUT, timeout=args.timeout)

    # The status file tells a build failure from a failing run
    outcomes = ((timed_out, "TIMEOUT", f"no end after {args.timeout:g} s"),
                (read_text(stem + ".status").split()[:1] == [args.refused], "BUILD", "sources did not build"),
                (code != 0, "FAIL", f"exit {code}"), (not ok, "FAIL", "no PASS line"),
                (check_code != 0, "FAIL", f"output check exit {check_code}"), (True, "PASS", ""))
    verdict, note = next((verdict, note) for failed, verdict, note in outcomes if failed)
    finish(seed, verdict, f"{time.monotonic() - start:.1f}", note)


def command_build(args):
    missing = missing_files(args.require)
    if missing:
        sys.exit("missing " + " ".join(missing))
    sys.exit(subprocess.call(shlex.split(args.command)))


def command_summary(args):
    known = read_known(args.known)
    rows = [read_text(path).rstrip("\n").split("\t") for path in args.results]
    rows = [fields if len(fields) == 5 and fields[2] in VERDICTS else
            [os.path.basename(path).rsplit(".", 1)[0], "-", "FAIL", "-", "no result written"]
            for path, fields in zip(args.results, rows)]

    width = max([len("test")] + [len(row[0]) for row in rows])
    print(f"\n{'test':<{width}}  {'seed':>6}  {'result':<7}  {'time':>8}  note")
    failures = 0
    for name, seed, verdict, seconds, note in rows:
        if verdict in ("FAIL", "TIMEOUT") and name in known:
            note = f"known failure: {known[name]}"
        elif verdict == "PASS" and name in known:
            note = "passes, still listed as a known failure"
        elif verdict != "PASS":
            failures += 1
        seconds = "-" if seconds == "-" else seconds + " s"
        print(f"{name:<{width}}  {seed:>6}  {verdict:<7}  {seconds:>8}  {note}")
    count = sum(row[2] == "PASS" for row in rows)
    print(f"\n{len(rows)} tests, {count} passed, {failures} failed outside the known failures")
    sys.exit(1 if failures or not rows else 0)


def main():
    parser = argparse.ArgumentParser(description="Run simulation tests and summarize their results.")
    commands = parser.add_subparsers(required=True)
    names = commands.add_parser("names", help="print the test names of the lists")
    names.add_argument("lists", nargs="+")
    names.set_defaults(handler=lambda args: print(" ".join(read_tests(args.lists))))

    run = commands.add_parser("run", help="run one test and write its result")
    for flag in ("--list", "--name", "--out", "--refused", "--command"):
        run.add_argument(flag, required=True)
    run.add_argument("--timeout", type=float, required=True, help="wall-clock seconds")
    run.add_argument("--build", default="build", help="build folder, {build} in plusargs")
    run.add_argument("--require", nargs="*", default=[], help="files that must exist, lists followed")
    run.add_argument("--check", help="command run after a passing test that has +outprefix=, with {out}")
    run.set_defaults(handler=command_run)

    build = commands.add_parser("build", help="build a testbench without running it")
    build.add_argument("--require", nargs="*", default=[])
    build.add_argument("--command", required=True)
    build.set_defaults(handler=command_build)

    summary = commands.add_parser("summary", help="print a table of results")
    summary.add_argument("--known", help="known-failure list")
    summary.add_argument("results", nargs="*")
    summary.set_defaults(handler=command_summary)

    args = parser.parse_args()
    try:
        args.handler(args)
    except (ListError, OSError) as error:
        sys.exit(str(error))


if __name__ == "__main__":
    main()
