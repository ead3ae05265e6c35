#!/usr/bin/env python3
"""Registers and ring writer unit tests"""

import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))
from unit_runner import Unit, main  # noqa: E402

FILE_LIST = "dv/lhr/unit/wr/tb_lhr_wr.f"
TOP = "tb_lhr_wr"

UNITS = [Unit(f"wr_s{seed}", FILE_LIST, TOP, seed) for seed in range(1, 7)]

# Design modules of the testbench, started from random values
DESIGN = {TOP: ["ty_lhr_regs", "ty_lhr_wr"]}

if __name__ == "__main__":
    sys.exit(main("registers and ring writer", UNITS, DESIGN, timeout=600))
