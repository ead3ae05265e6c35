#!/usr/bin/env python3
"""Run the unit testbenches."""

import argparse
import concurrent.futures
import os
import re
import subprocess
import sys
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
SIM_RUN = ROOT / "tools" / "sim-run"

# Unit tests: name, file list, top, seed, plusargs, command run first
UNITS = [
    ("axi", "dv/unit/axi/tb_ty_axi.f", "tb_ty_axi", 1, [], None),
    ("axi_s2", "dv/unit/axi/tb_ty_axi.f", "tb_ty_axi", 2, [], None),
    ("fifo_ram", "dv/unit/fifo/tb_ty_fifo_ram.f", "tb_ty_fifo_ram", 1, [], None),
    ("fifo_2p", "dv/unit/fifo/tb_ty_fifo_2p.f", "tb_ty_fifo_2p", 1, [], None),
    ("cmd", "dv/unit/cmd/tb_ty_cmd.f", "tb_ty_cmd", 1, [], None),
    ("cmd_s4", "dv/unit/cmd/tb_ty_cmd.f", "tb_ty_cmd", 4, [], None),
    ("cmd_records", "dv/unit/cmd/tb_ty_cmd_records.f", "tb_ty_cmd_records", 1, [], None),
    ("ram", "dv/unit/ram/tb_ty_ram_sp.f", "tb_ty_ram_sp", 1, [], None),
    ("ram_hold", "dv/unit/ram/tb_ty_ram_hold.f", "tb_ty_ram_hold", 1, [], None),
    ("build", "dv/unit/build/tb_ty_build.f", "tb_ty_build", 1, [], None),
    ("build_s3", "dv/unit/build/tb_ty_build.f", "tb_ty_build", 3, [], None),
    ("qry", "dv/unit/qry/tb_ty_qry.f", "tb_ty_qry", 1, [], None),
    ("hash", "dv/unit/hash/tb_ty_hash.f", "tb_ty_hash", 1, [], None),
    ("hash_s2", "dv/unit/hash/tb_ty_hash.f", "tb_ty_hash", 2, [], None),
    ("kvc", "dv/unit/kvc/tb_kvc.f", "tb_kvc", 1, ["+queries=300"], None),
    ("kvc_s7", "dv/unit/kvc/tb_kvc.f", "tb_kvc", 7, ["+queries=300"], None),
    ("kvc_s11", "dv/unit/kvc/tb_kvc.f", "tb_kvc", 11, ["+queries=300"], None),
    ("kvc_dr01", None, None, None, [], ["python3", "dv/unit/kvc/run_planted.py"]),
    ("topk", "dv/unit/topk/tb_topk.f", "tb_topk", 1, ["+vectors=build/unit/topk/vectors.txt"],
     ["python3", "dv/unit/topk/gen_vectors.py", "--seed", "1", "--out", "build/unit/topk/vectors.txt"]),
    ("out", "dv/unit/out/tb_out.f", "tb_out", 1, ["+vectors=build/unit/out/vectors.txt"],
     ["python3", "dv/unit/out/gen_vectors.py", "--out", "build/unit/out/vectors.txt"]),
    ("fp", "dv/unit/fp/tb_fp.f", "tb_fp", 1, ["+count=20000", "+stride=1024"], None),
    ("attn", "dv/unit/attn/tb_attn.f", "tb_attn", 1, [], None),
]

# Design modules of each testbench, whose flops and memories start from random values
# drawn from the test's seed
DESIGN = {
    "tb_ty_axi": ["ty_axi_rd", "ty_axi_wr"],
    "tb_ty_fifo_ram": ["ty_fifo_ram"],
    "tb_ty_fifo_2p": ["ty_fifo_2p"],
    "tb_ty_cmd": ["ty_regs", "ty_cmd", "ty_axi_rd", "ty_axi_wr"],
    "tb_ty_cmd_records": ["ty_regs", "ty_cmd", "ty_axi_rd", "ty_axi_wr", "ty_out"],
    "tb_ty_ram_sp": ["ty_ram_sp"],
    "tb_ty_ram_hold": ["ty_ram_sp", "ty_ram_2p"],
    "tb_ty_build": ["ty_build"],
    "tb_ty_qry": ["ty_qry"],
    "tb_ty_hash": ["ty_hash"],
    "tb_kvc": ["ty_kvc"],
    "tb_topk": ["ty_dist", "ty_topk"],
    "tb_out": ["ty_out"],
    "tb_fp": ["ty_fp_add", "ty_fp_mul", "ty_fp_exp", "ty_fp_recip"],
    "tb_attn": ["ty_attn"],
}

# Start from random values; --x-start leaves the design unknown instead
random_start = True

# Units whose failure is a listed known issue: NAME: ([FAIL LINE, ...], REASON). The
# testbench must print each failed check as a line 'FAIL TEXT' and end with one closing
# 'TOP: FAIL' error, and each named line is the start of TEXT.
KNOWN = {}


def log_passes(text):
    """The verdict of a unit testbench's log: a PASS line and no FAIL line."""
    return re.search(r"\bPASS(ED)?\b", text) is not None and re.search(r"\bFAIL\b", text) is None


def known_miss(name, top, text):
    """Why a known unit's log is not a failure of its named lines alone, or ''. The run stops
    at its first error, so the closing line is reached only when no assertion or simulator
    error came first."""
    named, _ = KNOWN[name]
    fails = [line.strip() for line in text.splitlines() if re.search(r"\bFAIL\b", line)]
    if not fails or f"{top}: FAIL" not in fails[-1]:
        return f"no closing '{top}: FAIL' line as the last failure"
    checks = [line[len("FAIL "):] for line in fails[:-1] if line.startswith("FAIL ")]
    if len(checks) != len(fails) - 1:
        return "a failure that is not a 'FAIL' check line"
    other = [line for line in checks if not any(line.startswith(n) for n in named)]
    if other:
        return f"failure outside the named lines: {other[0]}"
    missing = [n for n in named if not any(line.startswith(n) for line in checks)]
    if missing:
        return f"named line '{missing[0]}' did not fail, so the listing must drop it"
    return ""


def run_unit(unit, timeout):
    name, flist, top, seed, plusargs, pre = unit
    log_dir = ROOT / "build" / "unit" / name
    log_dir.mkdir(parents=True, exist_ok=True)
    log_path = log_dir / "sim.log"
    start = time.time()
    with open(log_path, "w") as log:
        if pre:
            step = subprocess.run(pre, cwd=ROOT, stdout=log, stderr=subprocess.STDOUT,
                                  timeout=timeout)
            if step.returncode != 0:
                return name, "FAIL", "setup failed", time.time() - start
        if flist is None:
            if step.returncode != 0:
                return name, "FAIL", f"exit {step.returncode}, see {log_path.relative_to(ROOT)}", \
                    time.time() - start
            return name, "PASS", "", time.time() - start
        start_args = []
        if random_start:
            if top not in DESIGN:
                return name, "FAIL", f"no design modules listed for {top}", time.time() - start
            for module in DESIGN[top]:
                start_args += ["--random-start", module]
        # End a known unit at its first error
        env = dict(os.environ, SIM_MAX_ERRORS="1") if name in KNOWN else None
        try:
            step = subprocess.run([str(SIM_RUN), *start_args, flist, top, str(seed), *plusargs],
                                  cwd=ROOT, stdout=log, stderr=subprocess.STDOUT,
                                  timeout=timeout, env=env)
        except subprocess.TimeoutExpired:
            return name, "FAIL", "wall-clock time-out", time.time() - start
    text = log_path.read_text(errors="replace")
    passed = step.returncode == 0 and log_passes(text)
    reason = "" if passed else f"exit {step.returncode}, see {log_path.relative_to(ROOT)}"
    if name in KNOWN and not passed:
        miss = known_miss(name, top, text)
        return name, "FAIL" if miss else "KNOWN-FAIL", miss or reason, time.time() - start
    return name, "PASS" if passed else "FAIL", reason, time.time() - start


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("-k", action="append", default=[], help="run units matching a pattern")
    parser.add_argument("-j", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--timeout", type=int, default=900)
    parser.add_argument("--x-start", action="store_true",
                        help="start the design from unknown values, not from random ones")
    args = parser.parse_args()
    global random_start
    random_start = not args.x_start

    units = [u for u in UNITS if not args.k or any(re.search(k, u[0]) for k in args.k)]
    state = "random start state" if random_start else "unknown start state"
    print(f"running {len(units)} unit tests, {args.j} at a time, {state}", flush=True)

    results = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.j) as pool:
        for name, verdict, reason, secs in pool.map(lambda u: run_unit(u, args.timeout), units):
            tag = "KNOWN-PASS" if verdict == "PASS" and name in KNOWN else verdict
            note = f"  ({KNOWN[name][1]})" if name in KNOWN else ""
            print(f"{tag:10} {name:12} {secs:6.1f} s  {reason}{note}", flush=True)
            results.append((name, tag))

    # A unit listed as known that passes fails the run, because its listing no longer holds
    failed = [n for n, tag in results if tag in ("FAIL", "KNOWN-PASS")]
    known = [n for n, tag in results if tag == "KNOWN-FAIL"]
    passed = [n for n, tag in results if tag == "PASS"]
    if known:
        print(f"known failures: {len(known)} ({', '.join(known)})")
    print(f"{len(passed)} passed, {len(failed)} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
