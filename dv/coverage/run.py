#!/usr/bin/env python3
"""Measure line, branch and cover-point coverage of the RTL over every test in Verilator."""

import argparse
import collections
import concurrent.futures
import os
import re
import shutil
import subprocess
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
sys.path.insert(0, os.path.join(ROOT, "dv"))
sys.path.insert(0, os.path.join(ROOT, "tools"))
import run_tests  # noqa: E402
import simulators  # noqa: E402

BUILD_ROOT = os.path.join("build", "coverage")
# the C++ is compiled without optimization because the builds, not the runs, set the run time
COVERAGE_FLAGS = ["--coverage-line", "--coverage-user", "-CFLAGS", "-O0"]
CONFIG = os.path.join("dv", "coverage", "coverage.vlt")
BRANCH_ARMS = {"if", "else", "elsif", "case", "cond_then", "cond_else"}
POINT_FIELD = re.compile(r"\x01([a-zA-Z]+)\x02([^\x01]*)")


def in_scope(path):
    path = os.path.normpath(path)
    return path.startswith("rtl" + os.sep) and not path.startswith(os.path.join("rtl", "macros"))


def unit_of(path):
    parts = os.path.normpath(path).split(os.sep)
    return parts[1] if len(parts) > 2 else "top"


def read_exclusions(path):
    """Each line: file first[-last] reason."""
    exclusions = []
    problems = []
    if not os.path.exists(path):
        return exclusions, [f"{path}: missing"]
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            words = line.split("#", 1)[0].split(None, 2)
            if not words:
                continue
            where = f"{path}:{number}"
            if len(words) < 3 or not words[2].strip():
                problems.append(f"{where}: exclusion without a reason")
                continue
            source, span, reason = words[0], words[1], words[2].strip()
            match = re.fullmatch(r"(\d+)(?:-(\d+))?", span)
            if not match:
                problems.append(f"{where}: line range '{span}' is not first-last")
                continue
            first = int(match.group(1))
            last = int(match.group(2) or first)
            if not os.path.isfile(source):
                problems.append(f"{where}: no file {source}")
                continue
            with open(source, errors="replace") as text:
                length = sum(1 for _ in text)
            if first < 1 or last < first or last > length:
                problems.append(f"{where}: range {span} is outside {source} ({length} lines)")
                continue
            exclusions.append({"file": os.path.normpath(source), "first": first, "last": last,
                               "reason": reason, "where": where, "used": 0})
    return exclusions, problems


def excluded(exclusions, source, line):
    for exclusion in exclusions:
        if exclusion["file"] == source and exclusion["first"] <= line <= exclusion["last"]:
            exclusion["used"] += 1
            return True
    return False


def read_points(path):
    """Sum every coverage point of the merged data over instances."""
    points = collections.defaultdict(int)
    with open(path, errors="replace") as handle:
        for line in handle:
            if not line.startswith("C '"):
                continue
            key, _, count = line[3:].rpartition("'")
            fields = dict(POINT_FIELD.findall(key))
            source = os.path.normpath(fields.get("f", ""))
            if not in_scope(source):
                continue
            lines = []
            for span in filter(None, fields.get("S", "").split(",")):
                first, _, last = span.partition("-")
                lines.extend(range(int(first), int(last or first) + 1))
            ident = (source, int(fields["l"]), int(fields.get("n", 0)), fields.get("t", ""),
                     fields.get("o", ""))
            points[ident] += int(count)
            points.setdefault(("lines",) + ident, tuple(lines))
    return points


def summarize(points, exclusions):
    lines = collections.defaultdict(int)
    branches = {}
    covers = {}
    for ident, value in points.items():
        if ident[0] == "lines":
            continue
        source, line, column, kind, comment = ident
        if kind == "user":
            if not excluded(exclusions, source, line):
                covers[(source, line, comment)] = value
            continue
        if (kind == "branch" or comment in BRANCH_ARMS) and not excluded(exclusions, source, line):
            branches[(source, line, column, comment)] = value
        for covered in points[("lines",) + ident]:
            if not excluded(exclusions, source, covered):
                lines[(source, covered)] = max(lines[(source, covered)], value)
    return lines, branches, covers


def ranges(numbers):
    spans = []
    for number in sorted(numbers):
        if spans and number == spans[-1][1] + 1:
            spans[-1][1] = number
        else:
            spans.append([number, number])
    return ", ".join(f"{first}" if first == last else f"{first}-{last}" for first, last in spans)


def percent(hit, total):
    return 100.0 * hit / total if total else 0.0


def report(lines, branches, covers, threshold):
    table = collections.defaultdict(lambda: [0, 0, 0, 0])
    files = collections.defaultdict(lambda: [0, 0, 0, 0])
    for (source, _), value in lines.items():
        for row in (table[unit_of(source)], files[source]):
            row[0] += value > 0
            row[1] += 1
    for (source, *_), value in branches.items():
        for row in (table[unit_of(source)], files[source]):
            row[2] += value > 0
            row[3] += 1

    text = []
    text.append(f"{'file':44} {'lines':>16} {'branches':>16}")
    for source in sorted(files):
        hit_lines, all_lines, hit_branches, all_branches = files[source]
        text.append(f"{source:44} {hit_lines:6}/{all_lines:<5} {percent(hit_lines, all_lines):3.0f}%"
                    f" {hit_branches:6}/{all_branches:<5} {percent(hit_branches, all_branches):3.0f}%")
    text.append("")
    text.append("uncovered lines")
    for source in sorted(files):
        missed = [line for (name, line), value in lines.items() if name == source and not value]
        if missed:
            text.append(f"{source}: {ranges(missed)}")
    text.append("")
    text.append("untaken branches (line:arm)")
    for source in sorted(files):
        missed = sorted((line, arm) for (name, line, _, arm), value in branches.items()
                        if name == source and not value)
        if missed:
            text.append(f"{source}: " + " ".join(f"{line}:{arm}" for line, arm in missed))

    summary = []
    summary.append(f"{'unit':10} {'lines':>21} {'branches':>21}")
    totals = [0, 0, 0, 0]
    for unit in sorted(table):
        row = table[unit]
        totals = [total + value for total, value in zip(totals, row)]
        summary.append(f"{unit:10} {row[0]:7}/{row[1]:<6} {percent(row[0], row[1]):5.1f}%"
                       f" {row[2]:7}/{row[3]:<6} {percent(row[2], row[3]):5.1f}%")
    line_total = percent(totals[0], totals[1])
    branch_total = percent(totals[2], totals[3])
    summary.append(f"{'total':10} {totals[0]:7}/{totals[1]:<6} {line_total:5.1f}%"
                   f" {totals[2]:7}/{totals[3]:<6} {branch_total:5.1f}%")
    reached = sum(1 for value in covers.values() if value)
    summary.append(f"cover points reached: {reached} of {len(covers)}")
    for (source, line, name), value in sorted(covers.items()):
        if not value:
            summary.append(f"  never reached: {name} ({source}:{line})")

    problems = []
    if not totals[1] or not totals[3]:
        problems.append("no RTL coverage data")
    if line_total < threshold:
        problems.append(f"line coverage {line_total:.1f}% is below {threshold}%")
    if branch_total < threshold:
        problems.append(f"branch coverage {branch_total:.1f}% is below {threshold}%")
    if reached < len(covers):
        problems.append(f"{len(covers) - reached} cover points never reached")
    return "\n".join(summary), "\n".join(text), problems


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--list", default="dv/tests.list")
    parser.add_argument("--exclusions", default="dv/coverage/exclusions.txt")
    parser.add_argument("--only", help="run the tests whose name matches this regular expression")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 1)
    parser.add_argument("--timeout", type=int, default=3600, help="seconds per test run")
    parser.add_argument("--build-timeout", type=int, default=3600)
    parser.add_argument("--threshold", type=float, default=90.0)
    parser.add_argument("--report-only", action="store_true",
                        help="merge the data of the last run again without building or running")
    args = parser.parse_args()
    os.chdir(ROOT)
    for tool in ("verilator", "verilator_coverage"):
        if shutil.which(tool) is None:
            print(f"coverage FAILED: {tool} is not installed")
            return 1

    exclusions, problems = read_exclusions(args.exclusions)
    tests = run_tests.read_tests(args.list)
    if args.only:
        tests = [test for test in tests if re.search(args.only, test["name"])]
    data_root = os.path.join(BUILD_ROOT, "data")
    failed_tests = []

    if not args.report_only:
        shutil.rmtree(data_root, ignore_errors=True)
        os.makedirs(data_root)
        build_problems = {}
        build_dirs = {}

        def build(test, jobs):
            key = run_tests.build_key(test)
            build_dir = os.path.join(BUILD_ROOT, "build", key)
            os.makedirs(build_dir, exist_ok=True)
            command = simulators.build_command("verilator", test["top"], test["filelist"],
                                               build_dir, jobs)
            command[1:1] = COVERAGE_FLAGS + [CONFIG]
            log_path = os.path.join(BUILD_ROOT, f"build-{key}.log")
            status, problem = run_tests.run(command, log_path, args.build_timeout)
            if status != 0:
                return key, build_dir, problem or f"build failed, see {log_path}"
            return key, build_dir, ""

        def check(test):
            data = os.path.join(data_root, f"{test['name']}.dat")
            command = simulators.run_command("verilator", test["top"], test["filelist"],
                                             build_dirs[run_tests.build_key(test)], test["seed"],
                                             test["plusargs"])
            # $error must not stop the run, or a failing test would write no data; the log
            # check below still fails it
            command += [f"+verilator+coverage+file+{data}", "+verilator+error+limit+1000000"]
            log_path = os.path.join(BUILD_ROOT, f"{test['name']}.log")
            status, problem = run_tests.run(command, log_path, args.timeout)
            with open(log_path, errors="replace") as handle:
                text = handle.read()
            if not problem and (status != 0 or simulators.FAILURE_PATTERNS["verilator"].search(text)
                                or not run_tests.PASS_LINE.search(text)):
                problem = "test failed"
            if not os.path.exists(data):
                problem = (problem + ", " if problem else "") + "no coverage data"
            return test, problem

        keys = collections.Counter(run_tests.build_key(test) for test in tests)
        first_test = {run_tests.build_key(test): test for test in reversed(tests)}
        with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
            for future in concurrent.futures.as_completed(
                    [pool.submit(build, first_test[key], args.jobs if rank == 0 else 1)
                     for rank, (key, _) in enumerate(keys.most_common())]):
                key, build_dir, problem = future.result()
                build_dirs[key] = build_dir
                if problem:
                    build_problems[key] = problem
                    print(f"build {key}: {problem}", flush=True)
            runnable = [test for test in tests if run_tests.build_key(test) not in build_problems]
            for test in tests:
                if run_tests.build_key(test) in build_problems:
                    problems.append(f"{test['name']} not run, its testbench did not build")
            for future in concurrent.futures.as_completed(
                    [pool.submit(check, test) for test in runnable]):
                test, problem = future.result()
                print(f"{'ran' if not problem else 'FAILED':6} {test['name']}"
                      f"{' (' + problem + ')' if problem else ''}", flush=True)
                if problem:
                    failed_tests.append(f"{test['name']}: {problem}")

    data_files = sorted(os.path.join(data_root, name) for name in os.listdir(data_root)
                        if name.endswith(".dat")) if os.path.isdir(data_root) else []
    if not data_files:
        print("coverage FAILED: no coverage data was written")
        return 1
    merged = os.path.join(BUILD_ROOT, "merged.dat")
    annotated = os.path.join(BUILD_ROOT, "annotated")
    shutil.rmtree(annotated, ignore_errors=True)
    status, problem = run_tests.run(
        ["verilator_coverage", "--write", merged, "--write-info",
         os.path.join(BUILD_ROOT, "coverage.info"), "--annotate", annotated] + data_files,
        os.path.join(BUILD_ROOT, "merge.log"), args.build_timeout)
    if status != 0:
        print(f"coverage FAILED: merging failed ({problem or 'see ' + BUILD_ROOT + '/merge.log'})")
        return 1

    lines, branches, covers = summarize(read_points(merged), exclusions)
    for exclusion in exclusions:
        if not exclusion["used"] and not args.only:
            problems.append(f"{exclusion['where']}: exclusion matches no coverage point")
    summary, detail, figures = report(lines, branches, covers, args.threshold)
    with open(os.path.join(BUILD_ROOT, "report.txt"), "w") as handle:
        handle.write(summary + "\n\n" + detail + "\n")
    print(summary)
    print(f"{len(data_files)} data files merged; per file figures and uncovered lines are in "
          f"{BUILD_ROOT}/report.txt, annotated sources in {annotated}")
    if failed_tests:
        print(f"{len(failed_tests)} tests failed; the coverage they reached is counted:")
        for line in failed_tests:
            print(f"  {line}")
    problems += figures
    for problem in problems:
        print(f"coverage FAILED: {problem}")
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())
