"""Synthesis lint of the whole design; any result other than a clean pass fails."""

import json
import os
import subprocess
import sys


def main():
    top, filelist, macro_list, out_dir = sys.argv[1:5]
    os.makedirs(out_dir, exist_ok=True)
    record = os.path.join(out_dir, "elab.run.json")
    log = os.path.join(out_dir, "elab.log")
    if os.path.exists(record):
        os.remove(record)

    with open(macro_list) as handle:
        macros = [line.strip() for line in handle if line.strip() and not line.startswith("#")]
    command = ["gatesyn", "--run-record", record, "lint", "--top", top,
               "--rules", "chip", "--no-latches", "-D", "SYNTHESIS"]
    for path in macros:
        command += ["--ours", path,
                    "--blackbox", os.path.splitext(os.path.basename(path))[0]]
    command += ["-f", filelist]

    print("elab:", " ".join(command), flush=True)
    try:
        with open(log, "w") as output:
            status = subprocess.run(command, stdout=output, stderr=subprocess.STDOUT,
                                    timeout=1800).returncode
    except FileNotFoundError:
        print("elab: FAIL, gatesyn is not installed")
        return 1
    except subprocess.TimeoutExpired:
        print("elab: FAIL, timed out")
        return 1

    with open(log) as handle:
        lines = handle.read().splitlines()

    try:
        with open(record) as handle:
            result = json.load(handle)
    except (OSError, ValueError) as error:
        print(f"elab: FAIL, no readable run record ({error}), exit status {status}")
        return 1

    end = result.get("end")
    checks = {check.get("name"): check.get("state") for check in result.get("checks", [])}
    if status != 0 or result.get("exit_code") != status or end != "pass" \
            or checks.get("lint_rules") != "pass":
        print(f"elab: FAIL, exit status {status}, end {end}, checks {checks}")
        for line in lines[-40:]:
            print("elab:", line)
        return 1
    counts = result.get("counts", {})
    print(f"elab: PASS, {counts.get('warnings', 0)} warnings, log {log}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
