# Memory left by a reset under traffic

import numpy as np

from . import ty_model as tm
from .case import STATUS_OFFSET, words_bytes
from .memimage import BEAT, Memory

ZERO = bytes(BEAT)


def hex_words(data):
    return " ".join(f"{int(w):08x}" for w in np.frombuffer(data, dtype="<u4"))


def build_outputs(memory, job):
    """Slot map and coordinate records of a build that completed."""
    model = job.model
    memory.write(job.slots_region.address, words_bytes(int(s) for s in model.slots))
    for slot in np.flatnonzero(model.slot_point >= 0):
        point = int(model.slot_point[slot])
        x, y, z = (int(v) for v in model.points[point])
        record = np.array([x, y, z, point], dtype=np.int64) & 0xFFFF
        memory.write(job.coords_region.address + 8 * int(slot), record.astype("<u2").tobytes())


class ResetPoint:
    def __init__(self, checker, point):
        self.checker = checker
        self.plan = checker.plan
        self.point = point
        self.job = self.plan.jobs[point["job"]]
        self.label = f"reset on {point['when']} in {self.job.kind} {self.job.name}"

    def fail(self, what, detail):
        self.checker.line(False, f"{self.label}, {what}", f"{detail}; {self.checker.context()}")

    def region_of(self, address):
        plan = self.plan
        if plan.ring.address <= address < plan.ring.end:
            return f"ring slot {(address - plan.ring.address) // 128}"
        for region in plan.layout.regions.values():
            if region.address <= address < region.end:
                return region.name
        return "no region"

    def run(self):
        got = self.checker.dump(self.point["file"])
        if got is None:
            self.fail("memory dump", f"{self.point['file']} missing")
            return
        initial = self.plan.memory()

        # Expected image: the initial memory with the outputs of completed builds
        expect = Memory()
        expect.beats = dict(initial.beats)
        status_beats = {}
        for execution in self.point["completed"]:
            job = self.plan.jobs[execution.job]
            if job.kind != "build" or execution.code != tm.OK:
                self.fail("completed jobs", f"{job.kind} {job.name} ended "
                          f"{tm.ERROR_NAMES[execution.code]} before the reset; only completed "
                          f"builds are modelled here")
                return
            build_outputs(expect, job)
            address = self.plan.ring_base + 128 * execution.index + STATUS_OFFSET
            status_beats[address] = self.checker.expected_status(execution)

        # The interrupted job's outputs follow the reset rule, checked below
        if self.job.kind == "attn":
            areas = [self.job.out_region]
        else:
            areas = [self.job.slots_region, self.job.coords_region]
        cut_status = self.plan.ring_base + 128 * self.point["index"] + STATUS_OFFSET

        outside = []
        for beat in sorted(set(expect.beats) | set(got.beats)):
            if any(area.address <= beat < area.end for area in areas):
                continue
            data = got.beats.get(beat, ZERO)
            if beat in status_beats:
                words = np.frombuffer(data, dtype="<u4")
                want = status_beats[beat]
                wrong = [i for i in range(8) if want[i] is not None and want[i] != words[i]]
                if wrong or words[4] == 0:
                    outside.append(f"status at 0x{beat:010x} words {[24 + i for i in wrong]}")
                continue
            if data != expect.beats.get(beat, ZERO):
                outside.append(f"0x{beat:010x} ({self.region_of(beat)})")
        self.checker.line(not outside, f"{self.label}, memory outside the job's outputs",
                          f"{len(set(expect.beats) | set(got.beats))} beats against the initial "
                          f"image and the completed builds"
                          + ("" if not outside else f"; {len(outside)} differ, first "
                             + ", ".join(outside[:3]) + f"; {self.checker.context()}"))

        old = initial.beats.get(cut_status, ZERO)
        now = got.beats.get(cut_status, ZERO)
        self.checker.line(now == old, f"{self.label}, status of the interrupted descriptor",
                          f"ring slot {self.point['index']} keeps its old status words"
                          + ("" if now == old else
                             f"; old {hex_words(old)} now {hex_words(now)}; "
                             f"{self.checker.context()}"))
        if self.job.kind == "attn":
            self.check_records(got, initial)
        else:
            self.check_build(got, initial)

    def check_build(self, got, initial):
        """Slot words hold old, rank or slot; coordinate records old or final."""
        job = self.job
        model = job.model
        if model.slots is None:
            self.fail("build outputs", "the model's build does not complete, no rule to check")
            return
        low = job.slots_region.address
        count = job.count
        have = np.frombuffer(got.read(low, 4 * count), dtype="<u4").astype(np.int64)
        old = np.frombuffer(initial.read(low, 4 * count), dtype="<u4").astype(np.int64)
        ranks = have == model.ranks
        slots = have == model.slots
        kept = (have == old) & ~ranks & ~slots
        wrong = np.flatnonzero(~(ranks | slots | (have == old)))
        bad = [f"slot map word {i} at 0x{low + 4 * i:010x}: 0x{int(have[i]):08x} is none of "
               f"old 0x{int(old[i]):08x}, rank {int(model.ranks[i])}, slot {int(model.slots[i])}"
               for i in wrong[:1]]
        tail = got.read(low + 4 * count, job.slots_region.end - low - 4 * count)
        if tail != initial.read(low + 4 * count, job.slots_region.end - low - 4 * count):
            bad.append("write past the slot map")
        self.checker.line(not bad, f"{self.label}, slot map",
                          f"{int(slots.sum())} slots, {int((ranks & ~slots).sum())} ranks, "
                          f"{int(kept.sum())} old of {count}"
                          + ("" if not bad else f"; {len(wrong)} wrong, first {bad[0]}; "
                             f"{self.checker.context()}"))

        final = Memory()
        build_outputs(final, job)
        base = job.coords_region.address
        written = 0
        bad = []
        for slot in range((job.coords_region.end - base) // 8):
            address = base + 8 * slot
            data = got.read(address, 8)
            if data == initial.read(address, 8):
                continue
            used = slot < len(model.slot_point) and model.slot_point[slot] >= 0
            if used and data == final.read(address, 8):
                written += 1
            else:
                bad.append(f"slot {slot} at 0x{address:010x}")
        self.checker.line(not bad, f"{self.label}, coordinate records",
                          f"{written} written of {int((model.slot_point >= 0).sum())}"
                          + ("" if not bad else f"; {len(bad)} neither old nor final, first "
                             f"{bad[0]}; {self.checker.context()}"))

    def check_records(self, got, initial):
        job = self.job
        final = self.checker.final(job.out_region.name)
        if final is None:
            return
        job.compute()
        k_beats = -(-job.k // 16)
        burst = 1 + k_beats + -(-job.c // 16)
        low = job.out_region.address
        complete = partial = untouched = 0
        bad = []
        for j in range(job.count + 2):
            new_beats = 0
            for b in range(256 // BEAT):
                address = low + 256 * j + BEAT * b
                data = got.beats.get(address, ZERO)
                old = initial.beats.get(address, ZERO)
                if data == old:
                    continue
                if j >= job.count or b >= burst:
                    bad.append(f"write outside the records at 0x{address:010x}")
                    continue
                if data != final.beats.get(address, ZERO):
                    bad.append(f"query {j} beat {b} at 0x{address:010x} is neither its old "
                               f"contents nor the record")
                    continue
                problem = self.exact_fields(j, b, data)
                if problem:
                    bad.append(f"query {j} beat {b} at 0x{address:010x}: {problem}")
                new_beats += 1
            if j >= job.count:
                continue
            if new_beats == 0:
                untouched += 1
            elif new_beats == burst:
                complete += 1
            else:
                partial += 1
        if self.point["when"] == "status_write" and complete != job.count:
            bad.append(f"{job.count - complete} records not complete at the status write")
        self.checker.line(not bad, f"{self.label}, records",
                          f"{complete} complete, {partial} partly written, {untouched} untouched "
                          f"of {job.count}"
                          + ("" if not bad else f"; {len(bad)} wrong, first {bad[0]}; "
                             f"{self.checker.context()}"))

    def exact_fields(self, j, b, data):
        """Header fields and index beats that the model gives exactly."""
        query = self.job.expected[j]
        if b == 0:
            want = (j, query.found, len(query.selected), query.flags)
            have = (int.from_bytes(data[0:4], "little"), int.from_bytes(data[4:6], "little"),
                    data[6], data[7])
            return "" if have == want else f"header {have}, model {want}"
        k_beats = -(-self.job.k // 16)
        if b <= k_beats:
            want = np.full(16 * k_beats, 0xFFFF, dtype=np.int64)
            want[:len(query.selected)] = query.selected
            want = want[16 * (b - 1):16 * b]
            have = np.frombuffer(data, dtype="<u2").astype(np.int64)
            return "" if np.array_equal(have, want) else "index beat differs from the model"
        return ""


def check_resets(checker):
    for point in checker.plan.resets:
        ResetPoint(checker, point).run()
