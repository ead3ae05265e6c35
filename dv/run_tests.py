#!/usr/bin/env python3
"""Top-level test runner"""

import argparse
import re
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[1]
if str(ROOT) not in sys.path:
    sys.path.insert(0, str(ROOT))

from dv import runner  # noqa: E402

TEST_LIST = ROOT / "dv" / "tests" / "tests.txt"
CASES = ROOT / "dv" / "tests" / "cases"
BUILD = ROOT / "build" / "tests"
FILELIST = "dv/tb/tb_top.f"
GATE_FILELIST = "dv/tb/tb_gate.f"
GATE_BUILD = ROOT / "build" / "gate"
SIM_RUN = "tools/sim-run"
DESIGN_TOP = "ty_pta_top"
PARAM_RE = re.compile(r"^[A-Z][A-Z0-9_]*=\S+$")
PLUSARG_RE = re.compile(r"^\+(lat_min|lat_max|ooo|ar_bp|aw_bp|w_bp|r_gap|b_lat|max_cycles"
                        r"|reset_cycles)=\d+$")


# The design's flops and memories start from random values drawn from each test's seed.
# --x-start leaves them unknown instead.
random_start = True

# Synthesized netlist run in place of the RTL, from unknown values, or None
netlist = None


def parse_list(path):
    return runner.parse_list(path, PLUSARG_RE, PARAM_RE)


def run_test(test, timeout):
    out_dir = BUILD / test.name
    rel_dir = out_dir.relative_to(ROOT)

    # Build the simulator command for the netlist or the RTL
    command = [SIM_RUN]
    if netlist:
        if test.params:
            return runner.Outcome(test, False, "the netlist is synthesized with default parameters")
        command += ["--cell-models", GATE_FILELIST, "tb_top", str(test.seed), f"+dir={rel_dir}"]
        command += test.plusargs + [netlist]
    else:
        if random_start:
            command += ["--random-start", DESIGN_TOP]
        command += [FILELIST, "tb_top", str(test.seed), f"+dir={rel_dir}"]
        command += test.plusargs + [f"-G{param}" for param in test.params]

    return runner.run_case(test, ROOT, out_dir, CASES / f"{test.case}.json", "dv.model", command,
                           timeout)


def main():
    parser = argparse.ArgumentParser(description="Run the top-level tests.")
    runner.add_arguments(parser, timeout=1800, test_list=TEST_LIST)
    parser.add_argument("--build", default=None,
                        help="folder of the test folders (default build/tests)")
    parser.add_argument("--netlist", help="run this synthesized netlist of ty_pta_top from "
                        "unknown values, with the cell models, in place of the RTL")
    args = parser.parse_args()
    global random_start, netlist, BUILD
    random_start = not args.x_start and not args.netlist
    if args.netlist:
        if not Path(args.netlist).is_file():
            return runner.give_up(f"cannot read netlist {args.netlist}")
        netlist = str(Path(args.netlist).resolve())
        BUILD = GATE_BUILD
    if args.build:
        BUILD = Path(args.build).resolve()
    if ROOT not in BUILD.parents:
        return runner.give_up(f"the build folder must lie inside {ROOT}")

    # Read and select the tests
    tests, errors = runner.read_list(Path(args.list), args.patterns, parse_list)
    if tests is None:
        return 1

    # Run them
    start = "random start state" if random_start else "unknown start state"
    design = f"netlist {args.netlist}" if netlist else "RTL"
    print(f"running {len(tests)} tests, {args.jobs} at a time, {design}, {start}", flush=True)
    return runner.run_all(tests, lambda test: run_test(test, args.timeout), args.jobs, errors)


if __name__ == "__main__":
    sys.exit(main())
