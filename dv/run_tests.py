#!/usr/bin/env python3
"""Run the tests of dv/tests.list in the simulators defined under tools/."""

import argparse
import collections
import hashlib
import heapq
import itertools
import os
import re
import shutil
import signal
import statistics
import subprocess
import sys
import threading
import time

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
sys.path.insert(0, os.path.join(ROOT, "tools"))
sys.path.insert(0, os.path.join(ROOT, "dv"))
import simulators  # noqa: E402
from job_slots import JobSlots  # noqa: E402

PASS_LINE = re.compile(r"^TEST PASSED\s*$", re.MULTILINE)
# a time limit of the test's own in a list line, for one simulator or all
LIMIT_FIELD = re.compile(r"limit(?:\.(\w+))?=(\d+)")
# HAL_TEST_BUILD moves the build and run folders, so that runs from one
# checkout can go side by side
BUILD_ROOT = os.environ.get("HAL_TEST_BUILD", os.path.join("build", "test"))
# Verilator builds carry line, branch and user coverage, so that one build and
# one run of each test serve both make test and make coverage
COVERAGE_OPTIONS = ["--coverage-line", "--coverage-user",
                    os.path.join("dv", "coverage", "coverage.vlt")]
COVERAGE_ROOT = os.path.join(BUILD_ROOT, "verilator", "coverage")
# run times of the last full run, which order the runs longest first
DURATIONS = os.path.join("tools", "durations.txt")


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
            usage = "expected 'name tb_top filelist [+plusargs...] [limit[.simulator]=seconds...]'"
            if len(words) < 3:
                sys.exit(f"{path}:{number}: {usage}")
            name, top, filelist = words[:3]
            if any(test["name"] == name for test in tests):
                sys.exit(f"{path}:{number}: test {name} is listed twice")
            plusargs = []
            limits = {}
            for word in words[3:]:
                if word.startswith("+"):
                    plusargs.append(word)
                    continue
                match = LIMIT_FIELD.fullmatch(word)
                if not match:
                    sys.exit(f"{path}:{number}: {usage}")
                simulator = match.group(1) or "*"
                if simulator != "*" and simulator not in simulators.EXECUTABLES:
                    sys.exit(f"{path}:{number}: unknown simulator {simulator} in {word}")
                if simulator in limits or int(match.group(2)) == 0:
                    sys.exit(f"{path}:{number}: {word} repeats a limit or is zero")
                limits[simulator] = int(match.group(2))
            seed = 1
            for word in plusargs:
                if word.startswith("+seed="):
                    seed = int(word.split("=", 1)[1])
            tests.append({"name": name, "top": top, "filelist": filelist,
                          "plusargs": plusargs, "seed": seed, "limits": limits})
    return tests


def time_limit(test, simulator, default):
    """Seconds a run may take: the test's own limit for the simulator, then
    its own limit for every simulator, then the runner's."""
    limits = test["limits"]
    return limits.get(simulator, limits.get("*", default))


def own_limit(test, simulator):
    """A test's own limit in CPU seconds for the simulator, or None."""
    limits = test["limits"]
    return limits.get(simulator, limits.get("*"))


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


def group_cpu(group):
    """CPU seconds used so far by the processes of a process group and by their
    children that have ended, or None where /proc cannot tell."""
    total = 0
    found = False
    try:
        entries = os.listdir("/proc")
    except OSError:
        return None
    for entry in entries:
        if not entry.isdigit():
            continue
        try:
            with open(f"/proc/{entry}/stat") as handle:
                text = handle.read()
        except OSError:
            continue
        fields = text[text.rfind(")") + 2:].split()
        if len(fields) > 14 and int(fields[2]) == group:
            found = True
            total += sum(int(value) for value in fields[11:15])
    return total / os.sysconf("SC_CLK_TCK") if found else None


def run(command, log_path, timeout, usage=None, cpu_limit=None):
    """Run a command into a log; returns (exit status or None on time-out, text).
    The wall and CPU seconds of the command and its children go into usage.
    With cpu_limit, the run is also stopped once its processes have used that
    many CPU seconds."""
    start = time.time()
    with open(log_path, "w") as log:
        log.write("$ " + " ".join(command) + "\n")
        log.flush()
        try:
            process = subprocess.Popen(command, cwd=ROOT, stdout=log, stderr=subprocess.STDOUT,
                                       stdin=subprocess.DEVNULL, start_new_session=True)
        except OSError as error:
            log.write(f"cannot start: {error}\n")
            return -1, f"cannot start {command[0]}"
        deadline = start + timeout
        timed_out = ""
        next_sample = start
        while True:
            pid, wait_status, resources = os.wait4(process.pid, os.WNOHANG)
            if pid:
                break
            now = time.time()
            if cpu_limit and now >= next_sample:
                next_sample = now + 1.0
                used = group_cpu(process.pid)
                if used is not None and used > cpu_limit:
                    timed_out = f"stopped after {used:.0f} CPU s, over its limit of {cpu_limit} CPU s"
            if now > deadline:
                timed_out = f"timed out after {timeout} s"
            if timed_out:
                os.killpg(process.pid, signal.SIGKILL)
                pid, wait_status, resources = os.wait4(process.pid, 0)
                break
            time.sleep(0.2)
        # the process was reaped here, so Popen must not wait for it again
        process.returncode = os.waitstatus_to_exitcode(wait_status)
        if usage is not None:
            usage["wall"] = time.time() - start
            usage["cpu"] = resources.ru_utime + resources.ru_stime
        if timed_out:
            log.write(f"\nkilled: {timed_out}\n")
            return None, timed_out
    return process.returncode, ""


def build_key(test):
    digest = hashlib.sha1(test["filelist"].encode()).hexdigest()[:8]
    return f"{test['top']}-{digest}"


def build(simulator, test, jobs, timeout, optimize=True):
    """Returns (build folder, problem, wall seconds, CPU seconds)."""
    key = build_key(test)
    build_dir = os.path.join(BUILD_ROOT, simulator, "build", key)
    os.makedirs(build_dir, exist_ok=True)
    options = COVERAGE_OPTIONS if simulator == "verilator" else []
    commands = simulators.build_commands(simulator, test["top"], test["filelist"], build_dir, jobs,
                                         options, optimize)
    wall = cpu = 0.0
    for step, command in enumerate(commands):
        log_path = os.path.join(BUILD_ROOT, simulator, f"build-{key}-{step}.log")
        usage = {}
        status, problem = run(command, log_path, timeout, usage)
        wall += usage.get("wall", 0.0)
        cpu += usage.get("cpu", 0.0)
        if status != 0:
            return build_dir, problem or f"build failed, see {log_path}", wall, cpu
    return build_dir, "", wall, cpu


def check(simulator, test, build_dir, timeout, cpu_limit=None):
    """Returns (problem, wall seconds, CPU seconds, log)."""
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
    usage = {}
    status, problem = run(command, log_path, timeout, usage, cpu_limit)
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
    return problem, usage.get("wall", 0.0), usage.get("cpu", 0.0), log_path


def read_durations(path):
    """Seconds of each (simulator, test) run, as the last full run measured them."""
    durations = {}
    if os.path.exists(path):
        with open(path) as handle:
            for number, line in enumerate(handle, 1):
                words = line.split("#", 1)[0].split()
                if not words:
                    continue
                if len(words) != 3:
                    sys.exit(f"{path}:{number}: expected 'simulator test seconds'")
                durations[(words[0], words[1])] = float(words[2])
    return durations


def write_durations(path, times):
    with open(path, "w") as handle:
        handle.write("# wall seconds of test runs and builds by simulator, generated by\n"
                     "# dv/run_tests.py --save-durations; the runner starts the longest first\n")
        for (simulator, name), seconds in sorted(times.items()):
            handle.write(f"{simulator:9} {name:40} {seconds:8.1f}\n")


class Pool:
    """Worker threads that always take the ready job of highest priority. A job
    may submit further jobs when it ends, for example the runs of a build.
    Each job holds a job slot, which under make -j is shared with the other
    steps of the make call."""

    def __init__(self, workers):
        self.workers = max(1, workers)
        self.slots = JobSlots(self.workers)
        self.ready = []
        self.open = 0
        self.order = itertools.count()
        self.condition = threading.Condition()

    def submit(self, priority, function, *arguments):
        with self.condition:
            heapq.heappush(self.ready, (-priority, next(self.order), function, arguments))
            self.open += 1
            self.condition.notify()

    def work(self):
        while True:
            with self.condition:
                while not self.ready and self.open:
                    self.condition.wait()
                if not self.ready:
                    return
            # the job is chosen once the slot is held, because a job of
            # higher priority may have come up while waiting for it
            token = self.slots.take()
            try:
                with self.condition:
                    if not self.ready:
                        continue
                    _, _, function, arguments = heapq.heappop(self.ready)
                try:
                    function(*arguments)
                finally:
                    with self.condition:
                        self.open -= 1
                        self.condition.notify_all()
            finally:
                self.slots.give(token)

    def wait(self):
        threads = [threading.Thread(target=self.work) for _ in range(self.workers)]
        for thread in threads:
            thread.start()
        for thread in threads:
            thread.join()


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--list", default="dv/tests.list")
    parser.add_argument("--known", default="known_issues.list")
    parser.add_argument("--only", help="run the tests whose name matches this regular expression")
    parser.add_argument("--sim", default="both", choices=sorted(simulators.EXECUTABLES) + ["both"])
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 1)
    parser.add_argument("--timeout", type=int, default=900, help="seconds per test run")
    parser.add_argument("--build-timeout", type=int, default=1800)
    parser.add_argument("--save-durations", action="store_true",
                        help=f"write the run times of this run to {DURATIONS}")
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

    # a test without a recorded time in a simulator is taken to last as long
    # as the longest recorded run of the same test under another seed, or as
    # its run in the other simulator scaled by the median ratio of the two
    # simulators over the tests of its testbench, or else as the median run of
    # its testbench
    durations = read_durations(DURATIONS)
    by_bench = collections.defaultdict(list)
    by_test = collections.defaultdict(list)
    ratios = collections.defaultdict(list)
    by_name = {test["name"]: test for test in read_tests(args.list)}

    def unseeded(test):
        plusargs = tuple(word for word in test["plusargs"] if not word.startswith("+seed="))
        return test["top"], test["filelist"], plusargs

    for (simulator, name), seconds in durations.items():
        if name in by_name:
            by_bench[(simulator, by_name[name]["top"])].append(seconds)
            by_test[(simulator, unseeded(by_name[name]))].append(seconds)
            for other in simulators.EXECUTABLES:
                if other != simulator and durations.get((other, name), 0.0) > 0.0:
                    ratios[(simulator, other, by_name[name]["top"])].append(
                        seconds / durations[(other, name)])

    def estimate(simulator, test):
        if (simulator, test["name"]) in durations:
            return durations[(simulator, test["name"])]
        if (simulator, unseeded(test)) in by_test:
            return max(by_test[(simulator, unseeded(test))])
        for other in simulators.EXECUTABLES:
            if (other, test["name"]) in durations:
                scale = ratios.get((simulator, other, test["top"]))
                return durations[(other, test["name"])] * (statistics.median(scale) if scale else 1.0)
        known_times = by_bench.get((simulator, test["top"]))
        return statistics.median(known_times) if known_times else 0.0

    # a run with a limit of its own above the runner's is expected to be long,
    # so it ranks by that limit and starts ahead of the runs that the recorded
    # times know, even where it was stopped at the runner's limit last time
    def priority(simulator, test):
        limit = time_limit(test, simulator, args.timeout)
        seconds = estimate(simulator, test)
        return max(seconds, limit) if limit > args.timeout else seconds

    results = []
    times = []
    lock = threading.Lock()
    started = time.time()
    pool = Pool(args.jobs)

    def record(name, simulator, problem, wall=0.0, cpu=0.0, log=""):
        with lock:
            results.append((name, simulator, problem))
            times.append((simulator, name, wall, cpu, "pass" if not problem else
                          ("known" if name in known else "fail")))
            if not problem:
                state = "FIXED" if name in known else "PASS"
                note = ", remove it from the known issues" if name in known else ""
                print(f"{state:6} {name} [{simulator}] {wall:.1f} s{note}", flush=True)
            else:
                state = "KNOWN" if name in known else "FAIL"
                where = f" ({log})" if log else ""
                print(f"{state:6} {name} [{simulator}] {problem}{where}", flush=True)

    def run_one(simulator, test, build_dir):
        try:
            # a limit of the test's own counts CPU seconds, so that a loaded
            # machine does not stop the run early; the wall clock gets three
            # times as much, for a run that hangs without using the CPU
            limit = own_limit(test, simulator)
            if limit:
                problem, wall, cpu, log = check(simulator, test, build_dir, 3 * limit, limit)
            else:
                problem, wall, cpu, log = check(simulator, test, build_dir, args.timeout)
        except Exception as error:  # a runner fault fails the test, never passes it
            problem, wall, cpu, log = f"runner error: {error!r}", 0.0, 0.0, ""
        record(test["name"], simulator, problem, wall, cpu, log)

    def build_one(simulator, key, first, build_jobs, optimize):
        try:
            build_dir, problem, wall, cpu = build(simulator, first, build_jobs, args.build_timeout,
                                                  optimize)
        except Exception as error:
            build_dir, problem, wall, cpu = "", f"runner error: {error!r}", 0.0, 0.0
        with lock:
            times.append((simulator, f"build-{key}", wall, cpu, "fail" if problem else "pass"))
        for test in tests:
            if build_key(test) != key:
                continue
            if problem:
                record(test["name"], simulator, problem)
            else:
                pool.submit(priority(simulator, test), run_one, simulator, test, build_dir)

    # the largest build goes first with every job, and the runs of the
    # simulator that compiles as it runs fill the other workers meanwhile
    for simulator in chosen:
        os.makedirs(os.path.join(BUILD_ROOT, simulator), exist_ok=True)
        if simulator == "verilator":
            os.makedirs(COVERAGE_ROOT, exist_ok=True)
        if shutil.which(simulators.EXECUTABLES[simulator]) is None:
            for test in tests:
                record(test["name"], simulator, "simulator not installed")
            continue
        if not simulators.needs_build(simulator):
            # a simulator that compiles in the run keeps its compiled
            # testbenches here, for the later runs of the same testbench
            cache = os.path.join(BUILD_ROOT, simulator, "cache")
            for test in tests:
                pool.submit(priority(simulator, test), run_one, simulator, test, cache)
            continue
        # a smaller build ranks with the runs by the time of the runs it holds
        # back, so that it does not keep the workers from long runs
        counts = collections.Counter(build_key(test) for test in tests)
        for rank, (key, count) in enumerate(counts.most_common()):
            first = next(test for test in tests if build_key(test) == key)
            build_jobs = args.jobs if rank == 0 else 1
            held = sum(priority(simulator, test) for test in tests if build_key(test) == key)
            held += durations.get((simulator, f"build-{key}"), 0.0)
            # every test of the list counts, so that a run of a few tests
            # compiles the testbench as the full run does
            recorded = {other: sum(durations.get((other, name), 0.0)
                                   for name, test in by_name.items() if build_key(test) == key)
                        for other in simulators.EXECUTABLES}
            pool.submit(float("inf") if rank == 0 else held, build_one, simulator, key, first,
                        build_jobs, simulators.optimize_build(recorded))
    pool.wait()

    passed = sum(1 for _, _, problem in results if not problem)
    known_failures = sum(1 for name, _, problem in results if problem and name in known)
    failed = len(results) - passed - known_failures
    if not results:
        print("no test was run")
        failed = 1
    wall = time.time() - started
    cpu = sum(row[3] for row in times)
    per_stage = collections.defaultdict(lambda: [0, 0.0, 0.0])
    for simulator, name, row_wall, row_cpu, _ in times:
        stage = per_stage[(simulator, "builds" if name.startswith("build-") else "runs")]
        stage[0] += 1
        stage[1] += row_wall
        stage[2] += row_cpu
    with open(os.path.join(BUILD_ROOT, "times.txt"), "w") as handle:
        handle.write(f"wall {wall:.0f} s, CPU {cpu:.0f} s over {args.jobs} jobs\n")
        for (simulator, kind), (count, row_wall, row_cpu) in sorted(per_stage.items()):
            handle.write(f"{simulator} {kind}: {count}, wall {row_wall:.0f} s, CPU {row_cpu:.0f} s\n")
        handle.write(f"\n{'simulator':9} {'run':40} {'wall s':>8} {'CPU s':>8} result\n")
        for simulator, name, row_wall, row_cpu, state in sorted(times, key=lambda row: -row[2]):
            handle.write(f"{simulator:9} {name:40} {row_wall:8.1f} {row_cpu:8.1f} {state}\n")
    measured = {(simulator, name): row_wall for simulator, name, row_wall, _, _ in times
                if row_wall > 0}
    write_durations(os.path.join(BUILD_ROOT, "durations.txt"), measured)
    if args.save_durations:
        write_durations(DURATIONS, {**read_durations(DURATIONS), **measured})
    summary = f"known failures: {known_failures}\n{passed} passed, {failed} failed\n"
    print(summary, end="")
    print(f"wall {wall:.0f} s, CPU {cpu:.0f} s; times per run in {BUILD_ROOT}/times.txt")
    with open(os.path.join(BUILD_ROOT, "summary.txt"), "w") as handle:
        handle.write(summary)
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
