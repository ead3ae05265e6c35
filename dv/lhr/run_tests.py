#!/usr/bin/env python3
"""Tychy-LHR top-level test runner"""

import argparse
import concurrent.futures
import fcntl
import os
import re
import shutil
import subprocess
import sys
import time
from dataclasses import dataclass, field
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
TEST_LIST = ROOT / "dv" / "lhr" / "tests" / "tests.txt"
CASES = ROOT / "dv" / "lhr" / "tests" / "cases"
BUILD = ROOT / "build" / "lhr_tests"
FILELIST = "dv/lhr/tb/tb_lhr.f"
SIM_RUN = "tools/sim-run"
DESIGN_TOP = "ty_lhr_top"
TB_TOP = "tb_lhr_top"
TAIL_LINES = 20
PLUSARG_RE = re.compile(r"^\+(aw_bp|w_bp|b_lat_min|b_lat_max|max_cycles)=\d+$")


@dataclass
class Test:
    name: str
    case: str
    seed: int
    plusargs: list
    known: str
    line_no: int


@dataclass
class Outcome:
    test: Test
    passed: bool
    reason: str = ""
    tail: list = field(default_factory=list)
    targets: list = field(default_factory=list)
    seconds: float = 0.0


# The design's flops and memories start from random values drawn from each test's seed.
# --x-start leaves them unknown instead.
random_start = True


def parse_list(path):
    """Read the test list; every malformed line is an error."""
    tests = []
    errors = []
    names = set()
    for line_no, raw in enumerate(path.read_text().splitlines(), 1):
        text = raw
        known = ""
        if "#" in text:
            text, comment = text.split("#", 1)
            comment = comment.strip()
            if comment.startswith("known:"):
                known = comment[len("known:"):].strip() or "no reason given"
        words = text.split()
        if not words:
            continue
        if len(words) < 3:
            errors.append(f"{path.name} line {line_no}: needs NAME CASE SEED")
            continue
        name, case, seed_text = words[:3]
        try:
            seed = int(seed_text, 0)
        except ValueError:
            errors.append(f"{path.name} line {line_no}: bad seed '{seed_text}'")
            continue
        bad = [w for w in words[3:] if not PLUSARG_RE.match(w)]
        if bad:
            errors.append(f"{path.name} line {line_no}: cannot use {' '.join(bad)}")
            continue
        if name in names:
            errors.append(f"{path.name} line {line_no}: test '{name}' listed twice")
            continue
        names.add(name)
        tests.append(Test(name, case, seed, words[3:], known, line_no))
    return tests, errors


def tail(path, lines=TAIL_LINES):
    try:
        return path.read_text(errors="replace").splitlines()[-lines:]
    except OSError:
        return [f"({path} not written)"]


def last_line(path):
    for line in reversed(tail(path, 5)):
        if line.strip():
            return line.strip()
    return ""


def run_step(command, log_path, timeout):
    """Run one step from the repository root; return an error text or ''."""
    with open(log_path, "w") as log:
        log.write("$ " + " ".join(command) + "\n")
        log.flush()
        try:
            result = subprocess.run(command, cwd=ROOT, stdout=log, stderr=subprocess.STDOUT,
                                    timeout=timeout, check=False)
        except subprocess.TimeoutExpired:
            return f"timed out after {timeout} s"
        except OSError as error:
            return f"could not start: {error}"
    if result.returncode != 0:
        return f"exit status {result.returncode}"
    return ""


def run_test(test, timeout):
    # Another run of the same test, from another shell, waits for this one
    BUILD.mkdir(parents=True, exist_ok=True)
    with open(BUILD / f"{test.name}.lock", "w") as lock:
        fcntl.flock(lock, fcntl.LOCK_EX)
        return run_locked(test, timeout)


def run_locked(test, timeout):
    start = time.monotonic()
    out_dir = BUILD / test.name
    rel_dir = out_dir.relative_to(ROOT)
    case_json = CASES / f"{test.case}.json"
    case_rel = case_json.relative_to(ROOT)

    def failed(reason, log_path, targets=()):
        lines = [f"--- {log_path.relative_to(ROOT)}"] + tail(log_path)
        return Outcome(test, False, reason, lines, list(targets), time.monotonic() - start)

    # Start from an empty folder so that no old result is read
    shutil.rmtree(out_dir, ignore_errors=True)
    out_dir.mkdir(parents=True)
    if not case_json.is_file():
        return Outcome(test, False, f"missing case file {case_rel}", [], [],
                       time.monotonic() - start)

    # Generate the case
    gen_log = out_dir / "gen.log"
    error = run_step([sys.executable, "-m", "dv.lhr.gen_case", str(case_rel),
                      "--seed", str(test.seed), "--out", str(rel_dir)], gen_log, timeout)
    if error:
        return failed(f"case generation: {error}", gen_log)

    # Simulate
    sim_out = out_dir / "sim.out"
    sim_log = out_dir / "sim.log"
    command = [SIM_RUN]
    if random_start:
        command += ["--random-start", DESIGN_TOP]
    command += [FILELIST, TB_TOP, str(test.seed), f"+dir={rel_dir}"] + test.plusargs
    error = run_step(command, sim_out, timeout)
    verdict = last_line(sim_log)
    if error:
        return failed(f"simulation: {error}, sim.log ends '{verdict or 'empty'}'", sim_out)
    if verdict != "SIM PASS":
        return failed(f"simulation: sim.log ends '{verdict or 'empty'}'", sim_out)

    # Check the results against the model
    check_log = out_dir / "check.log"
    error = run_step([sys.executable, "-m", "dv.lhr.check_case", str(case_rel),
                      "--dir", str(rel_dir)], check_log, timeout)
    lines = tail(check_log, 100000)
    targets = [line for line in lines if line.startswith("TARGET ")]
    if error:
        return failed(f"check: {error}", check_log, targets)
    if not any(line.strip() == "CHECK PASS" for line in lines):
        return failed("check: no CHECK PASS line", check_log, targets)

    return Outcome(test, True, "", [], targets, time.monotonic() - start)


def main():
    parser = argparse.ArgumentParser(description="Run the Tychy-LHR top-level tests.")
    parser.add_argument("-k", dest="patterns", action="append", default=[],
                        help="run only tests whose name matches this regular expression")
    parser.add_argument("-j", dest="jobs", type=int, default=len(os.sched_getaffinity(0)),
                        help="tests run in parallel")
    parser.add_argument("--list", default=str(TEST_LIST), help="test list")
    parser.add_argument("--timeout", type=int, default=1200,
                        help="wall-clock limit of each step in seconds")
    parser.add_argument("--build", default=None,
                        help="folder of the test folders (default build/lhr_tests)")
    parser.add_argument("--x-start", action="store_true",
                        help="start the design from unknown values, not from random ones")
    args = parser.parse_args()
    global random_start, BUILD
    random_start = not args.x_start
    if args.build:
        BUILD = Path(args.build).resolve()
    if ROOT not in BUILD.parents:
        print(f"the build folder must lie inside {ROOT}")
        print("0 passed, 1 failed")
        return 1

    list_path = Path(args.list)
    if not list_path.is_file():
        print(f"cannot read test list {list_path}")
        print("0 passed, 1 failed")
        return 1
    tests, errors = parse_list(list_path)
    for error in errors:
        print(f"FAIL {error}")
    if args.patterns:
        tests = [t for t in tests if any(re.search(p, t.name) for p in args.patterns)]
    if not tests and not errors:
        print("no test selected")
        print("0 passed, 1 failed")
        return 1

    start = "random start state" if random_start else "unknown start state"
    print(f"running {len(tests)} tests, {args.jobs} at a time, {start}", flush=True)
    began = time.monotonic()
    outcomes = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        futures = {pool.submit(run_test, t, args.timeout): t for t in tests}
        for future in concurrent.futures.as_completed(futures):
            test = futures[future]
            try:
                outcome = future.result()
            except Exception as error:  # a crash of the runner itself is a failure
                outcome = Outcome(test, False, f"runner error: {error!r}")
            outcomes.append(outcome)
            seconds = f"{outcome.seconds:.0f} s"
            if outcome.passed and test.known:
                print(f"KNOWN-PASS {test.name} ({seconds}): listed as known ({test.known})",
                      flush=True)
            elif outcome.passed:
                print(f"PASS {test.name} ({seconds})", flush=True)
            else:
                label = "KNOWN-FAIL" if test.known else "FAIL"
                print(f"{label} {test.name} ({seconds}): {outcome.reason}", flush=True)
                if test.known:
                    print(f"  known issue: {test.known}")
                for line in outcome.tail:
                    print(f"  | {line}")
            for line in outcome.targets:
                print(f"  {line}")
            sys.stdout.flush()

    failed_names = sorted(o.test.name for o in outcomes if not o.passed and not o.test.known)
    if failed_names:
        print("failed: " + " ".join(failed_names))
    passed = sum(o.passed for o in outcomes)
    known_failed = sum(not o.passed and bool(o.test.known) for o in outcomes)
    failed = sum(not o.passed and not o.test.known for o in outcomes) + len(errors)
    print(f"wall time {time.monotonic() - began:.0f} s")
    print(f"{known_failed} known failures")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
