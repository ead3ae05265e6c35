#!/usr/bin/env python3
"""Ingest and histogram unit tests"""

import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))
from unit_runner import Unit, main  # noqa: E402

HIST_LIST = "dv/lhr/unit/hist/tb_ty_lhr_hist.f"
INGEST_LIST = "dv/lhr/unit/hist/tb_ty_lhr_ingest.f"

UNITS = [
    Unit("lhr_hist", HIST_LIST, "tb_ty_lhr_hist", 1),
    Unit("lhr_hist_s2", HIST_LIST, "tb_ty_lhr_hist", 2),
    Unit("lhr_ingest", INGEST_LIST, "tb_ty_lhr_ingest", 1),
    Unit("lhr_ingest_s2", INGEST_LIST, "tb_ty_lhr_ingest", 2),
    Unit("lhr_ingest_s3", INGEST_LIST, "tb_ty_lhr_ingest", 3),
]

# Design modules of each testbench, started from random values
DESIGN = {
    "tb_ty_lhr_hist": ["ty_lhr_hist"],
    "tb_ty_lhr_ingest": ["ty_lhr_ingest", "ty_lhr_hist"],
}

if __name__ == "__main__":
    sys.exit(main("ingest and histogram", UNITS, DESIGN, timeout=1800))
