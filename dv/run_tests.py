#!/usr/bin/env python3
"""Run the tests of dv/tests.list in the simulators defined under tools/."""

import argparse
import collections
import concurrent.futures
import hashlib
import os
import re
import shutil
import signal
import subprocess
import sys
import time

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
sys.path.insert(0, os.path.join(ROOT, "tools"))
import simulators  # noqa: E402

PASS_LINE = re.compile(r"^TEST PASSED\s*$", re.MULTILINE)
BUILD_ROOT = os.path.join("build", "test")
# Verilator builds carry line, branch and user coverage, so that one build and
# one run of each test serve both make test and make coverage
COVERAGE_OPTIONS = ["--coverage-line", "--coverage-user",
                    os.path.join("dv", "coverage", "coverage.vlt")]
COVERAGE_ROOT = os.path.join(BUILD_ROOT, "verilator", "coverage")


def coverage_file(test):
    return os.path.join(COVERAGE_ROOT, f"{test['name']}.dat")


def read_tests(path, tests=None):
    tests = [] if tests is None else tests
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            words = line.split("#", 1)[0].split()
            if not words:
                continue
            if words[0] == "include" and len(words) == 2:
                read_tests(words[1], tests)
                continue
            if len(words) < 3 or any(not word.startswith("+") for word in words[3:]):
                sys.exit(f"{path}:{number}: expected 'name tb_top filelist [+plusargs...]'")
            name, top, filelist = words[:3]
            if any(test["name"] == name for test in tests):
                sys.exit(f"{path}:{number}: test {name} is listed twice")
            plusargs = words[3:]
            seed = 1
            for word in plusargs:
                if word.startswith("+seed="):
                    seed = int(word.split("=", 1)[1])
            tests.append({"name": name, "top": top, "filelist": filelist,
                          "plusargs": plusargs, "seed": seed})
    return tests


def read_known(path):
    known = {}
    if os.path.exists(path):
        with open(path) as handle:
            for line in handle:
                line = line.split("#", 1)[0].strip()
                kind, _, rest = line.partition(" ")
                if kind == "test":
                    name, _, reason = rest.strip().partition(" ")
                    if not reason.strip():
                        sys.exit(f"{path}: known issue {name} has no reason")
                    known[name] = reason.strip()
                elif line and kind not in ("target", "feature", "weakness", "mutant"):
                    sys.exit(f"{path}: unknown entry '{line}'")
    return known


def run(command, log_path, timeout):
    """Run a command into a log; returns (exit status or None on time-out, text)."""
    with open(log_path, "w") as log:
        log.write("$ " + " ".join(command) + "\n")
        log.flush()
        try:
            process = subprocess.Popen(command, cwd=ROOT, stdout=log, stderr=subprocess.STDOUT,
                                       stdin=subprocess.DEVNULL, start_new_session=True)
        except OSError as error:
            log.write(f"cannot start: {error}\n")
            return -1, f"cannot start {command[0]}"
        try:
            status = process.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            log.write(f"\nkilled after {timeout} s\n")
            return None, f"timed out after {timeout} s"
    return status, ""


def build_key(test):
    digest = hashlib.sha1(test["filelist"].encode()).hexdigest()[:8]
    return f"{test['top']}-{digest}"


def build(simulator, test, jobs, timeout):
    key = build_key(test)
    build_dir = os.path.join(BUILD_ROOT, simulator, "build", key)
    os.makedirs(build_dir, exist_ok=True)
    options = COVERAGE_OPTIONS if simulator == "verilator" else []
    commands = simulators.build_commands(simulator, test["top"], test["filelist"], build_dir, jobs,
                                         options)
    for step, command in enumerate(commands):
        log_path = os.path.join(BUILD_ROOT, simulator, f"build-{key}-{step}.log")
        status, problem = run(command, log_path, timeout)
        if status != 0:
            return build_dir, problem or f"build failed, see {log_path}"
    return build_dir, ""


def check(simulator, test, build_dir, timeout):
    log_path = os.path.join(BUILD_ROOT, simulator, f"{test['name']}.log")
    command = simulators.run_command(simulator, test["top"], test["filelist"], build_dir,
                                     test["seed"], test["plusargs"])
    if simulator == "verilator":
        # $error must not stop the run, or a failing test would write no
        # coverage data; the log check below still fails it
        data = coverage_file(test)
        if os.path.exists(data):
            os.remove(data)
        command += [f"+verilator+coverage+file+{data}", "+verilator+error+limit+1000000"]
    start = time.time()
    status, problem = run(command, log_path, timeout)
    elapsed = time.time() - start
    if not problem:
        with open(log_path, errors="replace") as handle:
            text = handle.read()
        failure = simulators.FAILURE_PATTERNS[simulator].search(text)
        if status != 0:
            problem = f"exit status {status}"
        elif failure:
            problem = f"failure message: {failure.group(0)}"
        elif not PASS_LINE.search(text):
            problem = "no TEST PASSED line"
    return problem, elapsed, log_path


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--list", default="dv/tests.list")
    parser.add_argument("--known", default="known_issues.list")
    parser.add_argument("--only", help="run the tests whose name matches this regular expression")
    parser.add_argument("--sim", default="both", choices=sorted(simulators.EXECUTABLES) + ["both"])
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 1)
    parser.add_argument("--timeout", type=int, default=900, help="seconds per test run")
    parser.add_argument("--build-timeout", type=int, default=1800)
    args = parser.parse_args()
    os.chdir(ROOT)
    os.makedirs(BUILD_ROOT, exist_ok=True)
    summary_path = os.path.join(BUILD_ROOT, "summary.txt")
    if os.path.exists(summary_path):
        os.remove(summary_path)

    tests = read_tests(args.list)
    known = read_known(args.known)
    if args.only:
        tests = [test for test in tests if re.search(args.only, test["name"])]
    for name in known:
        if not any(test["name"] == name for test in read_tests(args.list)):
            print(f"note: known issue {name} is not in {args.list}")
    chosen = sorted(simulators.EXECUTABLES) if args.sim == "both" else [args.sim]

    results = []

    def record(name, simulator, problem, elapsed=0.0, log=""):
        results.append((name, simulator, problem))
        if not problem:
            state = "FIXED" if name in known else "PASS"
            note = ", remove it from the known issues" if name in known else ""
            print(f"{state:6} {name} [{simulator}] {elapsed:.1f} s{note}", flush=True)
        else:
            state = "KNOWN" if name in known else "FAIL"
            where = f" ({log})" if log else ""
            print(f"{state:6} {name} [{simulator}] {problem}{where}", flush=True)

    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        runs = {}
        builds = {}
        # builds go first so that they overlap the runs of the other simulator
        for simulator in sorted(chosen, key=lambda name: not simulators.needs_build(name)):
            os.makedirs(os.path.join(BUILD_ROOT, simulator), exist_ok=True)
            if simulator == "verilator":
                os.makedirs(COVERAGE_ROOT, exist_ok=True)
            tests_here = tests
            if shutil.which(simulators.EXECUTABLES[simulator]) is None:
                for test in tests_here:
                    record(test["name"], simulator, "simulator not installed")
                continue
            if not simulators.needs_build(simulator):
                for test in tests_here:
                    runs[pool.submit(check, simulator, test, "", args.timeout)] = (test, simulator)
                continue
            # the testbench with the most tests is the largest build and starts
            # first with every job, the others compile one file at a time
            counts = collections.Counter(build_key(test) for test in tests_here)
            for rank, (key, _) in enumerate(counts.most_common()):
                first = next(test for test in tests_here if build_key(test) == key)
                build_jobs = args.jobs if rank == 0 else 1
                future = pool.submit(build, simulator, first, build_jobs, args.build_timeout)
                builds[future] = (simulator, key)

        for future in concurrent.futures.as_completed(list(builds)):
            simulator, key = builds[future]
            build_dir, problem = future.result()
            for test in tests:
                if build_key(test) != key:
                    continue
                if problem:
                    record(test["name"], simulator, problem)
                else:
                    runs[pool.submit(check, simulator, test, build_dir, args.timeout)] = \
                        (test, simulator)

        for future in concurrent.futures.as_completed(list(runs)):
            test, simulator = runs[future]
            problem, elapsed, log = future.result()
            record(test["name"], simulator, problem, elapsed, log)

    passed = sum(1 for _, _, problem in results if not problem)
    known_failures = sum(1 for name, _, problem in results if problem and name in known)
    failed = len(results) - passed - known_failures
    if not results:
        print("no test was run")
        failed = 1
    summary = f"known failures: {known_failures}\n{passed} passed, {failed} failed\n"
    print(summary, end="")
    with open(os.path.join(BUILD_ROOT, "summary.txt"), "w") as handle:
        handle.write(summary)
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
