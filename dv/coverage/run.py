#!/usr/bin/env python3
"""Line, branch and cover-point coverage of the RTL and the testbench's cover
groups, merged from the data that every Verilator test run of dv/run_tests.py
writes. Tests without data from the current build are run first."""

import argparse
import collections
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


def read_points(path, problems):
    """Sum every coverage point of the merged data over instances; cover group
    bins of the testbench are returned apart, by group, point and bin."""
    points = collections.defaultdict(int)
    bins = collections.defaultdict(int)
    with open(path, errors="replace") as handle:
        for number, line in enumerate(handle, 1):
            if line.startswith("#") or not line.strip():
                continue
            if not line.startswith("C '") or line.count("'") < 2:
                problems.append(f"{path}:{number}: unparsed line")
                continue
            key, _, count = line[3:].rpartition("'")
            if not count.strip().isdigit():
                problems.append(f"{path}:{number}: unparsed count")
                continue
            fields = dict(POINT_FIELD.findall(key))
            source = os.path.normpath(fields.get("f", ""))
            if fields.get("t") == "covergroup":
                bins[(source, fields.get("h", ""), int(fields.get("l", 0)))] += int(count)
                continue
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
    return points, bins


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


def read_unreached(path):
    """Each line: cover point or bin name, reason. A missing file lists none."""
    listed = {}
    problems = []
    if not os.path.exists(path):
        return listed, problems
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            words = line.split("#", 1)[0].split(None, 1)
            if not words:
                continue
            if len(words) < 2 or not words[1].strip():
                problems.append(f"{path}:{number}: {words[0]} is listed without a reason")
                continue
            listed[words[0]] = words[1].strip()
    return listed, problems


def report_bins(bins):
    """Cover group bins one per line, grouped by group and point."""
    text = []
    missed = []
    last = None
    for (source, name, line), value in sorted(bins.items(), key=lambda item: item[0][1]):
        group, _, rest = name.partition(".")
        point, _, bin_name = rest.partition(".")
        if (group, point) != last:
            text.append(f"{group}.{point} ({source}:{line})")
            last = (group, point)
        text.append(f"  {bin_name:40} {value:>10}{'' if value else '  never hit'}")
        if not value:
            missed.append(name)
    hit = len(bins) - len(missed)
    head = [f"cover group bins hit: {hit} of {len(bins)}"] + [f"  never hit: {name}" for name in missed]
    return head, text, missed


def report(lines, branches, covers, threshold, listed):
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
    unlisted = 0
    for (source, line, name), value in sorted(covers.items()):
        if not value:
            reason = listed.get(name)
            unlisted += reason is None
            summary.append(f"  never reached: {name} ({source}:{line})"
                           + (f", listed: {reason}" if reason else ""))

    problems = []
    if not totals[1] or not totals[3]:
        problems.append("no RTL coverage data")
    if line_total < threshold:
        problems.append(f"line coverage {line_total:.1f}% is below {threshold}%")
    if branch_total < threshold:
        problems.append(f"branch coverage {branch_total:.1f}% is below {threshold}%")
    if unlisted:
        problems.append(f"{unlisted} cover points never reached and not listed as unreached")
    return "\n".join(summary), "\n".join(text), problems


def fresh_data(tests):
    """Tests whose coverage file is missing or older than their Verilator build."""
    stale = []
    for test in tests:
        binary = os.path.join(run_tests.BUILD_ROOT, "verilator", "build", run_tests.build_key(test),
                              "simulation")
        data = run_tests.coverage_file(test)
        if (not os.path.exists(binary) or not os.path.exists(data)
                or os.path.getmtime(data) < os.path.getmtime(binary)):
            stale.append(test)
    return stale


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--list", default="dv/tests.list")
    parser.add_argument("--exclusions", default="dv/coverage/exclusions.txt")
    parser.add_argument("--unreached", default="dv/coverage/unreached.txt",
                        help="cover points and bins known to be unreached, each with its reason")
    parser.add_argument("--only", help="report over the tests whose name matches this regular expression")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 1)
    parser.add_argument("--threshold", type=float, default=90.0)
    parser.add_argument("--no-run", action="store_true",
                        help="report over the existing data without running the tests that lack it")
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
    if not tests:
        print("coverage FAILED: no test selected")
        return 1

    # tests without data from the current build run here, in Verilator only;
    # a listed known failure without data is reported and not run again
    known = run_tests.read_known("known_issues.list")
    stale = fresh_data(tests)
    for test in [test for test in stale if test["name"] in known]:
        print(f"coverage: {test['name']} has no data from the current build and is a listed "
              f"known failure ({known[test['name']]})")
        stale.remove(test)
        tests.remove(test)
    if stale and not args.no_run:
        names = "|".join(re.escape(test["name"]) for test in stale)
        print(f"running {len(stale)} tests that have no coverage data from the current build",
              flush=True)
        subprocess.run([sys.executable, os.path.join("dv", "run_tests.py"), "--sim", "verilator",
                        "--list", args.list, "--only", f"^({names})$", "--jobs", str(args.jobs)],
                       cwd=ROOT, check=False)
        stale = fresh_data(tests)
    for test in stale:
        problems.append(f"{test['name']}: no coverage data from the current build")

    data_files = [run_tests.coverage_file(test) for test in tests if test not in stale]
    if not data_files:
        print("coverage FAILED: no coverage data was written")
        return 1
    os.makedirs(BUILD_ROOT, exist_ok=True)
    merged = os.path.join(BUILD_ROOT, "merged.dat")
    annotated = os.path.join(BUILD_ROOT, "annotated")
    shutil.rmtree(annotated, ignore_errors=True)
    if os.path.exists(merged):
        os.remove(merged)
    status, problem = run_tests.run(
        ["verilator_coverage", "--write", merged, "--write-info",
         os.path.join(BUILD_ROOT, "coverage.info"), "--annotate", annotated] + data_files,
        os.path.join(BUILD_ROOT, "merge.log"), 3600)
    if status != 0 or not os.path.exists(merged):
        print(f"coverage FAILED: merging failed ({problem or 'see ' + BUILD_ROOT + '/merge.log'})")
        return 1

    points, bins = read_points(merged, problems)
    lines, branches, covers = summarize(points, exclusions)
    for exclusion in exclusions:
        if not exclusion["used"] and not args.only:
            problems.append(f"{exclusion['where']}: exclusion matches no coverage point")
    listed, listing_problems = read_unreached(args.unreached)
    problems += listing_problems
    summary, detail, figures = report(lines, branches, covers, args.threshold, listed)
    bin_head, bin_text, missed_bins = report_bins(bins)
    unlisted_bins = [name for name in missed_bins if name not in listed]
    if not bins:
        problems.append("no cover group data")
    elif unlisted_bins:
        problems.append(f"{len(unlisted_bins)} cover group bins never hit and not listed as unreached")
    with open(os.path.join(BUILD_ROOT, "report.txt"), "w") as handle:
        handle.write(summary + "\n" + "\n".join(bin_head) + "\n\n" + detail + "\n\ncover group bins\n"
                     + "\n".join(bin_text) + "\n")
    print(summary)
    print("\n".join(bin_head))
    print(f"{len(data_files)} data files merged; per file figures, uncovered lines and every cover "
          f"group bin are in {BUILD_ROOT}/report.txt, annotated sources in {annotated}")
    problems += figures
    for problem in problems:
        print(f"coverage FAILED: {problem}")
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())
