#!/usr/bin/env python3
"""Tychy-FPS case generation"""

import argparse
import json
import sys
from pathlib import Path

import numpy as np

from dv.model import scenes as pta_scenes

REG = {
    "ID": 0x000, "CTRL": 0x004, "STATUS": 0x008, "IRQ_STATUS": 0x00C, "IRQ_ENABLE": 0x010,
    "MODE": 0x020, "COUNT": 0x024, "START_INDEX": 0x028, "SAMPLES": 0x02C,
    "IN_ADDR_LO": 0x030, "IN_ADDR_HI": 0x034, "VOX_ADDR_LO": 0x038, "VOX_ADDR_HI": 0x03C,
    "SMP_ADDR_LO": 0x040, "SMP_ADDR_HI": 0x044, "RES_VOXELS": 0x050, "RES_SAMPLES": 0x054,
    "RES_FLAGS": 0x058,
}
COUNTERS = ["CNT_CLEAR_WAIT", "CNT_READ", "CNT_FINISH", "CNT_SAMPLE", "CNT_FLUSH", "CNT_POINTS",
            "CNT_VOX_STALL", "CNT_ACC_STALL", "CNT_RD_BEATS", "CNT_WR_BEATS", "CNT_DRAIN"]
for number, name in enumerate(COUNTERS):
    REG[name] = 0x080 + 4 * number

# Readable bits and reset values of the register map
READ_MASK = {
    "ID": 0xFFFF_FFFF, "CTRL": 0, "STATUS": 0x0F77, "IRQ_STATUS": 0x3, "IRQ_ENABLE": 0x3,
    "MODE": 0x00FF_0F13, "COUNT": 0xFFFF_FFFF, "START_INDEX": 0xFFFF_FFFF,
    "SAMPLES": 0xFFFF_FFFF, "IN_ADDR_LO": 0xFFFF_FFFF, "IN_ADDR_HI": 0xFF,
    "VOX_ADDR_LO": 0xFFFF_FFFF, "VOX_ADDR_HI": 0xFF, "SMP_ADDR_LO": 0xFFFF_FFFF,
    "SMP_ADDR_HI": 0xFF, "RES_VOXELS": 0xFFFF_FFFF, "RES_SAMPLES": 0xFFFF_FFFF, "RES_FLAGS": 0x1,
}
READ_MASK.update({name: 0xFFFF_FFFF for name in COUNTERS})
RESET_VALUE = {name: 0 for name in READ_MASK}
RESET_VALUE["ID"] = 0x4650_0100
RESET_VALUE["STATUS"] = 0x2
JOB_REGS = ["MODE", "COUNT", "START_INDEX", "SAMPLES", "IN_ADDR_LO", "IN_ADDR_HI", "VOX_ADDR_LO",
            "VOX_ADDR_HI", "SMP_ADDR_LO", "SMP_ADDR_HI"]
READ_ONLY = ["ID", "STATUS", "RES_VOXELS", "RES_SAMPLES", "RES_FLAGS"] + COUNTERS
UNMAPPED = [0x014, 0x018, 0x01C, 0x048, 0x04C, 0x05C, 0x060, 0x07C, 0x0AC, 0x0B0, 0x100, 0x800,
            0xFFC]

MODES = {"VOXEL": 0, "SAMPLE": 1, "VOXEL_SAMPLE": 2, "RESERVED": 3}
PHASES = {"IDLE": 0, "CLEAR": 1, "READ": 2, "FINISH": 3, "SAMPLE": 4, "FLUSH": 5, "DRAIN": 6}
ERRORS = {"NONE": 0, "BAD_JOB": 1, "VOXEL_FULL": 2, "READ_ERROR": 3, "WRITE_ERROR": 4}
OKAY = 0
SLVERR = 2
STATUS_CLEARING = 0x2
MAX_POINTS = (1 << 20) - 1
MAX_ENTRIES = 16384
CLEAR_CYCLES = 4096
ADDR_TOP = 1 << 40

# Cycle limits of the host's waits
JOB_LIMIT = 3_000_000
PHASE_LIMIT = 400_000


def hx(value):
    return f"0x{value:X}"


# Scenes

def hash_rows():
    mask = (1 << 64) - 1
    rows = np.zeros((2, 48), dtype=np.int64)
    for table in range(2):
        for bit in range(48):
            z = (64 * table + bit + 0x9E3779B97F4A7C15) & mask
            z = ((z ^ (z >> 30)) * 0xBF58476D1CE4E5B9) & mask
            z = ((z ^ (z >> 27)) * 0x94D049BB133111EB) & mask
            rows[table, bit] = (z ^ (z >> 31)) & 0xFFF
    return rows


def same_bucket_keys(rng, count):
    """Keys that share both buckets: a random key plus members of the kernel of both hashes,
    found by Gaussian elimination over GF(2)."""
    rows = hash_rows()
    columns = [int(rows[0, bit]) | (int(rows[1, bit]) << 12) for bit in range(48)]

    # Reduce the 48 columns of the 24-bit map; each dependent column gives a kernel vector
    basis = {}
    kernel = []
    for bit in range(48):
        value = columns[bit]
        combo = 1 << bit
        while value:
            top = value.bit_length() - 1
            if top not in basis:
                basis[top] = (value, combo)
                break
            value ^= basis[top][0]
            combo ^= basis[top][1]
        if value == 0:
            kernel.append(combo)
    base = int(rng.integers(0, 1 << 48))
    keys = []
    seen = set()
    while len(keys) < count:
        key = base
        for vector in kernel:
            if rng.integers(0, 2):
                key ^= vector
        if key not in seen:
            seen.add(key)
            keys.append(key)
    return keys


def one_bank_points(rng, keys, count):
    """Points at edge 0 whose keys all fall in one bank (bucket bits 3:0) of both choice
    tables, with some keys repeated later in the stream."""
    rows = hash_rows()
    found = np.zeros(0, dtype=np.int64)
    while len(found) < keys:
        candidates = rng.integers(0, 1 << 48, size=200_000, dtype=np.int64)
        banks = np.zeros((2, len(candidates)), dtype=np.int64)
        for table in range(2):
            for bit in range(48):
                banks[table] ^= np.where((candidates >> bit) & 1, rows[table, bit] & 0xF, 0)
        found = np.unique(np.concatenate([found, candidates[(banks[0] == 5) & (banks[1] == 9)]]))
    found = found[rng.permutation(len(found))[:keys]]
    stream = np.concatenate([found, found[rng.integers(0, keys, size=max(0, count - keys))]])
    order = np.sort(rng.permutation(len(stream))[:len(stream)])
    return key_points(stream[order].tolist())


def key_points(keys):
    """Points at edge 0 whose keys are the given 48-bit keys."""
    out = []
    for key in keys:
        fields = [(key >> (16 * axis)) & 0xFFFF for axis in range(3)]
        out.append([f - 0x10000 if f & 0x8000 else f for f in fields])
    return np.array(out, dtype=np.int64)


def random_voxels(rng, voxels, edge, per_voxel=1):
    """Distinct random voxels over the whole int16 cube, each point inside its voxel."""
    side = 1 << (16 - edge)
    picked = set()
    cells = []
    while len(cells) < voxels:
        cell = tuple(int(v) for v in rng.integers(0, side, 3))
        if cell not in picked:
            picked.add(cell)
            cells.append(cell)
    cells = np.repeat(np.array(cells, dtype=np.int64), per_voxel, axis=0)
    if per_voxel > 1:
        cells = cells[rng.permutation(len(cells))]
    low = (cells << edge) - 32768
    return low + rng.integers(0, 1 << edge, size=low.shape)


def make_points(spec, rng):
    kind = spec["kind"]
    n = spec.get("points", 1000)
    if kind in ("sweep", "ground", "boxes", "cluster"):
        options = {k: v for k, v in spec.items() if k not in ("kind", "points", "shuffle")}
        points = getattr(pta_scenes, kind)(rng, points=n, **options)
        if len(points) < n:
            points = np.concatenate([points, points[: n - len(points)]])
    elif kind == "uniform":
        points = rng.integers(spec.get("low", -32768), spec.get("high", 32767) + 1, size=(n, 3))
    elif kind == "identical":
        points = np.repeat(rng.integers(-32768, 32768, size=(1, 3)), n, axis=0)
    elif kind == "one_voxel":
        edge = spec["edge"]
        corner = np.array(spec.get("corner", [0, 0, 0]), dtype=np.int64)
        points = corner + rng.integers(0, 1 << edge, size=(n, 3))
    elif kind == "corners":
        values = [-32768, -32767, -1, 0, 1, 32766, 32767]
        points = np.array(values, dtype=np.int64)[rng.integers(0, len(values), size=(n, 3))]
    elif kind == "random_voxels":
        points = random_voxels(rng, spec["voxels"], spec.get("edge", 0),
                               spec.get("per_voxel", 1))
    elif kind == "mean_halves":
        # Pairs of points one apart in a voxel, so every mean ends in a half
        edge = spec.get("edge", 4)
        voxels = max(1, n // 2)
        cells = rng.integers(-(1 << (15 - edge)), 1 << (15 - edge), size=(voxels, 3))
        low = cells << edge
        offset = rng.integers(0, (1 << edge) - 1, size=(voxels, 3))
        first = low + offset
        second = first + rng.integers(0, 2, size=(voxels, 3))
        points = np.stack([first, second], axis=1).reshape(-1, 3)[:n]
    elif kind == "collide":
        keys = same_bucket_keys(rng, spec.get("keys", 25))
        points = key_points(keys)
        before = spec.get("before", 0)
        if before:
            points = np.concatenate([random_voxels(rng, before, 0), points])
    elif kind == "one_bank":
        points = one_bank_points(rng, spec.get("keys", 1300), spec.get("points", 1500))
    elif kind == "list":
        points = np.array(spec["points_list"], dtype=np.int64).reshape(-1, 3)
    else:
        raise ValueError(f"unknown scene kind '{kind}'")
    points = np.asarray(points, dtype=np.int64)
    if spec.get("shuffle"):
        points = points[rng.permutation(len(points))]
    if "repeat" in spec:
        points = np.repeat(points, spec["repeat"], axis=0)
    if "append" in spec:
        points = np.concatenate([points, np.array(spec["append"], dtype=np.int64).reshape(-1, 3)])
    return np.clip(points, -32768, 32767).astype(np.int64)


# Reference model

def load_model():
    """The project's reference model; generation stops if it is missing."""
    try:
        from dv.fps.model import fps_model
    except ImportError as error:
        raise SystemExit(f"gen_case: the reference model cannot be imported: {error}")
    return fps_model


def model_expect(model, points, fields):
    """Checks, records, results and exact counters of one job from the reference model."""
    job = model.FpsJob(**fields)
    result = model.run_job(points, job)
    vox = np.asarray(result.vox_records, dtype=np.uint8).reshape(-1, 16)
    smp = np.asarray(result.smp_records, dtype=np.uint8).reshape(-1, 16)
    return {
        "error": int(result.error),
        "failures": list(result.failures),
        "voxels": int(result.voxels),
        "samples": int(result.samples),
        "short": int(bool(result.short)),
        "vox_records": [bytes(row[::-1]).hex() for row in vox],
        "smp_records": [bytes(row[::-1]).hex() for row in smp],
        "counters": {name: value for name, value in result.counters.items()},
        "counter_bounds": {name: list(bounds) for name, bounds in result.counter_bounds.items()},
        "first_sample": int(result.first_sample),
    }


# Memory image and host script

class Case:
    def __init__(self, case, seed):
        self.case = case
        self.rng = np.random.default_rng(seed)
        self.model = load_model()
        self.script = []
        self.image = {}
        self.jobs = []
        self.steps = []
        self.points = None
        self.job_count = 0
        self.outputs = []

    def add(self, *words):
        self.script.append(" ".join(str(w) for w in words))

    def write(self, name_or_addr, value, resp=OKAY):
        addr = REG[name_or_addr] if isinstance(name_or_addr, str) else name_or_addr
        self.add("write", hx(addr), hx(value), resp)

    def read(self, name_or_addr, value, mask=0xFFFF_FFFF, resp=OKAY):
        addr = REG[name_or_addr] if isinstance(name_or_addr, str) else name_or_addr
        self.add("read", hx(addr), hx(value & mask), hx(mask), resp)

    def lay_points(self, points, addr, stride):
        """Place the points at addr with the given stride; the bytes after x, y, z and the
        rest of the last beat hold random filler, which the block must ignore."""
        n = len(points)
        total = -(-n * stride // 16) * 16
        raw = self.rng.integers(0, 256, size=total, dtype=np.uint8)
        packed = points.astype("<i2").view(np.uint8).reshape(n, 6)
        rows = raw[: n * stride].reshape(n, stride)
        rows[:, :6] = packed
        raw[: n * stride] = rows.reshape(-1)
        beats = raw.reshape(-1, 16)
        for number, beat in enumerate(beats):
            self.image[(addr >> 4) + number] = bytes(beat[::-1]).hex()

    def addresses(self, spec):
        """Own regions of the job: input, voxel and sample arrays, each at a random offset."""
        base = spec.get("base", 0x10_0000_0000 + self.job_count * 0x1_0000_0000)
        offsets = self.rng.integers(0, 256, size=3) * 16
        in_addr = spec.get("in_addr", base + int(offsets[0]))
        vox_addr = spec.get("vox_addr", base + 0x4000_0000 + int(offsets[1]))
        smp_addr = spec.get("smp_addr", base + 0x8000_0000 + int(offsets[2]))
        return in_addr, vox_addr, smp_addr

    # Steps

    def step_job(self, spec):
        index = self.job_count
        self.job_count += 1
        if spec.get("scene") == "same":
            points = self.points
        else:
            points = make_points(spec["scene"], self.rng)
        self.points = points
        n = int(spec.get("count", len(points)))
        mode = MODES[spec.get("mode", "VOXEL")] if isinstance(spec.get("mode", "VOXEL"), str) \
            else spec["mode"]
        stride = spec.get("stride", 8)
        in_addr, vox_addr, smp_addr = self.addresses(spec)
        fields = {
            "mode": mode & 3, "mean": int(spec.get("mean", 0)), "edge": spec.get("edge", 0),
            "stride": stride, "count": n, "start_index": spec.get("start", 0),
            "samples": spec.get("samples", 1), "in_addr": in_addr % ADDR_TOP,
            "vox_addr": vox_addr % ADDR_TOP, "smp_addr": smp_addr % ADDR_TOP,
        }
        if spec.get("start") == "random":
            fields["start_index"] = int(self.rng.integers(0, max(1, n)))
        if spec.get("samples") == "all":
            fields["samples"] = n
        if len(points) and stride in (8, 16) and in_addr % 16 == 0:
            self.lay_points(points[:max(1, n)] if n <= len(points) else points, in_addr, stride)
        valid_points = points[:n] if 0 < n <= len(points) else points
        expect = model_expect(self.model, valid_points, fields)
        # Refuse an input that overlaps records an earlier job writes, which the model
        # would not see
        low = fields["in_addr"]
        high = low + n * stride
        for out_low, out_high, owner in self.outputs:
            if low < out_high and out_low < high:
                raise SystemExit(f"gen_case: the input of job {index} overlaps the records of "
                                 f"job {owner}")
        self.outputs.append((fields["vox_addr"], fields["vox_addr"] + 16 * expect["voxels"],
                             index))
        self.outputs.append((fields["smp_addr"], fields["smp_addr"] + 16 * expect["samples"],
                             index))
        mode_word = (fields["mode"] | fields["mean"] << 4 | fields["edge"] << 8
                     | (stride & 0xFF) << 16)

        # Decide the outcome of the job under its plan
        plan = spec.get("plan", {})
        outcome = "done"
        code = expect["error"]
        if code == ERRORS["BAD_JOB"]:
            outcome = "bad_job"
        elif code:
            outcome = "error"
        if "error" in plan:
            outcome = "error"
            code = ERRORS["READ_ERROR"] if plan["error"]["channel"].startswith("rd") \
                else ERRORS["WRITE_ERROR"]
        aborted = "abort" in plan and plan["abort"].get("phase") != "DRAIN"
        error_in_drain = 0
        if "abort_offset" in spec:
            outcome = "abort_race"
        if aborted:
            outcome = "aborted"
            if "error" in plan:
                # The error is reported only if its burst was issued before the abort
                error_in_drain = code
            code = ERRORS["NONE"]
        if "reset" in plan:
            outcome = "reset"

        # Program the job; the host's wait grows with the sampling work
        wait = spec.get("wait", "irq" if index % 2 else "poll")
        entries = n if fields["mode"] == MODES["SAMPLE"] else expect["voxels"]
        limit = JOB_LIMIT + expect["samples"] * (-(-entries // 32) + 64)
        self.add("job", index)
        if not spec.get("keep_irq"):
            self.write("IRQ_STATUS", 0x3)
        self.write("IRQ_ENABLE", {"irq": 0x3, "race": 0x1}.get(wait, 0x0))
        registers = {
            "MODE": mode_word, "COUNT": n, "START_INDEX": fields["start_index"],
            "SAMPLES": fields["samples"], "IN_ADDR_LO": in_addr & 0xFFFF_FFFF,
            "IN_ADDR_HI": in_addr >> 32, "VOX_ADDR_LO": vox_addr & 0xFFFF_FFFF,
            "VOX_ADDR_HI": vox_addr >> 32, "SMP_ADDR_LO": smp_addr & 0xFFFF_FFFF,
            "SMP_ADDR_HI": smp_addr >> 32,
        }
        for name, value in registers.items():
            self.write(name, value & 0xFFFF_FFFF)
        if "error" in plan:
            channel = plan["error"]["channel"]
            at = plan["error"].get("at", 0)
            if at == "last":
                at = len(expect["vox_records"]) + len(expect["smp_records"]) - 1
            elif at == "first_sample":
                at = len(expect["vox_records"])
            elif at == "random":
                records = len(expect["vox_records"]) + len(expect["smp_records"])
                at = int(self.rng.integers(0, max(1, records)))
            self.add("mem_error", channel, at, plan["error"].get("resp", SLVERR))
        if spec.get("after_clear"):
            # Let the table clear end first, so the job's own clear wait is zero
            self.add("wait_cycles", CLEAR_CYCLES + 16)
        if spec.get("start_ctrl"):
            self.add("start_ctrl", hx(spec["start_ctrl"]))
        else:
            self.add("start")

        # Run the plan
        if outcome == "bad_job":
            self.add("read_at", 5, hx(REG["STATUS"]), hx(ERRORS["BAD_JOB"] << 8), hx(0xF71), OKAY)
        if plan.get("start_while_busy"):
            self.write("CTRL", 0x1, SLVERR)
            self.write("CTRL", 0x3, SLVERR)
        if plan.get("write_while_busy"):
            for name in JOB_REGS:
                self.write(name, 0x5A5A_5A5A ^ registers[name], SLVERR)
            for name in JOB_REGS:
                self.read(name, registers[name], READ_MASK[name])
        if "abort" in plan:
            self.wait_point(plan["abort"])
            self.write("CTRL", 0x2)
        if "abort_offset" in spec:
            # Offsets are sent as +16 so the host's number stays unsigned
            self.add("abort_at", spec["abort_offset"] + 16)
        if "reset" in plan and "port" in plan["reset"]:
            point = plan["reset"]
            self.add("reset_pick", point["port"], point.get("delay_max", 0),
                     point.get("cycles", 3), PHASE_LIMIT)
            self.read("STATUS", RESET_VALUE["STATUS"], READ_MASK["STATUS"])
            self.read_reset_values()
        elif "reset" in plan:
            self.wait_point(plan["reset"])
            self.add("reset", plan["reset"].get("cycles", 3))
            # Access in the first cycle after reset, then every register at its reset value
            self.read("STATUS", RESET_VALUE["STATUS"], READ_MASK["STATUS"])
            self.read_reset_values()
        else:
            if wait == "race":
                self.add("race_w1c", spec.get("race_delay", 0), limit)
            if wait == "irq" and outcome in ("done", "error", "bad_job"):
                self.add("wait_irq", limit)
            else:
                self.add("wait_idle", limit)
            self.add("dump")

        np.save(self.out / f"points_{index}.npy", valid_points.astype(np.int16))
        self.jobs.append({
            "index": index, "fields": fields, "mode_word": mode_word, "outcome": outcome,
            "code": code, "aborted": aborted, "error_in_drain": error_in_drain, "wait": wait,
            "plan": plan,
            "expect": expect, "targets": spec.get("targets", []),
            "independent": spec.get("independent", True), "after_reset": self.after_reset,
            "after_clear": bool(spec.get("after_clear", False)),
            "race_ref": bool(spec.get("race_ref", False)),
            "keep_irq": bool(spec.get("keep_irq", False)),
            "abort_offset": spec.get("abort_offset"),
        })
        self.after_reset = "reset" in plan

    def wait_point(self, point):
        if "phase" in point:
            self.add("wait_phase", PHASES[point["phase"]], PHASE_LIMIT)
        if "rd_beats" in point:
            self.add("wait_rd_beats", point["rd_beats"], PHASE_LIMIT)
        if "wr_beats" in point:
            self.add("wait_wr_beats", point["wr_beats"], PHASE_LIMIT)
        if point.get("mid_burst"):
            self.add("wait_mid_burst", PHASE_LIMIT)
        if "cycles" in point and "phase" not in point and len(point) == 1:
            self.add("wait_cycles", point["cycles"])

    def read_reset_values(self):
        for name in READ_MASK:
            mask = READ_MASK[name] & ~(STATUS_CLEARING if name == "STATUS" else 0)
            self.read(name, RESET_VALUE[name], mask)

    def step_reset(self, spec):
        self.add("reset", spec.get("cycles", 3))
        self.read(spec.get("first", "STATUS"), RESET_VALUE[spec.get("first", "STATUS")],
                  READ_MASK[spec.get("first", "STATUS")])
        self.read_reset_values()
        self.after_reset = True

    def step_regmap(self, spec):
        """Register map rules: reset values, unmapped addresses, read-only, write-only,
        ignored address bits, strobes and write-one-to-clear."""
        self.read_reset_values()
        for addr in UNMAPPED:
            self.read(addr, 0, 0xFFFF_FFFF, SLVERR)
            self.write(addr, 0xFFFF_FFFF, SLVERR)
        for name in READ_ONLY:
            self.write(name, 0xFFFF_FFFF)
        self.read_reset_values()
        self.read(REG["ID"] + 1, RESET_VALUE["ID"])
        self.read(REG["ID"] + 3, RESET_VALUE["ID"])
        for name in JOB_REGS + ["IRQ_ENABLE"]:
            value = int(self.rng.integers(0, 1 << 32))
            self.write(name, value)
            self.read(name, value, READ_MASK[name])
            self.write(REG[name] + 2, ~value & 0xFFFF_FFFF)
            self.read(name, ~value, READ_MASK[name])
            self.add("write_strb", hx(REG[name]), hx(0), hx(0b0101), OKAY)
            self.read(name, ~value & 0xFF00_FF00, READ_MASK[name])
            self.add("write_strb", hx(REG[name]), hx(0xFFFF_FFFF), hx(0b1110), OKAY)
            self.read(name, 0xFFFF_FF00, READ_MASK[name])
            self.add("write_strb", hx(REG[name]), hx(0), hx(0b0000), OKAY)
            self.read(name, 0xFFFF_FF00, READ_MASK[name])
            self.write(name, 0)
            self.read(name, 0, READ_MASK[name])
        self.read("CTRL", 0, 0xFFFF_FFFF)

        # A write and a read of one register together, which must read the written value
        for name in ("COUNT", "IRQ_ENABLE", "MODE"):
            value = int(self.rng.integers(0, 1 << 32))
            self.add("write_read", hx(REG[name]), hx(value), hx(READ_MASK[name]))
            self.write(name, 0)

        # A bad job sets ERROR; clearing the other bit leaves it, clearing it drops the irq
        self.add("job", self.job_count)
        self.job_count += 1
        self.write("IRQ_ENABLE", 0x2)
        self.write("MODE", MODES["RESERVED"])
        self.write("CTRL", 0x1)
        self.add("wait_irq", 1000)
        self.read("IRQ_STATUS", 0x2, 0x3)
        self.read("STATUS", ERRORS["BAD_JOB"] << 8, 0xF71)
        self.add("irq_level", 1)
        self.write("IRQ_STATUS", 0x1)
        self.read("IRQ_STATUS", 0x2, 0x3)
        self.add("irq_level", 1)
        self.add("write_strb", hx(REG["IRQ_STATUS"]), hx(0x2), hx(0b1110), OKAY)
        self.read("IRQ_STATUS", 0x2, 0x3)
        self.write("IRQ_ENABLE", 0x1)
        self.add("irq_level", 0)
        self.write("IRQ_ENABLE", 0x3)
        self.add("irq_level", 1)
        self.write("IRQ_STATUS", 0x2)
        self.read("IRQ_STATUS", 0x0, 0x3)
        self.add("irq_level", 0)
        self.write("IRQ_ENABLE", 0x0)
        self.write("MODE", 0)

        # START in a byte that the strobes leave out starts nothing, where a start would end
        # in BAD_JOB and set IRQ_STATUS.ERROR
        self.add("write_strb", hx(REG["CTRL"]), hx(0x1), hx(0b1110), OKAY)
        self.add("wait_cycles", 8)
        self.read("IRQ_STATUS", 0x0, 0x3)
        self.read("STATUS", 0x0, 0x71)

    def step_abort_idle(self, spec):
        self.write("CTRL", 0x2)
        self.read("STATUS", 0, 0x75)
        self.read("IRQ_STATUS", 0, 0x3)

    def step_race(self, spec):
        """Small jobs whose DONE may meet a write of one that clears it, one write in three."""
        points = make_points(spec["scene"], self.rng)
        for round_number in range(spec.get("rounds", 12)):
            job = dict(spec, scene={"kind": "list", "points_list": points.tolist()},
                       wait="race", race_delay=round_number % 3)
            self.step_job(job)

    def step_random(self, spec):
        """Jobs with every field drawn at random over small scenes."""
        kinds = ["sweep", "ground", "boxes", "cluster", "uniform", "identical", "corners"]
        for _ in range(spec.get("jobs", 10)):
            rng = self.rng
            n = int(rng.integers(1, spec.get("max_points", 3000) + 1))
            kind = kinds[int(rng.integers(0, len(kinds)))]
            scene = {"kind": kind, "points": n}
            if kind == "uniform":
                span = int(rng.choice([16, 256, 4096, 32767]))
                scene.update(low=-span, high=span)
            mode = ["VOXEL", "SAMPLE", "VOXEL_SAMPLE"][int(rng.integers(0, 3))]
            job = {
                "mode": mode, "scene": scene, "mean": int(rng.integers(0, 2)),
                "edge": int(rng.integers(0, 16)), "stride": int(rng.choice([8, 16])),
                "start": "random", "samples": int(rng.integers(1, min(n, 400) + 1)),
            }
            if spec.get("plans") and n >= 200:
                job["plan"] = self.random_plan(n * job["stride"] // 16)
            self.step_job(job)

    def random_plan(self, beats):
        """An abort, reset or bus error at a random read beat in the first half of the
        input, or an error on a random record, or none."""
        rng = self.rng
        kind = int(rng.integers(0, 6))
        at = int(rng.integers(1, max(2, beats // 2)))
        if kind == 0:
            return {"abort": {"rd_beats": at}}
        if kind == 1:
            return {"reset": {"rd_beats": at, "cycles": int(rng.integers(2, 6))}}
        if kind == 2:
            return {"error": {"channel": "rd_beat", "at": at, "resp": int(rng.integers(1, 4))}}
        if kind == 3:
            return {"error": {"channel": "wr_beat", "at": "random",
                              "resp": int(rng.integers(1, 4))}}
        return {}

    def step_reset_points(self, spec):
        """Jobs cut by resets at points of the memory and register ports, each no earlier
        than a delay that the testbench draws from the seed, with reset lengths drawn here."""
        for point in spec["points"]:
            job = dict(spec["job"], **point.get("job", {}))
            job["plan"] = {"reset": {"port": point["port"],
                                     "delay_max": point.get("delay_max", 0),
                                     "cycles": int(self.rng.integers(2, 6))}}
            self.step_job(job)

    def step_abort_race(self, spec):
        """A reference job, then the same job with ABORT taken a few cycles before, in and
        after the cycle in which it ends as done. The memory must answer with fixed delays,
        so the jobs take the same cycles."""
        job = dict(spec, wait="irq")
        job.pop("do")
        offsets = job.pop("offsets")
        in_addr, vox_addr, smp_addr = self.addresses(job)
        job.update(in_addr=in_addr, vox_addr=vox_addr, smp_addr=smp_addr)
        self.step_job(dict(job, race_ref=True))
        self.add("ref_done")
        for offset in offsets:
            self.step_job(dict(job, scene="same", abort_offset=offset))

    def build(self, out):
        self.out = out
        self.after_reset = True
        for spec in self.case["steps"]:
            kind = spec["do"]
            if kind == "job":
                self.step_job(spec)
            elif kind == "reset":
                self.step_reset(spec)
            elif kind == "regmap":
                self.step_regmap(spec)
            elif kind == "abort_idle":
                self.step_abort_idle(spec)
            elif kind == "race":
                self.step_race(spec)
            elif kind == "abort_race":
                self.step_abort_race(spec)
            elif kind == "random":
                self.step_random(spec)
            elif kind == "reset_points":
                self.step_reset_points(spec)
            elif kind == "wait":
                self.add("wait_cycles", spec["cycles"])
            elif kind == "read":
                self.read(spec["reg"], spec["value"], spec.get("mask", 0xFFFF_FFFF))
            elif kind == "read_reset":
                # A read a given number of cycles after the reset, with fixed timing
                name = spec["reg"]
                self.add("read_reset", spec["offset"], hx(REG[name]), hx(spec["value"]),
                         hx(spec.get("mask", 0xFFFF_FFFF)), OKAY)
            else:
                raise ValueError(f"unknown step '{kind}'")
            print(f"step {kind}: {len(self.script)} commands, {len(self.jobs)} jobs", flush=True)
        self.add("end")

        # Write the files the testbench and checker read
        (out / "script.txt").write_text("\n".join(self.script) + "\n")
        with open(out / "mem.txt", "w") as image:
            for key in sorted(self.image):
                image.write(f"{key << 4:010x} {self.image[key]}\n")
        (out / "expect.json").write_text(json.dumps({"jobs": self.jobs}, indent=1))


def main():
    parser = argparse.ArgumentParser(description="Generate a Tychy-FPS top-level case.")
    parser.add_argument("case", help="case description (JSON)")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--out", required=True, help="folder for the testbench files")
    args = parser.parse_args()
    out = Path(args.out)
    out.mkdir(parents=True, exist_ok=True)
    case = json.loads(Path(args.case).read_text())
    print(f"case {args.case}, seed {args.seed}: {case.get('description', '')}", flush=True)
    Case(case, args.seed).build(out)
    print(f"wrote {out}/script.txt, mem.txt and expect.json", flush=True)
    return 0


if __name__ == "__main__":
    sys.exit(main())
