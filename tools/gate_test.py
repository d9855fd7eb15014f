"""Runs the synthesized netlist of the top in poppy: one top-level test and the reset check."""

import argparse
import glob
import os
import re
import subprocess
import sys

FAILURE = re.compile(r"^(ERROR|FATAL):|\[ProcAssertFail\]", re.MULTILINE)
FLOW_HOME = os.environ.get("FLOW_HOME", "/opt/orfs/flow")
CELL_MODELS = os.path.join(FLOW_HOME, "platforms", "asap7", "verilog", "stdcell")

TOP_TB_LIST = "dv/tb/tb.f"
RTL_LISTS = ("-f rtl/hal_top.f", "-f rtl/macros.f")


def testbench_files():
    # the top-level testbench's list without the RTL, which the netlist replaces
    with open(TOP_TB_LIST) as handle:
        lines = [line.strip() for line in handle if line.strip()]
    for rtl_list in RTL_LISTS:
        if rtl_list not in lines:
            raise OSError(f"{TOP_TB_LIST} has no line {rtl_list}")
    return [line for line in lines if line not in RTL_LISTS]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--netlist", required=True)
    parser.add_argument("--out", required=True)
    parser.add_argument("--macros", required=True)
    parser.add_argument("--timeout", type=int, default=3600)
    args = parser.parse_args()

    models = sorted(glob.glob(os.path.join(CELL_MODELS, "asap7sc7p5t_*_RVT_TT_*.v")))
    if not os.path.isfile(args.netlist):
        print(f"gate_test: FAIL, no netlist {args.netlist} (run make synth first)")
        return 1
    if len(models) != 5:
        print(f"gate_test: FAIL, expected five cell model files in {CELL_MODELS}")
        return 1
    os.makedirs(args.out, exist_ok=True)
    try:
        top_files = testbench_files()
    except OSError as error:
        print(f"gate_test: FAIL, {error}")
        return 1

    # name, testbench top, testbench files, plusargs
    runs = [
        ("enable_identify", "hal_tb", top_files, ["+test=enable_identify"]),
        ("reset_from_x", "hal_gate_reset_tb", ["dv/gate/hal_gate_reset_tb.sv"], []),
    ]

    failures = []
    for name, top, files, plusargs in runs:
        filelist = os.path.join(args.out, f"{name}.f")
        with open(filelist, "w") as handle:
            handle.write("\n".join(["rtl/pkg/hal_pkg.sv", f"-f {args.macros}"] + models +
                                   [args.netlist] + files) + "\n")
        log_path = os.path.join(args.out, f"{name}.log")
        command = ["poppy", "sim", "-nospecify", "-f", filelist, "--top", top, "--seed", "1",
                   "--threads", "1"] + plusargs
        with open(log_path, "w") as output:
            try:
                status = subprocess.run(command, stdout=output, stderr=subprocess.STDOUT,
                                        timeout=args.timeout).returncode
            except subprocess.TimeoutExpired:
                status = "time-out"
        with open(log_path) as handle:
            text = handle.read()
        passed = status == 0 and "TEST PASSED" in text and not FAILURE.search(text)
        print(f"gate_test: {name} {'PASS' if passed else 'FAIL'} (exit {status}, log {log_path})",
              flush=True)
        if not passed:
            failures.append(name)
    if failures:
        print(f"gate_test: FAIL, {' '.join(failures)}")
        return 1
    print(f"gate_test: PASS, {len(runs)} runs on {args.netlist}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
