"""One table of the unit layouts in a run folder, checked against the RTL of this tree."""

import argparse
import json
import os
import sys
import tempfile

import pnr
import pnr_check

SLACK_COLUMNS = {"setup_WC": "Setup WC", "hold_WC": "Hold WC", "setup_BC": "Setup BC",
                 "hold_BC": "Hold BC", "recovery_WC": "Recovery WC",
                 "removal_WC": "Removal WC", "recovery_BC": "Recovery BC",
                 "removal_BC": "Removal BC"}
LIMIT_COLUMNS = {"max_slew_WC": "Slew WC", "max_capacitance_WC": "Cap WC",
                 "max_fanout_WC": "Fanout WC", "max_slew_BC": "Slew BC",
                 "max_capacitance_BC": "Cap BC", "max_fanout_BC": "Fanout BC"}
COLUMNS = (("Unit", "Parameters", "Cells", "Macros") + tuple(SLACK_COLUMNS.values()) + ("DRC",)
           + tuple(LIMIT_COLUMNS.values()) + ("Equivalence", "RTL", "Target", "Result"))


def unit_row(unit, args, scratch):
    work = os.path.join(args.out, unit)
    row = dict.fromkeys(COLUMNS, "-")
    row["Unit"] = unit
    problems = []
    if not os.path.isdir(work):
        row["Result"] = "not laid out"
        return row, ["not laid out"]

    # run record and RTL of this tree
    try:
        with open(os.path.join(work, "run.json")) as handle:
            record = json.load(handle)
        recorded = [tuple(pair) for pair in record["parameters"]]
        row["Parameters"] = " ".join(f"{name}={value}" for name, value in recorded) or "none"
        row["Target"] = f"make {record['target']}"
        if record.get("result") is None:
            problems.append("run not finished")
        elif record["result"] != "pass":
            problems.append("run failed")
        parameters = pnr.unit_parameters(unit, os.path.join(scratch, unit), args)
        present, _ = pnr.fingerprint(unit, parameters)
        if present == record["rtl"]:
            row["RTL"] = "same"
        else:
            row["RTL"] = "other"
            problems.append("laid out on other RTL")
    except (OSError, ValueError, KeyError, TypeError, pnr.RunError) as error:
        problems.append(f"run record: {error}")

    # layout figures
    values = None
    try:
        values = pnr_check.read_report(os.path.join(work, "report.log"))
        values["route_violations"] = pnr_check.route_violations(work)
    except (OSError, pnr_check.CheckError) as error:
        values = None
        problems.append(f"report: {error}")
    if values:
        row["Cells"] = f"{int(values['cells']):,}"
        macros = int(values["macros"])
        row["Macros"] = str(macros) if macros else "none"
        for key, column in SLACK_COLUMNS.items():
            row[column] = f"{values[key]:,.1f}"
        row["DRC"] = f"{int(values['route_violations'] + values['drc_violations']):,}"
        for key, column in LIMIT_COLUMNS.items():
            row[column] = f"{int(values[key]):,}"
        problems += [f"{key} {int(values[key])}" for key in pnr_check.ZERO + ("route_violations",)
                     if values[key] != 0]
        problems += [key for key in pnr_check.SLACKS if values[key] < 0]

    # equivalence
    try:
        report = pnr_check.read_equivalence(work)
        proved = (report["exit_code"] == 0 and report["end"] == "pass"
                  and report["verdict"] == "EQUIVALENT")
        row["Equivalence"] = "proved" if proved else str(report["verdict"]).lower()
        if not proved:
            problems.append(f"equivalence {report['verdict']}")
    except (OSError, pnr_check.CheckError) as error:
        problems.append(f"equivalence: {error}")

    row["Result"] = "pass" if not problems else "fail"
    return row, problems


def table(rows):
    widths = [max(len(column), *(len(row[column]) for row in rows)) for column in COLUMNS]
    rule = " ".join("=" * width for width in widths)
    lines = [rule, " ".join(c.ljust(w) for c, w in zip(COLUMNS, widths)).rstrip(), rule]
    for row in rows:
        lines.append(" ".join(row[c].ljust(w) for c, w in zip(COLUMNS, widths)).rstrip())
    lines.append(rule)
    return "\n".join(lines) + "\n"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--config", required=True)
    parser.add_argument("units", nargs="+")
    args = parser.parse_args()
    args.out = os.path.abspath(args.out)
    args.cores = 1

    rows = []
    failures = []
    # the flow's configuration writes files under WORK_HOME, so it is read in a scratch folder
    with tempfile.TemporaryDirectory() as scratch:
        for unit in args.units:
            row, problems = unit_row(unit, args, scratch)
            rows.append(row)
            if problems:
                failures.append(f"{unit}: {'; '.join(problems)}")
    text = table(rows)
    os.makedirs(args.out, exist_ok=True)
    with open(os.path.join(args.out, "table.rst"), "w") as handle:
        handle.write(text)
    print(text, end="")
    for line in failures:
        print(f"pnr-report: FAIL, {line}")
    if failures:
        return 1
    print(f"pnr-report: PASS, {len(rows)} units")
    return 0


if __name__ == "__main__":
    sys.exit(main())
