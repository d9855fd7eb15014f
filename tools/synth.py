"""Synthesis and timing of each top; a failed run, an unparsed report or negative slack fails."""

import argparse
import concurrent.futures
import json
import os
import re
import subprocess
import sys

SCRIPT = os.path.join(os.path.dirname(os.path.abspath(__file__)), "synth.tcl")

# messages that make a run unusable although gatesyn may still exit with 0
FATAL_CODES = {
    "SDC-002": "an SDC command was not applied",
    "FLOW-042": "gatesyn relaxed the clock because one path missed it by far",
}

ENDPOINT = re.compile(r"^Endpoint (\S+), slack (-?[0-9.]+)")
STARTPOINT = re.compile(r"^Startpoint ([^,\s]+)")
CHIP_AREA = re.compile(r"Chip area for module .*: ([0-9.]+)")
FAILING = re.compile(r"^Endpoint (\S+), slack (-?[0-9.]+), from (\S+)")
CELL_LINE = re.compile(r"^\s*([0-9]+)\s+([0-9.]+)\s+(\S+)$")
ESTIMATE = re.compile(r"\[FLOW-040\] [^;]*; (.*?), by an estimate")
NOTE = re.compile(r"^Note: \[[A-Z]+-[0-9]+\] ")


class RunError(Exception):
    pass


def sections(log_text):
    found = {}
    name = None
    for line in log_text.splitlines():
        if line.startswith("synth-section "):
            name = line.split()[1]
            found[name] = []
        elif name is not None:
            found[name].append(line)
    return found


def parse_paths(lines):
    paths = []
    for line in lines:
        match = ENDPOINT.match(line)
        if match:
            paths.append({"end": match.group(1), "slack": float(match.group(2)),
                          "start": None, "depth": 0})
            continue
        if not paths:
            continue
        match = STARTPOINT.match(line)
        if match:
            paths[-1]["start"] = match.group(1)
        elif " -> " in line:
            # the launching register's clock-to-output line is no logic level
            if not line.split(" -> ")[0].endswith("/CLK"):
                paths[-1]["depth"] += 1
    if not paths or any(path["start"] is None for path in paths):
        raise RunError("timing report has no timed path with a start and an end")
    return paths


def block_of(pin):
    # the instance path of a register or macro pin, two levels at most
    parts = pin.split(".")[:-1]
    return ".".join(parts[:2]) if parts else "(ports)"


def parse_failing(lines):
    blocks = {}
    empty = False
    for line in lines:
        # gatesyn notes can land inside any section of standard output
        if not line.strip() or NOTE.match(line):
            continue
        if line.strip() == "no path is found" and not blocks and not empty:
            empty = True
            continue
        match = FAILING.match(line)
        if empty:
            raise RunError(f"failing endpoint after 'no path is found': {line.strip()}")
        if not match:
            raise RunError(f"failing endpoint line not understood: {line.strip()}")
        slack = float(match.group(2))
        for name in {block_of(match.group(1)), block_of(match.group(3))}:
            count, worst = blocks.get(name, (0, 0.0))
            blocks[name] = (count + 1, min(worst, slack))
    return blocks


def parse_reset(lines, top, untimed):
    """The worst path from rst_ni, which only the top named by --untimed-reset may lack."""
    paths = []
    empty = False
    for line in lines:
        if not line.strip() or NOTE.match(line):
            continue
        if line.strip() == "no path is found" and not paths:
            empty = True
            continue
        match = FAILING.match(line)
        if empty or not match:
            raise RunError(f"reset path line not understood: {line.strip()}")
        paths.append((match.group(1), float(match.group(2))))
    if top in untimed:
        if paths:
            raise RunError(f"rst_ni of {top} is timed, to {paths[0][0]}")
        return None
    if len(paths) != 1:
        raise RunError(f"rst_ni of {top} reaches no timed check")
    return paths[0]


def macro_usage(lines, macros):
    count = 0
    area = 0.0
    for line in lines:
        match = CELL_LINE.match(line)
        if match and match.group(3) in macros:
            count += int(match.group(1))
            area += float(match.group(2))
    return count, area


def read_results(path):
    values = {}
    with open(path) as handle:
        for line in handle:
            words = line.split()
            if len(words) != 2:
                raise RunError(f"{path}: line not understood: {line.strip()}")
            values[words[0]] = words[1]
    for key in ("top", "cells", "worst_slack", "total_negative_slack"):
        if key not in values:
            raise RunError(f"{path}: no {key}")
    return values


def run_one(top, sources, args):
    out_dir = os.path.join(args.out, top)
    os.makedirs(out_dir, exist_ok=True)
    record = os.path.join(out_dir, "run.json")
    log_path = os.path.join(out_dir, "synth.log")
    for name in ("run.json", "results.txt", f"{top}.v", "timing.rpt", "area.rpt"):
        stale = os.path.join(out_dir, name)
        if os.path.exists(stale):
            os.remove(stale)

    command = ["gatesyn", "--run-record", record, SCRIPT, top, out_dir, args.sdc,
               str(args.threads), " ".join(args.cell_libs), " ".join(args.macro_libs),
               args.dont_use, " ".join(sources)]
    with open(os.path.join(out_dir, "command.txt"), "w") as handle:
        handle.write(" ".join(repr(word) if " " in word else word for word in command) + "\n")
    try:
        with open(log_path, "w") as output:
            status = subprocess.run(command, stdout=output, stderr=subprocess.STDOUT,
                                    timeout=args.timeout).returncode
    except FileNotFoundError as error:
        raise RunError("gatesyn is not installed") from error
    except subprocess.TimeoutExpired as error:
        raise RunError(f"timed out after {args.timeout} s, log {log_path}") from error

    with open(log_path) as handle:
        log_text = handle.read()
    try:
        with open(record) as handle:
            result = json.load(handle)
    except (OSError, ValueError) as error:
        raise RunError(f"no readable run record ({error}), exit status {status}, "
                       f"log {log_path}") from error
    if status != 0 or result.get("exit_code") != status or result.get("end") != "pass":
        tail = "\n".join(log_text.splitlines()[-20:])
        raise RunError(f"exit status {status}, end {result.get('end')}, log {log_path}\n{tail}")
    for code, meaning in FATAL_CODES.items():
        if f"[{code}]" in log_text:
            raise RunError(f"{meaning} ({code}), log {log_path}")
    if not os.path.isfile(os.path.join(out_dir, f"{top}.v")):
        raise RunError("no netlist written")

    found = sections(log_text)
    for name in ("timing", "failing", "reset", "area", "end"):
        if name not in found:
            raise RunError(f"report section {name} missing, log {log_path}")
    with open(os.path.join(out_dir, "timing.rpt"), "w") as handle:
        handle.write("\n".join(found["timing"]) + "\n")
    with open(os.path.join(out_dir, "area.rpt"), "w") as handle:
        handle.write("\n".join(found["area"]) + "\n")

    values = read_results(os.path.join(out_dir, "results.txt"))
    paths = parse_paths(found["timing"])
    areas = [float(match.group(1)) for match in map(CHIP_AREA.search, found["area"]) if match]
    if len(areas) != 1:
        raise RunError(f"area report holds {len(areas)} chip area lines, expected 1")
    failing = parse_failing(found["failing"])
    reset = parse_reset(found["reset"], top, args.untimed_reset)
    macros = {os.path.splitext(os.path.basename(lib))[0] for lib in args.macro_libs}
    macro_count, macro_area = macro_usage(found["area"], macros)
    worst = float(values["worst_slack"])
    if (worst < 0) != bool(failing):
        raise RunError(f"worst slack {worst} and {len(failing)} failing blocks disagree")
    if abs(worst - paths[0]["slack"]) > 0.01:
        raise RunError(f"worst slack {worst} differs from the timing report ({paths[0]['slack']})")
    estimate = ESTIMATE.search(log_text)
    return {"top": top, "cells": int(values["cells"]), "area": areas[0], "slack": worst,
            "tns": float(values["total_negative_slack"]), "paths": paths,
            "failing": failing, "reset": reset, "macros": macro_count, "macro_area": macro_area,
            "estimate": estimate.group(1) if estimate else "no layout estimate"}


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--sdc", required=True)
    parser.add_argument("--cell-libs", nargs="+", required=True)
    parser.add_argument("--macro-libs", nargs="*", default=[])
    parser.add_argument("--dont-use", default="")
    parser.add_argument("--threads", type=int, default=1)
    parser.add_argument("--jobs", type=int, default=1)
    parser.add_argument("--timeout", type=int, default=3600)
    parser.add_argument("--untimed-reset", nargs="*", default=[],
                        help="tops whose rst_ni is a false path")
    parser.add_argument("runs", nargs="+", help="TOP=SOURCE[,SOURCE..]")
    args = parser.parse_args()

    for path in [args.sdc] + args.cell_libs + args.macro_libs:
        if not os.path.isfile(path):
            print(f"synth: FAIL, missing input {path}")
            return 1
    runs = []
    for word in args.runs:
        top, _, sources = word.partition("=")
        if not top or not sources:
            print(f"synth: FAIL, run not understood: {word}")
            return 1
        runs.append((top, sources.split(",")))

    results = {}
    failures = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = {pool.submit(run_one, top, sources, args): top for top, sources in runs}
        for future in concurrent.futures.as_completed(futures):
            top = futures[future]
            try:
                results[top] = future.result()
                print(f"synth: {top} done, worst slack {results[top]['slack']:.1f} ps", flush=True)
            except RunError as error:
                failures[top] = str(error)
                print(f"synth: {top} FAIL, {error}", flush=True)

    lines = ["", f"{'unit':<14} {'cells':>8} {'area um2':>10} {'wns ps':>9}  worst path"]
    for top, _ in runs:
        if top in failures:
            lines.append(f"{top:<14} {'-':>8} {'-':>10} {'-':>9}  run failed")
            continue
        result = results[top]
        worst = result["paths"][0]
        lines.append(f"{top:<14} {result['cells']:>8} {result['area']:>10.1f} "
                     f"{result['slack']:>9.1f}  {worst['start']} -> {worst['end']} "
                     f"({worst['depth']} cells)")
    lines.append("")
    for top, _ in runs:
        if top in results:
            lines.append(f"{top}: tns {results[top]['tns']:.1f} ps, layout estimate: "
                         f"{results[top]['estimate']}")
            lines.append(f"  macros {results[top]['macros']}, "
                         f"macro area {results[top]['macro_area']:.1f} um2")
            reset = results[top]["reset"]
            if reset is None:
                lines.append("  rst_ni: false path, untimed")
            else:
                lines.append(f"  rst_ni: worst path to {reset[0]}, slack {reset[1]:.1f} ps")
            for path in results[top]["paths"]:
                lines.append(f"  {path['slack']:9.1f} ps  depth {path['depth']:3}  "
                             f"{path['start']} -> {path['end']}")
            failing = results[top]["failing"]
            if failing:
                lines.append("  failing endpoints by start or end block:")
            for name, (count, worst) in sorted(failing.items(), key=lambda item: item[1][1]):
                lines.append(f"  {worst:9.1f} ps  {count:6}  {name}")
    summary = "\n".join(lines) + "\n"
    print(summary)
    with open(os.path.join(args.out, "summary.txt"), "w") as handle:
        handle.write(summary)

    late = [top for top, result in results.items() if result["slack"] < 0]
    status = 0
    if failures:
        print(f"synth: FAIL, runs failed: {' '.join(sorted(failures))}")
        status = 1
    if late:
        print(f"synth: FAIL, negative setup slack in: {' '.join(sorted(late))}")
        status = 1
    if status == 0:
        print(f"synth: PASS, {len(results)} runs met {os.path.basename(args.sdc)}")
    return status


if __name__ == "__main__":
    sys.exit(main())
