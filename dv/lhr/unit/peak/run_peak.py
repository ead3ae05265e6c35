#!/usr/bin/env python3
"""Peak detection unit tests"""

import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))
from unit_runner import Unit, main  # noqa: E402

FILE_LIST = "dv/lhr/unit/peak/tb_ty_lhr_peak.f"
TOP = "tb_ty_lhr_peak"

UNITS = [
    Unit("peak_s1", FILE_LIST, TOP, 1, ["+passes=12"]),
    Unit("peak_s2", FILE_LIST, TOP, 2, ["+passes=12"]),
    Unit("peak_s3", FILE_LIST, TOP, 3, ["+passes=12"]),
    Unit("peak_s4", FILE_LIST, TOP, 4, ["+passes=24"]),
]

# Design modules of the testbench, started from random values
DESIGN = {TOP: ["ty_lhr_peak"]}

if __name__ == "__main__":
    sys.exit(main("peak detection", UNITS, DESIGN, timeout=900))
