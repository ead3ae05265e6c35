# Compare a simulation run with the model

import argparse
import json
import os
import sys

# Keep an import failure for main, which reports it as a failed check
try:
    import numpy as np
    from scipy.spatial import cKDTree

    from . import numerics as nx
    from . import scenes
    from . import ty_model as tm
    from .case import Plan, load_case
    from .memimage import Memory, pattern_beat
    from .reset_check import check_resets
    IMPORT_ERROR = None
except ImportError as error:
    IMPORT_ERROR = error

TARGETS = {
    "cycles_per_query": (16.0, "max"),
    "page_fetch_ratio": (1.5, "max"),
    "mac_busy": (0.75, "min"),
}
COUNT_PASS_LATENCY = 64
ACCURACY_SHARE = 0.995
ACCURACY_MAX_ULP = 2.0


class Checker:
    def __init__(self, plan, directory, case_path):
        self.plan = plan
        self.dir = directory
        self.case_path = case_path
        self.failed = False
        self.failures = 0
        self.marks = {}
        self.stats = {}
        self.results = {}
        self.sim_end = None
        self.dumps = {}
        self.perf_printed = set()
        self.bus_counts = []
        self.count_passes = []
        self.record_counts = None

    def line(self, ok, name, detail=""):
        # The test runner reads the name up to the first ': ' and lists names split by ';'
        if ": " in name or ";" in name:
            raise ValueError(f"check name '{name}' holds ': ' or ';'")
        print(f"{'PASS' if ok else 'FAIL'} {name}{': ' + detail if detail else ''}", flush=True)
        if not ok:
            self.failed = True
            self.failures += 1

    def context(self):
        return f"case {self.case_path} seed {self.plan.seed}"

    def target(self, name, value, limit, kind):
        ok = value <= limit if kind == "max" else value >= limit
        print(f"TARGET {name} {value:.4f} {limit} {'PASS' if ok else 'MISS'}", flush=True)
        if not ok:
            self.failed = True
            self.failures += 1

    # Inputs from the run

    def read_log(self):
        path = os.path.join(self.dir, "sim.log")
        if not os.path.exists(path):
            self.line(False, "sim.log", f"missing in {self.dir}")
            return
        with open(path) as log:
            for raw in log:
                fields = raw.split()
                if not fields:
                    continue
                if fields[0] == "MARK" and len(fields) == 3:
                    self.marks[fields[1]] = int(fields[2])
                elif fields[0] == "STAT" and len(fields) == 3:
                    self.stats[fields[1]] = int(fields[2], 0)
                elif fields[0] == "RESULT" and len(fields) == 3:
                    self.results[fields[1]] = int(fields[2], 0)
                elif fields[0] == "BCOUNT" and len(fields) == 4:
                    self.bus_counts.append((fields[1], int(fields[2], 0), int(fields[3])))
                elif fields[0] == "COUNTPASS" and len(fields) == 4:
                    self.count_passes.append(tuple(int(f) for f in fields[1:]))
                elif fields[0] == "SIM":
                    self.sim_end = raw.strip()
        ok = self.sim_end is not None and self.sim_end.startswith("SIM PASS")
        self.line(ok, "simulation", self.sim_end or "no SIM PASS or SIM FAIL line")

    def dump(self, file):
        if file not in self.dumps:
            path = os.path.join(self.dir, file)
            if not os.path.exists(path):
                self.dumps[file] = None
            else:
                try:
                    self.dumps[file] = Memory.load(path)
                except ValueError as error:
                    self.line(False, f"dump {file}", str(error))
                    self.dumps[file] = None
        return self.dumps[file]

    def final(self, region_name):
        file = self.plan.final_dumps.get(region_name)
        memory = self.dump(file) if file else None
        if memory is None:
            self.line(False, f"dump of {region_name}", f"{file} missing, {self.context()}")
        return memory

    # Record write responses of each descriptor, from the memory model

    def match_record_counts(self):
        """Pair each status write with the model's descriptor and count the record write
        responses since the previous status write or reset."""
        self.record_counts = {}
        self.record_count_problem = None
        events = []
        since = 0
        for kind, address, count in self.bus_counts:
            if kind == "status":
                events.append((address, count - since))
            since = count
        history = self.plan.engine.history
        if len(events) != len(history):
            self.record_count_problem = (f"{len(events)} status writes at the bus, "
                                         f"{len(history)} descriptors in the model")
            return
        for execution, (address, responses) in zip(history, events):
            want = self.plan.ring_base + 128 * execution.index + 96
            if address != want:
                self.record_count_problem = (f"status write at 0x{address:010x} where the model "
                                             f"retires slot {execution.index} at 0x{want:010x}")
                return
            self.record_counts[id(execution)] = responses

    def record_responses(self, execution):
        """Record write responses of one descriptor, or None when they cannot be paired."""
        if self.record_counts is None:
            self.match_record_counts()
        return self.record_counts.get(id(execution))

    def check_record_responses(self):
        """Status word 25 of an attention job and PERF_QUERIES count the record write
        responses that arrived, whatever their response code."""
        for execution in self.plan.engine.history:
            job = self.plan.jobs[execution.job]
            if job.kind != "attn" or execution.code in (tm.DESC_ERROR, tm.NO_TABLE):
                continue
            name = f"attn {job.name} record responses"
            responses = self.record_responses(execution)
            if responses is None:
                self.line(False, name, f"cannot pair the responses with the descriptor: "
                          f"{self.record_count_problem}; {self.context()}")
                continue
            if execution.code == tm.OK:
                self.line(responses == job.count, name,
                          f"{responses} record write responses at the bus, {job.count} queries"
                          + ("" if responses == job.count else f"; {self.context()}"))
            else:
                print(f"INFO {name}: {responses} record write responses at the bus before "
                      f"the status write ({tm.ERROR_NAMES[execution.code]})", flush=True)
            perf = self.stats.get(f"{job.name}_PERF_QUERIES")
            if perf is not None:
                self.line(perf == responses, f"attn {job.name} PERF_QUERIES",
                          f"{perf}, record write responses at the bus {responses}"
                          + ("" if perf == responses else f"; {self.context()}"))

    # Registers

    def check_stats(self):
        bad = []
        for label, name, value, mask in self.plan.stats:
            if label not in self.stats:
                bad.append(f"{label} ({name}) not logged")
                continue
            got = self.stats[label]
            if (got & mask) != (value & mask):
                bad.append(f"{name} at {label}: expected 0x{value & mask:08x} "
                           f"got 0x{got & mask:08x} under mask 0x{mask:08x}")
        self.line(not bad, "registers", f"{len(self.plan.stats)} reads"
                  + ("" if not bad else "; " + "; ".join(bad) + f"; {self.context()}"))

    # Descriptor status

    def check_status(self):
        for file, index, execution in self.plan.status_checks:
            name = f"status slot {index}"
            memory = self.final("ring") if file == "final" else self.dump(file)
            if memory is None:
                self.line(False, name, f"dump {file} missing")
                continue
            address = self.plan.ring_base + 128 * index
            got = memory.words(address + 96, 8)
            if execution is None:
                self.line(all(got == 0), name, f"never run, status words {list(got)}")
                continue
            label = f"{name} ({execution.job}, count {execution.count})"
            if execution.status_failed:
                print(f"INFO {label}: status write answered with an error, not checked")
                continue
            expect = self.expected_status(execution)
            bad = [f"word {24 + i}: expected 0x{expect[i]:08x} got 0x{int(got[i]):08x}"
                   for i in range(8) if expect[i] is not None and expect[i] != got[i]]
            if got[4] == 0:
                bad.append("word 28 (job cycles) is 0")
            if self.plan.jobs[execution.job].kind == "attn" and execution.code == tm.OK:
                self.check_page_fetch_floor(execution, int(got[3]))
            if execution.code == tm.DESC_ERROR and execution.cause == "bias":
                bad += self.bias_error_words(execution, got)
            if self.plan.jobs[execution.job].kind == "build" and \
                    execution.code in (tm.BUS_ERROR, tm.ABORTED):
                bad += self.stopped_build_words(execution, got)
            self.line(not bad, label, tm.ERROR_NAMES[execution.code]
                      + ("" if not bad else "; " + "; ".join(bad) + f"; {self.context()}"))

    def expected_status(self, execution):
        job = self.plan.jobs[execution.job]
        code = execution.code
        expect = [code | (1 << 31), None, None, None, None, 0, 0, 0]
        if code == tm.DESC_ERROR and execution.cause == "bias":
            expect[1] = 0
        elif code in (tm.DESC_ERROR, tm.NO_TABLE):
            expect[1:4] = [0, 0, 0]
        elif job.kind == "build" and code == tm.OK:
            expect[1:4] = [job.count, job.model.voxels, job.model.pages]
        elif job.kind == "build" and code == tm.POOL_FULL:
            # Pages of the allocation walk over the whole table, not those that fit the pool
            expect[1:4] = [0, job.model.voxels, job.model.pages]
        elif job.kind == "build" and code == tm.TABLE_FULL:
            # Voxels placed before the failing point, and no walk
            expect[1:4] = [0, job.model.voxels, 0]
        elif job.kind == "attn" and code == tm.OK:
            expect[1] = job.count
            expect[2] = sum(1 for q in job.expected if q.capped)
        elif job.kind == "attn":
            # Records written are the record write responses that arrived, OKAY or not
            expect[1] = self.record_responses(execution)
            if expect[1] is None:
                self.line(False, f"status word 25 of {job.name}",
                          f"record responses not paired: {self.record_count_problem}")
        return expect

    def bias_error_words(self, execution, got):
        """Problems with words 26 and 27 after a DESC_ERROR of the bias check."""
        # Word 25 must be 0 (expected_status), word 26 must not exceed the job's capped
        # queries in the model, and word 27 must not exceed the pages of every query's 27
        # voxels summed over the queries, which assumes that a page is fetched at most once
        # for each query that needs it. Where
        # the host reads PERF_PAGE_FETCH around the job, word 27 must equal its increase.
        # The exact counts are not checked otherwise, because the specification leaves free
        # how far the job runs before the bias check, and word 26 is not compared with
        # PERF_CAPPED, because the specification does not say that both count at one point.
        job = self.plan.jobs[execution.job]
        job.compute()
        build = job.build.model
        capped = sum(1 for query in job.expected if query.capped)
        pages = 0
        if build.slots is not None:
            for voxel in map(tuple, tm.quantize(job.queries, build.edge)):
                for dx, dy, dz in tm.OFFSETS:
                    entry = build.table.find((int(voxel[0]) + dx, int(voxel[1]) + dy,
                                              int(voxel[2]) + dz))
                    if entry is not None:
                        pages += -(-entry["count"] // tm.PAGE_POINTS)
        words = (int(got[2]), int(got[3]))
        fetches = self.stats.get(f"{job.name}_PERF_PAGE_FETCH")
        print(f"INFO {job.name} bias check: word 26 {words[0]} (at most {capped}), word 27 "
              f"{words[1]} (at most {pages}, PERF_PAGE_FETCH "
              f"{'not read' if fetches is None else fetches})", flush=True)
        bad = []
        if words[0] > capped:
            bad.append(f"word 26: {words[0]} capped queries, the job has {capped}")
        if words[1] > pages:
            bad.append(f"word 27: {words[1]} page fetches, the queries need {pages} pages")
        if fetches is not None and words[1] != fetches:
            bad.append(f"word 27: {words[1]} page fetches, PERF_PAGE_FETCH rose by {fetches}")
        return bad

    def written_voxels(self, job):
        """Voxels of the points whose slot map words differ from the fill pattern, or None
        when the final slot map may hold words of another run of the job."""
        runs = sum(1 for e in self.plan.engine.history if e.job == job.name)
        if runs != 1 or job.name in self.plan.interrupted:
            return None
        file = self.plan.final_dumps.get(job.slots_region.name)
        memory = self.dump(file) if file else None
        if memory is None:
            return None
        low = job.slots_region.address
        pattern = Memory()
        pattern.fill_pattern(low, low + 4 * job.count)
        written = memory.words(low, job.count) != pattern.words(low, job.count)
        voxels = tm.quantize(job.points[:job.count][written], job.edge)
        return len(np.unique(voxels, axis=0)) if len(voxels) else 0

    def stopped_build_words(self, execution, got):
        """Problems with words 25 to 27 after BUS_ERROR or ABORTED of a build."""
        # Bound word 26 below by the voxels of the points with a slot map word, which is
        # written only once its voxel is in the table. A bus error in the count pass comes
        # before the walk and one in the placement pass after it, so both words are exact
        # there. An abort is checked only once slot map words show that the build started,
        # because the specification gives no words for a build that had not.
        job = self.plan.jobs[execution.job]
        model = job.model
        code = tm.ERROR_NAMES[execution.code]
        floor = self.written_voxels(job)
        started = execution.started or (execution.started is None and bool(floor))
        label = f"{job.name} {code}"
        if not started:
            reason = "fetch" if execution.started is False else "no slot map word written"
            print(f"INFO {label}: words 25 to 27 not checked, the build had not started "
                  f"({reason})", flush=True)
            return []
        low = 0 if floor is None else floor
        high = model.voxels
        walk = tuple(sorted({0, model.pages}))
        if execution.failed_pass == "place":
            low = model.voxels
            walk = (model.pages,)
        elif execution.failed_pass == "count":
            walk = (0,)
        words = [int(w) for w in got[1:4]]
        print(f"INFO {label}: {execution.failed_pass or 'unknown'} pass, word 25 {words[0]}, "
              f"word 26 {words[1]} (from {low} to {high}, "
              f"{'written voxels unknown' if floor is None else f'{floor} written voxels'}), "
              f"word 27 {words[2]} (one of {', '.join(map(str, walk))})", flush=True)
        bad = []
        if words[0] != 0:
            bad.append(f"word 25: expected 0 got {words[0]}")
        if not low <= words[1] <= high:
            bad.append(f"word 26: {words[1]} voxels, expected "
                       + (f"{low}" if low == high else f"{low} to {high}"))
        if words[2] not in walk:
            bad.append(f"word 27: {words[2]} pages, expected "
                       + " or ".join(map(str, walk)))
        return bad

    def check_page_fetch_floor(self, execution, got):
        job = self.plan.jobs[execution.job]
        floor = len(job.pages_touched)
        self.line(got >= floor, f"attn {job.name} page fetches",
                  f"status word 27 {got}, distinct pages touched {floor}")

    # Build outputs

    def untouched(self, memory, low, high):
        """Addresses in [low, high) whose bytes differ from the fill pattern."""
        bad = []
        for beat in range(low & ~31, high, 32):
            data = memory.beats.get(beat, bytes(32))
            want = pattern_beat(beat)
            for offset in range(32):
                if low <= beat + offset < high and data[offset] != want[offset]:
                    bad.append(beat + offset)
                    break
        return bad

    def check_build(self, job, execution):
        code = execution.code if execution else None
        slots = self.final(job.slots_region.name)
        coords = self.final(job.coords_region.name)
        if slots is None or coords is None:
            return
        s_low = job.slots_region.address
        c_low = job.coords_region.address
        words = slots.words(s_low, job.count)
        pattern_words = Memory()
        pattern_words.fill_pattern(s_low, s_low + 4 * job.count)
        pattern = pattern_words.words(s_low, job.count)
        name = f"build {job.name}"
        if job.spec.get("must_build"):
            self.line(job.model.error == tm.OK, f"{name} fits the table",
                      f"{job.count} points, {job.model.voxels} voxels in the model, "
                      f"{tm.ERROR_NAMES[job.model.error]}"
                      + ("" if job.model.fail_index is None else
                         f" at point {job.model.fail_index}"))

        # Slot map
        if code == tm.OK:
            expect = job.model.slots
        elif code == tm.POOL_FULL:
            expect = job.model.ranks
        elif code == tm.TABLE_FULL:
            fail = job.model.fail_index
            ok = (words[:fail] == job.model.ranks[:fail]) | (words[:fail] == pattern[:fail])
            wrong = np.flatnonzero(~ok)
            self.line(len(wrong) == 0, f"{name} slot map before the failing point",
                      f"point {fail} failed" + self.first_word(wrong, s_low, job.model.ranks,
                                                             words))
            expect = None
        elif code in (None, tm.DESC_ERROR, tm.NO_TABLE):
            expect = pattern
        else:
            print(f"INFO {name}: ended {tm.ERROR_NAMES[code]}, slot map not checked")
            expect = None
        if expect is not None:
            wrong = np.flatnonzero(words != expect)
            self.line(len(wrong) == 0, f"{name} slot map",
                      f"{job.count} words" + self.first_word(wrong, s_low, expect, words))
        if code is not None and code not in (tm.BUS_ERROR, tm.ABORTED):
            bad = self.untouched(slots, s_low + 4 * job.count, job.slots_region.end)
            self.line(not bad, f"{name} slot map tail untouched",
                      "" if not bad else f"first write at 0x{bad[0]:010x}; {self.context()}")

        # Coordinate blocks
        if code == tm.OK:
            bad = []
            model = job.model
            records = np.frombuffer(coords.read(c_low, 64 * model.pages), dtype="<i2")
            records = records.reshape(-1, 4).astype(np.int64)
            used = model.slot_point >= 0
            point = model.slot_point[used]
            want = np.concatenate([model.points[point], point[:, None]], axis=1)
            want[:, 3] &= 0xFFFF
            got = records[used]
            got[:, 3] &= 0xFFFF
            wrong = np.flatnonzero((got != want).any(axis=1))
            for slot in np.flatnonzero(used)[wrong][:3]:
                row = int(np.flatnonzero(np.flatnonzero(used) == slot)[0])
                bad.append(f"slot {slot} at 0x{c_low + 8 * slot:010x}: expected "
                           f"{list(want[row])} got {list(got[row])}")
            self.line(len(wrong) == 0, f"{name} coordinate blocks",
                      f"{int(used.sum())} records, {len(wrong)} wrong"
                      + ("" if not bad else "; " + "; ".join(bad) + f"; {self.context()}"))
            unused = [c_low + 8 * s for s in np.flatnonzero(~used)]
            written = [a for a in unused if self.untouched(coords, a, a + 8)]
            tail = self.untouched(coords, c_low + 64 * model.pages, job.coords_region.end)
            self.line(not written and not tail, f"{name} unused positions untouched",
                      "" if not (written or tail) else
                      f"write at 0x{(written + tail)[0]:010x}; {self.context()}")
        elif code in (None, tm.DESC_ERROR, tm.NO_TABLE, tm.TABLE_FULL, tm.POOL_FULL):
            bad = self.untouched(coords, c_low, job.coords_region.end)
            self.line(not bad, f"{name} coordinate area untouched",
                      "" if not bad else f"write at 0x{bad[0]:010x}; {self.context()}")

    def first_word(self, wrong, base, expect, got):
        if len(wrong) == 0:
            return ""
        i = int(wrong[0])
        return (f", {len(wrong)} wrong, first word {i} at 0x{base + 4 * i:010x}: "
                f"expected 0x{int(expect[i]) & 0xFFFFFFFF:08x} got 0x{int(got[i]):08x}; "
                f"{self.context()}")

    # Attention outputs

    def check_attn(self, job, execution):
        code = execution.code if execution else None
        memory = self.final(job.out_region.name)
        if memory is None:
            return
        name = f"attn {job.name}"
        low = job.out_region.address
        if code != tm.OK:
            if code in (None, tm.DESC_ERROR, tm.NO_TABLE):
                bad = self.untouched(memory, low, job.out_region.end)
                self.line(not bad, f"{name} output area untouched",
                          "" if not bad else f"write at 0x{bad[0]:010x}; {self.context()}")
            else:
                print(f"INFO {name}: ended {tm.ERROR_NAMES[code]}, records not checked")
            return

        k_beats = -(-job.k // 16)
        c_beats = -(-job.c // 16)
        burst = 32 * (1 + k_beats + c_beats)
        headers = []
        index_bad = []
        wsum_bad = []
        pad_bad = []
        got_lists = []
        all_ref = []
        all_got = []
        all_model = []
        where = []
        for j, query in enumerate(job.expected):
            base = low + 256 * j
            record = memory.read(base, burst)
            qidx = int.from_bytes(record[0:4], "little")
            found = int.from_bytes(record[4:6], "little")
            selected = record[6]
            flags = record[7]
            want = (j, query.found, len(query.selected), query.flags)
            if (qidx, found, selected, flags) != want:
                headers.append(f"query {j} at 0x{base:010x}: expected (index, found, "
                               f"selected, flags) {want} got {(qidx, found, selected, flags)}")

            # Weight sums
            sums = [int.from_bytes(record[8 + 3 * h:11 + 3 * h], "little") for h in range(8)]
            for head in range(8):
                if head >= job.h or len(query.selected) == 0:
                    ok = sums[head] == 0
                else:
                    ok = abs(sums[head] - 65536) <= job.k
                if not ok:
                    wsum_bad.append(f"query {j} head {head}: weight sum {sums[head]}, "
                                    f"model {int(query.wsum[head])}")

            # Index list
            indices = np.frombuffer(record[32:32 + 32 * k_beats], dtype="<u2").astype(np.int64)
            want_list = np.full(16 * k_beats, 0xFFFF, dtype=np.int64)
            want_list[:len(query.selected)] = query.selected
            if not np.array_equal(indices, want_list):
                first = int(np.flatnonzero(indices != want_list)[0])
                index_bad.append(f"query {j} position {first} at 0x{base + 32 + 2 * first:010x}:"
                                 f" expected {int(want_list[first])} got {int(indices[first])}")
            got_lists.append(indices[:len(query.selected)])

            # Outputs
            values = np.frombuffer(record[32 * (1 + k_beats):burst], dtype="<u2")
            if np.any(values[job.c:] != 0):
                pad_bad.append(f"query {j}: channels beyond C are not 0")
            all_ref.append(query.reference)
            all_got.append(nx.bf16_value(values[:job.c]))
            all_model.append(query.model_out)
            where.extend((j, c) for c in range(job.c))

            # Bytes after the burst and records past the count
            if burst < 256:
                bad = self.untouched(memory, base + burst, base + 256)
                if bad:
                    pad_bad.append(f"query {j}: write after the burst at 0x{bad[0]:010x}")
        for extra in range(job.count, job.count + 2):
            bad = self.untouched(memory, low + 256 * extra, low + 256 * (extra + 1))
            if bad:
                pad_bad.append(f"record {extra} past the count written at 0x{bad[0]:010x}")

        def summary(items):
            return "" if not items else f"; {len(items)} wrong, first " + items[0] + \
                f"; {self.context()}"

        self.line(not headers, f"{name} headers", f"{job.count} records" + summary(headers))
        self.line(not index_bad, f"{name} index lists", "exact kNN of the model"
                  + summary(index_bad))
        self.line(not wsum_bad, f"{name} weight sums", f"within k={job.k} of 2^16"
                  + summary(wsum_bad))
        self.line(not pad_bad, f"{name} record bounds", "padding, strides and extra records"
                  + summary(pad_bad))
        self.check_ckdtree(job, got_lists)
        if job.expected:
            self.check_accuracy(job, np.concatenate(all_ref), np.concatenate(all_got),
                                np.concatenate(all_model), where)

    def check_ckdtree(self, job, got_lists):
        name = f"attn {job.name} cKDTree"
        points = job.build.model.points.astype(np.int64)
        tree = cKDTree(points.astype(np.float64))
        edge_sq = (1 << job.build.edge) ** 2
        compared = 0
        bad = []
        for j, query in enumerate(job.expected):
            if query.capped:
                continue
            q = job.queries[j].astype(np.int64)
            near = tree.query_ball_point(q.astype(np.float64), r=float(1 << job.build.edge) + 1e-3)
            near = np.array(sorted(near), dtype=np.int64)
            dist = ((points[near] - q) ** 2).sum(axis=1) if len(near) else np.zeros(0, np.int64)
            keep = dist <= edge_sq
            if job.radius is not None:
                keep &= dist <= job.radius
            near, dist = near[keep], dist[keep]
            order = np.lexsort((near, dist))[:job.k]
            reference = near[order]
            got = got_lists[j]
            got = got[got < len(points)]
            got_dist = ((points[got] - q) ** 2).sum(axis=1) if len(got) else np.zeros(0)
            prefix = got[got_dist <= edge_sq]
            compared += 1
            if not np.array_equal(prefix, reference):
                bad.append(f"query {j}: cKDTree {list(reference[:8])} got {list(prefix[:8])}")
        self.line(not bad, name, f"{compared} uncapped queries, neighbors within one edge"
                  + ("" if not bad else f"; {len(bad)} differ, first {bad[0]}; "
                     f"{self.context()}"))

    def check_accuracy(self, job, reference, got, model, where):
        name = f"attn_{job.name}"

        # Compare with the UQ0.16 weight model, allowing two weight LSBs a point
        scale = abs(float(nx.bits_f32(job.out_scale)))
        slack = nx.bf16_ulp(model) + 2 * job.k * 128 * scale * 2.0 ** -16
        off = np.flatnonzero(~(np.abs(got - model) <= slack))
        detail = f"{len(model)} outputs"
        if len(off):
            j, c = where[off[0]]
            detail += (f"; {len(off)} off, first query {j} channel {c} at 0x"
                       f"{job.out_region.address + 256 * j:010x}: model {model[off[0]]:.9g} "
                       f"got {got[off[0]]:.9g}; {self.context()}")
        self.line(len(off) == 0, f"attn {job.name} outputs against the weight model", detail)

        # Accuracy against the float64 reference
        ulp = nx.bf16_ulp(reference)
        error = np.abs(got - reference) / ulp
        error = np.where(np.isfinite(error), error, np.inf)
        within = float(np.mean(error <= 1.0))
        misses = np.flatnonzero(error > 1.0)
        for i in misses:
            j, c = where[i]
            print(f"MISS {name} query {j} channel {c} expected {reference[i]:.9g} "
                  f"got {got[i]:.9g} ulps {error[i]:.3f}")
        model_error = np.abs(model - reference) / ulp
        worst = float(error.max()) if len(error) else 0.0
        print(f"INFO {name}: {len(error)} outputs, {len(misses)} beyond 1 ulp, worst "
              f"{worst:.3f} ulp; the weight model itself has {int((model_error > 1).sum())} "
              f"beyond 1 ulp and worst {float(model_error.max()):.3f} ulp")

        # Split the misses by whether the UQ0.16 weight model misses there too
        alone = np.flatnonzero((error > 1.0) & ~(model_error > 1.0))
        own = len(alone)
        for i in alone:
            j, c = where[i]
            print(f"INFO {name} query {j} channel {c} misses where the weight model does not: "
                  f"reference {reference[i]:.9g} model {model[i]:.9g} ({model_error[i]:.3f} ulp) "
                  f"got {got[i]:.9g} ({error[i]:.3f} ulp)")
        print(f"ACCURACY {name} within_1ulp {within:.4f} worst_ulp {worst:.3f} misses "
              f"{len(misses)} where_model_within_1ulp {own}", flush=True)
        if self.plan.case.get("accuracy_target"):
            self.target(f"{name}_within_1ulp", within, ACCURACY_SHARE, "min")
            self.target(f"{name}_max_ulp", worst, ACCURACY_MAX_ULP, "max")
        else:
            print(f"INFO {name}_within_1ulp {within:.4f} {ACCURACY_SHARE}, "
                  f"max {worst:.3f} {ACCURACY_MAX_ULP} (target measured in the accuracy cases)")

    # Targets

    def check_targets(self):
        for target in self.plan.case.get("targets", []):
            kind = target["target"]
            job = self.plan.jobs[target["job"]]
            start = self.marks.get(f"{job.name}_start")
            if kind == "count_pass":
                self.check_count_pass(job)
                continue
            if kind == "insert_rate":
                end = self.marks.get(f"{job.name}_end")
                if start is None or end is None:
                    self.line(False, f"insert rate {job.name}", "MARK lines missing")
                    continue
                stalls = self.stats.get(f"{job.name}_PERF_INSERT_STALL")
                print(f"INFO {job.name} build cycles per point {(end - start) / max(job.count, 1):.3f}"
                      f", PERF_INSERT_STALL {stalls} (no figure in the specification)")
                continue
            end = self.marks.get(f"{job.name}_end")
            if start is None or end is None:
                self.line(False, f"target {kind}", "MARK lines missing")
                continue
            cycles = end - start
            limit, direction = TARGETS[kind]
            if target.get("source") == "counters":
                value = self.counter_target(job, kind)
                if value is not None:
                    self.target(f"{job.name}_{kind}", value, limit, direction)
                continue
            if kind == "cycles_per_query":
                value = cycles / max(job.count, 1)
            elif kind == "page_fetch_ratio":
                fetches = self.stats.get(f"{job.name}_PERF_PAGE_FETCH")
                if fetches is None:
                    self.line(False, f"target {kind}", "STAT PERF_PAGE_FETCH missing")
                    continue
                value = fetches / max(len(job.pages_touched), 1)
            else:
                busy = self.stats.get(f"{job.name}_PERF_MAC_BUSY")
                if busy is None:
                    self.line(False, f"target {kind}", "STAT PERF_MAC_BUSY missing")
                    continue
                value = busy / max(cycles, 1)
            self.target(f"{job.name}_{kind}", value, limit, direction)

    def check_count_pass(self, job):
        """Count pass at the bus, from the first point read to the last slot map write
        before the first rank read, against one insert a cycle."""
        placed = [e.job for e in self.plan.engine.history
                  if self.plan.jobs[e.job].kind == "build" and e.code == tm.OK]
        if job.name not in placed:
            self.line(False, f"count pass {job.name}", "the model's build does not complete")
            return
        number = placed.index(job.name)
        if number >= len(self.count_passes):
            self.line(False, f"count pass {job.name}", f"{len(self.count_passes)} COUNTPASS "
                      f"lines in sim.log, build {number + 1} needs one; {self.context()}")
            return
        start, last_write, rank_read = self.count_passes[number]
        cycles = last_write - start
        limit = job.count + COUNT_PASS_LATENCY
        print(f"INFO {job.name} count pass: {job.count} points, first point read at cycle "
              f"{start}, last slot map write at {last_write}, first rank read at {rank_read}; "
              f"{cycles} cycles, {job.count / max(cycles, 1):.3f} inserts a cycle; limit "
              f"N + {COUNT_PASS_LATENCY} = {limit} cycles, {COUNT_PASS_LATENCY} of them for "
              f"the pipeline's latency", flush=True)
        stalls = self.stats.get(f"{job.name}_PERF_INSERT_STALL")
        if stalls is not None:
            print(f"INFO {job.name} PERF_INSERT_STALL {stalls}", flush=True)
        self.target(f"{job.name}_count_pass_cycles", cycles, limit, "max")

    def counter_target(self, job, kind):
        """A target figure from the performance counters alone, or None if one is missing."""
        names = ("PERF_BUSY", "PERF_QUERIES", "PERF_PAGE_FETCH", "PERF_COORD_FETCH",
                 "PERF_MAC_BUSY", "PERF_CAPPED", "PERF_INSERT_STALL")
        counters = {name: self.stats.get(f"{job.name}_{name}") for name in names}
        missing = [name for name, value in counters.items() if value is None]
        if missing:
            self.line(False, f"target {kind}", "STAT " + " ".join(missing) + " missing")
            return None
        if job.name not in self.perf_printed:
            self.perf_printed.add(job.name)
            print(f"PERF {job.name} " + " ".join(f"{name} {value}"
                                                 for name, value in counters.items())
                  + f" distinct_pages {len(job.pages_touched)}", flush=True)

        # Every query of the job must be counted, or the rate means nothing
        queries = counters["PERF_QUERIES"]
        if queries != job.count:
            self.line(False, f"target {kind}", f"PERF_QUERIES {queries}, job has {job.count}")
            return None
        busy = counters["PERF_BUSY"]
        if kind == "cycles_per_query":
            return busy / max(queries, 1)
        if kind == "page_fetch_ratio":
            return counters["PERF_PAGE_FETCH"] / max(len(job.pages_touched), 1)
        return counters["PERF_MAC_BUSY"] / max(busy, 1)

    # Scene statistics from the model

    def check_scene(self):
        checks = self.plan.case.get("scene_checks")
        if not checks:
            return
        job = self.plan.jobs[checks["job"]]
        build = job.build.model
        job.compute()

        # Points per voxel over the whole build
        histogram = scenes.voxel_histogram(build.points[:build.count], build.edge)
        total = sum(histogram.values())
        text = " ".join(f"{int(n)}:{int(v)}" for n, v in sorted(histogram.items()))
        full = histogram.get(tm.PAGE_POINTS, 0) / max(total, 1)
        print(f"SCENE {job.name} points per voxel (count:voxels) {text}; {total} voxels, "
              f"{full:.3f} hold exactly {tm.PAGE_POINTS}", flush=True)
        most = max(histogram) if histogram else 0
        limit = checks.get("max_per_voxel")
        if limit is not None:
            self.line(most <= limit, f"scene {job.name} voxels",
                      f"largest voxel {most} points, limit {limit}")

        # Candidates and full neighbor voxels of every query
        candidates, complete = scenes.candidate_counts(build, job.queries)
        edges = [0, 8, 16, 32, 64, 128, 216, 217, 257, 10 ** 6]
        counts, _ = np.histogram(candidates, bins=edges)
        labels = ["0-7", "8-15", "16-31", "32-63", "64-127", "128-215", "216", "217-256",
                  "over 256"]
        share = float(np.mean(candidates == 216)) if len(candidates) else 0.0
        print(f"SCENE {job.name} candidates per query " + " ".join(
            f"{label}:{int(n)}" for label, n in zip(labels, counts))
            + f"; mean {float(np.mean(candidates)):.1f}, {share:.3f} with 216, "
            f"{float(np.mean(complete == 27)):.3f} with 27 full voxels, "
            f"{float(np.mean(candidates >= job.k)):.3f} with k={job.k} or more", flush=True)
        voxels = tm.quantize(job.queries, build.edge)
        groups = 1 + int(np.sum(np.any(voxels[1:] != voxels[:-1], axis=1))) if job.count else 0
        print(f"SCENE {job.name} {job.count} queries in {groups} voxel groups, "
              f"{job.count / max(groups, 1):.2f} a group", flush=True)

        # Read beats if every distinct page were fetched once, the least any design can read
        points = (build.slot_point.reshape(-1, tm.PAGE_POINTS) >= 0).sum(axis=1)
        pages = points[sorted(job.pages_touched)]
        page_beats = int(np.sum(4 * pages + np.where(pages > 4, 2, 1)))
        query_beats = -(-8 * job.count // 32) + 2 * job.count
        floor = (page_beats + query_beats) / max(job.count, 1)
        if self.plan.case.get("targets"):
            print(f"SCENE {job.name} read floor {floor:.2f} beats a query ({page_beats} page "
                  f"and {query_beats} query beats), one beat a cycle", flush=True)
        minimum = checks.get("full_share_min")
        if minimum is not None:
            self.line(share >= minimum, f"scene {job.name} dense",
                      f"{share:.3f} of queries with 216 candidates, at least {minimum}")

    def check_shared_page(self):
        spec = self.plan.case.get("shared_page")
        if not spec:
            return
        job = self.plan.jobs[spec["job"]]
        job.compute()
        build = job.build.model
        voxels = tm.quantize(job.queries, build.edge)

        # Count each page's points in every query's truncated candidate list
        used = []
        for voxel in map(tuple, voxels):
            _, _, pages, _ = tm.gather_candidates(build, tuple(int(c) for c in voxel))
            pages, counts = np.unique(pages, return_counts=True)
            used.append(dict(zip(pages.tolist(), counts.tolist())))
        own = (build.slot_point.reshape(-1, tm.PAGE_POINTS) >= 0).sum(axis=1)

        # Find a capped query that uses part of a page, and a later uncapped one
        # that selects a point past the part the capped one uses
        pairs = []
        for first, capped in enumerate(job.expected):
            if not capped.capped:
                continue
            for page, count in used[first].items():
                if count >= own[page]:
                    continue
                for second in range(first + 1, job.count):
                    query = job.expected[second]
                    if query.capped or used[second].get(page) != own[page]:
                        continue
                    slots = build.slots[query.selected]
                    late = int(np.sum((slots // tm.PAGE_POINTS == page)
                                      & (slots % tm.PAGE_POINTS >= count)))
                    if late:
                        pairs.append((first, second, page, count, int(own[page]), late))
        detail = "no capped and uncapped pair shares a partly used page"
        if pairs:
            first, second, page, count, points, late = pairs[0]
            detail = (f"query {first} capped uses {count} of the {points} points of page "
                      f"{page}, query {second} uncapped selects {late} points past them; "
                      f"{len(pairs)} such pairs, {len(job.pages_touched)} distinct pages")
        self.line(bool(pairs), f"scene {job.name} shared page", detail)

    # Writes anywhere in memory

    def allowed_writes(self):
        """Address ranges that the jobs run may write, by the model's outcomes."""
        ranges = []
        plan = self.plan
        for index in range(1 << plan.ring_log2):
            status = plan.ring_base + 128 * index + 96
            ranges.append((status, status + 32))
        outcomes = plan.job_outcomes()
        for name, job in plan.jobs.items():
            execution = outcomes[name]
            cut = execution is None and name in plan.interrupted
            code = None if execution is None else execution.code
            if job.kind == "build":
                if cut or code not in (None, tm.DESC_ERROR, tm.NO_TABLE):
                    ranges.append((job.slots_region.address,
                                   job.slots_region.address + 4 * job.count))
                if job.model.slots is not None and (cut or code in (tm.OK, tm.BUS_ERROR,
                                                                    tm.ABORTED)):
                    low = job.coords_region.address
                    ranges.append((low, low + 64 * job.model.pages))
            elif cut or code in (tm.OK, tm.BUS_ERROR, tm.ABORTED):
                low = job.out_region.address
                ranges.append((low, low + 256 * job.count))
        return ranges

    def check_all_writes(self):
        if not self.plan.final_all:
            return
        name = "no write outside the outputs"
        got = self.dump(self.plan.final_all)
        if got is None:
            self.line(False, name, f"{self.plan.final_all} missing")
            return
        if self.plan.extra_files:
            self.line(False, name, "the case loads files during the run, so the initial "
                      "image does not hold")
            return
        initial = self.plan.memory()
        ranges = self.allowed_writes()
        outside = []
        changed = 0
        for beat in sorted(set(initial.beats) | set(got.beats)):
            before = initial.beats.get(beat, bytes(32))
            after = got.beats.get(beat, bytes(32))
            if before == after:
                continue
            changed += 1
            for offset in range(32):
                address = beat + offset
                if before[offset] != after[offset] and not any(
                        low <= address < high for low, high in ranges):
                    outside.append(address)
                    break
        detail = f"{changed} beats changed"
        if outside:
            detail += (f", {len(outside)} outside the outputs the specification allows, first "
                       f"at 0x{outside[0]:010x}; {self.context()}")
        self.line(not outside, name, detail)

    # Writes after an error status

    def check_snapshots(self):
        if self.plan.case.get("snapshots_compared", True) is False:
            return
        for tag, files in self.plan.snapshots.items():
            changed = []
            for region, file in files.items():
                before = self.dump(file)
                after = self.final(region)
                if before is None or after is None:
                    changed.append(f"{region}: dump missing")
                    continue
                for beat in sorted(set(before.beats) | set(after.beats)):
                    if before.beats.get(beat, bytes(32)) != after.beats.get(beat, bytes(32)):
                        changed.append(f"{region} beat 0x{beat:010x}")
                        break
            self.line(not changed, f"no writes after snapshot {tag}",
                      "" if not changed else "; ".join(changed) + f"; {self.context()}")

    def run(self):
        self.read_log()
        self.check_stats()
        self.check_status()
        outcomes = self.plan.job_outcomes()
        for name, job in self.plan.jobs.items():
            execution = outcomes[name]
            if execution is None and name in self.plan.interrupted:
                print(f"INFO {job.kind} {name}: cut by a reset, outputs not checked")
                continue
            if job.kind == "build":
                self.check_build(job, execution)
            else:
                self.check_attn(job, execution)
        self.check_record_responses()
        self.check_all_writes()
        self.check_snapshots()
        self.check_scene()
        self.check_shared_page()
        check_resets(self)
        self.check_targets()
        for key in sorted(self.results):
            if key in ("cycles", "rd_beats", "wr_beats", "rd_error_beats", "wr_error_bursts"):
                print(f"INFO RESULT {key} {self.results[key]}")
        return not self.failed


def main(argv=None):
    parser = argparse.ArgumentParser(description="Check a simulation run against the model")
    parser.add_argument("case")
    parser.add_argument("--dir", required=True)
    args = parser.parse_args(argv)
    if IMPORT_ERROR is not None:
        print(f"FAIL checker: cannot import {IMPORT_ERROR.name}: {IMPORT_ERROR}")
        print("CHECK FAIL 1 errors")
        return 1

    # Count every failed check, and a checker that stops early as one more
    checker = None
    failures = 0
    try:
        with open(os.path.join(args.dir, "gen.json")) as source:
            generated = json.load(source)
        case = load_case(args.case)
        if generated["digest"] != case["_digest"]:
            print(f"FAIL inputs: {args.case} changed since the case was generated")
            failures += 1
        else:
            print(f"check_case: {args.case} seed {generated['seed']} in {args.dir}", flush=True)
            plan = Plan(case, generated["seed"])
            checker = Checker(plan, args.dir, args.case)
            checker.run()
    except Exception as error:
        print(f"FAIL checker: {type(error).__name__}: {error}")
        failures += 1
    if checker is not None:
        failures += max(checker.failures, int(checker.failed))
    print(f"CHECK FAIL {failures} errors" if failures else "CHECK PASS")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
