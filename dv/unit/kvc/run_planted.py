#!/usr/bin/env python3
"""Run the cache testbench against copies of the RTL that carry deliberate test bugs.

Each planted bug is applied to a copy under build/, never to rtl/. The copy's assertions
become cover statements, so the testbench's own data checks must catch the bug. The copy runs
with the seeds of the cache unit runs, and a bug counts as caught when one of them reports it.
"""

import argparse
import re
import shutil
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[3]
SIM_RUN = ROOT / "tools" / "sim-run"

# Deliberate test bugs: name, file, old text, new text, what the testbench must report
PLANTED = [
    (
        "dr01_fill_hold",
        "ty_kvc_tags.sv",
        [
            ("&& !busy_r[i_rel_slot[0]]", ""),
            ("&& !busy_r[i_rel_slot[1]]", ""),
            ("assign append[2] = i_kv_done_valid", "assign append[2] = 1'b0 && i_kv_done_valid"),
        ],
        r"(row of query .* wrong|coordinates wrong)",
    ),
]


def make_copy(name, source, edits, out):
    work = out / name
    if work.exists():
        shutil.rmtree(work)
    kvc = work / "rtl" / "kvc"
    kvc.mkdir(parents=True)
    for path in (ROOT / "rtl" / "kvc").glob("*.sv"):
        text = path.read_text()
        # Turn the copy's assertions into covers, which never fail
        text = text.replace("assert property", "cover property")
        if path.name == source:
            for old, new in edits:
                count = text.count(old)
                if count != 1:
                    raise SystemExit(f"{name}: '{old}' found {count} times in {source}")
                text = text.replace(old, new)
        (kvc / path.name).write_text(text)
    lines = []
    for line in (ROOT / "rtl" / "kvc" / "ty_kvc.f").read_text().splitlines():
        if line.startswith("rtl/kvc/"):
            line = str(kvc / Path(line).name)
        lines.append(line)
    lines.append("dv/unit/kvc/tb_kvc.sv")
    flist = work / "tb_kvc.f"
    flist.write_text("\n".join(lines) + "\n")
    return flist


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--seeds", default="1,7,11",
                        help="seeds of the cache unit runs; a bug is caught when any run reports it")
    parser.add_argument("--queries", type=int, default=300)
    args = parser.parse_args()

    out = ROOT / "build" / "unit" / "kvc_planted"
    seeds = [int(seed) for seed in args.seeds.split(",")]
    failures = 0
    for name, source, edits, expect in PLANTED:
        print(f"{name}: building a copy with the deliberate test bug in {source}", flush=True)
        flist = make_copy(name, source, edits, out)
        caught = False
        for seed in seeds:
            log_path = flist.parent / f"sim_{seed}.log"
            with open(log_path, "w") as log:
                run = subprocess.run(
                    [str(SIM_RUN), "--random-start", "ty_kvc", str(flist), "tb_kvc", str(seed),
                     f"+queries={args.queries}"],
                    cwd=ROOT, stdout=log, stderr=subprocess.STDOUT, timeout=1800)
            text = log_path.read_text(errors="replace")
            hits = len(re.findall(expect, text))
            found = run.returncode != 0 and hits > 0
            caught = caught or found
            print(f"{name}: seed {seed}, exit {run.returncode}, {hits} data errors matching "
                  f"'{expect}': {'caught' if found else 'not caught'} "
                  f"(log {log_path.relative_to(ROOT)})", flush=True)
        print(f"{name}: {'caught' if caught else 'NOT caught'} by the runs of seeds {args.seeds}",
              flush=True)
        failures += not caught
    print("PASS" if failures == 0 else f"FAIL: {failures} planted bugs not caught")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
