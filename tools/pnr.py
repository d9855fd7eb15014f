"""Layout of each unit: gatesyn --orfs, the stock flow on laypnr, figures at both corners, eqcheck."""

import argparse
import concurrent.futures
import hashlib
import json
import os
import re
import shutil
import subprocess
import sys
import time

TOOLS = os.path.dirname(os.path.abspath(__file__))
PROJECT = os.path.dirname(TOOLS)
FLOW_HOME = os.environ.get("FLOW_HOME", "/opt/orfs/flow")


class RunError(Exception):
    pass


def run(command, log_path, timeout, cwd=None):
    with open(log_path, "w") as output:
        try:
            status = subprocess.run(command, stdout=output, stderr=subprocess.STDOUT,
                                    timeout=timeout, cwd=cwd).returncode
        except subprocess.TimeoutExpired as error:
            raise RunError(f"timed out after {timeout} s, log {log_path}") from error
    return status


def flow_make(unit, work, args):
    return ["make", "-f", os.path.join(FLOW_HOME, "Makefile"),
            f"DESIGN_CONFIG={os.path.abspath(args.config)}", f"DESIGN_NAME={unit}",
            f"WORK_HOME={work}", f"NUM_CORES={args.cores}",
            f"OPENROAD_EXE={shutil.which('laypnr')}",
            # a skew limit for each tree, whose registers the port delays
            # count from by way of one of them (syn/port_reference.tcl)
            "CTS_ARGS=-sink_clustering_enable -repair_clock_nets -max_skew 150"]


def flow_variable(unit, work, args, name):
    result = subprocess.run(flow_make(unit, work, args) + ["-s", f"print-{name}"],
                            capture_output=True, text=True)
    lines = [line for line in result.stdout.splitlines()
             if line == f"{name}:" or line.startswith(f"{name}: ")]
    if result.returncode != 0 or len(lines) != 1:
        raise RunError(f"could not read {name} from the flow's configuration")
    return lines[0][len(name) + 1:].split()


def unit_parameters(unit, work, args):
    words = flow_variable(unit, work, args, "VERILOG_TOP_PARAMS")
    if len(words) % 2 != 0:
        raise RunError(f"the parameters of {unit} are not name and value pairs: {' '.join(words)}")
    return list(zip(words[0::2], words[1::2]))


def source_text(path):
    with open(path, encoding="utf-8") as handle:
        text = handle.read()
    return re.sub(r"//[^\n]*|/\*.*?\*/", " ", text, flags=re.S)


def rtl_files(unit):
    """The unit's file, the hal_* modules and packages it names, recursively, and its includes."""
    sources = {}
    for folder, _, names in os.walk(os.path.join(PROJECT, "rtl")):
        for name in names:
            stem, extension = os.path.splitext(name)
            if extension in (".sv", ".svh"):
                sources.setdefault(stem, []).append(os.path.join(folder, name))
                sources.setdefault(name, []).append(os.path.join(folder, name))
    if len(sources.get(unit, [])) != 1:
        raise RunError(f"no single RTL file for {unit}")
    found = set()
    waiting = [sources[unit][0]]
    while waiting:
        path = waiting.pop()
        if path in found:
            continue
        found.add(path)
        text = source_text(path)
        names = set(re.findall(r"\bhal_\w+", text))
        names |= set(re.findall(r'`include\s+"([^"]+)"', text))
        for name in names:
            paths = sources.get(name, [])
            if len(paths) > 1:
                raise RunError(f"{name} is in more than one file: {' '.join(paths)}")
            waiting += paths
    return sorted(os.path.relpath(path, PROJECT) for path in found)


def fingerprint(unit, parameters):
    """A hash of the unit's RTL files and its parameters."""
    digest = hashlib.sha256()
    files = rtl_files(unit)
    for name in files:
        with open(os.path.join(PROJECT, name), "rb") as handle:
            content = handle.read()
        digest.update(f"{name} {len(content)}\n".encode())
        digest.update(content)
    for name, value in parameters:
        digest.update(f"parameter {name}={value}\n".encode())
    return digest.hexdigest(), files


def write_record(work, record):
    with open(os.path.join(work, "run.json"), "w") as handle:
        json.dump(record, handle, indent=1)
        handle.write("\n")


def write_job(unit, path, libs, budget):
    quoted = ", ".join(f"'{lib}'" for lib in libs)
    with open(path, "w") as handle:
        handle.write(
            "input_paths:\n"
            "  - ['in/ref.v', 'in/ref.v.boxes']\n"
            "  - ['in/net.v', 'in/ref.v.boxes']\n"
            f"verilog_design1_top: '{unit}'\n"
            f"verilog_design2_top: '{unit}'\n"
            f"liberty_files: [{quoted}]\n"
            "mode: replace\n"
            "golden_x: free\n"
            "coarse_cells: true\n"
            "clock: ['clk_i']\n"
            "hints: ['in/stages']\n"
            "report_json: 'report.json'\n"
            "log_file: 'detail.log'\n"
            f"budget_wall_s: {budget}\n")


def lay_out(unit, args):
    work = os.path.abspath(os.path.join(args.out, unit))
    if os.path.exists(work):
        shutil.rmtree(work)
    equivalence = os.path.join(work, "eq")
    os.makedirs(os.path.join(equivalence, "in"))
    parameters = unit_parameters(unit, work, args)
    rtl, files = fingerprint(unit, parameters)
    record = {"unit": unit, "target": args.target, "parameters": parameters, "rtl": rtl,
              "files": files, "started": time.strftime("%Y-%m-%d %H:%M:%S")}
    write_record(work, record)
    start = time.monotonic()
    try:
        line = run_steps(unit, work, equivalence, parameters, args)
    except (RunError, OSError) as error:
        record.update(result="fail", reason=str(error), seconds=round(time.monotonic() - start))
        write_record(work, record)
        raise
    record.update(result="pass", seconds=round(time.monotonic() - start))
    write_record(work, record)
    return line


def run_steps(unit, work, equivalence, parameters, args):
    # the flow takes gatesyn's netlist in place of its own synthesis
    make = flow_make(unit, work, args) + [f"SYNTH_NETLIST_FILES={work}/netlist.v"]

    # synthesis from the flow's variables, with the stages kept as hints
    status = run(flow_make(unit, work, args) + [f"YOSYS_EXE={shutil.which('gatesyn')}",
                         f"RUN_YOSYS_ARGS=--orfs -o {work}/netlist.v",
                         f"SYNTH_GATESYN_TCL={TOOLS}/pnr_synth.tcl",
                         f"SYNTH_GATESYN_STAGES={equivalence}/in/stages", "run-yosys"],
                 os.path.join(work, "synth.log"), args.timeout)
    if status != 0 or not os.path.isfile(os.path.join(work, "netlist.v")):
        raise RunError(f"synthesis failed, log {work}/synth.log")

    status = run(make, os.path.join(work, "flow.log"), args.timeout)
    if status != 0:
        raise RunError(f"the flow failed, log {work}/flow.log")

    status = run(make + [f"RUN_SCRIPT={TOOLS}/pnr_report.tcl", "RUN_LOG_NAME_STEM=pnr_report",
                         "run"], os.path.join(work, "report.log"), args.timeout)
    if status != 0:
        raise RunError(f"the report failed, log {work}/report.log")

    # reference from the RTL, macros as Liberty cells compared at their pins
    sources = flow_variable(unit, work, args, "VERILOG_FILES")
    includes = flow_variable(unit, work, args, "VERILOG_INCLUDE_DIRS")
    macros = flow_variable(unit, work, args, "SYNTH_BLACKBOXES")
    libs = flow_variable(unit, work, args, "WC_LIB_FILES")
    command = ["gatesyn", "ref", "--top", unit, "-D", "SYNTHESIS",
               "-o", "in/ref.v", "--findings", "in/ref.found"]
    for folder in includes:
        command += ["-I", folder]
    for macro in macros:
        command += ["--blackbox", macro]
    for name, value in parameters:
        command += ["-G", f"{name}={value}"]
    for lib in flow_variable(unit, work, args, "ADDITIONAL_LIBS"):
        command += ["--lib", lib]
    status = run(command + sources, os.path.join(work, "ref.log"), args.timeout, cwd=equivalence)
    if status != 0:
        raise RunError(f"the reference was not written, log {work}/ref.log")
    final = os.path.join(work, "results", "asap7", unit, "base", "6_final.v")
    shutil.copy(final, os.path.join(equivalence, "in", "net.v"))
    write_job(unit, os.path.join(equivalence, "job.yaml"), libs, args.eq_budget)
    run(["eqcheck", "--config", "job.yaml"], os.path.join(work, "eqcheck.log"),
        args.timeout, cwd=equivalence)

    check = subprocess.run([sys.executable, os.path.join(TOOLS, "pnr_check.py"), work],
                           capture_output=True, text=True)
    with open(os.path.join(work, "check.txt"), "w") as handle:
        handle.write(check.stdout + check.stderr)
    if check.returncode != 0:
        raise RunError((check.stdout + check.stderr).strip())
    return check.stdout.strip()


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--config", required=True)
    parser.add_argument("--cores", type=int, default=3)
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--timeout", type=int, default=14400)
    parser.add_argument("--eq-budget", type=int, default=7200)
    parser.add_argument("--target", default="pnr-units")
    parser.add_argument("units", nargs="+")
    args = parser.parse_args()
    for tool in ("gatesyn", "laypnr", "eqcheck"):
        if shutil.which(tool) is None:
            print(f"pnr: FAIL, {tool} is not installed")
            return 1

    failures = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = {pool.submit(lay_out, unit, args): unit for unit in args.units}
        for future in concurrent.futures.as_completed(futures):
            unit = futures[future]
            try:
                print(f"pnr: {unit} PASS\n{future.result()}", flush=True)
            except (RunError, OSError) as error:
                failures.append(unit)
                print(f"pnr: {unit} FAIL, {error}", flush=True)
    if failures:
        print(f"pnr: FAIL, {' '.join(sorted(failures))}")
        return 1
    print(f"pnr: PASS, {len(args.units)} units")
    return 0


if __name__ == "__main__":
    sys.exit(main())
