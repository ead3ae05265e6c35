#!/usr/bin/env python3
"""Run the proofs that close equivalent mutants."""

import argparse
import resource
import subprocess
import sys
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
PROOFS = ROOT / "dv" / "mutants" / "proofs"
WORK = ROOT / "build" / "mutants" / "proofs"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("-k", action="append", default=[], help="run only proofs matching")
    parser.add_argument("--timeout", type=int, default=3600, help="wall-clock limit of each proof")
    parser.add_argument("--work", default=str(WORK), help="folder for the prover's files")
    args = parser.parse_args()

    jobs = sorted(PROOFS.glob("*.sby"))
    if args.k:
        jobs = [j for j in jobs if any(k in j.stem for k in args.k)]
    if not jobs:
        print("no proof selected")
        return 1
    work = Path(args.work).resolve()
    work.mkdir(parents=True, exist_ok=True)
    failed = []
    for job in jobs:
        start = time.monotonic()
        print(f"{job.stem}: running", flush=True)
        log = work / f"{job.stem}.log"
        try:
            with open(log, "w") as out:
                result = subprocess.run(["sby", "-f", "-d", str(work / job.stem), job.name],
                                        cwd=job.parent, stdout=out, stderr=subprocess.STDOUT,
                                        timeout=args.timeout)
            code = result.returncode
        except subprocess.TimeoutExpired:
            code = None
        text = log.read_text(errors="replace") if log.is_file() else ""
        passed = code == 0 and "DONE (PASS" in text
        verdict = "PASS" if passed else ("TIMEOUT" if code is None else f"FAIL (exit {code})")
        print(f"{job.stem}: {verdict} in {time.monotonic() - start:.0f} s, log {log}", flush=True)
        if not passed:
            failed.append(job.stem)
    print(f"{len(jobs) - len(failed)} proved, {len(failed)} not proved")
    usage = resource.getrusage(resource.RUSAGE_CHILDREN)
    print(f"CPU time {(usage.ru_utime + usage.ru_stime) / 60:.1f} min (user and system)")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
