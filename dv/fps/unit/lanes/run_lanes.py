#!/usr/bin/env python3
"""Point store and distance lanes unit tests"""

import argparse
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[4]
sys.path.insert(0, str(ROOT))
sys.path.insert(0, str(ROOT / "dv" / "lhr" / "unit"))
from dv import runner  # noqa: E402
import unit_runner  # noqa: E402
from unit_runner import Unit  # noqa: E402

unit_runner.BUILD = ROOT / "build" / "fps_lanes"

LANES_LIST = "dv/fps/unit/lanes/tb_ty_fps_lanes.f"
TOP = "tb_ty_fps_lanes"

UNITS = [
    Unit("fps_lanes_basic", LANES_LIST, TOP, 1, ["+suite=basic"]),
    Unit("fps_lanes_rate", LANES_LIST, TOP, 2, ["+suite=rate"]),
    Unit("fps_lanes_random", LANES_LIST, TOP, 3, ["+suite=random"]),
    Unit("fps_lanes_random_s4", LANES_LIST, TOP, 4, ["+suite=random"]),
]

# Design modules of the testbench, started from random values
DESIGN = {
    TOP: ["ty_fps_store", "ty_fps_lanes"],
}


def main():
    parser = argparse.ArgumentParser(
        description="Run the Tychy-FPS point store and distance lanes unit tests.")
    runner.add_arguments(parser, timeout=600, jobs=2)
    parser.add_argument("--seed", type=int, action="append", default=[],
                        help="run only the tests on this seed")
    args = parser.parse_args()

    # Select the tests
    selected = [unit for unit in runner.select(UNITS, args.patterns)
                if not args.seed or unit.seed in args.seed]
    if not selected:
        return runner.give_up("no test selected")

    # Run them
    random_start = not args.x_start
    state = "random start state" if random_start else "unknown start state"
    print(f"running {len(selected)} point store and lanes tests, {args.jobs} at a time, {state}",
          flush=True)
    return runner.run_all(
        selected,
        lambda unit: unit_runner.run_unit(unit, DESIGN, args.timeout, random_start),
        args.jobs)


if __name__ == "__main__":
    sys.exit(main())
