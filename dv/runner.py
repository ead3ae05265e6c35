# Shared test runner steps

import concurrent.futures
import hashlib
import importlib.metadata
import os
import re
import shutil
import subprocess
import sys
import threading
import time
from dataclasses import dataclass, field
from pathlib import Path

TAIL_LINES = 20

# Generated cases, kept by case, seed and model sources for the next run in this tree
CASE_CACHE = Path("build") / "cases"
MODEL_PACKAGES = ("numpy", "scipy", "ml-dtypes")

# Known failure in a test list: NAME CASE SEED ... # known[CHECK; CHECK]: REASON
KNOWN_RE = re.compile(r"^known\s*\[(?P<lines>[^\]]*)\]\s*:\s*(?P<reason>\S.*)$")

# Checker lines that a known failure may never name, because they say the check could not run
UNNAMEABLE = ("checker", "inputs", "simulation", "sim.log")

# Verdict lines of the checkers
VERDICT_RE = re.compile(r"^(?P<verdict>PASS|FAIL) (?P<name>.+?)(?:: .*)?$")
TARGET_RE = re.compile(r"^TARGET (?P<name>\S+) \S+ \S+ (?P<verdict>PASS|MISS)$")
TARGET_TEXT_RE = re.compile(r"^TARGET (?P<name>.+?): measured .*: (?P<verdict>MET|MISSED)$")
CHECK_RE = re.compile(r"^CHECK (?:PASS|FAIL (?P<count>\d+) errors\b.*)$")

# CPU seconds of the steps run by this process, by kind of step
CPU = {}
CPU_LOCK = threading.Lock()


@dataclass
class Test:
    name: str
    case: str
    seed: int
    plusargs: list
    params: list
    known: str
    line_no: int
    lines: list = field(default_factory=list)


@dataclass
class Outcome:
    test: object
    passed: bool
    reason: str = ""
    tail: list = field(default_factory=list)
    notes: list = field(default_factory=list)
    seconds: float = 0.0
    known_miss: bool = False

    @property
    def label(self):
        """PASS, FAIL, KNOWN-FAIL (failed on its named lines alone) or KNOWN-PASS."""
        if self.passed:
            return "KNOWN-PASS" if self.test.known else "PASS"
        return "KNOWN-FAIL" if self.test.known and self.known_miss else "FAIL"

    @property
    def fails_run(self):
        return self.label in ("FAIL", "KNOWN-PASS")


def parse_list(path, plusarg_re, param_re=None):
    """Read a test list; every malformed line is an error."""
    tests = []
    errors = []
    names = set()
    for line_no, raw in enumerate(path.read_text().splitlines(), 1):
        text = raw
        known = ""
        lines = []
        comment = ""
        if "#" in text:
            text, comment = text.split("#", 1)
            comment = comment.strip()
        words = text.split()
        if not words:
            continue

        # A known failure names the check lines it may fail, and its reason
        if comment.startswith("known"):
            match = KNOWN_RE.match(comment)
            lines = [n.strip() for n in match.group("lines").split(";") if n.strip()] \
                if match else []
            if not match or not lines:
                errors.append(f"{path.name} line {line_no}: a known failure needs "
                              "'# known[CHECK; CHECK]: REASON'")
                continue
            bad = [n for n in lines if n in UNNAMEABLE]
            if bad:
                errors.append(f"{path.name} line {line_no}: '{bad[0]}' cannot be a known "
                              "failure, because it says the check could not run")
                continue
            known = match.group("reason")
        if len(words) < 3:
            errors.append(f"{path.name} line {line_no}: needs NAME CASE SEED")
            continue
        name, case, seed_text = words[:3]
        try:
            seed = int(seed_text, 0)
        except ValueError:
            errors.append(f"{path.name} line {line_no}: bad seed '{seed_text}'")
            continue

        # Sort the options into plusargs and parameters
        plusargs = [w for w in words[3:] if plusarg_re.match(w)]
        params = [w for w in words[3:]
                  if param_re and param_re.match(w) and not plusarg_re.match(w)]
        bad = [w for w in words[3:] if w not in plusargs and w not in params]
        if bad:
            errors.append(f"{path.name} line {line_no}: cannot use {' '.join(bad)}")
            continue
        if name in names:
            errors.append(f"{path.name} line {line_no}: test '{name}' listed twice")
            continue
        names.add(name)
        tests.append(Test(name, case, seed, plusargs, params, known, line_no, lines))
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


def run_measured(command, log, timeout, cwd):
    """Run a command with its output in an open log; return its exit status (None on a
    time-out) and the CPU seconds of it and the processes it waited for."""
    process = subprocess.Popen(command, cwd=cwd, stdout=log, stderr=subprocess.STDOUT)
    timed_out = threading.Event()

    def stop():
        timed_out.set()
        process.kill()

    timer = threading.Timer(timeout, stop)
    timer.start()
    try:
        _, status, usage = os.wait4(process.pid, 0)
    finally:
        timer.cancel()
    process.returncode = os.waitstatus_to_exitcode(status)
    cpu = usage.ru_utime + usage.ru_stime
    return (None if timed_out.is_set() else process.returncode), cpu


def add_cpu(kind, seconds):
    with CPU_LOCK:
        CPU[kind] = CPU.get(kind, 0.0) + seconds


def cpu_text():
    """CPU time of the steps run so far, by kind."""
    with CPU_LOCK:
        parts = [f"{kind} {seconds / 60:.1f} min" for kind, seconds in sorted(CPU.items())]
    return "CPU time: " + (", ".join(parts) if parts else "none measured")


def run_step(command, log_path, timeout, cwd, kind="other"):
    """Run one step in cwd with its output in log_path; return an error text or ''."""
    with open(log_path, "w") as log:
        log.write("$ " + " ".join(command) + "\n")
        log.flush()
        try:
            status, cpu = run_measured(command, log, timeout, cwd)
        except OSError as error:
            return f"could not start: {error}"
    add_cpu(kind, cpu)
    if status is None:
        return f"timed out after {timeout} s"
    if status != 0:
        return f"exit status {status}"
    return ""


def case_key(root, model, case_json, seed):
    """Digest of what a generated case depends on: the case, the seed, the model's sources
    and the versions of the packages it uses."""
    digest = hashlib.sha256()
    digest.update(f"{seed}\n{sys.version}\n".encode())
    for name in MODEL_PACKAGES:
        try:
            digest.update(f"{name} {importlib.metadata.version(name)}\n".encode())
        except importlib.metadata.PackageNotFoundError:
            digest.update(f"{name} missing\n".encode())
    digest.update(case_json.read_bytes())
    for path in sorted((root / model.replace(".", "/")).rglob("*.py")):
        digest.update(str(path.relative_to(root)).encode())
        digest.update(path.read_bytes())
    return digest.hexdigest()[:16]


def keep_case(out_dir, cached):
    """Copy a generated case into the cache; another run that keeps it first wins."""
    partial = cached.with_name(f"{cached.name}.{os.getpid()}.{threading.get_ident()}")
    shutil.rmtree(partial, ignore_errors=True)
    shutil.copytree(out_dir, partial)
    try:
        partial.rename(cached)
    except OSError:
        shutil.rmtree(partial, ignore_errors=True)


def read_checks(lines):
    """Verdict lines of a check log: the names that passed and failed (an ERROR line fails
    under no name), the failures that the closing CHECK line counts, and the lines that
    look like verdicts but do not parse."""
    passed, failed, unparsed = [], [], []
    count = None
    for raw in lines:
        line = raw.rstrip()
        word = line.split(" ", 1)[0]
        if word == "CHECK":
            match = CHECK_RE.match(line)
            if match:
                count = int(match.group("count") or 0)
            else:
                unparsed.append(line)
        elif word in ("PASS", "FAIL"):
            match = VERDICT_RE.match(line)
            if match:
                (passed if match.group("verdict") == "PASS" else failed).append(
                    match.group("name"))
            else:
                unparsed.append(line)
        elif word == "TARGET":
            match = TARGET_RE.match(line) or TARGET_TEXT_RE.match(line)
            if match:
                (passed if match.group("verdict") in ("PASS", "MET") else failed).append(
                    match.group("name"))
            else:
                unparsed.append(line)
        elif word == "ERROR":
            failed.append(None)
    return passed, failed, count, unparsed


def judge_known(test, lines):
    """Why a known test's check log is not a failure of its named lines alone, or ''."""
    passed, failed, count, unparsed = read_checks(lines)
    if unparsed:
        return f"check: unparsed line '{unparsed[0]}'"
    if count is None:
        return "check: no closing CHECK line with a count of failures"
    if count != len(failed):
        return f"check: the checker counts {count} failures, {len(failed)} verdict lines " \
               "were printed"
    other = [name for name in failed if name not in test.lines]
    if other:
        first = f"'{other[0]}'" if other[0] else "an ERROR line"
        return f"check: {len(other)} failures outside the named lines, first {first}"
    missing = [name for name in test.lines if name not in passed and name not in failed]
    if missing:
        return f"check: named line '{missing[0]}' was not printed"
    stale = [name for name in test.lines if name not in failed]
    if stale and failed:
        return f"check: named line '{stale[0]}' passed, so the listing must drop it"
    return ""


def run_case(test, root, out_dir, case_json, model, sim_command, timeout, before_sim=None):
    """Generate the case with the model package, simulate it and check the results.

    before_sim, when given, is called after the case is generated and returns an error text
    or ''. The coverage run waits there for its testbench build.
    """
    start = time.monotonic()
    rel_dir = out_dir.relative_to(root)
    case_rel = case_json.relative_to(root)

    def failed(reason, log_path):
        lines = [f"--- {log_path.relative_to(root)}"] + tail(log_path)
        return Outcome(test, False, reason, lines, seconds=time.monotonic() - start)

    # Start from an empty folder so that no old result is read
    shutil.rmtree(out_dir, ignore_errors=True)
    out_dir.mkdir(parents=True)
    if not case_json.is_file():
        return Outcome(test, False, f"missing case file {case_rel}",
                       seconds=time.monotonic() - start)

    # Generate the case, or copy it when the same case was generated before
    gen_log = out_dir / "gen.log"
    cached = root / CASE_CACHE / model / f"{case_json.stem}-{test.seed}-" \
        f"{case_key(root, model, case_json, test.seed)}"
    if cached.is_dir():
        for item in cached.iterdir():
            shutil.copy2(item, out_dir / item.name)
        with open(gen_log, "a") as log:
            log.write(f"case copied from {cached.relative_to(root)}\n")
    else:
        error = run_step([sys.executable, "-m", f"{model}.gen_case", str(case_rel),
                          "--seed", str(test.seed), "--out", str(rel_dir)], gen_log, timeout,
                         root, "case generation")
        if error:
            return failed(f"case generation: {error}", gen_log)
        keep_case(out_dir, cached)

    # Simulate
    sim_out = out_dir / "sim.out"
    if before_sim is not None:
        error = before_sim()
        if error:
            return Outcome(test, False, error, seconds=time.monotonic() - start)
    error = run_step([str(word) for word in sim_command], sim_out, timeout, root, "simulation")
    if error:
        return failed(f"simulation: {error}", sim_out)
    verdict = last_line(out_dir / "sim.log")
    if verdict != "SIM PASS":
        return failed(f"simulation: sim.log ends '{verdict or 'empty'}'", sim_out)

    # Check the results against the model
    check_log = out_dir / "check.log"
    error = run_step([sys.executable, "-m", f"{model}.check_case", str(case_rel),
                      "--dir", str(rel_dir)], check_log, timeout, root, "check")
    lines = tail(check_log, 100000)
    if test.known and not (error and "timed out" in error):
        return known_outcome(test, lines, error, failed, check_log, start)
    if error:
        return failed(f"check: {error}", check_log)
    if not any(line.strip() == "CHECK PASS" for line in lines):
        return failed("check: no CHECK PASS line", check_log)

    return Outcome(test, True, seconds=time.monotonic() - start)


def known_outcome(test, lines, error, failed, check_log, start):
    """Outcome of a known test whose simulation passed: a known failure only when every
    failed check is one of its named lines, each of them failed and the checker ran to its
    end; a pass of the checker is KNOWN-PASS."""
    reason = judge_known(test, lines)
    if reason:
        return failed(reason, check_log)
    if not read_checks(lines)[1]:
        if error or not any(line.strip() == "CHECK PASS" for line in lines):
            return failed(f"check: {error or 'no CHECK PASS line'} with no failed check",
                          check_log)
        return Outcome(test, True, seconds=time.monotonic() - start)
    outcome = failed(f"check: failed on its named lines ({'; '.join(test.lines)})", check_log)
    outcome.known_miss = True
    outcome.tail = []
    return outcome


def add_arguments(parser, timeout, test_list=None, jobs=None):
    parser.add_argument("-k", dest="patterns", action="append", default=[],
                        help="run only tests whose name matches this regular expression")
    parser.add_argument("-j", dest="jobs", type=int, default=jobs or len(os.sched_getaffinity(0)),
                        help="tests run in parallel")
    if test_list:
        parser.add_argument("--list", default=str(test_list), help="test list")
    parser.add_argument("--timeout", type=int, default=timeout,
                        help="wall-clock limit of each step in seconds")
    parser.add_argument("--x-start", action="store_true",
                        help="start the design from unknown values, not from random ones")


def give_up(message):
    print(message)
    print("0 passed, 1 failed")
    return 1


def select(tests, patterns):
    return [t for t in tests if any(re.search(p, t.name) for p in patterns)] if patterns else tests


def read_list(list_path, patterns, parse):
    """Read and select the tests; return them and the list errors, or None if none can run."""
    if not list_path.is_file():
        give_up(f"cannot read test list {list_path}")
        return None, []
    tests, errors = parse(list_path)
    for error in errors:
        print(f"FAIL {error}")
    tests = select(tests, patterns)
    if not tests and not errors:
        give_up("no test selected")
        return None, []
    return tests, errors


def run_all(tests, run_one, jobs, errors=(), began=None):
    """Run the tests, print each outcome as it ends, then the totals; return the exit status."""
    outcomes = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, jobs)) as pool:
        futures = {pool.submit(run_one, t): t for t in tests}
        for future in concurrent.futures.as_completed(futures):
            test = futures[future]
            try:
                outcome = future.result()
            except Exception as error:  # a crash of the runner itself is a failure
                outcome = Outcome(test, False, f"runner error: {error!r}")
            outcomes.append(outcome)
            print_outcome(outcome)

    # Print the totals, last the line that CI reads. A KNOWN-PASS fails the run, because
    # its listing no longer holds.
    failed_names = sorted(o.test.name for o in outcomes if o.fails_run)
    if failed_names:
        print("failed: " + " ".join(failed_names))
    passed = sum(o.label == "PASS" for o in outcomes)
    known_failed = sum(o.label == "KNOWN-FAIL" for o in outcomes)
    failed = len(failed_names) + len(errors)
    if began is not None:
        print(f"wall time {time.monotonic() - began:.0f} s")
    print(cpu_text())
    print(f"{known_failed} known failures")
    print(f"{passed} passed, {failed} failed", flush=True)
    return 1 if failed else 0


def print_outcome(outcome):
    test = outcome.test
    seconds = f"{outcome.seconds:.0f} s"
    label = outcome.label
    if label == "KNOWN-PASS":
        print(f"KNOWN-PASS {test.name} ({seconds}): listed as known ({test.known}), so the "
              "listing must be cleared")
    elif label == "PASS":
        print(f"PASS {test.name} ({seconds})")
    else:
        print(f"{label} {test.name} ({seconds}): {outcome.reason}")
        if test.known:
            print(f"  known issue: {test.known}")
        for line in outcome.tail:
            print(f"  | {line}")
    for line in outcome.notes:
        print(f"  {line}")
    sys.stdout.flush()
