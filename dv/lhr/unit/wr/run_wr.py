#!/usr/bin/env python3
"""Run the registers and ring writer testbench on its seeds."""

import argparse
import subprocess
import sys
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parents[4]
SEEDS = [1, 2, 3, 4, 5, 6]
DESIGN = ["ty_lhr_regs", "ty_lhr_wr"]
TIMEOUT_S = 600


def run(seed):
    log_dir = ROOT / "build" / "lhr_unit" / f"wr_s{seed}"
    log_dir.mkdir(parents=True, exist_ok=True)
    log_path = log_dir / "sim.log"
    command = [str(ROOT / "tools" / "sim-run")]
    for module in DESIGN:
        command += ["--random-start", module]
    command += ["dv/lhr/unit/wr/tb_lhr_wr.f", "tb_lhr_wr", str(seed)]
    start = time.time()
    with open(log_path, "w") as log:
        try:
            result = subprocess.run(command, cwd=ROOT, stdout=log, stderr=subprocess.STDOUT,
                                    timeout=TIMEOUT_S)
            code = result.returncode
        except subprocess.TimeoutExpired:
            code = None
    text = log_path.read_text(errors="replace")
    passed = code == 0 and "tb_lhr_wr: PASS" in text
    reason = "" if passed else ("time-out" if code is None else f"exit {code}")
    print(f"wr seed {seed}: {'PASS' if passed else 'FAIL'} {reason} "
          f"({time.time() - start:.0f} s, {log_path.relative_to(ROOT)})", flush=True)
    return passed


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--seed", type=int, action="append", choices=SEEDS,
                        help="run only this seed (repeatable)")
    args = parser.parse_args()
    results = [run(seed) for seed in args.seed or SEEDS]
    print(f"wr: {sum(results)} of {len(results)} passed", flush=True)
    return 0 if all(results) else 1


if __name__ == "__main__":
    sys.exit(main())
