#!/usr/bin/env python3
"""Run the peak detection unit testbench on its fixed seeds."""

import argparse
import concurrent.futures
import re
import subprocess
import sys
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parents[4]
SIM_RUN = ROOT / "tools" / "sim-run"
FILE_LIST = "dv/lhr/unit/peak/tb_ty_lhr_peak.f"
TOP = "tb_ty_lhr_peak"
DESIGN = "ty_lhr_peak"

# Tests: name, seed, plusargs
TESTS = [
    ("peak_s1", 1, ["+passes=12"]),
    ("peak_s2", 2, ["+passes=12"]),
    ("peak_s3", 3, ["+passes=12"]),
    ("peak_s4", 4, ["+passes=24"]),
]

# Tests whose failure is a listed known issue
KNOWN = {}


def run_test(test, random_start, timeout):
    name, seed, plusargs = test
    log_dir = ROOT / "build" / "lhr_peak" / name
    log_dir.mkdir(parents=True, exist_ok=True)
    log_path = log_dir / "sim.log"
    start_args = ["--random-start", DESIGN] if random_start else []
    start = time.time()
    with open(log_path, "w") as log:
        try:
            step = subprocess.run([str(SIM_RUN), *start_args, FILE_LIST, TOP, str(seed), *plusargs],
                                  cwd=ROOT, stdout=log, stderr=subprocess.STDOUT, timeout=timeout)
        except subprocess.TimeoutExpired:
            return name, False, "wall-clock time-out", time.time() - start
    text = log_path.read_text(errors="replace")
    passed = step.returncode == 0 and re.search(rf"^{TOP}: PASS\b", text, re.M) is not None \
        and re.search(r"\bFAIL\b", text) is None
    reason = "" if passed else f"exit {step.returncode}, see {log_path.relative_to(ROOT)}"
    return name, passed, reason, time.time() - start


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("-k", action="append", default=[], help="run tests matching a pattern")
    parser.add_argument("-j", type=int, default=2)
    parser.add_argument("--timeout", type=int, default=900)
    parser.add_argument("--x-start", action="store_true",
                        help="start the design from unknown values, not from random ones")
    args = parser.parse_args()

    tests = [t for t in TESTS if not args.k or any(re.search(k, t[0]) for k in args.k)]
    if not tests:
        print("no peak test matches")
        return 1
    state = "unknown start state" if args.x_start else "random start state"
    print(f"running {len(tests)} peak tests, {args.j} at a time, {state}", flush=True)

    results = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.j) as pool:
        jobs = pool.map(lambda t: run_test(t, not args.x_start, args.timeout), tests)
        for name, passed, reason, secs in jobs:
            tag = "PASS" if passed else ("KNOWN" if name in KNOWN else "FAIL")
            note = f"  ({KNOWN[name]})" if name in KNOWN and not passed else ""
            print(f"{tag:5} {name:12} {secs:6.1f} s  {reason}{note}", flush=True)
            results.append((name, passed))

    failed = [n for n, p in results if not p and n not in KNOWN]
    print(f"{sum(p for _, p in results)} passed, {len(failed)} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
