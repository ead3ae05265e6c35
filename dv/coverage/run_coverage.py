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
from dv.lhr import run_tests as lhr_tests  # noqa: E402
from dv.fps import run_tests as fps_tests  # noqa: E402

OUT = ROOT / "build" / "coverage"
OBJ = OUT / "obj"
SOURCE = OUT / "src"
TARGET = 90.0
VERILATOR = os.environ.get("VERILATOR", "verilator")
VERILATOR_COVERAGE = os.environ.get("VERILATOR_COVERAGE", "verilator_coverage")


@dataclass
class Block:
    name: str
    title: str
    design_list: str
    exclusion_file: Path
    counted_dirs: tuple
    skipped_dirs: tuple = ()
    runs: list = field(default_factory=list)
    skipped: list = field(default_factory=list)
    problems: list = field(default_factory=list)
    exclusions: list = field(default_factory=list)
    figures: tuple = ()

    def counts(self, path):
        """Whether a source file belongs to this block's totals."""
        return path.startswith(self.counted_dirs) and not path.startswith(self.skipped_dirs)

    @property
    def out(self):
        return OUT / self.name


# Tychy-PTA counts rtl/common, which it shares with the other blocks, from its own runs alone
BLOCKS = {
    "pta": Block("pta", "Tychy-PTA", "rtl/ty_pta.f", ROOT / "dv" / "coverage" / "exclusions.txt",
                 ("rtl/",), ("rtl/lhr/", "rtl/fps/")),
    "lhr": Block("lhr", "Tychy-LHR", "rtl/ty_lhr.f",
                 ROOT / "dv" / "coverage" / "lhr_exclusions.txt", ("rtl/lhr/",)),
    "fps": Block("fps", "Tychy-FPS", "rtl/ty_fps.f",
                 ROOT / "dv" / "coverage" / "fps_exclusions.txt", ("rtl/fps/",)),
}

# Tychy-FPS top-level tests left out of the coverage run. Each reached no line, branch or cover
# point that the other runs miss, and together they would take most of the block's CPU budget.
FPS_SKIPPED = {
    "full_sample": "N = M = 16,384, 8.5 million cycles and 2.7 minutes of CPU time, "
                   "reaching no point that the other runs miss",
    "fps01": "1,048,575 points in one voxel, 20 s of CPU time, "
             "reaching no point that the other runs miss",
}

# Build the simulator's testbenches with assertions on, the C++ split into small functions
VERILATOR_FLAGS = [
    "--binary", "--timing", "--assert", "--coverage-line", "--coverage-user",
    "-Wno-fatal", "-Wno-lint", "-Wno-style", "-Wno-SYMRSVDWORD",
    "--x-assign", "unique", "--x-initial", "unique",
    "--output-split", "5000", "--output-split-cfuncs", "1000", "-CFLAGS", "-pipe",
]

# Compile the code that runs once at -O0. The code of every cycle is compiled at -O1 for a
# testbench that several runs share, and at -O0 for one that serves a single run, because
# there the time saved in the compiler is larger than the time lost in the run. -Os takes
# minutes on the largest generated file.
OPT_SLOW = "-O0"
OPT_SHARED = "-O1"
OPT_SINGLE = "-O0"

BUILD_LEFTOVERS = ("*.o", "*.a", "*.gch", "*.d")
POINT_RE = re.compile(r"^C '(.*)' (\d+)\s*$")
PROCEDURAL_RE = re.compile(r"^\s*always(_ff|_comb|_latch)?\b")


@dataclass
class Build:
    key: str
    filelist: str
    top: str
    params: tuple
    block: str = ""
    runs: int = 0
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
    block: str = ""
    known: str = ""
    passed: bool = False
    reason: str = ""
    data: Path = None
    seconds: float = 0.0
    log: Path = None
    known_miss: bool = False

    @property
    def label(self):
        """As the test runners judge it: a known run that passes, or fails outside its named
        lines, fails."""
        if self.passed:
            return "KNOWN-PASS" if self.known else "PASS"
        return "KNOWN-FAIL" if self.known and self.known_miss else "FAIL"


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


def run_step(command, log_path, timeout, mode="w", cwd=ROOT, kind="other", usage=None):
    """Run one command; return an error text or ''. Its CPU seconds go to usage."""
    with open(log_path, mode) as log:
        log.write("$ " + " ".join(str(c) for c in command) + "\n")
        log.flush()
        try:
            status, cpu = runner.run_measured([str(c) for c in command], log, timeout, cwd)
        except OSError as error:
            return f"could not start: {error}"
    runner.add_cpu(kind, cpu)
    if usage is not None:
        usage.append(cpu)
    if status is None:
        return f"wall-clock time-out after {timeout} s"
    return f"exit status {status}" if status else ""


def load_module(path, name):
    spec = importlib.util.spec_from_file_location(name, path)
    module = importlib.util.module_from_spec(spec)
    spec.loader.exec_module(module)
    return module


def load_units():
    """Take the unit list from the unit runner, so both run the same tests."""
    module = load_module(ROOT / "dv" / "unit" / "run_units.py", "run_units")
    return module, module.UNITS, getattr(module, "KNOWN", {})


def load_block_units(block):
    """Take a block's unit tests from its runners in dv/BLOCK/unit, and the verdict from the
    shared unit runner that they all use."""
    units = []
    checker = None
    for path in sorted((ROOT / "dv" / block / "unit").glob("*/run_*.py")):
        module = load_module(path, f"{block}_{path.stem}")
        units += module.UNITS
        checker = sys.modules["unit_runner"].check_log
    return units, checker


def relocate(words):
    """Point a unit's generated files into the coverage folder."""
    if not words:
        return words
    return [w.replace("build/unit/", f"{OUT.relative_to(ROOT)}/unit/") for w in words]


# Build

def build_one(build, jobs, timeout):
    start = time.monotonic()
    # Start from an empty folder, because make would keep objects compiled with other flags
    mdir = OBJ / build.key
    shutil.rmtree(mdir, ignore_errors=True)
    mdir.mkdir(parents=True)
    fast = OPT_SHARED if build.runs > 1 else OPT_SINGLE
    command = [VERILATOR, *VERILATOR_FLAGS, "-MAKEFLAGS", f"OPT_FAST={fast}",
               "-MAKEFLAGS", f"OPT_SLOW={OPT_SLOW}", "--build-jobs", str(jobs), "-j", str(jobs),
               "-f", build.filelist, "--top-module", build.top, "--Mdir", mdir, "-o", build.top]
    command += [f"-G{p}" for p in build.params]
    usage = []
    error = run_step(command, OBJ / f"{build.key}.log", timeout, cwd=SOURCE, kind="build",
                     usage=usage)
    build.seconds = time.monotonic() - start
    if not error and not build.binary.is_file():
        error = "no binary written"

    # Drop objects and precompiled headers, which take most of the space
    if not error:
        for pattern in BUILD_LEFTOVERS:
            for leftover in mdir.glob(pattern):
                leftover.unlink()
    build.error = error
    cpu = sum(usage)
    print(f"{'BUILT' if not error else 'BUILD-FAIL'} {build.key} at {fast} for {build.runs} "
          f"runs ({build.seconds:.0f} s, CPU {cpu:.0f} s){': ' + error if error else ''}",
          flush=True)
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


# Top-level test: generate, simulate, check, by the block's own runner steps

def run_top(block, test, build, suite, timeout):
    folder, cases, model = suite
    out_dir = OUT / folder / test.name
    rel_dir = out_dir.relative_to(ROOT)
    data = out_dir / "coverage.dat"
    command = sim_command(build, test.seed, data.relative_to(ROOT),
                          [f"+dir={rel_dir}", *test.plusargs])
    outcome = runner.run_case(test, ROOT, out_dir, cases / f"{test.case}.json", model, command,
                              timeout, before_sim=lambda: wait_build(build))
    return Run(test.name, "top", block, known=test.known, passed=outcome.passed,
               reason=outcome.reason, data=data, seconds=outcome.seconds,
               log=out_dir / "check.log", known_miss=outcome.known_miss)


# Unit test: optional set-up step, then the testbench, judged by its runner's own check

def run_unit(block, name, seed, plusargs, pre, build, known, check, folder, timeout,
             miss=None):
    start = time.monotonic()
    out_dir = OUT / folder / name
    shutil.rmtree(out_dir, ignore_errors=True)
    out_dir.mkdir(parents=True)
    data = out_dir / "coverage.dat"
    log = out_dir / "sim.log"
    run = Run(name, "unit", block, known=known, data=data, log=log)

    def done(reason=""):
        run.passed = not reason
        run.reason = reason
        run.seconds = time.monotonic() - start
        return run

    if pre:
        error = run_step(relocate(pre), out_dir / "setup.log", timeout, kind="setup")
        if error:
            return done(f"set-up: {error}")
    error = wait_build(build)
    if error:
        return done(error)
    error = run_step(sim_command(build, seed, data.relative_to(ROOT), relocate(plusargs)),
                     log, timeout, kind="simulation")
    if error:
        return done(f"simulation: {error}")

    # Accept a known unit's failure only on its named lines
    text = log.read_text(errors="replace")
    reason = check(text)
    if reason and known and miss is not None:
        why = miss(text)
        run.known_miss = not why
        reason = f"{reason}; {why}" if why else reason
    return done(reason)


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


def cover_hits(path):
    """Count and label of every cover point in one data file, keyed as in parse_points."""
    hits = {}
    for raw in path.read_text(errors="replace").splitlines():
        if "\x02user\x01" not in raw and "\x02covergroup\x01" not in raw:
            continue
        match = POINT_RE.match(raw)
        if not match:
            raise ValueError(f"{path.name}: unparsed line '{raw[:80]}'")
        fields = dict(item.split("\x02", 1) for item in match.group(1).split("\x01")
                      if "\x02" in item)
        kind = fields.get("t")
        name = fields.get("h", "") if kind == "covergroup" else ""
        key = (fields["f"], int(fields["l"]), int(fields.get("n", 0)), name)
        count, label = hits.get(key, (0, fields.get("o", "") or name))
        hits[key] = (count + int(match.group(2)), label)
    return hits


def cover_table(block, merged):
    """One line a cover point: its label, hits, and the first passing runs that hit it."""
    names = {}
    labels = {}
    for run in sorted(block.runs, key=lambda r: (r.kind != "top", r.name)):
        if not run.passed or not run.data.is_file():
            continue
        for key, (count, label) in cover_hits(run.data).items():
            labels.setdefault(key, label)
            if count:
                names.setdefault(key, []).append(run.name)
    lines = []
    for key, (count, label) in sorted(cover_hits(merged).items()):
        runs = names.get(key, [])
        shown_runs = ", ".join(runs[:3]) + (f" and {len(runs) - 3} more" if len(runs) > 3 else "")
        lines.append(f"  {label or labels.get(key, '')} ({key[0]}:{key[1]}): {count} hits"
                     + (f" in {shown_runs}" if runs else ", NOT HIT"))
    return lines


def design_files(block):
    """Source files of the block's shipped design, from its file list."""
    files = []
    for raw in (SOURCE / block.design_list).read_text().splitlines():
        text = raw.strip()
        if text and not text.startswith(("#", "//", "+", "-")):
            files.append(text)
    return files


def tally(block, info_lines, branches):
    """Line and branch figures of every file the block counts, and of the shared ones."""
    listed = design_files(block)
    rtl = {f for f in listed if f.startswith("rtl/")}
    rtl |= {f for f in info_lines if f.startswith("rtl/")}
    rtl |= {key[0] for key in branches if key[0].startswith("rtl/")}
    sources = {}
    for path in rtl:
        try:
            sources[path] = (SOURCE / path).read_text(errors="replace").splitlines()
        except OSError:
            sources[path] = []
    files = {}
    shared = {}
    exclusions = block.exclusions
    for path in sorted(rtl):
        if not block.counts(path):
            if path in listed and not path.startswith("rtl/common/models/"):
                shared[path] = Tally()
            continue
        if any(e.regex is None and fnmatch.fnmatch(path, e.path) for e in exclusions):
            excluded(exclusions, path, 0, sources)
            continue
        files[path] = Tally()

    # Count lines, then branches, of counted files against the exclusions
    for path, counts in info_lines.items():
        counted = path in files
        entry = files.get(path) or shared.get(path)
        if entry is None:
            continue
        for line, count in sorted(counts.items()):
            if counted and excluded(exclusions, path, line, sources):
                continue
            entry.lines += 1
            entry.lines_hit += count > 0
            if not count:
                entry.missed_lines.append(line)
    for (path, line, column, kind), count in sorted(branches.items()):
        counted = path in files
        entry = files.get(path) or shared.get(path)
        if entry is None or (counted and excluded(exclusions, path, line, sources)):
            continue
        entry.branches += 1
        entry.branches_hit += count > 0
        if not count:
            entry.missed_branches.append((line, kind))

    # A module that no run elaborated has no points at all
    unmeasured = [path for path, entry in files.items() if not entry.lines
                  and any(PROCEDURAL_RE.match(text) for text in sources[path])]
    return files, shared, unmeasured


def unit_of(path):
    """The unit of a source file: its folder, or for Tychy-LHR and Tychy-FPS the word after
    ty_lhr_ or ty_fps_."""
    parts = Path(path).parts
    if len(parts) > 2 and parts[1] in ("lhr", "fps"):
        words = Path(path).stem.split("_")
        return words[2] if len(words) > 2 else parts[1]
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


ROW = "{:<36} {:>7} {:>7} {:>7}   {:>7} {:>7} {:>7}"


def figure_row(name, entry):
    return ROW.format(name, entry.lines, entry.lines_hit, shown(entry.lines_hit, entry.lines),
                      entry.branches, entry.branches_hit,
                      shown(entry.branches_hit, entry.branches))


def write_report(block, files, shared, stamp, cover_text, seconds):
    """Write the block's report, gaps and summary; return its line and branch figures."""
    lines = [f"{block.title}: {stamp}", ""]
    lines.append(ROW.format("file", "lines", "hit", "%", "branch", "hit", "%"))
    units = {}
    total = Tally()
    for path, entry in files.items():
        lines.append(figure_row(path, entry))
        units.setdefault(unit_of(path), Tally()).add(entry)
        total.add(entry)
    lines.append("")
    lines.append(ROW.format("unit", "lines", "hit", "%", "branch", "hit", "%"))
    for name, entry in sorted(units.items()):
        lines.append(figure_row(name, entry))
    line_pct = percent(total.lines_hit, total.lines)
    branch_pct = percent(total.branches_hit, total.branches)
    lines.append(ROW.format("total", total.lines, total.lines_hit, f"{line_pct:.1f}",
                            total.branches, total.branches_hit, f"{branch_pct:.1f}"))
    lines.append("")
    below = [path for path, entry in files.items()
             if percent(entry.lines_hit, entry.lines) < TARGET
             or percent(entry.branches_hit, entry.branches) < TARGET]
    lines.append("files below the target: " + (" ".join(below) if below else "none"))
    if shared:
        lines.append("shared files, counted in Tychy-PTA, as this block's runs reach them:")
        for path, entry in shared.items():
            lines.append(figure_row("  " + path, entry))
    lines.append("")

    # List runs and exclusions
    runs = block.runs
    merged = [r for r in runs if r.passed]
    lines.append(f"merged: {len(merged)} passing runs of {len(runs)} "
                 f"({sum(r.kind == 'top' for r in merged)} top-level, "
                 f"{sum(r.kind == 'unit' for r in merged)} unit)")
    for run in runs:
        if not run.passed:
            label = "known failure, not merged" if run.label == "KNOWN-FAIL" \
                else "FAILED, not merged"
            lines.append(f"  {run.name}: {label}: {run.reason}")
    for name, reason in block.skipped:
        lines.append(f"  {name}: not run: {reason}")
    lines.append(f"exclusions ({block.exclusion_file.relative_to(ROOT)}):")
    for entry in block.exclusions:
        pattern = entry.regex.pattern if entry.regex else "*"
        unit = "files" if entry.regex is None else "points"
        lines.append(f"  {entry.path} | {pattern}: {entry.used} {unit} ({entry.reason})")
    lines.append(cover_text)
    lines.append(f"run time {seconds / 60:.1f} min")
    for problem in block.problems:
        lines.append(f"ERROR {problem}")
    verdict = "met" if line_pct >= TARGET and branch_pct >= TARGET else "MISSED"
    lines.append(f"target {TARGET:.0f} % of lines and branches: {verdict} "
                 f"(lines {line_pct:.1f} %, branches {branch_pct:.1f} %)")
    (block.out / "report.txt").write_text("\n".join(lines) + "\n")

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
    (block.out / "gaps.txt").write_text("\n".join(gaps) + "\n")

    summary = {
        "block": block.title,
        "lines": [total.lines_hit, total.lines],
        "branches": [total.branches_hit, total.branches],
        "units": {name: {"lines": [e.lines_hit, e.lines], "branches": [e.branches_hit, e.branches]}
                  for name, e in units.items()},
        "files": {path: {"lines": [e.lines_hit, e.lines], "branches": [e.branches_hit, e.branches]}
                  for path, e in files.items()},
        "below_target": below,
    }
    (block.out / "summary.json").write_text(json.dumps(summary, indent=1) + "\n")
    print("\n".join(lines), flush=True)
    return line_pct, branch_pct


def gather(blocks, patterns, timeout):
    """List the builds and the runs of the selected blocks, each run as a callable."""
    selected = lambda name: not patterns or any(re.search(p, name) for p in patterns)
    builds = {}
    jobs = []

    def build_for(block, key, filelist, top, params=()):
        build = builds.setdefault(key, Build(key, filelist, top, params, block))
        build.runs += 1
        return build

    if "pta" in blocks:
        block = blocks["pta"]
        tests, errors = run_tests.parse_list(run_tests.TEST_LIST)
        block.problems += errors
        pta_suite = ("tests", run_tests.CASES, "dv.model")
        for test in tests:
            if not selected(test.name):
                continue
            params = tuple(sorted(test.params))
            key = "tb_top" + "".join(f"_{p.replace('=', '')}" for p in params)
            build = build_for("pta", key, run_tests.FILELIST, "tb_top", params)
            jobs.append((block, test.name, lambda t=test, b=build, s=pta_suite:
                         run_top("pta", t, b, s, timeout)))
        module, units, known = load_units()

        def check(text):
            return "" if module.log_passes(text) else "simulation: no PASS line, or a FAIL line"

        for name, flist, top, seed, plusargs, pre in units:
            if not selected(name):
                continue
            if flist is None:
                block.skipped.append((name, "runs copies of the RTL with deliberate test bugs, "
                                      "whose coverage is not that of the RTL"))
                continue
            build = build_for("pta", top, flist, top)
            jobs.append((block, name, lambda n=name, s=seed, a=plusargs, p=pre, b=build, t=top:
                         run_unit("pta", n, s, a, p, b, known[n][1] if n in known else "",
                                  check, "unit", timeout,
                                  lambda text: module.known_miss(n, t, text))))

    if "lhr" in blocks:
        block = blocks["lhr"]
        tests, errors = lhr_tests.parse_list(lhr_tests.TEST_LIST)
        block.problems += errors
        lhr_suite = ("lhr_tests", lhr_tests.CASES, "dv.lhr")
        for test in tests:
            if selected(test.name):
                build = build_for("lhr", lhr_tests.TB_TOP, lhr_tests.FILELIST,
                                  lhr_tests.TB_TOP)
                jobs.append((block, test.name, lambda t=test, b=build, s=lhr_suite:
                             run_top("lhr", t, b, s, timeout)))
        units, checker = load_block_units("lhr")
        if not units:
            block.problems.append("no Tychy-LHR unit tests found in dv/lhr/unit")
        for unit in units:
            if not selected(unit.name):
                continue
            build = build_for("lhr", unit.top, unit.file_list, unit.top)
            jobs.append((block, unit.name, lambda u=unit, b=build:
                         run_unit("lhr", u.name, u.seed, u.plusargs, None, b, u.known,
                                  lambda text, u=u: checker(u, text), "lhr_unit",
                                  timeout)))

    if "fps" in blocks:
        block = blocks["fps"]
        tests, errors = fps_tests.parse_list(fps_tests.TEST_LIST)
        block.problems += errors
        fps_suite = ("fps_tests", fps_tests.CASES, "dv.fps")
        for name in sorted(set(FPS_SKIPPED) - {test.name for test in tests}):
            block.problems.append(f"skipped test {name} is not in the Tychy-FPS test list")
        for test in tests:
            if not selected(test.name):
                continue
            if test.name in FPS_SKIPPED:
                block.skipped.append((test.name, FPS_SKIPPED[test.name]))
                continue
            build = build_for("fps", fps_tests.TB_TOP, fps_tests.FILELIST, fps_tests.TB_TOP)
            jobs.append((block, test.name, lambda t=test, b=build, s=fps_suite:
                         run_top("fps", t, b, s, timeout)))
        units, checker = load_block_units("fps")
        if not units:
            block.problems.append("no Tychy-FPS unit tests found in dv/fps/unit")
        for unit in units:
            if not selected(unit.name):
                continue
            build = build_for("fps", unit.top, unit.file_list, unit.top)
            jobs.append((block, unit.name, lambda u=unit, b=build:
                         run_unit("fps", u.name, u.seed, u.plusargs, None, b, u.known,
                                  lambda text, u=u: checker(u, text), "fps_unit",
                                  timeout)))
    return builds, jobs


def merge(block, timeout):
    """Merge the block's passing runs; return the merged data and lcov files, or None."""
    out = block.out
    for run in block.runs:
        if run.label == "FAIL":
            block.problems.append(f"{run.kind} run {run.name} failed: {run.reason}")
        if run.label == "KNOWN-PASS":
            block.problems.append(f"{run.kind} run {run.name} passed but is listed as known")
        if run.passed and not run.data.is_file():
            block.problems.append(f"{run.name} passed but wrote no coverage data")
    data = [r.data for r in block.runs if r.passed and r.data.is_file()]
    merged = out / "merged.dat"
    info = out / "coverage.info"
    log = out / "merge.log"
    for stale in (merged, info):
        stale.unlink(missing_ok=True)
    if not data:
        block.problems.append("no coverage data to merge")
        return None
    error = run_step([VERILATOR_COVERAGE, "--write", merged.relative_to(ROOT),
                      *[d.relative_to(ROOT) for d in data]], log, timeout, kind="merge")
    if not error:
        error = run_step([VERILATOR_COVERAGE, "--write-info", info.relative_to(ROOT),
                          merged.relative_to(ROOT)], log, timeout, mode="a", kind="merge")
    if not error:
        shutil.rmtree(out / "annotated", ignore_errors=True)
        error = run_step([VERILATOR_COVERAGE, "--annotate", out / "annotated",
                          "--annotate-min", "1", merged], log, timeout, mode="a", cwd=SOURCE,
                         kind="merge")
    if error or not info.is_file():
        block.problems.append(f"merge failed: {error or 'no lcov file'}, "
                              f"see {log.relative_to(ROOT)}")
        return None
    return merged, info


def judge(block, stamp, timeout, seconds):
    """Merge, count and report one block; return True when it meets every target."""
    block.out.mkdir(parents=True, exist_ok=True)
    print(f"\n{block.title}", flush=True)
    result = merge(block, timeout)
    if result is None:
        print("\n".join(f"ERROR {p}" for p in block.problems))
        print(f"coverage {block.name}: FAIL")
        return False
    merged, info = result

    # Count lines and branches per file, unit and in total
    try:
        branches, covers = parse_points(merged)
        files, shared, unmeasured = tally(block, parse_info(info), branches)
        cover_lines = cover_table(block, merged) if covers else []
    except (ValueError, KeyError) as error:
        block.problems.append(f"coverage data not understood: {error!r}")
        print("\n".join(f"ERROR {p}" for p in block.problems))
        print(f"coverage {block.name}: FAIL")
        return False
    for path in unmeasured:
        block.problems.append(f"{path} holds a module that no merged run measured")
    for entry in block.exclusions:
        if not entry.used:
            block.problems.append(f"exclusion on line {entry.line_no} of "
                                  f"{block.exclusion_file.name} matches nothing")

    # Require every cover point of the test plan to be hit
    missed_covers = [f"{f}:{line} {name}".rstrip() for (f, line, _, name), count
                     in sorted(covers.items()) if not count]
    cover_text = f"cover points: {len(covers) - len(missed_covers)} of {len(covers)} hit"
    if covers:
        cover_text += ", each with its count and the first runs that hit it:\n" + \
            "\n".join(cover_lines)
    if not covers:
        block.problems.append("no cover points found in the testbench or the RTL, so the "
                              "test plan's cover points are unmeasured")
    for missed in missed_covers:
        block.problems.append(f"cover point never hit: {missed}")
    line_pct, branch_pct = write_report(block, files, shared, stamp, cover_text, seconds)
    block.figures = (line_pct, branch_pct, len(covers) - len(missed_covers), len(covers))
    if block.problems:
        print(f"coverage {block.name}: FAIL")
        return False
    if line_pct < TARGET or branch_pct < TARGET:
        print(f"coverage {block.name}: FAIL, target of {TARGET:.0f} % missed")
        return False
    print(f"coverage {block.name}: PASS")
    return True


def main():
    parser = argparse.ArgumentParser(description="Measure line and branch coverage of the RTL.")
    parser.add_argument("-j", dest="jobs", type=int, default=len(os.sched_getaffinity(0)),
                        help="runs in parallel")
    parser.add_argument("-k", dest="patterns", action="append", default=[],
                        help="run only tests and units whose name matches")
    parser.add_argument("--block", choices=(*BLOCKS, "all"), default="all",
                        help="block to measure (default every block)")
    parser.add_argument("--timeout", type=int, default=1800,
                        help="wall-clock limit of each run's step in seconds")
    parser.add_argument("--build-timeout", type=int, default=5400,
                        help="wall-clock limit of each testbench build in seconds")
    parser.add_argument("--out", default="",
                        help="folder for builds, data and reports, build/coverage unless set")
    args = parser.parse_args()

    global OUT, OBJ, SOURCE
    if args.out:
        OUT = Path(args.out).resolve()
        OBJ, SOURCE = OUT / "obj", OUT / "src"
    timeout = args.timeout
    start = time.monotonic()
    names = tuple(BLOCKS) if args.block == "all" else (args.block,)
    blocks = {name: BLOCKS[name] for name in names}

    # Record what was built
    now = datetime.datetime.now(datetime.timezone.utc).strftime("%Y-%m-%d %H:%M UTC")
    head = subprocess.run(["git", "rev-parse", "--short", "HEAD"], cwd=ROOT, text=True,
                          capture_output=True).stdout.strip() or "unknown"
    changed = subprocess.run(["git", "status", "--porcelain", "--", "rtl"], cwd=ROOT, text=True,
                             capture_output=True).stdout.split("\n")
    changed = sorted(line[3:] for line in changed if line.strip())
    stamp = f"coverage of the RTL at commit {head}, built {now}"
    if changed:
        stamp += "\nwith uncommitted RTL changes in: " + " ".join(changed)
    if args.patterns:
        stamp += "\npartial run, only names matching: " + " ".join(args.patterns)

    for block in blocks.values():
        block.exclusions, errors = load_exclusions(block.exclusion_file)
        block.problems += errors
    OUT.mkdir(parents=True, exist_ok=True)
    OBJ.mkdir(parents=True, exist_ok=True)

    # Copy the sources once, so that every build sees the same RTL
    shutil.rmtree(SOURCE, ignore_errors=True)
    for folder in ("rtl", "dv"):
        shutil.copytree(ROOT / folder, SOURCE / folder,
                        ignore=shutil.ignore_patterns("__pycache__"))
    print(f"copied rtl/ and dv/ into {SOURCE.relative_to(ROOT)} at {now}", flush=True)

    # Gather the tests of each block and start every build
    builds, jobs = gather(blocks, args.patterns, args.timeout)
    print(f"building {len(builds)} testbenches, running {len(jobs)} tests of "
          f"{', '.join(b.title for b in blocks.values())}, {args.jobs} at a time", flush=True)
    build_pool = concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs))
    run_pool = concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs))
    for build in builds.values():
        jobs_of_build = args.jobs if build.top in ("tb_top", "tb_lhr_top", "tb_fps_top") else 2
        build.future = build_pool.submit(build_one, build, jobs_of_build, args.build_timeout)

    # Run each test once its testbench is built
    futures = {run_pool.submit(job): (block, name) for block, name, job in jobs}
    for future in concurrent.futures.as_completed(futures):
        block, name = futures[future]
        try:
            run = future.result()
        except Exception as error:  # a crash of the runner is a failed run
            run = Run(name, "?", block.name, reason=f"runner error: {error!r}")
        block.runs.append(run)
        label = run.label
        print(f"{label} {run.block} {run.kind} {run.name} ({run.seconds:.0f} s)"
              f"{': ' + run.reason if run.reason else ''}", flush=True)
    build_pool.shutdown()
    run_pool.shutdown()

    # Merge, count and report each block
    verdicts = {}
    for block in blocks.values():
        block.runs.sort(key=lambda r: (r.kind, r.name))
        verdicts[block.name] = judge(block, stamp, args.timeout, time.monotonic() - start)

    # Print the figures of every block, last the line that CI reads
    print("")
    for block in blocks.values():
        figures = block.figures
        if figures:
            print(f"{block.title}: lines {figures[0]:.1f} %, branches {figures[1]:.1f} %, "
                  f"cover points {figures[2]} of {figures[3]} hit, "
                  f"{'PASS' if verdicts[block.name] else 'FAIL'}")
        else:
            print(f"{block.title}: not measured, FAIL")
    print(f"wall time {(time.monotonic() - start) / 60:.1f} min")
    print(runner.cpu_text())
    print("coverage: PASS" if all(verdicts.values()) else "coverage: FAIL")
    return 0 if all(verdicts.values()) else 1


if __name__ == "__main__":
    sys.exit(main())
