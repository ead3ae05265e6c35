#!/usr/bin/env python3
"""Run the Tychy-LHR ingest and histogram unit testbenches."""

import argparse
import concurrent.futures
import os
import re
import subprocess
import sys
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parents[4]
SIM_RUN = ROOT / "tools" / "sim-run"

# Unit tests: name, file list, top, seed, plusargs
UNITS = [
    ("lhr_hist", "dv/lhr/unit/hist/tb_ty_lhr_hist.f", "tb_ty_lhr_hist", 1, []),
    ("lhr_hist_s2", "dv/lhr/unit/hist/tb_ty_lhr_hist.f", "tb_ty_lhr_hist", 2, []),
    ("lhr_ingest", "dv/lhr/unit/hist/tb_ty_lhr_ingest.f", "tb_ty_lhr_ingest", 1, []),
    ("lhr_ingest_s2", "dv/lhr/unit/hist/tb_ty_lhr_ingest.f", "tb_ty_lhr_ingest", 2, []),
    ("lhr_ingest_s3", "dv/lhr/unit/hist/tb_ty_lhr_ingest.f", "tb_ty_lhr_ingest", 3, []),
]

# Design modules of each testbench, whose flops and memories start from random values
DESIGN = {
    "tb_ty_lhr_hist": ["ty_lhr_hist"],
    "tb_ty_lhr_ingest": ["ty_lhr_ingest", "ty_lhr_hist"],
}

# Units whose failure is a listed known issue, with the reason
KNOWN = {}


def run_unit(unit, timeout, random_start):
    name, flist, top, seed, plusargs = unit
    log_dir = ROOT / "build" / "unit" / name
    log_dir.mkdir(parents=True, exist_ok=True)
    log_path = log_dir / "sim.log"
    start = time.time()
    start_args = []
    if random_start:
        if top not in DESIGN:
            return name, False, f"no design modules listed for {top}", 0.0
        for module in DESIGN[top]:
            start_args += ["--random-start", module]
    command = [str(SIM_RUN), *start_args, flist, top, str(seed), *plusargs]
    with open(log_path, "w") as log:
        try:
            step = subprocess.run(command, cwd=ROOT, stdout=log, stderr=subprocess.STDOUT,
                                  timeout=timeout)
        except subprocess.TimeoutExpired:
            return name, False, "wall-clock time-out", time.time() - start
    text = log_path.read_text(errors="replace")
    passed = step.returncode == 0 and re.search(r"\bPASS\b", text) is not None \
        and re.search(r"\bFAIL\b", text) is None
    reason = "" if passed else f"exit {step.returncode}, see {log_path.relative_to(ROOT)}"
    return name, passed, reason, time.time() - start


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("-k", action="append", default=[], help="run units matching a pattern")
    parser.add_argument("-j", type=int, default=2)
    parser.add_argument("--timeout", type=int, default=1800)
    parser.add_argument("--x-start", action="store_true",
                        help="start the design from unknown values, not from random ones")
    args = parser.parse_args()

    units = [u for u in UNITS if not args.k or any(re.search(k, u[0]) for k in args.k)]
    if not units:
        print("no unit test matches", flush=True)
        return 1
    state = "unknown start state" if args.x_start else "random start state"
    print(f"running {len(units)} ingest and histogram unit tests, {args.j} at a time, {state}", flush=True)

    results = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.j) as pool:
        jobs = [pool.submit(run_unit, u, args.timeout, not args.x_start) for u in units]
        for job in concurrent.futures.as_completed(jobs):
            name, passed, reason, secs = job.result()
            tag = "PASS" if passed else ("KNOWN" if name in KNOWN else "FAIL")
            note = f"  ({KNOWN[name]})" if name in KNOWN and not passed else ""
            print(f"{tag:5} {name:14} {secs:6.1f} s  {reason}{note}", flush=True)
            results.append((name, passed))

    failed = [n for n, p in results if not p and n not in KNOWN]
    known = [n for n, p in results if not p and n in KNOWN]
    if known:
        print(f"known failures: {len(known)} ({', '.join(sorted(known))})")
    print(f"{len(results) - len(failed) - len(known)} passed, {len(failed)} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
