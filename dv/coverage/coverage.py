#!/usr/bin/env python3
import argparse
import collections
import concurrent.futures
import os
import re
import shlex
import shutil
import subprocess
import sys
import time

sys.path.insert(0, os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
from run_test import ListError, place_folders, read_known, read_rows, read_tests, run_command  # noqa: E402

PASS_LINE = re.compile(r"\bPASS\b")
KEY_FIELD = re.compile("\x01([^\x02]*)\x02([^\x01]*)")
RTL_ROOT = "rtl/"
POINT_KINDS = {"block", "if", "else", "elsif", "case", "cond_then", "cond_else"}
SUMMARY_ROW = re.compile(r"^\s+(\w+)\s*:\s*[\d.]+%\s*\(\s*(\d+)/\s*(\d+)\)\s*$")


class CoverError(Exception):
    pass


# LISTS


def read_exclusions(path):
    exclusions = {}
    for number, words in read_rows(path):
        where = words[0].rsplit(":", 1)
        if len(where) != 2 or not where[1].isdigit() or len(words) < 3:
            raise CoverError(f"{path}:{number}: expected FILE:LINE KIND REASON")
        if words[1] not in POINT_KINDS:
            raise CoverError(f"{path}:{number}: kind {words[1]!r} is none of {' '.join(sorted(POINT_KINDS))}")
        key = (where[0], int(where[1]), words[1])
        if key in exclusions:
            raise CoverError(f"{path}:{number}: {words[0]} {words[1]} is excluded twice")
        exclusions[key] = {"line": number, "reason": " ".join(words[2:]), "used": 0}
    return exclusions


def read_cover_points(path):
    points = collections.OrderedDict()
    for number, words in read_rows(path):
        if len(words) < 2 or "." not in words[0]:
            raise CoverError(f"{path}:{number}: expected MODULE.LABEL DESCRIPTION")
        points[words[0]] = " ".join(words[1:])
    return points


# BUILDS
# One build for each suite and each set of -G overrides in its list


class Build:
    def __init__(self, suite, overrides, out):
        self.suite = suite
        self.overrides = overrides
        tag = "_".join(word.split("=", 1)[1] for word in overrides)
        self.name = suite["name"] + (f"_{tag}" if tag else "")
        self.directory = os.path.join(out, "build", self.name)
        self.binary = os.path.join(self.directory, "V" + suite["top"])
        self.log = os.path.join(self.directory, "build.log")
        self.ok = False


def compile_model(args, sources, out):
    objects = []
    include = subprocess.run([args.verilator, "--getenv", "VERILATOR_ROOT"], capture_output=True, text=True,
                             check=True).stdout.strip()
    os.makedirs(out, exist_ok=True)
    for source in sources:
        target = os.path.join(out, os.path.basename(source)[:-2] + ".o")
        command = [args.cc, "-std=c99", "-O2", "-c", "-I", os.path.join(include, "include", "vltstd"),
                   "-I", os.path.dirname(source), source, "-o", target]
        result = subprocess.run(command, capture_output=True, text=True)
        if result.returncode != 0:
            raise CoverError(f"model source {source} does not compile:\n{result.stderr}")
        objects.append(os.path.abspath(target))
    return objects


def run_build(args, build, objects, jobs):
    os.makedirs(build.directory, exist_ok=True)
    command = [args.verilator, "--binary", "--timing", "--assert", "--coverage-line", "--coverage-user",
               "--x-assign", "unique", "--x-initial", "unique", "-Wno-fatal", "-Wno-lint", "-Wno-style",
               "--top-module", build.suite["top"], "-Mdir", build.directory, "-o", os.path.basename(build.binary),
               "-j", str(jobs)]
    # Start-up code is built unoptimized, which saves a third of the compile time and no run time
    command += ["-MAKEFLAGS", "OPT_FAST=-O1", "-MAKEFLAGS", "OPT_SLOW=-O0", "-MAKEFLAGS", "OPT_GLOBAL=-O1"]
    command += build.overrides + shlex.split(build.suite["sources"]) + objects
    start = time.monotonic()
    status, _ = run_command(command, build.log, None)
    build.ok = status == 0 and os.path.isfile(build.binary)
    return time.monotonic() - start


# TESTS


def run_one(args, build, name, seed, plusargs, out):
    os.makedirs(out, exist_ok=True)
    log_path = os.path.join(out, name + ".log")
    data_path = os.path.join(out, name + ".dat")
    for path in (log_path, data_path):
        if os.path.exists(path):
            os.remove(path)
    if not build.ok:
        return name, seed, "BUILD", "-", f"build {build.name} failed"

    # Frames written by the test stay beside its coverage data
    words = [word for word in place_folders(plusargs, args.build, out) if not word.startswith("+outprefix=")]
    if len(words) != len(plusargs):
        words.append(f"+outprefix={os.path.join(out, name)}.")
    command = [build.binary, f"+verilator+seed+{seed}", f"+verilator+rand+reset+{args.init}",
               f"+verilator+coverage+file+{data_path}"] + words
    start = time.monotonic()
    code, timed_out = run_command(command, log_path, args.timeout)
    seconds = f"{time.monotonic() - start:.1f}"
    with open(log_path, encoding="utf-8", errors="replace") as log:
        passed = any(PASS_LINE.search(line) for line in log.readlines()[1:])
    if timed_out:
        return name, seed, "TIMEOUT", seconds, f"no end after {args.timeout:g} s"
    if code != 0:
        return name, seed, "FAIL", seconds, f"exit {code}"
    if not passed:
        return name, seed, "FAIL", seconds, "no PASS line"
    if not os.path.isfile(data_path):
        return name, seed, "FAIL", seconds, "no coverage data written"
    return name, seed, "PASS", seconds, ""


# COVERAGE DATA
# The merged file is filtered to the RTL's line and branch points less the exclusions, as the
# Verilator guide suggests for a subset, and verilator_coverage reports on what is left.


def read_point(text, path, number):
    try:
        key, count = text[3:].rstrip("\n").rsplit("' ", 1)
        return dict(KEY_FIELD.findall(key)), int(count)
    except ValueError:
        raise CoverError(f"{path}:{number}: cannot read the coverage point") from None


def filter_points(args, merged, target, exclusions):
    """Writes the RTL's points less the exclusions to target, and returns the user cover hits."""
    user = collections.defaultdict(int)
    problems = []
    with open(merged, encoding="utf-8", errors="replace") as source, open(target, "w", encoding="utf-8") as out:
        for number, text in enumerate(source, 1):
            if not text.startswith("C '"):
                out.write(text)
                continue
            fields, count = read_point(text, merged, number)
            kind = fields.get("t", "")
            if kind == "user":
                user[f"{fields.get('page', '').split('/', 1)[-1]}.{fields.get('o', '')}"] += count
                continue
            if not fields.get("f", "").startswith(RTL_ROOT) or kind not in ("line", "branch"):
                continue
            exclusion = exclusions.get((fields["f"], int(fields.get("l", 0)), fields.get("o", "")))
            if exclusion is None:
                out.write(text)
                continue
            exclusion["used"] += 1
            if count > 0:
                problems.append(f"excluded point was hit {count} times: {fields['f']}:{fields.get('l')} "
                                f"{fields.get('o')} ({args.exclusions}:{exclusion['line']})")
    for (source, line, kind), exclusion in exclusions.items():
        if not exclusion["used"]:
            problems.append(f"exclusion matches no point: {source}:{line} {kind} ({args.exclusions}:{exclusion['line']})")
    return user, problems


def read_summary(text):
    """Hit and total of the line and branch rows of the Coverage Summary section."""
    figures = {}
    section = False
    for line in text.splitlines():
        if not line.startswith(" "):
            section = line.strip() == "Coverage Summary:"
            continue
        match = SUMMARY_ROW.match(line)
        if section and match and match.group(1) in ("line", "branch"):
            figures[match.group(1)] = (int(match.group(2)), int(match.group(3)))
    return figures


# MAIN


def main():
    parser = argparse.ArgumentParser(description="Line and branch coverage of the RTL over every test.")
    parser.add_argument("--out", required=True)
    parser.add_argument("--build", default="build", help="build folder, {build} in plusargs")
    parser.add_argument("--suite", nargs=4, action="append", required=True, metavar=("NAME", "TOP", "LIST", "SOURCES"),
                        help="test list and sources (C files are compiled apart)")
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--cover-points", required=True)
    parser.add_argument("--known", help="known-failure list")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 1)
    parser.add_argument("--timeout", type=float, default=600)
    parser.add_argument("--init", choices=("0", "1", "2"), default="0",
                        help="initial values: 0 zero, 1 all ones, 2 random from the test's seed")
    parser.add_argument("--min-line", type=float, default=90.0)
    parser.add_argument("--min-branch", type=float, default=90.0)
    parser.add_argument("--verilator", default="verilator")
    parser.add_argument("--verilator-coverage", default="verilator_coverage")
    parser.add_argument("--cc", default="cc")
    args = parser.parse_args()

    try:
        exclusions = read_exclusions(args.exclusions)
        cover_points = read_cover_points(args.cover_points)
        known = read_known(args.known)
        suites = []
        for name, top, test_list, sources in args.suite:
            tests = read_tests([test_list]) if os.path.isfile(test_list) else {f"{name}_unit": (1, [])}
            suites.append({"name": name, "top": top, "sources": sources, "tests": tests})
    except (CoverError, ListError, OSError) as error:
        sys.exit(f"coverage: {error}")

    os.makedirs(args.out, exist_ok=True)
    started = time.monotonic()

    # Builds, with the C model compiled once
    builds = collections.OrderedDict()
    jobs = []
    for suite in suites:
        for name, (seed, words) in suite["tests"].items():
            overrides = tuple(word for word in words if word.startswith("-G"))
            key = (suite["name"], overrides)
            if key not in builds:
                builds[key] = Build(suite, list(overrides), args.out)
            plusargs = [word for word in words if not word.startswith("-G")]
            jobs.append((suite["name"], builds[key], name, seed, plusargs))

    objects = {}
    try:
        for suite in suites:
            c_sources = [word for word in shlex.split(suite["sources"]) if word.endswith(".c")]
            suite["sources"] = shlex.join(word for word in shlex.split(suite["sources"]) if not word.endswith(".c"))
            objects[suite["name"]] = compile_model(args, c_sources, os.path.join(args.out, "model", suite["name"]))
    except CoverError as error:
        sys.exit(f"coverage: {error}")

    build_jobs = max(2, -(-3 * args.jobs // (2 * max(1, len(builds)))))
    with concurrent.futures.ThreadPoolExecutor(max_workers=len(builds)) as pool:
        waits = {pool.submit(run_build, args, build, objects[build.suite["name"]], build_jobs): build
                 for build in builds.values()}
        for wait in concurrent.futures.as_completed(waits):
            build = waits[wait]
            print(f"coverage: build {build.name} {'done' if build.ok else 'FAILED'} in {wait.result():.0f} s"
                  + ("" if build.ok else f", see {build.log}"), flush=True)

    # Tests
    results = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        waits = {pool.submit(run_one, args, build, name, seed, plusargs,
                             os.path.join(args.out, "run", suite)): suite
                 for suite, build, name, seed, plusargs in jobs}
        for wait in concurrent.futures.as_completed(waits):
            results.append((waits[wait],) + wait.result())
    order = {(suite, name): index for index, (suite, build, name, seed, plusargs) in enumerate(jobs)}
    results.sort(key=lambda result: order[(result[0], result[1])])

    failures = []
    for suite, name, seed, verdict, seconds, note in results:
        if verdict != "PASS" and name not in known:
            failures.append(f"{suite}/{name}: {verdict} {note}")

    # Merge, keep the RTL's points, then report and annotate them
    data = [os.path.join(args.out, "run", suite, name + ".dat") for suite, name, *_ in results]
    data = [path for path in data if os.path.isfile(path)]
    merged = os.path.join(args.out, "merged.dat")
    rtl_data = os.path.join(args.out, "rtl.dat")
    annotated = os.path.join(args.out, "annotated")
    report = ""
    user = {}
    if data:
        try:
            subprocess.run([args.verilator_coverage, "--write", merged] + data, check=True, stdout=subprocess.DEVNULL)
            user, problems = filter_points(args, merged, rtl_data, exclusions)
            shutil.rmtree(annotated, ignore_errors=True)
            report = subprocess.run([args.verilator_coverage, "--report", "summary", rtl_data], check=True,
                                    capture_output=True, text=True).stdout
            with open(os.path.join(args.out, "hierarchy.txt"), "w", encoding="utf-8") as handle:
                subprocess.run([args.verilator_coverage, "--report", "hier", rtl_data], check=True, stdout=handle)
            subprocess.run([args.verilator_coverage, "--annotate", annotated, "--annotate-all", "--annotate-points",
                            "--annotate-min", "1", rtl_data], check=True, stdout=subprocess.DEVNULL)
            subprocess.run([args.verilator_coverage, "--write-info", os.path.join(args.out, "rtl.info"), rtl_data],
                           check=True, stdout=subprocess.DEVNULL)
        except (CoverError, subprocess.CalledProcessError) as error:
            sys.exit(f"coverage: {error}")
    else:
        problems = ["no test wrote coverage data"]
    figures = read_summary(report)

    # Summary: the tool's report, the cover points and the tests
    cover_hits = collections.OrderedDict((name, user.get(name, 0)) for name in cover_points)
    lines = [f"RTL line and branch points of verilator_coverage, less the exclusions in {args.exclusions}", ""]
    lines += report.splitlines() + ["", f"{'cover point':<40} {'hits':>10}"]
    lines += [f"{name:<40} {hits:>10}" for name, hits in cover_hits.items()]
    lines += ["", "excluded point and reason"]
    lines += [f"{source}:{line} {kind}: {exclusion['reason']}" for (source, line, kind), exclusion in exclusions.items()]
    lines += ["", f"{'test':<28} {'seed':>6}  {'result':<7} {'time':>8}  note"]
    for suite, name, seed, verdict, seconds, note in results:
        time_text = "-" if seconds == "-" else seconds + " s"
        lines.append(f"{suite + '/' + name:<28} {seed:>6}  {verdict:<7} {time_text:>8}  {note}")
    with open(os.path.join(args.out, "summary.txt"), "w", encoding="utf-8") as handle:
        handle.write("\n".join(lines) + "\n")
    print("\n".join(lines))
    print(f"\ncoverage: {len(results)} tests in {time.monotonic() - started:.0f} s; annotated sources in {annotated}, "
          f"uncovered points marked with %")

    # Verdict
    for build in builds.values():
        if not build.ok:
            problems.append(f"build {build.name} failed, see {build.log}")
    problems += failures
    for figure, minimum in (("line", args.min_line), ("branch", args.min_branch)):
        hit, total = figures.get(figure, (0, 0))
        if total == 0:
            problems.append(f"no RTL {figure} points in the report of verilator_coverage")
        elif 100.0 * hit / total < minimum:
            problems.append(f"RTL {figure} coverage {100.0 * hit / total:.1f}% is below {minimum:g}%")
    for name, hits in cover_hits.items():
        if hits == 0:
            problems.append(f"cover point {name} not hit ({cover_points[name]})")
    for problem in problems:
        print(f"coverage: {problem}")
    sys.exit(1 if problems else 0)


if __name__ == "__main__":
    main()
