#!/usr/bin/env python3
"""Ranging unit tests"""

import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))
from unit_runner import Unit, main  # noqa: E402

FILE_LIST = "dv/lhr/unit/range/tb_lhr_range.f"
TOP = "tb_lhr_range"

UNITS = [Unit(f"range_s{seed}", FILE_LIST, TOP, seed) for seed in range(1, 9)]

# Design modules of the testbench, started from random values
DESIGN = {TOP: ["ty_lhr_range"]}

if __name__ == "__main__":
    sys.exit(main("ranging", UNITS, DESIGN, timeout=600))
