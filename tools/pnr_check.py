"""Reads the reports of one laid-out unit; a missing or unparsed section fails."""

import glob
import json
import os
import sys

# pins over their library limits, by kind and corner
LIMITS = tuple(f"{kind}_{corner}" for corner in ("WC", "BC")
               for kind in ("max_slew", "max_capacitance", "max_fanout"))
RESET = ("recovery_WC", "removal_WC", "recovery_BC", "removal_BC")
KEYS = ("signal_nets", "unrouted_nets", "wiring_faults", "drc_violations", "cells",
        "cell_area", "macros", "macro_area", "die", "setup_WC", "hold_WC", "setup_BC",
        "hold_BC") + RESET + LIMITS
ZERO = ("unrouted_nets", "wiring_faults", "drc_violations") + LIMITS
SLACKS = ("setup_WC", "hold_WC", "setup_BC", "hold_BC") + RESET


class CheckError(Exception):
    pass


def fail(message):
    raise CheckError(message)


def read_report(path):
    values = {}
    ended = False
    with open(path) as handle:
        for line in handle:
            if not line.startswith("pnr-report "):
                continue
            words = line.split()
            if words == ["pnr-report", "end"]:
                ended = True
            elif len(words) == 3 and words[1] in KEYS and words[1] not in values:
                values[words[1]] = words[2]
            else:
                fail(f"{path}: line not understood: {line.strip()}")
    if not ended:
        fail(f"{path}: the report did not end")
    for key in KEYS:
        if key not in values:
            fail(f"{path}: no {key}")
    try:
        for key in KEYS:
            if key != "die":
                values[key] = float(values[key])
    except ValueError:
        fail(f"{path}: {key} is no number")
    return values


def route_violations(work):
    reports = glob.glob(os.path.join(work, "reports", "*", "*", "base", "5_route_drc.rpt"))
    if len(reports) != 1:
        fail(f"{work}: expected one 5_route_drc.rpt, found {len(reports)}")
    with open(reports[0]) as handle:
        return sum(1 for line in handle if line.startswith("violation type"))


def read_equivalence(work):
    path = os.path.join(work, "eq", "report.json")
    try:
        with open(path) as handle:
            report = json.load(handle)
    except (OSError, ValueError) as error:
        fail(f"{path}: {error}")
    for key in ("verdict", "exit_code", "end"):
        if key not in report:
            fail(f"{path}: no {key}")
    return report


def equivalence(work):
    report = read_equivalence(work)
    if report["exit_code"] != 0 or report["end"] != "pass" or report["verdict"] != "EQUIVALENT":
        fail(f"equivalence: {report['verdict']}, exit {report['exit_code']}, {report.get('why', '')}")
    return report["comparison"]["compare_points_compared"]


def limits(values, corner):
    return "/".join(str(int(values[f"{kind}_{corner}"]))
                    for kind in ("max_slew", "max_capacitance", "max_fanout"))


def check(work):
    unit = os.path.basename(os.path.normpath(work))
    values = read_report(os.path.join(work, "report.log"))
    values["route_violations"] = route_violations(work)
    points = equivalence(work)
    line = (f"{unit}: {int(values['cells'])} cells, {values['cell_area']:.1f} um2, "
            f"{int(values['macros'])} macros {values['macro_area']:.1f} um2, die {values['die']} um, "
            f"setup WC {values['setup_WC']:.1f} BC {values['setup_BC']:.1f}, "
            f"hold WC {values['hold_WC']:.1f} BC {values['hold_BC']:.1f}, "
            f"recovery WC {values['recovery_WC']:.1f} BC {values['recovery_BC']:.1f}, "
            f"removal WC {values['removal_WC']:.1f} BC {values['removal_BC']:.1f} ps, "
            f"{int(values['signal_nets'])} nets, {int(values['unrouted_nets'])} unrouted, "
            f"{int(values['drc_violations'])} DRC, "
            f"over slew, capacitance, fanout limits WC {limits(values, 'WC')} "
            f"BC {limits(values, 'BC')}, {points} points equivalent")
    with open(os.path.join(work, "results.txt"), "w") as handle:
        handle.write(line + "\n")
    problems = [f"{key} {int(values[key])}" for key in ZERO + ("route_violations",)
                if values[key] != 0]
    problems += [key for key in SLACKS if values[key] < 0]
    if problems:
        fail(f"{line}; failed: {' '.join(problems)}")
    return line


def main():
    try:
        print(check(sys.argv[1]))
    except CheckError as error:
        print(f"pnr_check: FAIL, {error}")
        sys.exit(1)


if __name__ == "__main__":
    main()
