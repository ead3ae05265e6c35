#!/usr/bin/env python3
"""Tychy-FPS top-level test runner"""

import argparse
import fcntl
import re
import sys
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
if str(ROOT) not in sys.path:
    sys.path.insert(0, str(ROOT))

from dv import runner  # noqa: E402

TEST_LIST = ROOT / "dv" / "fps" / "tests" / "tests.txt"
CASES = ROOT / "dv" / "fps" / "tests" / "cases"
BUILD = ROOT / "build" / "fps_tests"
FILELIST = "dv/fps/tb/tb_fps.f"
GATE_FILELIST = "dv/gate/tb_fps_gate.f"
SIM_RUN = "tools/sim-run"
DESIGN_TOP = "ty_fps_top"
TB_TOP = "tb_fps_top"
PLUSARG_RE = re.compile(r"^\+(lat_min|lat_max|b_lat_min|b_lat_max|ar_bp|aw_bp|w_bp|r_gap"
                        r"|max_cycles)=\d+$")

# The design's flops and memories start from random values drawn from each test's seed.
# --x-start leaves them unknown instead.
random_start = True

# Synthesized netlist run in place of the RTL, from unknown values, or None
netlist = None


def parse_list(path):
    return runner.parse_list(path, PLUSARG_RE)


def run_test(test, timeout):
    # Another run of the same test, from another shell, waits for this one
    BUILD.mkdir(parents=True, exist_ok=True)
    with open(BUILD / f"{test.name}.lock", "w") as lock:
        fcntl.flock(lock, fcntl.LOCK_EX)
        return run_locked(test, timeout)


def run_locked(test, timeout):
    out_dir = BUILD / test.name
    command = [SIM_RUN]
    if random_start:
        command += ["--random-start", DESIGN_TOP]
    if netlist:
        command += ["--cell-models"]
    command += [GATE_FILELIST if netlist else FILELIST, TB_TOP, str(test.seed),
                f"+dir={out_dir.relative_to(ROOT)}"]
    command += test.plusargs + ([netlist] if netlist else [])
    outcome = runner.run_case(test, ROOT, out_dir, CASES / f"{test.case}.json", "dv.fps", command,
                              timeout)

    # Show the measured targets whenever the check ran, and the first wrong record
    check_log = out_dir / "check.log"
    if check_log.is_file():
        lines = runner.tail(check_log, 100000)
        outcome.notes = [line for line in lines if line.startswith("TARGET ")]
    return outcome


def main():
    parser = argparse.ArgumentParser(description="Run the Tychy-FPS top-level tests.")
    runner.add_arguments(parser, timeout=1200, test_list=TEST_LIST, jobs=2)
    parser.add_argument("--build", default=None,
                        help="folder of the test folders (default build/fps_tests)")
    parser.add_argument("--netlist", help="run this synthesized netlist of ty_fps_top from "
                        "unknown values, with the cell models, in place of the RTL")
    args = parser.parse_args()
    global random_start, netlist, BUILD
    random_start = not args.x_start and not args.netlist
    if args.netlist:
        if not Path(args.netlist).is_file():
            return runner.give_up(f"cannot read netlist {args.netlist}")
        netlist = str(Path(args.netlist).resolve())
        BUILD = ROOT / "build" / "fps_gate"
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
    return runner.run_all(tests, lambda test: run_test(test, args.timeout), args.jobs, errors,
                          began=time.monotonic())


if __name__ == "__main__":
    sys.exit(main())
