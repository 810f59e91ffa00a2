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
    rows = []
    with open(path, encoding="utf-8") as handle:
        for number, text in enumerate(handle, 1):
            text = text.strip()
            if text and not text.startswith("#"):
                rows.append((number, text.split()))
    return rows


def read_tests(paths):
    tests = {}
    for path in paths:
        for number, words in read_rows(path):
            if len(words) < 2 or not words[1].isdigit():
                raise ListError(f"{path}:{number}: expected a name and a seed")
            name = words[0]
            if not NAME.fullmatch(name):
                raise ListError(f"{path}:{number}: test name {name!r} has characters make cannot take")
            if name in tests:
                raise ListError(f"{path}:{number}: test {name} is listed twice")
            tests[name] = (int(words[1]), words[2:])
    return tests


def place_folders(plusargs, build, outdir):
    """Puts the build and run folders in for {build} and {outdir}."""
    return [word.replace("{build}", build).replace("{outdir}", outdir) for word in plusargs]


def read_known(path):
    known = {}
    if not path or not os.path.exists(path):
        return known
    for number, words in read_rows(path):
        if len(words) < 2:
            raise ListError(f"{path}:{number}: a known failure needs a reason")
        known[words[0]] = " ".join(words[1:])
    return known


def missing_files(paths):
    """Files named, and files named by -f lines of file lists, that do not exist."""
    missing = []
    pending = list(paths)
    seen = set()
    while pending:
        path = pending.pop(0)
        if path in seen:
            continue
        seen.add(path)
        if not os.path.isfile(path):
            missing.append(path)
            continue
        if path.endswith(".f"):
            for _, words in read_rows(path):
                if words[0] == "-f" and len(words) > 1:
                    pending.append(words[1])
    return missing


# COMMANDS


def command_names(args):
    try:
        print(" ".join(read_tests(args.lists)))
    except (ListError, OSError) as error:
        sys.exit(str(error))


def first_word(path):
    try:
        with open(path, encoding="utf-8", errors="replace") as handle:
            words = handle.read().split()
    except FileNotFoundError:
        return ""
    return words[0] if words else ""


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


def command_run(args):
    os.makedirs(args.out, exist_ok=True)
    log_path = os.path.join(args.out, args.name + ".log")
    status_path = os.path.join(args.out, args.name + ".status")
    result_path = os.path.join(args.out, args.name + ".result")
    for path in (status_path, result_path, log_path):
        if os.path.exists(path):
            os.remove(path)

    def finish(seed, verdict, seconds, note):
        with open(result_path, "w", encoding="utf-8") as result:
            result.write(f"{args.name}\t{seed}\t{verdict}\t{seconds}\t{note}\n")

    if not os.path.isfile(args.list):
        finish("-", "MISSING", "-", f"no test list {args.list}")
        return
    try:
        tests = read_tests([args.list])
    except ListError as error:
        finish("-", "FAIL", "-", str(error))
        return
    if args.name not in tests:
        finish("-", "FAIL", "-", f"not in {args.list}")
        return
    seed, plusargs = tests[args.name]
    plusargs = place_folders(plusargs, args.build, args.out)

    missing = missing_files(args.require)
    if missing:
        finish(seed, "MISSING", "-", "missing " + " ".join(missing))
        return

    command = args.command.replace("{seed}", str(seed)).replace("{status}", status_path)
    argv = shlex.split(command) + plusargs
    start = time.monotonic()
    code, timed_out = run_command(argv, log_path, args.timeout)
    seconds = f"{time.monotonic() - start:.1f}"

    with open(log_path, encoding="utf-8", errors="replace") as log:
        passed = any(PASS_LINE.search(line) for line in log.readlines()[1:])

    # Output check of a run that passed and left its frames under +outprefix
    prefix = next((word.split("=", 1)[1] for word in plusargs if word.startswith("+outprefix=")), None)
    check_code = 0
    if args.check and prefix is not None and not timed_out and code == 0 and passed:
        with open(log_path, "a", encoding="utf-8") as log:
            check_argv = shlex.split(args.check.replace("{out}", prefix))
            log.write("$ " + shlex.join(check_argv) + "\n")
            log.flush()
            check_code = subprocess.call(check_argv, stdout=log, stderr=subprocess.STDOUT, timeout=args.timeout)
        seconds = f"{time.monotonic() - start:.1f}"

    # A build failure is told apart from a failing run by the status file
    if timed_out:
        finish(seed, "TIMEOUT", seconds, f"no end after {args.timeout:g} s")
    elif first_word(status_path) == args.refused:
        finish(seed, "BUILD", seconds, "sources did not build")
    elif code != 0:
        finish(seed, "FAIL", seconds, f"exit {code}")
    elif not passed:
        finish(seed, "FAIL", seconds, "no PASS line")
    elif check_code != 0:
        finish(seed, "FAIL", seconds, f"output check exit {check_code}")
    else:
        finish(seed, "PASS", seconds, "")


def command_build(args):
    missing = missing_files(args.require)
    if missing:
        sys.exit("missing " + " ".join(missing))
    sys.exit(subprocess.call(shlex.split(args.command)))


def command_summary(args):
    try:
        known = read_known(args.known)
    except ListError as error:
        sys.exit(str(error))

    rows = []
    for path in args.results:
        try:
            with open(path, encoding="utf-8") as handle:
                fields = handle.read().rstrip("\n").split("\t")
        except FileNotFoundError:
            fields = []
        if len(fields) != 5 or fields[2] not in VERDICTS:
            name = os.path.basename(path).rsplit(".", 1)[0]
            fields = [name, "-", "FAIL", "-", "no result written"]
        rows.append(fields)

    width = max([len("test")] + [len(row[0]) for row in rows])
    print()
    print(f"{'test':<{width}}  {'seed':>6}  {'result':<7}  {'time':>8}  note")
    failures = 0
    for name, seed, verdict, seconds, note in rows:
        if verdict in ("FAIL", "TIMEOUT") and name in known:
            note = f"known failure: {known[name]}"
        elif verdict == "PASS" and name in known:
            note = "passes, still listed as a known failure"
        elif verdict != "PASS":
            failures += 1
        time_text = "-" if seconds == "-" else seconds + " s"
        print(f"{name:<{width}}  {seed:>6}  {verdict:<7}  {time_text:>8}  {note}")

    passed = sum(1 for row in rows if row[2] == "PASS")
    print(f"\n{len(rows)} tests, {passed} passed, {failures} failed outside the known failures")
    if failures or not rows:
        sys.exit(1)


def main():
    parser = argparse.ArgumentParser(description="Run simulation tests and summarize their results.")
    commands = parser.add_subparsers(dest="command_name", required=True)

    names = commands.add_parser("names", help="print the test names of the lists")
    names.add_argument("lists", nargs="+")
    names.set_defaults(handler=command_names)

    run = commands.add_parser("run", help="run one test and write its result")
    run.add_argument("--list", required=True)
    run.add_argument("--name", required=True)
    run.add_argument("--out", required=True)
    run.add_argument("--timeout", type=float, required=True, help="wall-clock seconds")
    run.add_argument("--build", default="build", help="build folder, {build} in plusargs")
    run.add_argument("--refused", required=True, help="first word of the status file after a build failure")
    run.add_argument("--require", nargs="*", default=[], help="files that must exist, lists followed")
    run.add_argument("--command", required=True, help="simulator command with {seed} and {status}")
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
    args.handler(args)


if __name__ == "__main__":
    main()
