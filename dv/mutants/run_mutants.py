#!/usr/bin/env python3
"""Apply each mutant of the table to a copy of the RTL and run its test."""

import argparse
import concurrent.futures
import hashlib
import importlib.util
import os
import re
import resource
import shutil
import signal
import subprocess
import sys
import threading
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv" / "mutants" / "mutants.txt"
WORK = ROOT / "build" / "mutants"
COPIED = ["rtl", "dv", "tools"]
COLUMNS = ["id", "file", "line", "kind", "operator", "test", "status", "old", "new"]
SLANG = os.environ.get("SLANG", "slang")
LOAD_LOCK = threading.Lock()

# A mutant can keep a testbench printing forever, so every file is capped in size
LOG_LIMIT = 1 << 30

# Statuses of survivors that are closed: at most two waived, and proved equivalents
CLOSED = ("waived", "equivalent")

# Each block's table, work folder, file list and top
BLOCKS = {
    "pta": (TABLE, WORK, "rtl/ty_pta.f", "ty_pta_top"),
    "lhr": (ROOT / "dv" / "lhr" / "mutants.txt", WORK / "lhr", "rtl/ty_lhr.f", "ty_lhr_top"),
    "fps": (ROOT / "dv" / "fps" / "mutants.txt", WORK / "fps", "rtl/ty_fps.f", "ty_fps_top"),
}
FILE_LIST, TOP = BLOCKS["pta"][2:]
BLOCK = "pta"

# Simulation models of the memory macros, which the wrappers reach outside synthesis
MODELS_LIST = "rtl/ty_macro_models.f"

# Tychy-LHR runners: script, arguments that select one test, its logs (the simulator's
# first) and its summary line
LHR_RUNNERS = {
    "hist": ("dv/lhr/unit/hist/run_hist.py", ["-k", "^{name}$", "--timeout", "{timeout}"],
             ["build/lhr_unit/{name}/sim.log"], r"^1 passed, 0 failed$"),
    "peak": ("dv/lhr/unit/peak/run_peak.py", ["-k", "^{name}$", "--timeout", "{timeout}"],
             ["build/lhr_unit/{name}/sim.log"], r"^1 passed, 0 failed$"),
    "range": ("dv/lhr/unit/range/run_range.py", ["--seed", "{seed}"],
              ["build/lhr_unit/range_s{seed}/sim.log"], r"^1 passed, 0 failed$"),
    "wr": ("dv/lhr/unit/wr/run_wr.py", ["--seed", "{seed}"],
           ["build/lhr_unit/wr_s{seed}/sim.log"], r"^1 passed, 0 failed$"),
    "top": ("dv/lhr/run_tests.py", ["-k", "^{name}$", "-j", "1", "--timeout", "{timeout}"],
            ["build/lhr_tests/{name}/sim.out", "build/lhr_tests/{name}/check.log"],
            r"^1 passed, 0 failed$"),
}
# Tychy-FPS runners, in the same form
FPS_RUNNERS = {
    "vox": ("dv/fps/unit/vox/run_vox.py", ["-k", "^{name}$", "--timeout", "{timeout}"],
            ["build/fps_vox/{name}/sim.log"], r"^1 passed, 0 failed$"),
    "accum": ("dv/fps/unit/accum/run_accum.py", ["-k", "^{name}$", "--timeout", "{timeout}"],
              ["build/fps_accum/{name}/sim.log"], r"^1 passed, 0 failed$"),
    "lanes": ("dv/fps/unit/lanes/run_lanes.py", ["-k", "^{name}$", "--timeout", "{timeout}"],
              ["build/fps_lanes/{name}/sim.log"], r"^1 passed, 0 failed$"),
    "top": ("dv/fps/run_tests.py", ["-k", "^{name}$", "-j", "1", "--timeout", "{timeout}"],
            ["build/fps_tests/{name}/sim.out", "build/fps_tests/{name}/check.log"],
            r"^1 passed, 0 failed$"),
}
RUNNERS = {"lhr": LHR_RUNNERS, "fps": FPS_RUNNERS}
LHR_TIMEOUT_WORDS = ("time-out", "timed out")

# Errors at which a simulation of Tychy-LHR ends, because some mutants fail an
# assertion on every cycle and would fill the log before the watchdog
LHR_MAX_ERRORS = "200"


def read_table(path):
    rows = []
    for number, line in enumerate(path.read_text().splitlines(), 1):
        if not line.strip() or line.startswith("#"):
            continue
        fields = line.split("\t")
        if fields[0] == "id":
            continue
        if len(fields) != len(COLUMNS):
            raise SystemExit(f"{path.name} line {number}: expected {len(COLUMNS)} columns")
        rows.append(dict(zip(COLUMNS, fields)))
    return rows


def make_copy(folder, rev):
    """Copy the design and tests from the work tree, or from a commit when rev is set."""
    shutil.rmtree(folder, ignore_errors=True)
    folder.mkdir(parents=True)
    if rev:
        archive = subprocess.run(["git", "archive", "--format=tar", rev, *COPIED], cwd=ROOT,
                                 capture_output=True, check=True)
        subprocess.run(["tar", "-x", "-C", str(folder)], input=archive.stdout, check=True)
        return
    for item in COPIED:
        shutil.copytree(ROOT / item, folder / item,
                        ignore=shutil.ignore_patterns("__pycache__", "*.pyc"))


def apply(row, folder):
    """Change the one line in the copy; return (line number, note) or (None, reason)."""
    path = folder / row["file"]
    if not path.is_file():
        return None, "file gone"
    lines = path.read_text().splitlines(keepends=True)
    number = int(row["line"])
    if 1 <= number <= len(lines) and lines[number - 1].strip() == row["old"]:
        at, note = number - 1, ""
    else:
        hits = [i for i, text in enumerate(lines) if text.strip() == row["old"]]
        if not hits:
            return None, "line gone"
        at = min(hits, key=lambda i: abs(i - (number - 1)))
        note = f"line moved to {at + 1}" + (f", nearest of {len(hits)}" if len(hits) > 1 else "")
    text = lines[at]
    indent = text[:len(text) - len(text.lstrip())]
    ending = text[len(text.rstrip("\r\n")):]
    lines[at] = indent + row["new"] + ending
    path.write_text("".join(lines))
    return at + 1, note


def load_module(path, name):
    with LOAD_LOCK:
        spec = importlib.util.spec_from_file_location(name, path)
        module = importlib.util.module_from_spec(spec)
        sys.modules[name] = module
        spec.loader.exec_module(module)
    return module


def run_test(test, folder, tag, timeout):
    """Run one test inside a copy, by the project's own runners loaded from that copy.

    Returns (verdict, detail, log) with verdict pass, fail, timeout or error.
    """
    group, name = test.split("/", 1)
    if group == "unit":
        runner = load_module(folder / "dv" / "unit" / "run_units.py", f"units_{tag}")
        unit = next((u for u in runner.UNITS if u[0] == name), None)
        if unit is None:
            return "error", f"no unit test named {name}", None
        log = folder / "build" / "unit" / name / "sim.log"
        try:
            _, verdict, reason, _ = runner.run_unit(unit, timeout)
        except subprocess.TimeoutExpired:
            return "timeout", "set-up step timed out", log
        if verdict not in ("PASS", "FAIL", "KNOWN-FAIL"):
            return "error", f"the unit runner gave the verdict {verdict!r}", log
        if verdict == "PASS":
            return "pass", "", log
        if "time-out" in reason:
            return "timeout", reason, log
        if reason == "setup failed":
            return "error", "setup step failed", log
        return "fail", reason, log
    if group == "top":
        runner = load_module(folder / "dv" / "run_tests.py", f"tests_{tag}")
        tests, errors = runner.parse_list(runner.TEST_LIST)
        if errors:
            return "error", "; ".join(errors), None
        entry = next((t for t in tests if t.name == name), None)
        if entry is None:
            return "error", f"no top-level test named {name}", None
        log = folder / "build" / "tests" / name / "sim.out"
        outcome = runner.run_test(entry, timeout)
        if outcome.passed:
            return "pass", "", log
        if "timed out" in outcome.reason:
            return "timeout", outcome.reason, log
        if outcome.reason.startswith(("simulation:", "check:")):
            return "fail", outcome.reason, log
        return "error", outcome.reason, log
    return "error", f"unknown test group in {test}", None


def first_error(log):
    """First line of a log that tells why the test failed."""
    if log is None or not log.is_file():
        return ""
    lines = log.read_text(errors="replace").splitlines()
    for pattern in (r"^\s*(error|fatal)\b|\berror:", r"fail|mismatch|watchdog|expected"):
        for text in lines:
            if re.search(pattern, text, re.I) and not re.search(r"warning", text, re.I):
                return text.strip()[:160]
    return ""


def run_runner_test(test, folder, timeout):
    """Run one Tychy-LHR or Tychy-FPS test inside a copy, by its runner's own option that selects it.

    Returns (verdict, detail, log) with verdict pass, fail, timeout or error.
    """
    group, name = test.split("/", 1)
    runners = RUNNERS[BLOCK]
    if group not in runners:
        return "error", f"unknown test group in {test}", None
    script, options, log_names, summary = runners[group]
    seed = re.fullmatch(r"seed(\d+)", name)
    fields = {"name": name, "seed": seed.group(1) if seed else "", "timeout": timeout}
    if "{seed}" in " ".join(options) and not seed:
        return "error", f"{test} names no seed", None
    command = [sys.executable, script] + [o.format(**fields) for o in options]
    log, *other_logs = [folder / name.format(**fields) for name in log_names]

    # Run the runner in a session of its own, so that a time-out ends the simulator too
    environment = dict(os.environ, SIM_MAX_ERRORS=LHR_MAX_ERRORS)
    runner = subprocess.Popen(command, cwd=folder, stdout=subprocess.PIPE, env=environment,
                              stderr=subprocess.STDOUT, text=True, start_new_session=True)
    try:
        output, _ = runner.communicate(timeout=3 * timeout + 60)
    except subprocess.TimeoutExpired:
        os.killpg(runner.pid, signal.SIGKILL)
        runner.communicate()
        return "timeout", f"runner passed the {3 * timeout + 60} s limit", log
    (folder / "build").mkdir(exist_ok=True)
    (folder / "build" / f"runner_{group}_{name}.log").write_text(output)
    lines = [line.strip() for line in output.splitlines()]
    if runner.returncode == 0 and any(re.match(summary, line) for line in lines):
        return "pass", "", log
    if any(word in line for line in lines for word in LHR_TIMEOUT_WORDS):
        return "timeout", "the runner reports a time-out", log
    if not log.is_file():
        return "error", f"runner exit {runner.returncode} and no log {log.relative_to(folder)}", log
    if re.search(r"^(Traceback|no .* match|no test selected)", output, re.M):
        return "error", f"runner exit {runner.returncode}: {lines[-1] if lines else ''}", log
    details = [first_error(path) for path in [log, *other_logs]]
    return "fail", next((d for d in details if d), f"runner exit {runner.returncode}"), log


def builds(folder):
    """Elaborate the shipped design in the copy; return '' or the first error."""
    result = subprocess.run([SLANG, "-q", "-f", FILE_LIST, "-f", MODELS_LIST, "--top", TOP],
                            cwd=folder, capture_output=True, text=True)
    if result.returncode == 0:
        return ""
    text = (result.stdout + result.stderr).strip().splitlines()
    errors = [line for line in text if "error:" in line]
    return (errors or text or [f"exit status {result.returncode}"])[0]


def compile_error_at(log, row, line):
    """A simulator diagnostic on the mutated line means the copy did not build."""
    if log is None or not log.is_file():
        return False
    mark = f"{row['file']}:{line}"
    return any(mark in text and "error" in text.lower()
               for text in log.read_text(errors="replace").splitlines())


def run_any_test(test, folder, tag, timeout):
    if BLOCK in RUNNERS:
        return run_runner_test(test, folder, timeout)
    return run_test(test, folder, tag, timeout)


def run_mutant(row, timeout, baseline, rev):
    start = time.monotonic()
    folder = WORK / row["id"]
    make_copy(folder, rev)
    line, note = apply(row, folder)
    if line is None:
        return row, "gone", note, time.monotonic() - start
    error = builds(folder)
    if error:
        return row, "no build", error, time.monotonic() - start
    base = baseline.get(row["test"])
    if base != "pass":
        return row, "error", f"{row['test']} fails without the mutant", time.monotonic() - start
    verdict, detail, log = run_any_test(row["test"], folder, row["id"], timeout)
    if verdict == "fail" and log is not None and log.is_file() and \
            log.stat().st_size >= LOG_LIMIT:
        verdict, detail = "timeout", f"log reached {LOG_LIMIT >> 20} MiB, the run was cut"
    if verdict == "fail" and compile_error_at(log, row, line):
        verdict, detail = "no build", "the simulator refused the mutated line"
    result = {"fail": "killed", "pass": "survived", "timeout": "timeout"}.get(verdict, verdict)
    if note:
        detail = f"{note}; {detail}" if detail else note
    return row, result, detail, time.monotonic() - start


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--block", choices=sorted(BLOCKS), default="pta",
                        help="block whose table, design and tests are used")
    parser.add_argument("-j", type=int, default=os.cpu_count() or 2, help="mutants at a time")
    parser.add_argument("-k", action="append", default=[], help="run only ids matching")
    parser.add_argument("--table", default="", help="mutant table, the block's own unless set")
    parser.add_argument("--timeout", type=int, default=300,
                        help="wall-clock limit of each step in seconds")
    parser.add_argument("--rev", default="",
                        help="take the design and tests from this commit, not the work tree")
    parser.add_argument("--allowed", type=int, default=0,
                        help="open survivors that still pass the run")
    parser.add_argument("--work", default="",
                        help="folder for the copies, the block's folder in build/mutants unless set")
    args = parser.parse_args()

    # Select the block
    global WORK, FILE_LIST, TOP, BLOCK
    BLOCK = args.block
    table_path, WORK, FILE_LIST, TOP = BLOCKS[args.block]
    if args.work:
        WORK = Path(args.work).resolve()

    resource.setrlimit(resource.RLIMIT_FSIZE, (LOG_LIMIT, LOG_LIMIT))
    table = Path(args.table) if args.table else table_path
    if not table.is_file():
        print(f"cannot read {table}")
        return 1
    digest = hashlib.sha256(table.read_bytes()).hexdigest()[:16]
    rows = read_table(table)
    if args.k:
        rows = [r for r in rows if any(re.search(k, r["id"]) for k in args.k)]
    if not rows:
        print("no mutant selected")
        return 1
    WORK.mkdir(parents=True, exist_ok=True)
    begin = time.monotonic()

    # Rows that left the table
    left = [r for r in rows if r["status"].startswith(("gone", "no build"))]
    rows = [r for r in rows if r not in left]
    for row in left:
        print(f"{row['id']} left      {row['status']}", flush=True)

    # Each named test must pass on the unchanged copy first
    tests = sorted({r["test"] for r in rows})
    source = f"commit {args.rev}" if args.rev else "the work tree"
    print(f"table {table.name} sha256 {digest}: {len(rows)} mutants, "
          f"{len(tests)} tests, {args.j} at a time, design from {source}", flush=True)
    base_folder = WORK / "base"
    make_copy(base_folder, args.rev)
    error = builds(base_folder)
    if error:
        print(f"the design does not build without a mutant: {error}")
        print("summary: no mutant judged")
        return 1
    baseline = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.j) as pool:
        futures = {pool.submit(run_any_test, t, base_folder, "base_" + re.sub(r"\W", "_", t),
                               args.timeout): t for t in tests}
        for future in concurrent.futures.as_completed(futures):
            test = futures[future]
            verdict, detail, _ = future.result()
            baseline[test] = verdict
            print(f"baseline {test}: {verdict} {detail}".rstrip(), flush=True)

    # Mutants
    results = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.j) as pool:
        futures = [pool.submit(run_mutant, r, args.timeout, baseline, args.rev) for r in rows]
        for future in concurrent.futures.as_completed(futures):
            try:
                row, result, detail, seconds = future.result()
            except Exception as error:  # a crash of this script is an error, never a kill
                print(f"runner error: {error!r}", flush=True)
                results.append((None, "error", repr(error), 0.0))
                continue
            closed = row["status"].split(":")[0] if row["status"].startswith(CLOSED) else ""
            label = result + (f" ({closed})" if closed and result == "survived" else "")
            print(f"{row['id']} {label:17} {row['test']:28} {seconds:6.1f} s  "
                  f"{row['file']}:{row['line']} {row['operator']}  {detail}".rstrip(),
                  flush=True)
            results.append((row, result, detail, seconds))

    # Summary
    results.sort(key=lambda r: r[0]["id"] if r[0] else "")
    count = {}
    for _, result, _, _ in results:
        count[result] = count.get(result, 0) + 1
    open_rows = [r for r, result, _, _ in results
                 if r and (result == "timeout" or
                           (result == "survived" and not r["status"].startswith(CLOSED)))]
    waived = [r for r, result, _, _ in results
              if r and result == "survived" and r["status"].startswith("waived")]
    proved = [r for r, result, _, _ in results
              if r and result == "survived" and r["status"].startswith("equivalent")]
    waived_rows = [r for r in read_table(table) if r["status"].startswith("waived")]
    unrecorded = [r for r, result, _, _ in results if r and result in ("gone", "no build")]
    errors = [r for r, result, _, _ in results if result == "error"]
    summary = ", ".join(f"{n} {k}" for k, n in sorted(count.items()))
    elapsed = time.monotonic() - begin
    with open(WORK / "results.txt", "w") as out:
        out.write(f"table sha256 {digest}\n")
        for row, result, detail, seconds in results:
            if row:
                out.write(f"{row['id']}\t{result}\t{row['test']}\t{seconds:.1f}\t{detail}\n")
        out.write(f"summary: {summary}; {len(left)} left; {elapsed:.0f} s\n")
    print(f"summary: {summary}; {len(left)} left the table; {len(waived)} waived; "
          f"{len(proved)} proved equivalent; {elapsed:.0f} s")
    usage = resource.getrusage(resource.RUSAGE_CHILDREN)
    print(f"CPU time {(usage.ru_utime + usage.ru_stime) / 60:.1f} min (user and system, "
          f"every finished child process)")
    status = 0
    if errors:
        print(f"{len(errors)} mutants could not be judged")
        status = 1
    if unrecorded:
        print("record these in the table as gone or no build: "
              + " ".join(r["id"] for r in unrecorded))
        status = 1
    if len(waived_rows) > 2:
        print(f"{len(waived_rows)} rows are waived, more than two: "
              + " ".join(r["id"] for r in waived_rows))
        status = 1
    if len(open_rows) > args.allowed:
        print(f"{len(open_rows)} open survivors or time-outs, more than {args.allowed}: "
              + " ".join(r["id"] for r in open_rows))
        status = 1
    elif open_rows:
        print("open survivors: " + " ".join(r["id"] for r in open_rows))
    return status


if __name__ == "__main__":
    sys.exit(main())
