#!/usr/bin/env python3
"""Accumulation and finish pass unit tests"""

import argparse
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[4]
sys.path.insert(0, str(ROOT / "dv" / "lhr" / "unit"))
import unit_runner  # noqa: E402
from unit_runner import Unit  # noqa: E402

from dv import runner  # noqa: E402

ACCUM_LIST = "dv/fps/unit/accum/tb_ty_fps_accum.f"
TOP = "tb_ty_fps_accum"

UNITS = [
    Unit("accum_scan", ACCUM_LIST, TOP, 1, ["+test=scan"]),
    Unit("accum_scan_s2", ACCUM_LIST, TOP, 2, ["+test=scan"]),
    Unit("accum_partners", ACCUM_LIST, TOP, 1, ["+test=partners"]),
    Unit("accum_partners_s2", ACCUM_LIST, TOP, 2, ["+test=partners"]),
    Unit("accum_random", ACCUM_LIST, TOP, 1, ["+test=random"]),
    Unit("accum_random_s2", ACCUM_LIST, TOP, 2, ["+test=random"]),
    Unit("accum_rounding", ACCUM_LIST, TOP, 1, ["+test=rounding"]),
    Unit("accum_runs", ACCUM_LIST, TOP, 1, ["+test=runs"]),
    Unit("accum_one_full", ACCUM_LIST, TOP, 1, ["+test=one", "+one_points=1048575"]),
    Unit("accum_stop", ACCUM_LIST, TOP, 1, ["+test=stop"]),
    Unit("accum_stop_s2", ACCUM_LIST, TOP, 2, ["+test=stop"]),
    Unit("accum_reset", ACCUM_LIST, TOP, 1, ["+test=reset"]),
    Unit("accum_reset_s2", ACCUM_LIST, TOP, 2, ["+test=reset"]),
]

# Design modules of the testbench, started from random values
DESIGN = {TOP: ["ty_fps_accum", "ty_fps_store"]}


def main():
    parser = argparse.ArgumentParser(
        description="Run the Tychy-FPS accumulation and finish pass unit tests.")
    runner.add_arguments(parser, timeout=600, jobs=2)
    parser.add_argument("--seed", type=int, action="append", default=[],
                        help="run only the tests on this seed")
    args = parser.parse_args()

    # Select the tests
    selected = [unit for unit in runner.select(UNITS, args.patterns)
                if not args.seed or unit.seed in args.seed]
    if not selected:
        return runner.give_up("no test selected")

    # Run them in this block's own build folder
    unit_runner.BUILD = ROOT / "build" / "fps_accum"
    random_start = not args.x_start
    state = "random start state" if random_start else "unknown start state"
    print(f"running {len(selected)} accumulation tests, {args.jobs} at a time, {state}", flush=True)
    return runner.run_all(
        selected, lambda unit: unit_runner.run_unit(unit, DESIGN, args.timeout, random_start),
        args.jobs)


if __name__ == "__main__":
    sys.exit(main())
