#!/usr/bin/env python3
"""Registers, control, reader and writer smoke tests on the whole block"""

import argparse
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[4]
sys.path.insert(0, str(ROOT / "dv" / "lhr" / "unit"))
import unit_runner  # noqa: E402
from unit_runner import Unit  # noqa: E402

from dv import runner  # noqa: E402

CTL_LIST = "dv/fps/unit/ctl/tb_fps_ctl.f"
TOP = "tb_fps_ctl"

UNITS = [Unit(f"ctl_s{seed}", CTL_LIST, TOP, seed) for seed in range(1, 4)]

# Design modules of the testbench, started from random values
DESIGN = {TOP: ["ty_fps_top"]}


def main():
    parser = argparse.ArgumentParser(
        description="Run the Tychy-FPS control smoke tests.")
    runner.add_arguments(parser, timeout=600, jobs=2)
    parser.add_argument("--seed", type=int, action="append", default=[],
                        help="run only the tests on this seed")
    args = parser.parse_args()

    # Select the tests
    selected = [unit for unit in runner.select(UNITS, args.patterns)
                if not args.seed or unit.seed in args.seed]
    if not selected:
        return runner.give_up("no test selected")

    # Run them in this unit's own build folder
    unit_runner.BUILD = ROOT / "build" / "fps_ctl"
    random_start = not args.x_start
    state = "random start state" if random_start else "unknown start state"
    print(f"running {len(selected)} control smoke tests, {args.jobs} at a time, {state}",
          flush=True)
    return runner.run_all(
        selected, lambda unit: unit_runner.run_unit(unit, DESIGN, args.timeout, random_start),
        args.jobs)


if __name__ == "__main__":
    sys.exit(main())
