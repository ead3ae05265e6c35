#!/usr/bin/env python3
"""Line and branch coverage of the RTL"""

import argparse
import concurrent.futures
import datetime
import fnmatch
import importlib.util
import json
import os
import re
import shutil
import subprocess
import sys
import time
from dataclasses import dataclass, field
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT))

from dv import run_tests, runner  # noqa: E402

OUT = ROOT / "build" / "coverage"
OBJ = OUT / "obj"
SOURCE = OUT / "src"
EXCLUSIONS = ROOT / "dv" / "coverage" / "exclusions.txt"
DESIGN_LIST = ROOT / "rtl" / "ty_pta.f"
TARGET = 90.0
VERILATOR = os.environ.get("VERILATOR", "verilator")
VERILATOR_COVERAGE = os.environ.get("VERILATOR_COVERAGE", "verilator_coverage")

# Build the simulator's testbenches with assertions on. The C++ is compiled at -O1 and
# split into small functions, because the largest generated file takes minutes at -Os.
VERILATOR_FLAGS = [
    "--binary", "--timing", "--assert", "--coverage-line", "--coverage-user",
    "-Wno-fatal", "-Wno-lint", "-Wno-style", "-Wno-SYMRSVDWORD",
    "--x-assign", "unique", "--x-initial", "unique",
    "--output-split", "5000", "--output-split-cfuncs", "1000", "-MAKEFLAGS", "OPT_FAST=-O1",
    "-CFLAGS", "-pipe",
]
BUILD_LEFTOVERS = ("*.o", "*.a", "*.gch", "*.d")
POINT_RE = re.compile(r"^C '(.*)' (\d+)\s*$")
PROCEDURAL_RE = re.compile(r"^\s*always(_ff|_comb|_latch)?\b")


@dataclass
class Build:
    key: str
    filelist: str
    top: str
    params: tuple
    future: object = None
    error: str = ""
    seconds: float = 0.0

    @property
    def binary(self):
        return OBJ / self.key / self.top


@dataclass
class Run:
    name: str
    kind: str
    known: str = ""
    passed: bool = False
    reason: str = ""
    data: Path = None
    seconds: float = 0.0
    log: Path = None


@dataclass
class Tally:
    lines_hit: int = 0
    lines: int = 0
    branches_hit: int = 0
    branches: int = 0
    missed_lines: list = field(default_factory=list)
    missed_branches: list = field(default_factory=list)

    def add(self, other):
        self.lines_hit += other.lines_hit
        self.lines += other.lines
        self.branches_hit += other.branches_hit
        self.branches += other.branches


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def shown(hit, total):
    return f"{percent(hit, total):.1f}" if total else "-"


def run_step(command, log_path, timeout, mode="w", cwd=ROOT):
    """Run one command; return an error text or ''."""
    with open(log_path, mode) as log:
        log.write("$ " + " ".join(str(c) for c in command) + "\n")
        log.flush()
        try:
            result = subprocess.run([str(c) for c in command], cwd=cwd, stdout=log,
                                    stderr=subprocess.STDOUT, timeout=timeout, check=False)
        except subprocess.TimeoutExpired:
            return f"wall-clock time-out after {timeout} s"
        except OSError as error:
            return f"could not start: {error}"
    return f"exit status {result.returncode}" if result.returncode else ""


def load_units():
    """Take the unit list from the unit runner, so both run the same tests."""
    path = ROOT / "dv" / "unit" / "run_units.py"
    spec = importlib.util.spec_from_file_location("run_units", path)
    module = importlib.util.module_from_spec(spec)
    spec.loader.exec_module(module)
    return module.UNITS, getattr(module, "KNOWN", {})


def relocate(words):
    """Point a unit's generated files into the coverage folder."""
    if not words:
        return words
    return [w.replace("build/unit/", "build/coverage/unit/") for w in words]


# Build

def build_one(build, jobs, timeout):
    start = time.monotonic()
    mdir = OBJ / build.key
    mdir.mkdir(parents=True, exist_ok=True)
    command = [VERILATOR, *VERILATOR_FLAGS, "--build-jobs", str(jobs), "-j", str(jobs),
               "-f", build.filelist, "--top-module", build.top, "--Mdir", mdir, "-o", build.top]
    command += [f"-G{p}" for p in build.params]
    error = run_step(command, OBJ / f"{build.key}.log", timeout, cwd=SOURCE)
    build.seconds = time.monotonic() - start
    if not error and not build.binary.is_file():
        error = "no binary written"

    # Drop objects and precompiled headers, which take most of the space
    if not error:
        for pattern in BUILD_LEFTOVERS:
            for leftover in mdir.glob(pattern):
                leftover.unlink()
    build.error = error
    print(f"{'BUILT' if not error else 'BUILD-FAIL'} {build.key} "
          f"({build.seconds:.0f} s){': ' + error if error else ''}", flush=True)
    return not error


def wait_build(build):
    if not build.future.result():
        return f"build of {build.key} failed ({build.error}), see " \
               f"{(OBJ / (build.key + '.log')).relative_to(ROOT)}"
    return ""


def sim_command(build, seed, data, extra):
    # Start every variable from a random value drawn from the test's seed
    return [build.binary, f"+seed={seed}", f"+verilator+seed+{seed}",
            "+verilator+rand+reset+2", f"+verilator+coverage+file+{data}", *extra]


# Top-level test: generate, simulate, check

def run_top(test, build, timeout):
    start = time.monotonic()
    out_dir = OUT / "tests" / test.name
    rel_dir = out_dir.relative_to(ROOT)
    case_rel = (run_tests.CASES / f"{test.case}.json").relative_to(ROOT)
    data = out_dir / "coverage.dat"
    run = Run(test.name, "top", known=test.known, data=data, log=out_dir / "sim.out")

    def done(reason=""):
        run.passed = not reason
        run.reason = reason
        run.seconds = time.monotonic() - start
        return run

    shutil.rmtree(out_dir, ignore_errors=True)
    out_dir.mkdir(parents=True)
    if not (ROOT / case_rel).is_file():
        return done(f"missing case file {case_rel}")

    # Generate the case while the testbench builds
    error = run_step([sys.executable, "-m", "dv.model.gen_case", case_rel,
                      "--seed", test.seed, "--out", rel_dir], out_dir / "gen.log", timeout)
    if error:
        return done(f"case generation: {error}")

    # Simulate
    error = wait_build(build)
    if error:
        return done(error)
    command = sim_command(build, test.seed, data.relative_to(ROOT),
                          [f"+dir={rel_dir}", *test.plusargs])
    error = run_step(command, out_dir / "sim.out", timeout)
    if error:
        return done(f"simulation: {error}")
    verdict = runner.last_line(out_dir / "sim.log")
    if verdict != "SIM PASS":
        return done(f"simulation: sim.log ends '{verdict or 'empty'}'")

    # Check against the model
    run.log = out_dir / "check.log"
    error = run_step([sys.executable, "-m", "dv.model.check_case", case_rel, "--dir", rel_dir],
                     out_dir / "check.log", timeout)
    if error:
        return done(f"check: {error}")
    lines = (out_dir / "check.log").read_text(errors="replace").splitlines()
    if not any(line.strip() == "CHECK PASS" for line in lines):
        return done("check: no CHECK PASS line")
    return done()


# Unit test: optional set-up step, then the testbench

def run_unit(unit, build, known, timeout):
    name, _, _, seed, plusargs, pre = unit
    start = time.monotonic()
    out_dir = OUT / "unit" / name
    shutil.rmtree(out_dir, ignore_errors=True)
    out_dir.mkdir(parents=True)
    data = out_dir / "coverage.dat"
    log = out_dir / "sim.log"
    run = Run(name, "unit", known=known, data=data, log=log)

    def done(reason=""):
        run.passed = not reason
        run.reason = reason
        run.seconds = time.monotonic() - start
        return run

    if pre:
        error = run_step(relocate(pre), out_dir / "setup.log", timeout)
        if error:
            return done(f"set-up: {error}")
    error = wait_build(build)
    if error:
        return done(error)
    error = run_step(sim_command(build, seed, data.relative_to(ROOT), relocate(plusargs)),
                     log, timeout)
    text = log.read_text(errors="replace")
    if error:
        return done(f"simulation: {error}")
    if re.search(r"\bPASS(ED)?\b", text) is None:
        return done("simulation: no PASS line")
    if re.search(r"\bFAIL\b", text) is not None:
        return done("simulation: FAIL line")
    return done()


# Exclusions: PATTERN | LINE REGEX or * | reason

@dataclass
class Exclusion:
    line_no: int
    path: str
    regex: object
    reason: str
    used: int = 0


def load_exclusions(path):
    entries, errors = [], []
    if not path.is_file():
        return entries, [f"cannot read {path.relative_to(ROOT)}"]
    for line_no, raw in enumerate(path.read_text().splitlines(), 1):
        text = raw.strip()
        if not text or text.startswith("#"):
            continue
        parts = [p.strip() for p in text.split("|")]
        if len(parts) != 3 or not all(parts):
            errors.append(f"{path.name} line {line_no}: needs FILE | LINES | REASON")
            continue
        try:
            regex = None if parts[1] == "*" else re.compile(parts[1])
        except re.error as error:
            errors.append(f"{path.name} line {line_no}: bad pattern: {error}")
            continue
        entries.append(Exclusion(line_no, parts[0], regex, parts[2]))
    return entries, errors


def excluded(exclusions, path, line, sources):
    for entry in exclusions:
        if not fnmatch.fnmatch(path, entry.path):
            continue
        if entry.regex is None:
            entry.used += 1
            return entry
        text = sources.get(path, [])
        if 0 < line <= len(text) and entry.regex.search(text[line - 1]):
            entry.used += 1
            return entry
    return None


# Read the merged data

def parse_info(path):
    """Line counts per source file from the lcov file."""
    lines = {}
    current = None
    for raw in path.read_text().splitlines():
        if raw.startswith("SF:"):
            current = lines.setdefault(raw[3:], {})
        elif raw.startswith("DA:") and current is not None:
            number, count = raw[3:].split(",")[:2]
            current[int(number)] = current.get(int(number), 0) + int(count)
        elif raw.startswith(("BRDA:", "end_of_record", "TN:", "LF:", "LH:", "BRF:", "BRH:")):
            continue
        elif raw.strip():
            raise ValueError(f"{path.name}: unparsed line '{raw}'")
    return lines


def parse_points(path):
    """Branch and cover points from the merged data, each summed over instances."""
    branches = {}
    covers = {}
    for raw in path.read_text(errors="replace").splitlines():
        if raw.startswith("#") or not raw.strip():
            continue
        match = POINT_RE.match(raw)
        if not match:
            raise ValueError(f"{path.name}: unparsed line '{raw[:80]}'")
        fields = {}
        for item in match.group(1).split("\x01"):
            if "\x02" in item:
                key, value = item.split("\x02", 1)
                fields[key] = value
        kind = fields.get("t")
        count = int(match.group(2))
        if kind == "branch":
            key = (fields["f"], int(fields["l"]), int(fields.get("n", 0)), fields.get("o", ""))
            branches[key] = branches.get(key, 0) + count
        elif kind in ("user", "covergroup"):
            name = fields.get("h", "") if kind == "covergroup" else ""
            key = (fields["f"], int(fields["l"]), int(fields.get("n", 0)), name)
            covers[key] = covers.get(key, 0) + count
    return branches, covers


def design_files():
    """Source files of the shipped design, from its file list."""
    files = []
    for raw in (SOURCE / DESIGN_LIST.relative_to(ROOT)).read_text().splitlines():
        text = raw.strip()
        if text and not text.startswith(("#", "//", "+", "-")):
            files.append(text)
    return files


def tally(info_lines, branches, exclusions):
    rtl = set(design_files())
    rtl |= {f for f in info_lines if f.startswith("rtl/")}
    rtl |= {key[0] for key in branches if key[0].startswith("rtl/")}
    sources = {}
    for path in rtl:
        try:
            sources[path] = (SOURCE / path).read_text(errors="replace").splitlines()
        except OSError:
            sources[path] = []
    files = {}
    for path in sorted(rtl):
        if any(e.regex is None and fnmatch.fnmatch(path, e.path) for e in exclusions):
            excluded(exclusions, path, 0, sources)
            continue
        files[path] = Tally()
    for path, counts in info_lines.items():
        if path not in files:
            continue
        for line, count in sorted(counts.items()):
            if excluded(exclusions, path, line, sources):
                continue
            entry = files[path]
            entry.lines += 1
            entry.lines_hit += count > 0
            if not count:
                entry.missed_lines.append(line)
    for (path, line, column, kind), count in sorted(branches.items()):
        if path not in files or excluded(exclusions, path, line, sources):
            continue
        entry = files[path]
        entry.branches += 1
        entry.branches_hit += count > 0
        if not count:
            entry.missed_branches.append((line, kind))

    # A module that no run elaborated has no points at all
    unmeasured = [path for path, entry in files.items() if not entry.lines
                  and any(PROCEDURAL_RE.match(text) for text in sources[path])]
    return files, unmeasured


def unit_of(path):
    parts = Path(path).parts
    return parts[1] if len(parts) > 2 else "top"


def spans(numbers):
    """Compress line numbers into ranges."""
    out = []
    for number in sorted(set(numbers)):
        if out and number == out[-1][1] + 1:
            out[-1][1] = number
        else:
            out.append([number, number])
    return [f"{a}" if a == b else f"{a}-{b}" for a, b in out]


def write_report(files, runs, skipped, exclusions, stamp, cover_text, seconds, problems):
    lines = []
    row = "{:<36} {:>7} {:>7} {:>7}   {:>7} {:>7} {:>7}"
    lines.append(stamp)
    lines.append("")
    lines.append(row.format("file", "lines", "hit", "%", "branch", "hit", "%"))
    units = {}
    total = Tally()
    for path, entry in files.items():
        lines.append(row.format(path, entry.lines, entry.lines_hit,
                                shown(entry.lines_hit, entry.lines),
                                entry.branches, entry.branches_hit,
                                shown(entry.branches_hit, entry.branches)))
        units.setdefault(unit_of(path), Tally()).add(entry)
        total.add(entry)
    lines.append("")
    lines.append(row.format("unit", "lines", "hit", "%", "branch", "hit", "%"))
    for name, entry in sorted(units.items()):
        lines.append(row.format(name, entry.lines, entry.lines_hit,
                                shown(entry.lines_hit, entry.lines),
                                entry.branches, entry.branches_hit,
                                shown(entry.branches_hit, entry.branches)))
    line_pct = percent(total.lines_hit, total.lines)
    branch_pct = percent(total.branches_hit, total.branches)
    lines.append(row.format("total", total.lines, total.lines_hit, f"{line_pct:.1f}",
                            total.branches, total.branches_hit, f"{branch_pct:.1f}"))
    lines.append("")

    # List runs and exclusions
    merged = [r for r in runs if r.passed]
    lines.append(f"merged: {len(merged)} passing runs of {len(runs)} "
                 f"({sum(r.kind == 'top' for r in merged)} top-level, "
                 f"{sum(r.kind == 'unit' for r in merged)} unit)")
    for run in runs:
        if not run.passed:
            label = "known failure, not merged" if run.known else "FAILED, not merged"
            lines.append(f"  {run.name}: {label}: {run.reason}")
    for name, reason in skipped:
        lines.append(f"  {name}: not run: {reason}")
    lines.append("exclusions:")
    for entry in exclusions:
        pattern = entry.regex.pattern if entry.regex else "*"
        unit = "files" if entry.regex is None else "points"
        lines.append(f"  {entry.path} | {pattern}: {entry.used} {unit} ({entry.reason})")
    lines.append(cover_text)
    lines.append(f"run time {seconds / 60:.1f} min")
    for problem in problems:
        lines.append(f"ERROR {problem}")
    verdict = "met" if line_pct >= TARGET and branch_pct >= TARGET else "MISSED"
    lines.append(f"target {TARGET:.0f} % of lines and branches: {verdict} "
                 f"(lines {line_pct:.1f} %, branches {branch_pct:.1f} %)")
    (OUT / "report.txt").write_text("\n".join(lines) + "\n")

    # Write the uncovered points of every file
    gaps = []
    for path, entry in sorted(files.items(), key=lambda item: -(
            len(item[1].missed_lines) + len(item[1].missed_branches))):
        if not entry.missed_lines and not entry.missed_branches:
            continue
        gaps.append(f"{path}: {len(entry.missed_lines)} lines, "
                    f"{len(entry.missed_branches)} branches missed")
        if entry.missed_lines:
            gaps.append("  lines " + " ".join(spans(entry.missed_lines)))
        if entry.missed_branches:
            gaps.append("  branches " + " ".join(f"{line}:{kind}"
                                                  for line, kind in entry.missed_branches))
    (OUT / "gaps.txt").write_text("\n".join(gaps) + "\n")

    summary = {
        "lines": [total.lines_hit, total.lines],
        "branches": [total.branches_hit, total.branches],
        "units": {name: {"lines": [e.lines_hit, e.lines], "branches": [e.branches_hit, e.branches]}
                  for name, e in units.items()},
        "files": {path: {"lines": [e.lines_hit, e.lines], "branches": [e.branches_hit, e.branches]}
                  for path, e in files.items()},
    }
    (OUT / "summary.json").write_text(json.dumps(summary, indent=1) + "\n")
    print("\n".join(lines), flush=True)
    return line_pct, branch_pct


def main():
    parser = argparse.ArgumentParser(description="Measure line and branch coverage of the RTL.")
    parser.add_argument("-j", dest="jobs", type=int, default=len(os.sched_getaffinity(0)),
                        help="runs in parallel")
    parser.add_argument("-k", dest="patterns", action="append", default=[],
                        help="run only tests and units whose name matches")
    parser.add_argument("--timeout", type=int, default=1800,
                        help="wall-clock limit of each step in seconds")
    args = parser.parse_args()
    start = time.monotonic()
    problems = []

    # Record what was built
    now = datetime.datetime.now(datetime.timezone.utc).strftime("%Y-%m-%d %H:%M UTC")
    head = subprocess.run(["git", "rev-parse", "--short", "HEAD"], cwd=ROOT, text=True,
                          capture_output=True).stdout.strip() or "unknown"
    changed = subprocess.run(["git", "status", "--porcelain", "--", "rtl"], cwd=ROOT, text=True,
                             capture_output=True).stdout.split("\n")
    changed = sorted(line[3:] for line in changed if line.strip())
    stamp = f"Coverage of the RTL at commit {head}, built {now}"
    if changed:
        stamp += "\nwith uncommitted RTL changes in: " + " ".join(changed)
    if args.patterns:
        stamp += "\npartial run, only names matching: " + " ".join(args.patterns)

    exclusions, errors = load_exclusions(EXCLUSIONS)
    problems += errors
    OUT.mkdir(parents=True, exist_ok=True)
    OBJ.mkdir(parents=True, exist_ok=True)

    # Copy the sources once, so that every build sees the same RTL
    shutil.rmtree(SOURCE, ignore_errors=True)
    for folder in ("rtl", "dv"):
        shutil.copytree(ROOT / folder, SOURCE / folder,
                        ignore=shutil.ignore_patterns("__pycache__"))
    print(f"copied rtl/ and dv/ into {SOURCE.relative_to(ROOT)} at {now}", flush=True)

    # Gather top-level tests and unit tests
    tests, errors = run_tests.parse_list(run_tests.TEST_LIST)
    problems += errors
    units, known_units = load_units()
    selected = lambda name: not args.patterns or any(re.search(p, name) for p in args.patterns)
    tests = [t for t in tests if selected(t.name)]
    skipped = [(u[0], "runs copies of the RTL with deliberate test bugs, whose coverage "
                "is not that of the RTL") for u in units if u[1] is None and selected(u[0])]
    units = [u for u in units if u[1] is not None and selected(u[0])]

    # Start every build
    builds = {}
    for test in tests:
        params = tuple(sorted(test.params))
        key = "tb_top" + "".join(f"_{p.replace('=', '')}" for p in params)
        builds.setdefault(key, Build(key, run_tests.FILELIST, "tb_top", params))
    for unit in units:
        key = f"{unit[2]}"
        builds.setdefault(key, Build(key, unit[1], unit[2], ()))
    print(f"building {len(builds)} testbenches, running {len(tests)} top-level tests and "
          f"{len(units)} unit tests, {args.jobs} at a time", flush=True)
    build_pool = concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs))
    run_pool = concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs))
    for build in builds.values():
        jobs = args.jobs if build.top == "tb_top" else 2
        build.future = build_pool.submit(build_one, build, jobs, args.timeout)

    # Run each test once its testbench is built
    runs = []
    futures = {}
    for test in tests:
        key = "tb_top" + "".join(f"_{p.replace('=', '')}" for p in sorted(test.params))
        futures[run_pool.submit(run_top, test, builds[key], args.timeout)] = test.name
    for unit in units:
        futures[run_pool.submit(run_unit, unit, builds[unit[2]], known_units.get(unit[0], ""),
                                args.timeout)] = unit[0]
    for future in concurrent.futures.as_completed(futures):
        try:
            run = future.result()
        except Exception as error:  # a crash of the runner is a failed run
            run = Run(futures[future], "?", reason=f"runner error: {error!r}")
        runs.append(run)
        if run.passed:
            label = "KNOWN-PASS" if run.known else "PASS"
        else:
            label = "KNOWN-FAIL" if run.known else "FAIL"
        print(f"{label} {run.kind} {run.name} ({run.seconds:.0f} s)"
              f"{': ' + run.reason if run.reason else ''}", flush=True)
    build_pool.shutdown()
    run_pool.shutdown()
    runs.sort(key=lambda r: (r.kind, r.name))

    for run in runs:
        if not run.passed and not run.known:
            problems.append(f"{run.kind} run {run.name} failed: {run.reason}")
        if run.passed and not run.data.is_file():
            problems.append(f"{run.name} passed but wrote no coverage data")

    # Merge the data of passing runs
    data = [r.data for r in runs if r.passed and r.data.is_file()]
    merged = OUT / "merged.dat"
    info = OUT / "coverage.info"
    for stale in (merged, info):
        stale.unlink(missing_ok=True)
    if not data:
        problems.append("no coverage data to merge")
        print("\n".join(f"ERROR {p}" for p in problems))
        print("coverage: FAIL")
        return 1
    error = run_step([VERILATOR_COVERAGE, "--write", merged.relative_to(ROOT),
                      *[d.relative_to(ROOT) for d in data]], OUT / "merge.log", args.timeout)
    if not error:
        error = run_step([VERILATOR_COVERAGE, "--write-info", info.relative_to(ROOT),
                          merged.relative_to(ROOT)], OUT / "merge.log", args.timeout, mode="a")
    if not error:
        shutil.rmtree(OUT / "annotated", ignore_errors=True)
        error = run_step([VERILATOR_COVERAGE, "--annotate", OUT / "annotated",
                          "--annotate-min", "1", merged], OUT / "merge.log",
                         args.timeout, mode="a", cwd=SOURCE)
    if error or not info.is_file():
        problems.append(f"merge failed: {error or 'no lcov file'}, see build/coverage/merge.log")
        print("\n".join(f"ERROR {p}" for p in problems))
        print("coverage: FAIL")
        return 1

    # Count lines and branches per file, unit and in total
    try:
        branches, covers = parse_points(merged)
        files, unmeasured = tally(parse_info(info), branches, exclusions)
    except (ValueError, KeyError) as error:
        problems.append(f"coverage data not understood: {error!r}")
        print("\n".join(f"ERROR {p}" for p in problems))
        print("coverage: FAIL")
        return 1
    for path in unmeasured:
        problems.append(f"{path} holds a module that no merged run measured")
    for entry in exclusions:
        if not entry.used:
            problems.append(f"exclusion on line {entry.line_no} of {EXCLUSIONS.name} "
                            f"matches nothing")
    # Require every cover point of the test plan to be hit
    missed_covers = [f"{f}:{line} {name}".rstrip() for (f, line, _, name), count
                     in sorted(covers.items()) if not count]
    cover_text = f"cover points: {len(covers) - len(missed_covers)} of {len(covers)} hit"
    if not covers:
        problems.append("no cover points found in the testbench or the RTL, so the test plan's "
                        "cover points are unmeasured")
    for missed in missed_covers:
        problems.append(f"cover point never hit: {missed}")
    line_pct, branch_pct = write_report(files, runs, skipped, exclusions, stamp, cover_text,
                                        time.monotonic() - start, problems)
    if problems:
        print("coverage: FAIL")
        return 1
    if line_pct < TARGET or branch_pct < TARGET:
        print(f"coverage: FAIL, target of {TARGET:.0f} % missed")
        return 1
    print("coverage: PASS")
    return 0


if __name__ == "__main__":
    sys.exit(main())
