#!/usr/bin/env python3
"""Voxel pass unit tests"""

import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[4]
sys.path.insert(0, str(ROOT / "dv" / "lhr" / "unit"))
import unit_runner  # noqa: E402
from unit_runner import Unit, main  # noqa: E402

unit_runner.BUILD = ROOT / "build" / "fps_vox"

VOX_LIST = "dv/fps/unit/vox/tb_ty_fps_vox.f"
TOP = "tb_ty_fps_vox"

UNITS = [
    Unit("fps_vox", VOX_LIST, TOP, 1),
    Unit("fps_vox_s2", VOX_LIST, TOP, 2),
    Unit("fps_vox_s3", VOX_LIST, TOP, 3),
]

# Design modules of the testbench, started from random values
DESIGN = {
    TOP: ["ty_fps_vox"],
}

if __name__ == "__main__":
    sys.exit(main("voxel pass", UNITS, DESIGN, timeout=600))
