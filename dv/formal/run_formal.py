#!/usr/bin/env python3
"""Run the formal proofs and the simulation of their harnesses."""

import argparse
import concurrent.futures
import os
import re
import resource
import signal
import subprocess
import sys
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
HERE = ROOT / "dv" / "formal"
BUILD = ROOT / "build" / "formal"
# The .sby files read the reduced packages from here, whatever the build folder
GEN = ROOT / "build" / "formal" / "gen"
SIM_RUN = ROOT / "tools" / "sim-run"

# Proofs: name, .sby file, task
PROOFS = [
    ("fifo4", "fv_queue.sby", "fifo4"),
    ("fifo3", "fv_queue.sby", "fifo3"),
    ("skid", "fv_queue.sby", "skid"),
    ("cmd", "fv_cmd.sby", "proof"),
    ("cmd_ready_early", "fv_cmd.sby", "ready_early"),
    ("axi_rd", "fv_axi_rd.sby", ""),
    ("axi_wr_account", "fv_axi_wr.sby", "account"),
    ("axi_wr_order", "fv_axi_wr.sby", "order"),
    ("axi_wr_count", "fv_axi_wr.sby", "count"),
    ("lru", "fv_lru.sby", "prove4"),
    ("lru_8", "fv_lru.sby", "bmc8"),
    ("kvc_tags", "fv_kvc_tags.sby", ""),
    ("axil", "fv_axil.sby", ""),
    ("sel_store", "fv_sel_store.sby", ""),
    ("lhr_wr", "fv_lhr_wr.sby", "prove"),
    ("lhr_wr_beats", "fv_lhr_wr.sby", "beats"),
    ("lhr_own", "fv_lhr_own.sby", "prove"),
    ("lhr_own_progress", "fv_lhr_own.sby", "progress"),
    ("lhr_count", "fv_lhr_count.sby", ""),
    ("lhr_range_order", "fv_lhr_range.sby", "order"),
    ("lhr_range_progress", "fv_lhr_range.sby", "progress"),
    ("fps_wr", "fv_fps_wr.sby", "prove"),
    ("fps_wr_reach", "fv_fps_wr.sby", "reach"),
    ("fps_rd", "fv_fps_rd.sby", "prove"),
    ("fps_rd_reach", "fv_fps_rd.sby", "reach"),
    ("fps_table", "fv_fps_table.sby", "bmc"),
    ("fps_table_buf2", "fv_fps_table.sby", "bmc_buf2"),
    ("fps_table_reach", "fv_fps_table.sby", "reach"),
]

# Simulations of the harnesses: name, file list, top, seed
SIMS = [
    ("sim_queue", "dv/formal/fv_sim.f", "fv_queue_tb", 1),
    ("sim_axi_rd", "dv/formal/fv_sim.f", "fv_axi_rd_tb", 1),
    ("sim_axi_wr", "dv/formal/fv_sim.f", "fv_axi_wr_tb", 1),
    ("sim_cmd", "dv/formal/fv_sim.f", "fv_cmd_tb", 1),
    ("sim_lru", "dv/formal/fv_sim.f", "fv_lru_tb", 1),
    ("sim_kvc_tags", "dv/formal/fv_sim.f", "fv_kvc_tags_tb", 1),
    ("sim_axil", "dv/formal/fv_axil_sim.f", "fv_axil_tb", 1),
    ("sim_sel_store", "dv/formal/fv_sim.f", "fv_sel_store_tb", 1),
    ("sim_lhr_wr", "dv/formal/fv_lhr_sim.f", "fv_lhr_wr_tb", 1),
    ("sim_lhr_own", "dv/formal/fv_lhr_sim.f", "fv_lhr_own_tb", 1),
    ("sim_lhr_count", "dv/formal/fv_lhr_sim.f", "fv_lhr_count_tb", 1),
    ("sim_lhr_range", "dv/formal/fv_lhr_sim.f", "fv_lhr_range_tb", 1),
    ("sim_fps_wr", "dv/formal/fv_fps_sim.f", "fv_fps_wr_tb", 1),
    ("sim_fps_wr_progress", "dv/formal/fv_fps_progress_sim.f", "fv_fps_wr_tb", 1),
    ("sim_fps_rd", "dv/formal/fv_fps_sim.f", "fv_fps_rd_tb", 1),
    ("sim_fps_table", "dv/formal/fv_fps_sim.f", "fv_fps_table_tb", 1),
]

# Design modules of each harness, whose flops start from random values drawn from the seed
DESIGN = {
    "fv_queue_tb": ["ty_skid", "ty_fifo"],
    "fv_axi_rd_tb": ["ty_axi_rd"],
    "fv_axi_wr_tb": ["ty_axi_wr"],
    "fv_cmd_tb": ["ty_cmd"],
    "fv_lru_tb": ["ty_kvc_lru"],
    "fv_kvc_tags_tb": ["ty_kvc_tags"],
    "fv_axil_tb": ["ty_axil_slave"],
    "fv_sel_store_tb": ["ty_fifo"],
    "fv_lhr_wr_tb": ["ty_lhr_wr"],
    "fv_lhr_own_tb": ["ty_lhr_ingest", "ty_lhr_hist"],
    "fv_lhr_count_tb": ["ty_lhr_hist_lane"],
    "fv_lhr_range_tb": ["ty_lhr_range"],
    "fv_fps_wr_tb": ["ty_fps_wr"],
    "fv_fps_rd_tb": ["ty_fps_rd"],
    "fv_fps_table_tb": ["ty_fps_vox_table"],
}

# Some proofs run on copies of the package: the cache proofs with fewer slots (the tag proof also
# with 4-bit page numbers), the write master's counting proof with 16-bit data: folder, changes
SLOTS_LINE = "localparam int unsigned KVC_SLOTS = 128;"
PAGE_LINE = "localparam int unsigned PAGE_W = 16;"
DATA_LINE = "localparam int unsigned AXI_DATA_W = 256;"
REDUCED = [
    ("slots8", [(SLOTS_LINE, "localparam int unsigned KVC_SLOTS = 8;")]),
    ("slots4", [(SLOTS_LINE, "localparam int unsigned KVC_SLOTS = 4;"),
                (PAGE_LINE, "localparam int unsigned PAGE_W = 4;")]),
    ("data16", [(DATA_LINE, "localparam int unsigned AXI_DATA_W = 16;")]),
]

# Tychy-LHR proofs of the histogram run on copies of its package with 8 bins a channel, the
# ownership proof also with two lanes
BINS_LINE = "localparam int unsigned BINS = 1024;"
LANES_LINE = "localparam int unsigned LANES = 4;"
LHR_REDUCED = [
    ("bins8", [(BINS_LINE, "localparam int unsigned BINS = 8;")]),
    ("lanes2", [(BINS_LINE, "localparam int unsigned BINS = 8;"),
                (LANES_LINE, "localparam int unsigned LANES = 2;")]),
]

# Tychy-FPS proofs run on copies of its package: the writer with 8-bit records, the hash table with
# 8 buckets in 2 banks, 4-bit keys and 3-bit slots
REC_LINE = "localparam int unsigned REC_W = 128;"
FPS_REDUCED = [
    ("rec8", [(REC_LINE, "localparam int unsigned REC_W = 8;")]),
    ("table8", [("localparam int unsigned KEY_W = 3 * COORD_W;", "localparam int unsigned KEY_W = 4;"),
                ("localparam int unsigned SLOT_W = $clog2(MAX_ENTRIES);",
                 "localparam int unsigned SLOT_W = 3;"),
                ("localparam int unsigned BUCKETS = 4096;", "localparam int unsigned BUCKETS = 8;"),
                ("localparam int unsigned HASH_BANKS = 16;",
                 "localparam int unsigned HASH_BANKS = 2;")]),
]

# Wall-clock limit of one check, in seconds
TIMEOUT = 480

# Checks whose failure is a listed known issue
KNOWN = {}


def run_proof(proof, timeout):
    name, sby, task = proof
    work = BUILD / name
    log_path = BUILD / f"{name}.log"
    start = time.time()
    with open(log_path, "w") as log:
        # Run the prover in its own process group, so a time-out also ends the solvers it started
        step = subprocess.Popen(["sby", "-f", sby, *([task] if task else []), "-d", str(work)],
                                cwd=HERE, stdout=log, stderr=subprocess.STDOUT,
                                start_new_session=True)
        try:
            step.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            os.killpg(step.pid, signal.SIGTERM)
            step.wait()
            return name, "TIMEOUT", f"wall-clock time-out after {timeout} s", time.time() - start
    text = log_path.read_text(errors="replace")
    done = re.findall(r"DONE \((\w+), rc=(\d+)\)", text)
    status = done[-1][0] if done else "ERROR"
    if step.returncode != 0 and status == "PASS":
        status = "ERROR"
    detail = ""
    failed = re.findall(r"[Aa]ssert(?:ion)? failed in \S+: (\S+)|failed assertion (\S+)", text)
    if failed:
        detail = "failed " + ", ".join(sorted({(a or b).split(".")[-1] for a, b in failed}))
    elif status != "PASS":
        detail = f"see {log_path.relative_to(ROOT)}"
    return name, status, detail, time.time() - start


def run_sim(sim, timeout):
    name, flist, top, seed = sim
    log_path = BUILD / f"{name}.log"
    start = time.time()
    with open(log_path, "w") as log:
        try:
            start_args = [word for module in DESIGN[top] for word in ("--random-start", module)]
            step = subprocess.run([str(SIM_RUN), *start_args, flist, top, str(seed)], cwd=ROOT,
                                  stdout=log, stderr=subprocess.STDOUT, timeout=timeout)
        except subprocess.TimeoutExpired:
            return name, "TIMEOUT", "wall-clock time-out", time.time() - start
    text = log_path.read_text(errors="replace")
    passed = step.returncode == 0 and re.search(r"\bPASSED\b", text) is not None \
        and re.search(r"\bERROR\b|\bFAIL", text) is None
    detail = "" if passed else f"exit {step.returncode}, see {log_path.relative_to(ROOT)}"
    return name, "PASS" if passed else "FAIL", detail, time.time() - start


def reduce_package():
    packages = [(ROOT / "rtl" / "pkg" / "ty_pta_pkg.sv", REDUCED),
                (ROOT / "rtl" / "lhr" / "ty_lhr_pkg.sv", LHR_REDUCED),
                (ROOT / "rtl" / "fps" / "ty_fps_pkg.sv", FPS_REDUCED)]
    for source, copies in packages:
        text = source.read_text()
        for folder, changes in copies:
            reduced = text
            for line, small in changes:
                if reduced.count(line) != 1:
                    raise SystemExit(f"cannot reduce {source.name}: '{line}' not found once")
                reduced = reduced.replace(line, small)
            gen = GEN / folder
            gen.mkdir(parents=True, exist_ok=True)
            (gen / source.name).write_text(reduced)
            print(f"reduced package written to {(gen / source.name).relative_to(ROOT)}", flush=True)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("-k", action="append", default=[], help="run checks matching a pattern")
    parser.add_argument("-j", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--timeout", type=int, default=TIMEOUT)
    parser.add_argument("--build", default="", help="folder for work and logs, build/formal unless set")
    args = parser.parse_args()

    global BUILD
    if args.build:
        BUILD = Path(args.build).resolve()
    BUILD.mkdir(parents=True, exist_ok=True)
    reduce_package()
    pick = lambda n: not args.k or any(re.search(k, n) for k in args.k)
    jobs = [(run_proof, p) for p in PROOFS if pick(p[0])] + \
           [(run_sim, s) for s in SIMS if pick(s[0])]
    print(f"running {len(jobs)} formal checks, {args.j} at a time", flush=True)

    begin = time.time()
    results = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.j) as pool:
        futures = [pool.submit(fn, item, args.timeout) for fn, item in jobs]
        for future in concurrent.futures.as_completed(futures):
            name, status, detail, secs = future.result()
            known = status != "PASS" and name in KNOWN
            tag = "KNOWN" if known else status
            note = f"  ({KNOWN[name]})" if known else ""
            print(f"{tag:7} {name:16} {secs:6.1f} s  {detail}{note}", flush=True)
            results.append((name, status))

    failed = [n for n, s in results if s != "PASS" and n not in KNOWN]
    known = [n for n, s in results if s != "PASS" and n in KNOWN]
    passed = [n for n, s in results if s == "PASS"]
    if known:
        print(f"known failures: {len(known)} ({', '.join(known)})")
    print(f"{len(passed)} passed, {len(failed)} failed, {time.time() - begin:.0f} s in all")
    usage = resource.getrusage(resource.RUSAGE_CHILDREN)
    print(f"CPU time {(usage.ru_utime + usage.ru_stime) / 60:.1f} min (user and system, "
          f"every finished child process)")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
