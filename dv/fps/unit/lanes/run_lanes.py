#!/usr/bin/env python3
"""Point store and distance lanes unit tests"""

import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[4]
sys.path.insert(0, str(ROOT / "dv" / "lhr" / "unit"))
import unit_runner  # noqa: E402
from unit_runner import Unit, main  # noqa: E402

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

if __name__ == "__main__":
    sys.exit(main("point store and distance lanes", UNITS, DESIGN, timeout=600))
