# Tychy-LHR unit test runner

import argparse
import re
import sys
import time
from dataclasses import dataclass, field
from pathlib import Path

ROOT = Path(__file__).resolve().parents[3]
if str(ROOT) not in sys.path:
    sys.path.insert(0, str(ROOT))

from dv import runner  # noqa: E402

BUILD = ROOT / "build" / "lhr_unit"
SIM_RUN = "tools/sim-run"


@dataclass
class Unit:
    name: str
    file_list: str
    top: str
    seed: int
    plusargs: list = field(default_factory=list)
    known: str = ""


def check_log(unit, text):
    """The testbench's verdict in its log: an error text, or '' when it passed."""
    if re.search(r"\bFAIL", text):
        return "simulation: the log has a FAIL line"
    if not re.search(rf"^{unit.top}: PASS", text, re.M):
        return f"simulation: no '{unit.top}: PASS' line"
    return ""


def run_unit(unit, design, timeout, random_start):
    start = time.monotonic()
    log_dir = BUILD / unit.name
    log_dir.mkdir(parents=True, exist_ok=True)
    log_path = log_dir / "sim.log"

    def failed(reason):
        lines = [f"--- {log_path.relative_to(ROOT)}"] + runner.tail(log_path)
        return runner.Outcome(unit, False, reason, lines, seconds=time.monotonic() - start)

    # Start the design modules from random values
    command = [SIM_RUN]
    if random_start:
        if unit.top not in design:
            return runner.Outcome(unit, False, f"no design modules listed for {unit.top}")
        for module in design[unit.top]:
            command += ["--random-start", module]
    command += [unit.file_list, unit.top, str(unit.seed), *unit.plusargs]

    # Simulate and read the testbench verdict
    error = runner.run_step(command, log_path, timeout, ROOT, "simulation")
    if error:
        return failed(f"simulation: {error}")
    reason = check_log(unit, log_path.read_text(errors="replace"))
    if reason:
        return failed(reason)
    return runner.Outcome(unit, True, seconds=time.monotonic() - start)


def main(title, units, design, timeout):
    parser = argparse.ArgumentParser(description=f"Run the Tychy-LHR {title} unit tests.")
    runner.add_arguments(parser, timeout=timeout, jobs=2)
    parser.add_argument("--seed", type=int, action="append", default=[],
                        help="run only the tests on this seed")
    args = parser.parse_args()

    # Select the tests
    selected = [unit for unit in runner.select(units, args.patterns)
                if not args.seed or unit.seed in args.seed]
    if not selected:
        return runner.give_up("no test selected")

    # Run them
    random_start = not args.x_start
    state = "random start state" if random_start else "unknown start state"
    print(f"running {len(selected)} {title} tests, {args.jobs} at a time, {state}", flush=True)
    return runner.run_all(selected, lambda unit: run_unit(unit, design, args.timeout, random_start),
                          args.jobs)
