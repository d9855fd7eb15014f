#!/usr/bin/env python3
"""Plant each selected row of dv/mutants/mutants.tsv in a copy of rtl/ and dv/ and run its test."""

import argparse
import os
import re
import shutil
import signal
import subprocess
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
sys.path.insert(0, os.path.join(ROOT, "tools"))
sys.path.insert(0, os.path.join(ROOT, "dv", "mutants"))
sys.path.insert(0, os.path.join(ROOT, "dv"))
import simulators  # noqa: E402
from draw import read_table  # noqa: E402
from job_slots import JobSlots  # noqa: E402

BUILD = os.path.join(ROOT, "build", "mutants")
RESULTS = os.path.join(ROOT, "dv", "mutants", "results.tsv")
WAIVERS = os.path.join(ROOT, "dv", "mutants", "waivers.list")
NEAR = 60


def read_list(path):
    with open(path) if os.path.exists(path) else open(os.devnull) as handle:
        return [line.split("#", 1)[0].split() for line in handle if line.split("#", 1)[0].strip()]


def known_issues():
    names = set()
    for words in read_list(os.path.join(ROOT, "known_issues.list")):
        if words[0] == "test" and len(words) > 1:
            names.add(words[1])
    return names


def known_survivors():
    """Rows listed as known issues: a survivor among them is reported, not failed."""
    rows = {}
    for words in read_list(os.path.join(ROOT, "known_issues.list")):
        if words[0] == "mutant" and len(words) > 2:
            rows[words[1]] = " ".join(words[2:])
    return rows


def unit_tests(unit):
    """Tests of the unit's own list, then the unit's tests under dv/mutants/tests, less known issues."""
    tests = []
    known = known_issues()
    for path in (f"dv/unit/{unit}/tests.list", "dv/mutants/tests/tests.list"):
        for words in read_list(os.path.join(ROOT, path)):
            if len(words) < 3 or words[0] in known:
                continue
            if path.startswith("dv/unit") or words[0].startswith(unit + "_"):
                seed = next((int(word[6:]) for word in words[3:] if word.startswith("+seed=")), 1)
                tests.append({"name": words[0], "top": words[1], "filelist": words[2],
                              "plusargs": words[3:], "seed": seed})
    return tests


def plant(row, copy):
    """Replace the row's old line in the copy; returns a problem or ''."""
    path = os.path.join(copy, row["file"])
    with open(path) as handle:
        lines = handle.read().split("\n")
    hits = [index for index, text in enumerate(lines) if text.strip() == row["old"]]
    if len(hits) > 1:
        hits = [index for index in hits if abs(index + 1 - int(row["line"])) <= NEAR]
    if len(hits) != 1:
        return f"old text found {len(hits)} times"
    text = lines[hits[0]]
    lines[hits[0]] = text[:len(text) - len(text.lstrip())] + row["new"]
    with open(path, "w") as handle:
        handle.write("\n".join(lines))
    return ""


def execute(command, cwd, log, timeout):
    """Exit status of a command, or None after the wall-clock limit."""
    with open(log, "w") as handle:
        process = subprocess.Popen(command, cwd=cwd, stdout=handle, stderr=subprocess.STDOUT,
                                   stdin=subprocess.DEVNULL, start_new_session=True)
        try:
            return process.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            return None


def compiles(test, copy, args):
    """Lint of a failed run's testbench, so that a compile error is not taken for a kill."""
    command = ["verilator", "--lint-only", "--timing", "-Wno-fatal", "--top-module", test["top"],
               "-f", test["filelist"]]
    return execute(command, copy, os.path.join(copy, test["name"] + ".lint.log"), args.timeout) == 0


def run_test(test, copy, args):
    """Status of one test on the planted copy: killed, survived, no-build or timeout."""
    obj = "obj-" + re.sub(r"\W", "_", f"{test['top']}-{test['filelist']}")
    if simulators.needs_build(args.sim) and not os.path.isdir(os.path.join(copy, obj)):
        command = simulators.build_command(args.sim, test["top"], test["filelist"], obj, args.build_jobs)
        status = execute(command, copy, os.path.join(copy, obj + ".log"), args.timeout)
        if status != 0:
            shutil.rmtree(os.path.join(copy, obj), ignore_errors=True)
            return ("no-build" if status is not None else "timeout"), f"see {obj}.log"
    command = simulators.run_command(args.sim, test["top"], test["filelist"], obj, test["seed"],
                                     test["plusargs"])
    log = os.path.join(copy, test["name"] + ".log")
    status = execute(command, copy, log, args.timeout)
    if status is None:
        return "timeout", f"past {args.timeout} s"
    with open(log, errors="replace") as handle:
        text = handle.read()
    failure = simulators.FAILURE_PATTERNS[args.sim].search(text)
    if status != 0 or failure or not re.search(r"^TEST PASSED\s*$", text, re.M):
        if not simulators.needs_build(args.sim) and not compiles(test, copy, args):
            return "no-build", f"see {test['name']}.lint.log"
        return "killed", failure.group(0) if failure else f"exit status {status}"
    return "survived", "test passed"


def run_one(row, args):
    """Drawn test first; a survivor then meets the unit's other tests. Returns (status, test, note)."""
    copy = os.path.join(BUILD, row["id"])
    shutil.rmtree(copy, ignore_errors=True)
    for folder in ("rtl", "dv"):
        shutil.copytree(os.path.join(ROOT, folder), os.path.join(copy, folder))
    tests = unit_tests(row["unit"])
    drawn = [test for test in tests if test["name"] == row["test"]]
    if not drawn:
        return "error", row["test"], "test is not listed"
    problem = plant(row, copy)
    if problem:
        return "error", row["test"], problem
    status, note = run_test(drawn[0], copy, args)
    if status != "survived":
        return status, row["test"], note
    for test in tests:
        if test["name"] != row["test"]:
            other, detail = run_test(test, copy, args)
            if other == "killed":
                return "killed", test["name"], f"{row['test']} passed, {detail}"
    return "survived", row["test"], "every test of the unit passed"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--enabled", action="store_true", help="rows of the units in enabled.list")
    parser.add_argument("--unit", action="append", default=[])
    parser.add_argument("--id", action="append", default=[])
    parser.add_argument("--sim", choices=sorted(simulators.EXECUTABLES),
                        default=next(name for name in simulators.EXECUTABLES if not simulators.needs_build(name)),
                        help="the default compiles in the run; the other builds each testbench first")
    parser.add_argument("--jobs", type=int, default=max(1, (os.cpu_count() or 2) // 2))
    parser.add_argument("--build-jobs", type=int, default=2)
    parser.add_argument("--timeout", type=int, default=1200, help="wall-clock seconds per step")
    args = parser.parse_args()

    rows = read_table(os.path.join(ROOT, "dv", "mutants", "mutants.tsv"))
    enabled = {words[0] for words in read_list(os.path.join(ROOT, "dv", "mutants", "enabled.list"))}
    units = set(args.unit) | (enabled if args.enabled else set())
    rows = [row for row in rows if row["unit"] in units or row["id"] in args.id]
    # a row that survived its last run meets every test of its unit, which
    # takes longest, so it starts first
    last = {row["id"]: row["status"] for row in read_table(RESULTS)}
    rows.sort(key=lambda row: last.get(row["id"]) != "survived")
    waivers = {words[0]: " ".join(words[1:]) for words in read_list(WAIVERS)}
    if len(waivers) > 2 or not all(waivers.values()):
        sys.exit("mutants: at most two waivers, each with a reason")
    os.makedirs(BUILD, exist_ok=True)

    known = known_survivors()
    results = {}
    counts = {"passed": 0, "failed": 0, "listed": 0}

    def report(row, outcome):
        status, test, detail = outcome
        shown = "waived" if status == "survived" and row["id"] in waivers else status
        if status == "survived" and row["id"] in known:
            shown = "known"
        if shown in ("killed", "waived"):
            counts["passed"] += 1
        elif shown == "known":
            counts["listed"] += 1
        else:
            counts["failed"] += 1
        note = waivers.get(row["id"], known.get(row["id"], detail))
        print(f"{shown.upper():9} {row['id']:>3} {row['unit']:8} {test:22} {row['file']}:{row['line']} "
              f"{row['operator']} ({note})", flush=True)
        results[row["id"]] = {"id": row["id"], "status": status, "test": test}

    JobSlots(args.jobs).map(lambda row: run_one(row, args), rows, done=report)

    passed, failed, listed = counts["passed"], counts["failed"], counts["listed"]
    current = {row["id"] for row in read_table(os.path.join(ROOT, "dv", "mutants", "mutants.tsv"))}
    results = {key: row for key, row in {**{row["id"]: row for row in read_table(RESULTS)},
                                          **results}.items() if key in current}
    with open(RESULTS, "w") as handle:
        handle.write("id\tstatus\ttest\n")
        for key in sorted(results, key=int):
            handle.write("\t".join(results[key][column] for column in ("id", "status", "test")) + "\n")
    if not rows:
        print("mutants: no row selected")
        failed += 1
    print(f"known survivors: {listed}")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
