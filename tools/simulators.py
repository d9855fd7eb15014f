"""Simulator command lines and failure messages for dv/run_tests.py."""

import re

FAILURE_PATTERNS = {
    "poppy": re.compile(r"^(ERROR|FATAL):|\[ProcAssertFail\]", re.MULTILINE),
    "verilator": re.compile(r"%(Error|Fatal)|Assertion failed", re.MULTILINE),
}

EXECUTABLES = {
    "poppy": "poppy",
    "verilator": "verilator",
}


def needs_build(simulator):
    return simulator == "verilator"


def build_command(simulator, top, filelist, build_dir, jobs):
    """Command that compiles one testbench, or None when the run compiles."""
    if simulator != "verilator":
        return None
    return [
        "verilator", "--binary", "--timing", "--assert",
        "-Wno-fatal", "--x-assign", "unique", "--x-initial", "unique",
        "--top-module", top, "-f", filelist,
        "--Mdir", build_dir, "-o", "simulation", "-j", str(jobs),
    ]


# Verilator concatenates its C++ into this many files, which compile much
# faster than its few hundred small ones; a fixed count keeps the build
# parallel without tying the generated files to the job count
OUTPUT_GROUPS = 8

# the default -Os spends over ten minutes on each group of the coverage build
# of hal_tb, against under a minute at -O1
OPT_FAST = "-O1"

# a testbench whose runs are short is compiled without optimisation, because
# its build costs more than its runs: tb_hal_admin, whose tests run inlined in
# one process of 60,000 lines of C++, took 244 CPU s to build at -O1 and 51 at
# -O0. The runs of tb_hal_prp_sgl took 80 CPU s at -O1 and about four times
# as long at -O0, against a build of 139 and 56, so it stays at -O1.
OPT_FAST_SHORT_RUNS = "-O0"

# The runs are measured by their recorded times in poppy, which do not change
# with the optimisation chosen here.
OPTIMIZE_RUN_SECONDS = 40


def optimize_build(recorded):
    """Whether a Verilator testbench is compiled for fast runs, from the
    recorded seconds of its tests' runs by simulator."""
    return recorded.get("poppy", 0.0) >= OPTIMIZE_RUN_SECONDS

# the run-time library is compiled apart and quickly; at its default -Os the
# assertion control checks that every concurrent assertion makes each cycle
# took about 5% of the run time of hal_tb
OPT_GLOBAL = "-O2"


def build_commands(simulator, top, filelist, build_dir, jobs, options=(), optimize=True):
    """Commands that compile one testbench in steps: Verilator writes the C++
    and skips itself when no source or option changed, then make compiles
    only what changed. The job count is left out of the Verilator command line
    so that it does not force a new run of Verilator. Without optimize, the
    generated code is compiled for a short build rather than a fast run."""
    if simulator != "verilator":
        return []
    opt_fast = OPT_FAST if optimize else OPT_FAST_SHORT_RUNS
    return [
        ["verilator", "--cc", "--exe", "--main", "--timing", "--assert",
         "-Wno-fatal", "--x-assign", "unique", "--x-initial", "unique", "--output-groups",
         str(OUTPUT_GROUPS)] + list(options) + [
         "--top-module", top, "-f", filelist, "--Mdir", build_dir, "-o", "simulation"],
        ["make", "-C", build_dir, "-f", f"V{top}.mk", "-j", str(jobs), "--no-print-directory",
         f"OPT_FAST={opt_fast}", f"OPT_GLOBAL={OPT_GLOBAL}"],
    ]


# poppy compiles the code that a run reaches on threads beside the one that
# simulates. One such thread used a fifth to a half less CPU time than the
# default count on the runs listed under Simulation in the tools README; with
# none, code that runs long is left slow.
BUILD_THREADS = 1


def run_command(simulator, top, filelist, build_dir, seed, plusargs):
    """For poppy, build_dir is an optional cache of compiled testbenches: poppy
    keys an image by its command line less the seed and plusargs, checks it
    against the sources and compiles again when one changed."""
    if simulator == "poppy":
        cache = ["--cache", build_dir] if build_dir else []
        return ["poppy", "sim"] + cache + ["-f", filelist, "--top", top,
                "--seed", str(seed), "--threads", "1",
                "--build-threads", str(BUILD_THREADS)] + plusargs
    return [f"{build_dir}/simulation", f"+verilator+seed+{seed}",
            "+verilator+rand+reset+2"] + plusargs
