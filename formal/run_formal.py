#!/usr/bin/env python3
"""Run every formal/*.sby and fail unless each one ends in PASS."""

import argparse
import concurrent.futures
import glob
import os
import re
import subprocess
import sys
import time

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
sys.path.insert(0, os.path.join(ROOT, "dv"))
from job_slots import JobSlots  # noqa: E402

BUILD_ROOT = os.path.join("build", "formal")
DONE_LINE = re.compile(r"DONE \((\w+), rc=(\d+)\)")


def prove(path, timeout):
    name = os.path.splitext(os.path.basename(path))[0]
    work = os.path.join(BUILD_ROOT, name)
    log_path = os.path.join(BUILD_ROOT, f"{name}.log")
    start = time.time()
    with open(log_path, "w") as log:
        try:
            status = subprocess.run(["sby", "-f", "-d", work, path], cwd=ROOT, stdout=log,
                                    stderr=subprocess.STDOUT, stdin=subprocess.DEVNULL,
                                    timeout=timeout).returncode
        except subprocess.TimeoutExpired:
            return name, f"TIMEOUT after {timeout} s", time.time() - start
        except OSError as error:
            return name, f"ERROR cannot start sby: {error}", time.time() - start
    elapsed = time.time() - start
    with open(log_path, errors="replace") as handle:
        found = DONE_LINE.findall(handle.read())
    if not found:
        return name, f"ERROR no result line, exit status {status}", elapsed
    result = found[-1][0]
    if result != "PASS" or status != 0:
        return name, f"{result} exit status {status}", elapsed
    return name, "PASS", elapsed


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--only", help="run the proofs whose name matches this regular expression")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 1)
    parser.add_argument("--timeout", type=int, default=3600, help="seconds per proof")
    args = parser.parse_args()
    os.chdir(ROOT)
    os.makedirs(BUILD_ROOT, exist_ok=True)

    paths = sorted(glob.glob("formal/*.sby"))
    if args.only:
        paths = [path for path in paths if re.search(args.only, path)]
    if not paths:
        sys.exit("no proof selected")

    slots = JobSlots(args.jobs)

    def prove_in_slot(path):
        token = slots.take()
        try:
            return prove(path, args.timeout)
        finally:
            slots.give(token)

    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        results = list(pool.map(prove_in_slot, paths))

    failed = 0
    for name, result, elapsed in results:
        print(f"{name:<16} {result:<32} {elapsed:7.1f} s")
        failed += result != "PASS"
    print(f"{len(results) - failed} of {len(results)} proofs passed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
