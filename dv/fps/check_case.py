#!/usr/bin/env python3
"""Tychy-FPS results against the reference model"""

import argparse
import json
import math
import sys
from collections import defaultdict
from pathlib import Path

# Keep an import failure for main, which reports it as a failed check
try:
    import numpy as np

    from dv.fps.gen_case import COUNTERS, ERRORS, REG
    IMPORT_ERROR = None
except ImportError as error:
    IMPORT_ERROR = error

CLEAR_CYCLES = 4096
CLEAR_SLACK = 16
MAX_ENTRIES = 16384
RATE_TARGET = 0.95
FINISH_SLACK = 64
SAMPLE_SLACK = 16
SAMPLE_C_MIN = 1024
STATUS_MASK = 0xF75
MASK32 = 0xFFFF_FFFF


class Checker:
    def __init__(self, case, out_dir):
        self.case = case
        self.dir = out_dir
        self.errors = []
        self.targets = []

    def error(self, text):
        if len(self.errors) < 40:
            print(f"ERROR {text}", flush=True)
        self.errors.append(text)

    def target(self, name, measured, figure, met):
        line = f"TARGET {name}: measured {measured}, target {figure}: {'MET' if met else 'MISSED'}"
        print(line, flush=True)
        self.targets.append(line)
        if not met:
            self.errors.append(f"target {name} missed")

    def lines(self, name):
        path = self.dir / name
        if not path.is_file():
            self.error(f"{name} was not written")
            return []
        return [line.split() for line in path.read_text().splitlines() if line.strip()]

    def load(self):
        self.expect = json.loads((self.dir / "expect.json").read_text())["jobs"]
        self.dumps = {}
        self.reg_writes = []
        self.status_reads = defaultdict(list)
        for words in self.lines("regs.txt"):
            if words[0] == "R" and int(words[2], 16) == REG["STATUS"]:
                self.status_reads[int(words[1])].append((int(words[5]), int(words[3], 16)))
            if words[0] == "J":
                values = [int(w, 16) for w in words[2:18]]
                self.dumps[int(words[1])] = {
                    "status": values[0], "irq": values[1], "results": values[2:5],
                    "counters": dict(zip(COUNTERS, values[5:16])),
                    "start": int(words[18]), "end": int(words[19]),
                    "violations": int(words[22]),
                }
            elif words[0] == "W":
                self.reg_writes.append((int(words[1]), int(words[2], 16), int(words[3], 16),
                                        int(words[6])))
        self.writes = defaultdict(list)
        for words in self.lines("writes.txt"):
            self.writes[int(words[1])].append((int(words[3], 16), words[4], int(words[5])))
        self.bursts = defaultdict(list)
        for words in self.lines("bursts.txt"):
            self.bursts[int(words[1])].append((words[0], int(words[2]), int(words[3], 16),
                                               int(words[4]), int(words[5]), int(words[6])))
        self.starts = {}
        self.ref_done = []
        self.abort_at = {}
        self.resets = []
        self.irq = defaultdict(list)
        for words in self.lines("events.txt"):
            if words[0] == "start":
                self.starts[int(words[1])] = int(words[2])
            elif words[0] == "ref_done":
                self.ref_done.append((int(words[1]), int(words[2])))
            elif words[0] == "abort_at":
                self.abort_at[int(words[1])] = (int(words[2]), int(words[3]))
            elif words[0] == "reset":
                self.resets.append((int(words[1]), int(words[2]), int(words[3])))
            elif words[0] == "irq":
                self.irq[int(words[1])].append((int(words[2]), int(words[3])))

    # Memory traffic of one job

    def check_reads(self, job):
        index = job["index"]
        fields = job["fields"]
        n = fields["count"]
        low = fields["in_addr"]
        beats = -(-n * fields["stride"] // 16)
        high = low + 16 * beats
        seen = defaultdict(int)
        for kind, _, addr, length, _, _ in self.bursts[index]:
            if kind != "AR":
                continue
            if addr < low or addr + 16 * length > high:
                self.error(f"job {index}: read burst at {addr:010x} of {length} beats outside "
                           f"the input {low:010x}..{high:010x}")
            for beat in range(length):
                seen[addr + 16 * beat] += 1
        if job["outcome"] == "bad_job" and seen:
            self.error(f"job {index}: BAD_JOB but {len(seen)} beats read")
        if job["outcome"] == "done":
            twice = [a for a, c in seen.items() if c > 1]
            if twice:
                self.error(f"job {index}: input beat {twice[0]:010x} read {seen[twice[0]]} times")
            if len(seen) != beats:
                self.error(f"job {index}: {len(seen)} input beats read, expected {beats}")
        return sum(seen.values())

    def record_map(self, job):
        """Every record address of the job and the record the model gives for it."""
        fields = job["fields"]
        want = {}
        for number, record in enumerate(job["expect"]["vox_records"]):
            want[fields["vox_addr"] + 16 * number] = ("voxel", number, record)
        for number, record in enumerate(job["expect"]["smp_records"]):
            want[fields["smp_addr"] + 16 * number] = ("sample", number, record)
        return want

    def check_writes(self, job):
        index = job["index"]
        want = self.record_map(job)
        written = {}
        last_voxel = -1
        first_sample = None
        for order, (addr, data, _) in enumerate(self.writes[index]):
            if addr not in want:
                self.error(f"job {index}: write of {data} at {addr:010x}, not a record address")
                continue
            kind, number, record = want[addr]
            if addr in written:
                self.error(f"job {index}: {kind} record {number} written twice")
            written[addr] = data
            if data != record:
                self.error(f"job {index}: {kind} record {number} is {data}, expected {record} "
                           f"({describe(kind, data, record)})")
            if kind == "voxel":
                last_voxel = order
            elif first_sample is None:
                first_sample = order
        if first_sample is not None and last_voxel > first_sample:
            self.error(f"job {index}: a voxel record written after the first sample record")
        if job["outcome"] in ("bad_job", "error") and job["code"] in (ERRORS["BAD_JOB"],
                                                                      ERRORS["VOXEL_FULL"]):
            if written:
                self.error(f"job {index}: {len(written)} records written by a job that ends in "
                           f"the voxel pass or at START")
        if job["outcome"] == "done":
            missing = [want[a][:2] for a in want if a not in written]
            if missing:
                self.error(f"job {index}: {len(missing)} records not written, first "
                           f"{missing[0][0]} {missing[0][1]}")
            bad = [b for b in self.bursts[index] if b[0] == "B" and b[4] != 0]
            if bad:
                self.error(f"job {index}: write responses other than OKAY in a clean run")
        return len(self.writes[index])

    # Registers after the job

    def check_dump(self, job, read_beats, write_beats):
        index = job["index"]
        if index not in self.dumps:
            self.error(f"job {index}: no registers dumped")
            return None
        dump = self.dumps[index]
        fields = job["fields"]
        expect = job["expect"]
        mode = fields["mode"]
        done = job["outcome"] == "done"
        status = dump["status"] & STATUS_MASK
        code = job["code"]
        if job["error_in_drain"] and any(b[0] in ("AR", "AW") and b[4] != 0
                                         for b in self.bursts[index]):
            # An error response to a burst issued before the abort is reported too
            code = job["error_in_drain"]
        want_status = (code << 8) | (0x4 if job["aborted"] else 0)
        if status != want_status:
            self.error(f"job {index}: STATUS {dump['status']:08x}, expected {want_status:08x} "
                       f"under mask {STATUS_MASK:03x}")
        if job["wait"] != "race":
            want_irq = 0x1 if done else 0x2 if code else 0x0
            if job.get("keep_irq") and index - 1 in self.dumps:
                # START leaves IRQ_STATUS alone
                want_irq |= self.dumps[index - 1]["irq"]
            if dump["irq"] != want_irq:
                self.error(f"job {index}: IRQ_STATUS {dump['irq']:x}, expected {want_irq:x}")
        voxels = expect["voxels"] if done and mode in (0, 2) else 0
        samples = expect["samples"] if done and mode in (1, 2) else 0
        short = expect["short"] if done else 0
        got = dump["results"]
        if got != [voxels, samples, short]:
            self.error(f"job {index}: results {got}, expected {[voxels, samples, short]}")

        counters = dump["counters"]
        if done:
            exact = {"CNT_POINTS": fields["count"],
                     "CNT_RD_BEATS": -(-fields["count"] * fields["stride"] // 16),
                     "CNT_WR_BEATS": len(expect["vox_records"]) + len(expect["smp_records"]),
                     "CNT_DRAIN": 0}
        else:
            exact = {"CNT_RD_BEATS": read_beats, "CNT_WR_BEATS": write_beats}
        if job["outcome"] == "bad_job":
            exact.update({name: 0 for name in COUNTERS})
        elif not done and counters["CNT_POINTS"] > fields["count"]:
            self.error(f"job {index}: CNT_POINTS {counters['CNT_POINTS']} above N")
        if mode == 1:
            exact.update({"CNT_CLEAR_WAIT": 0, "CNT_FINISH": 0, "CNT_VOX_STALL": 0})
        if mode == 0:
            exact["CNT_SAMPLE"] = 0
        if job["after_clear"]:
            exact["CNT_CLEAR_WAIT"] = 0
        if job["outcome"] == "error" and job["code"] == expect["error"]:
            for name, (low, high) in expect.get("counter_bounds", {}).items():
                if not low <= counters[name] <= high:
                    self.error(f"job {index}: {name} {counters[name]}, expected {low} to {high}")
        for name, value in exact.items():
            if counters[name] != value:
                self.error(f"job {index}: {name} {counters[name]}, expected {value}")
        phases = sum(counters[n] for n in ("CNT_CLEAR_WAIT", "CNT_READ", "CNT_FINISH",
                                           "CNT_SAMPLE", "CNT_FLUSH", "CNT_DRAIN"))
        if phases > dump["end"] - dump["start"]:
            self.error(f"job {index}: phase counters add to {phases}, more than the "
                       f"{dump['end'] - dump['start']} cycles from START to the dump")
        if dump["violations"]:
            self.error(f"job {index}: {dump['violations']} port rule violations")
        return dump

    def check_clear_wait(self, job, dump):
        """A voxel job started within the clear after a reset waits for its end."""
        index = job["index"]
        if job["fields"]["mode"] not in (0, 2) or job["outcome"] == "bad_job":
            return
        start = self.starts.get(index)
        before = [r for r in self.resets if r[2] <= (start or 0)]
        if start is None or not before or not job["after_reset"]:
            return
        release = before[-1][2]
        want = release + CLEAR_CYCLES - 1 - start
        got = dump["counters"]["CNT_CLEAR_WAIT"]
        if want <= 0:
            if got != 0:
                self.error(f"job {index}: CNT_CLEAR_WAIT {got} for a job started after the clear")
            return
        if job["outcome"] != "done":
            # A job cut short in CLEAR counts only the cycles it waited
            if got > want + CLEAR_SLACK:
                self.error(f"job {index}: CNT_CLEAR_WAIT {got}, more than the {want} cycles "
                           f"left of the clear")
            return
        if abs(got - want) > CLEAR_SLACK:
            self.error(f"job {index}: CNT_CLEAR_WAIT {got}, expected {want} within "
                       f"{CLEAR_SLACK} (clear from cycle {release}, START in {start})")

    def check_irq_quiet(self, job):
        """A job run with IRQ_ENABLE at zero never raises the interrupt."""
        index = job["index"]
        if job["wait"] == "poll" and any(level == 1 for level, _ in self.irq[index]):
            self.error(f"job {index}: o_irq rose with IRQ_ENABLE at zero")

    def check_phases(self, job):
        """STATUS reads during the job show the mode's phases in order, and DRAIN only at the
        end of a job that is cut."""
        index = job["index"]
        order = {0: [1, 2, 3, 5], 1: [2, 4, 5], 2: [1, 2, 3, 4, 5]}.get(job["fields"]["mode"], [])
        order = order + [6]
        last = -1
        for cycle, status in self.status_reads[index]:
            if not status & 1:
                continue
            phase = (status >> 4) & 0x7
            if phase not in order:
                self.error(f"job {index}: STATUS {status:08x} in cycle {cycle} shows phase "
                           f"{phase}, which mode {job['fields']['mode']} does not run")
                return
            if order.index(phase) < last:
                self.error(f"job {index}: STATUS {status:08x} in cycle {cycle} goes back to "
                           f"phase {phase}")
                return
            if phase == 6 and job["outcome"] == "done":
                self.error(f"job {index}: a job that is done shows DRAIN in cycle {cycle}")
                return
            last = order.index(phase)

    def check_clear_after_pass(self, job, dump):
        """A voxel job that follows a voxel job waits for the clear that starts when the
        earlier pass ends."""
        index = job["index"]
        if job["fields"]["mode"] not in (0, 2) or job["outcome"] != "done" or index == 0:
            return
        before = self.expect[index - 1]
        if before["index"] != index - 1 or before["fields"]["mode"] not in (0, 2) \
                or before["outcome"] in ("reset", "bad_job") or index - 1 not in self.dumps:
            return
        if self.dumps[index - 1]["counters"]["CNT_READ"] == 0:
            # An earlier job cut in CLEAR never ran its pass
            return
        if any(before_start <= r[2] <= self.starts.get(index, 0)
               for r in self.resets for before_start in [self.starts.get(index - 1, 0)]):
            return
        earlier = self.dumps[index - 1]
        pass_end = earlier["start"] + 1 + earlier["counters"]["CNT_CLEAR_WAIT"] \
            + earlier["counters"]["CNT_READ"]
        want = pass_end + CLEAR_CYCLES - 1 - self.starts[index]
        got = dump["counters"]["CNT_CLEAR_WAIT"]
        print(f"job {index}: clear wait {got} after the pass of job {index - 1}, {want} expected",
              flush=True)
        if want < -CLEAR_SLACK and got != 0:
            self.error(f"job {index}: CNT_CLEAR_WAIT {got} though the clear after job "
                       f"{index - 1} ended about {-want} cycles before START")
        elif want > CLEAR_SLACK and abs(got - want) > CLEAR_SLACK:
            self.error(f"job {index}: CNT_CLEAR_WAIT {got}, expected {want} within "
                       f"{CLEAR_SLACK} for the clear after the pass of job {index - 1}")

    def check_error_phase(self, job, dump):
        """The planned write error came back in the planned phase, by the phase counters."""
        index = job["index"]
        want = job["plan"].get("error", {}).get("phase")
        if not want:
            return
        errors = [b for b in self.bursts[index] if b[0] == "B" and b[4] != 0]
        if not errors:
            self.error(f"job {index}: no error response was given, so the error test did not run")
            return
        cycle = errors[0][5]
        counters = dump["counters"]
        edge = dump["start"] + 1
        spans = []
        for name, phase in (("CNT_CLEAR_WAIT", "CLEAR"), ("CNT_READ", "READ"),
                            ("CNT_FINISH", "FINISH"), ("CNT_SAMPLE", "SAMPLE"),
                            ("CNT_FLUSH", "FLUSH")):
            spans.append((edge, edge + counters[name], phase))
            edge += counters[name]
        found = [phase for low, high, phase in spans if low <= cycle < high]
        near = any(abs(cycle - low) <= 2 or abs(cycle - high) <= 2 for low, high, _ in spans)
        got = found[0] if found else "DRAIN"
        print(f"job {index}: write error response in cycle {cycle}, phase {got}", flush=True)
        if got != want and not near:
            self.error(f"job {index}: the write error came back in phase {got}, not {want}")

    def check_targets(self, job, dump):
        index = job["index"]
        fields = job["fields"]
        expect = job["expect"]
        counters = dump["counters"]
        n = fields["count"]
        for name in job["targets"]:
            if name == "voxel_rate":
                rate = n / max(1, counters["CNT_READ"])
                self.target(f"voxel pass job {index}", f"{rate:.3f} points a cycle "
                            f"({n} in {counters['CNT_READ']})", f"at least {RATE_TARGET}",
                            rate >= RATE_TARGET)
            elif name == "finish":
                voxels = expect["voxels"]
                self.target(f"finish job {index}", f"{counters['CNT_FINISH']} cycles for "
                            f"{voxels} voxels", f"at most {voxels + FINISH_SLACK}",
                            counters["CNT_FINISH"] <= voxels + FINISH_SLACK)
            elif name == "sample_rate":
                entries = n if fields["mode"] == 1 else expect["voxels"]
                taken = max(1, expect["samples"])
                per = counters["CNT_SAMPLE"] / taken
                bound = math.ceil(entries / 32) + SAMPLE_SLACK
                if not SAMPLE_C_MIN <= entries <= MAX_ENTRIES:
                    self.error(f"job {index}: sampling target asked for C = {entries}, outside "
                               f"{SAMPLE_C_MIN} to {MAX_ENTRIES}")
                self.target(f"sampling job {index}", f"{per:.2f} cycles a sample (C {entries})",
                            f"at most {bound}", per <= bound)
            elif name == "capacity":
                ok = job["outcome"] == "done" and expect["voxels"] == MAX_ENTRIES \
                    and dump["status"] & 0xF00 == 0
                self.target(f"capacity job {index}", f"{dump['results'][0]} voxels, error "
                            f"{(dump['status'] >> 8) & 0xF}", f"{MAX_ENTRIES} voxels, no error",
                            ok)
            else:
                self.error(f"job {index}: unknown target '{name}'")

    # Interrupt races

    def check_races(self):
        races = [job for job in self.expect if job["wait"] == "race"]
        if not races:
            return
        hits = 0
        for job in races:
            index = job["index"]
            rises = [cycle for level, cycle in self.irq[index] if level == 1]
            if not rises:
                self.error(f"job {index}: the interrupt never rose, so DONE was lost")
                continue
            done_edge = rises[0] - 2
            for job_index, addr, data, hs in self.reg_writes:
                if job_index == index and addr == REG["IRQ_STATUS"] and data & 1 \
                        and hs == done_edge:
                    hits += 1
        print(f"races: {hits} of {len(races)} jobs had a DONE clear in the cycle DONE was set",
              flush=True)
        if hits == 0:
            self.error("no write of one to DONE met the cycle DONE was set, so the race was "
                       "not tested")

    # Independent checks

    def check_independent(self, job):
        """Voxel grouping and sample indices of the records the block wrote, against the
        independent NumPy grouping and fpsample or the float64 FPS."""
        try:
            from dv.fps.model import independent
        except ImportError as error:
            self.error(f"job {job['index']}: independent checks cannot run: {error}")
            return
        index = job["index"]
        fields = job["fields"]
        points = np.load(self.dir / f"points_{index}.npy").astype(np.int64)
        written = {addr: data for addr, data, _ in self.writes[index]}
        mode = fields["mode"]
        entries = points
        start = fields["start_index"]

        # Voxel records against the grouping by unique key
        if mode in (0, 2):
            groups = independent.group(points, fields["edge"])
            records = self.read_records(written, fields["vox_addr"], len(groups.counts))
            if records is None:
                self.error(f"job {index}: independent check: voxel records missing")
                return
            reps = groups.means if fields["mean"] else groups.first_points
            got = np.array([unpack(r)[:5] for r in records], dtype=np.int64)
            want = np.concatenate([reps, groups.counts[:, None], groups.first[:, None]], axis=1)
            wrong = np.flatnonzero(np.any(got != want, axis=1))
            if len(wrong):
                number = int(wrong[0])
                self.error(f"job {index}: independent grouping differs at voxel {number}: "
                           f"record {got[number].tolist()}, grouping {want[number].tolist()}")
            entries = reps
            start = int(groups.inverse[fields["start_index"]])

        # Sample indices against fpsample where it applies, else the float64 FPS
        if mode in (1, 2):
            taken = min(fields["samples"], len(entries))
            records = self.read_records(written, fields["smp_addr"], taken)
            if records is None:
                self.error(f"job {index}: independent check: sample records missing")
                return
            got = np.array([unpack(r)[3] for r in records], dtype=np.int64)
            distances = np.array([unpack(r)[4] for r in records], dtype=np.int64)
            applies, reason = independent.fpsample_applies(entries, start, taken)
            if applies:
                want = independent.fpsample_indices(entries, start, taken)
                source = "fpsample"
            else:
                run = independent.fps_float64(entries, start, taken)
                want = run.indices
                source = f"float64 FPS ({reason})"
                exact = np.minimum(run.distances[1:], float(MASK32)).astype(np.int64)
                if taken > 1 and np.any(distances[1:] != exact):
                    number = int(np.flatnonzero(distances[1:] != exact)[0]) + 1
                    self.error(f"job {index}: sample {number} distance {distances[number]}, "
                               f"float64 FPS gives {exact[number - 1]}")
            wrong = np.flatnonzero(got != want[:taken])
            if len(wrong):
                number = int(wrong[0])
                self.error(f"job {index}: sample {number} is entry {got[number]}, {source} "
                           f"picks {want[number]}")
            print(f"job {index}: {taken} sample indices checked against {source}", flush=True)

    @staticmethod
    def read_records(written, base, count):
        out = []
        for number in range(count):
            data = written.get(base + 16 * number)
            if data is None:
                return None
            out.append(data)
        return out

    def settle_abort_race(self, job):
        """Decide from the cycles whether an ABORT near the end must win. The job ends as
        done at the edge the reference job's DONE offset gives; an ABORT taken before that
        cycle aborts it, and one taken in it or later does nothing."""
        index = job["index"]
        refs = [offset for ref_index, offset in self.ref_done if ref_index < index]
        if not refs or index not in self.abort_at or index not in self.starts:
            self.error(f"job {index}: the ABORT race was not run")
            job["outcome"] = "aborted"
            return
        end = self.starts[index] + refs[-1]
        _, taken = self.abort_at[index]
        if taken < end:
            job["outcome"] = "aborted"
            job["aborted"] = True
        else:
            job["outcome"] = "done"
            rises = [cycle for level, cycle in self.irq[index] if level == 1]
            if not rises or rises[0] != end + 2:
                self.error(f"job {index}: DONE expected at the edge of cycle {end} as in the "
                           f"reference job, interrupt rose in {rises[:1]}, so the race cannot "
                           f"be judged")
        print(f"job {index}: ABORT taken in cycle {taken}, {taken - end} from the end as "
              f"done, so {job['outcome']}", flush=True)

    def run(self):
        self.load()
        print(f"{len(self.expect)} jobs, {len(self.dumps)} dumps", flush=True)
        for job in self.expect:
            if job["outcome"] == "abort_race":
                self.settle_abort_race(job)
            read_beats = self.check_reads(job)
            write_beats = self.check_writes(job)
            if job["outcome"] == "reset":
                print(f"job {job['index']}: reset, {write_beats} record beats written", flush=True)
                continue
            dump = self.check_dump(job, read_beats, write_beats)
            if dump is None:
                continue
            self.check_clear_wait(job, dump)
            self.check_clear_after_pass(job, dump)
            self.check_phases(job)
            self.check_irq_quiet(job)
            self.check_error_phase(job, dump)
            if job["outcome"] == "done":
                if job["independent"]:
                    self.check_independent(job)
                self.check_targets(job, dump)
            elif job["targets"]:
                self.error(f"job {job['index']}: targets not measured, the job did not complete")
            print(f"job {job['index']}: {job['outcome']}, {len(self.errors)} errors so far",
                  flush=True)
        self.check_races()
        if self.errors:
            print(f"CHECK FAIL {len(self.errors)} errors, first: {self.errors[0]}")
            return 1
        print("CHECK PASS")
        return 0


def unpack(data):
    """x, y, z and the two 32-bit words of a record written as hex, high byte first."""
    raw = bytes.fromhex(data)[::-1]
    coords = [int.from_bytes(raw[2 * axis:2 * axis + 2], "little", signed=True)
              for axis in range(3)]
    return coords + [int.from_bytes(raw[8:12], "little"), int.from_bytes(raw[12:16], "little")]


def describe(kind, got, want):
    """Fields of a record that differ, by name."""
    names = ["x", "y", "z", "pad", "count" if kind == "voxel" else "index",
             "first" if kind == "voxel" else "distance"]
    spans = [(0, 2), (2, 4), (4, 6), (6, 8), (8, 12), (12, 16)]
    got_bytes = bytes.fromhex(got)[::-1]
    want_bytes = bytes.fromhex(want)[::-1]
    out = []
    for name, (low, high) in zip(names, spans):
        signed = high - low == 2
        a = int.from_bytes(got_bytes[low:high], "little", signed=signed)
        b = int.from_bytes(want_bytes[low:high], "little", signed=signed)
        if a != b:
            out.append(f"{name} {a} not {b}")
    return ", ".join(out) or "same fields"


def main():
    parser = argparse.ArgumentParser(description="Check a Tychy-FPS top-level run.")
    parser.add_argument("case", help="case description (JSON)")
    parser.add_argument("--dir", required=True, help="folder of the run")
    args = parser.parse_args()
    if IMPORT_ERROR is not None:
        print(f"FAIL checker: cannot import {IMPORT_ERROR.name}: {IMPORT_ERROR}")
        print("CHECK FAIL 1 errors, first: checker")
        return 1

    # Report a checker that stops early as one more failed check
    checker = None
    try:
        case = json.loads(Path(args.case).read_text())
        checker = Checker(case, Path(args.dir))
        return checker.run()
    except Exception as error:
        print(f"FAIL checker: {type(error).__name__}: {error}")
        count = len(checker.errors) + 1 if checker else 1
        print(f"CHECK FAIL {count} errors, first: checker")
        return 1


if __name__ == "__main__":
    sys.exit(main())
