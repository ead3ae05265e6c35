# Case files: layout, host script and expected results

import hashlib
import json
import math
import zlib

import numpy as np

from . import numerics as nx
from . import scenes
from . import ty_model as tm
from .memimage import Memory
from .ring import Engine, Execution

RING_BASE = 0x0000_8000
HEAP_BASE = 0x0100_0000
HIGH_HEAP_BASE = 0x12_0000_0000
PAGE = 4096
RECORD_WRITE_ID = 3
STATUS_OFFSET = 96
MEMORY_TOP = 1 << 40
RESET_CONDITIONS = ("fills", "write_stall", "status_write")


def number(value):
    if isinstance(value, str):
        return int(value, 0)
    return int(value)


def load_case(path):
    with open(path) as source:
        text = source.read()
    case = json.loads(text)
    case["_digest"] = hashlib.sha256(text.encode()).hexdigest()[:16]
    return case


def sub_rng(seed, *names):
    key = "/".join(str(n) for n in names)
    return np.random.default_rng([seed, zlib.crc32(key.encode())])


class Region:
    def __init__(self, name, address, size, pattern=False):
        self.name = name
        self.address = address
        self.size = size
        self.pattern = pattern

    @property
    def end(self):
        return self.address + self.size


class Layout:
    def __init__(self, rng, base):
        self.rng = rng
        self.next = base
        self.regions = {}

    def place(self, name, size, align, skew=True, pattern=False):
        slack = PAGE - align if skew and align < PAGE else 0
        offset = int(self.rng.integers(0, slack // align + 1)) * align if slack else 0
        address = self.next + offset
        region = Region(name, address, size, pattern)
        self.regions[name] = region
        self.next = (address + size + 2 * PAGE - 1) // PAGE * PAGE
        return region


def point_bytes(points, rng):
    reserved = rng.integers(0, 1 << 16, size=(len(points), 1))
    record = np.concatenate([points.astype(np.int64) & 0xFFFF, reserved], axis=1)
    return record.astype("<u2").tobytes()


def words_bytes(words):
    return np.array([w & 0xFFFFFFFF for w in words], dtype="<u4").tobytes()


class BuildJob:
    def __init__(self, plan, spec):
        self.plan = plan
        self.spec = spec
        self.name = spec["name"]
        self.kind = "build"
        self.points = plan.scene(spec["scene"])
        self.count = int(spec.get("count", len(self.points)))
        self.edge = int(spec.get("edge", 6))
        pool = spec.get("pool", 0xFFFF)
        if isinstance(pool, str) and pool.startswith("pages"):
            # Pool relative to the pages the scene needs
            needed = tm.run_build(self.points[:self.count], self.edge, 0xFFFF).pages
            pool = needed + int(pool[5:] or 0)
        self.pool = int(pool)
        self.model = tm.run_build(self.points[:self.count], self.edge, self.pool)
        self.pages = self.model.pages if self.model.error != tm.TABLE_FULL else 0

    def place(self, layout):
        count = max(self.count, 1)
        self.points_region = layout.place(self.name + ".points", 8 * count, 32)
        self.slots_region = layout.place(self.name + ".slots", 4 * count + 32, 32, pattern=True)
        pattern_pages = self.pages + 1 if self.model.error == tm.OK else min(count, 256)
        self.coords_region = layout.place(self.name + ".coords", 64 * pattern_pages, 64,
                                          pattern=True)
        misalign = self.spec.get("misalign", {})
        words = tm.build_descriptor(self.points_region.address + misalign.get("src", 0),
                                    self.slots_region.address + misalign.get("aux", 0),
                                    self.coords_region.address + misalign.get("coord", 0),
                                    self.count, self.edge, self.pool,
                                    irq=int(self.spec.get("irq", 0)),
                                    wait=int(self.spec.get("wait", 0)))
        self.words = self.plan.override(words, self.spec)

    def fill(self, memory, rng):
        memory.write(self.points_region.address, point_bytes(self.points, rng))

    def footprint(self):
        """Ranges every implementation must touch, by pass."""
        n = self.count
        points = (self.points_region.address, self.points_region.address + 8 * n)
        slots = (self.slots_region.address, self.slots_region.address + 4 * n)
        coord = []
        if self.model.slots is not None:
            for page in range(self.model.pages):
                coord.append((self.coords_region.address + 64 * page,
                              self.coords_region.address + 64 * page + 8))
        return {"count_r": [points] if n else [], "count_w": [slots] if n else [],
                "place_r": [slots] if n else [], "place_w": coord}

    def run(self, engine, execution):
        engine.table = None
        engine.table_known = True
        engine.occupancy = 0
        engine.stash_high = 0
        foot = self.footprint()
        if engine.hits_error(foot["count_r"], "r") or engine.hits_error(foot["count_w"], "w"):
            execution.code = tm.BUS_ERROR
            execution.failed_pass = "count"
            engine.occupancy = None
            engine.stash_high = None
            return
        model = self.model
        engine.occupancy = model.voxels
        engine.stash_high = model.stash_used
        if model.error:
            execution.code = model.error
            return
        if engine.hits_error(foot["place_r"], "r") or engine.hits_error(foot["place_w"], "w"):
            execution.code = tm.BUS_ERROR
            execution.failed_pass = "place"
            return
        engine.table = self
        execution.result = model


class AttnJob:
    def __init__(self, plan, spec):
        self.plan = plan
        self.spec = spec
        self.name = spec["name"]
        self.kind = "attn"
        self.build = plan.jobs[spec["build"]]
        query_set = plan.query_set(spec["queries"])
        low, high = spec.get("slice", [0, len(query_set)])
        if "split" in spec:
            # Cut inside a run of queries that share a voxel
            voxels = tm.quantize(query_set, self.build.edge)
            same = np.flatnonzero((voxels[1:] == voxels[:-1]).all(axis=1)) + 1
            cut = int(same[np.argmin(np.abs(same - len(query_set) // 2))])
            low, high = (0, cut) if spec["split"] == "first" else (cut, len(query_set))
        self.queries = query_set[low:high]
        self.count = len(self.queries)
        self.k = int(spec.get("k", 16))
        self.c = int(spec.get("c", 64))
        self.h = int(spec.get("h", 1))
        self.bias = int(spec.get("bias", 0))
        self.radius = spec.get("radius")
        rng = sub_rng(plan.seed, "attn", self.name)
        self.make_content(rng)
        self.expected = None

    def make_content(self, rng):
        spec = self.spec
        points = max(self.build.count, 1)
        content = spec.get("content", "random")
        self.keys = rng.integers(-128, 128, size=(points, 64)).astype(np.int8)
        self.values = rng.integers(-128, 128, size=(points, 64)).astype(np.int8)
        self.qrows = rng.integers(-128, 128, size=(max(self.count, 1), 64)).astype(np.int8)
        if content == "near_equal":
            self.qrows[:, :] = 127
            self.qrows[:, 0] = 1
            self.keys[:, :] = 127
            self.keys[:, 0] = rng.integers(-4, 5, size=points)
        elif content == "small":
            self.keys = rng.integers(-3, 4, size=(points, 64)).astype(np.int8)
            self.qrows = rng.integers(-3, 4, size=(max(self.count, 1), 64)).astype(np.int8)

        # Head and output scales
        d = max(self.c // max(self.h, 1), 1)
        scale = spec.get("scale", "auto")
        if scale == "auto":
            base = 2.0 / (math.sqrt(d) * 5461.0)
            heads = [base * float(rng.uniform(0.5, 2.0)) for _ in range(8)]
        elif isinstance(scale, list):
            heads = [float(s) for s in scale] + [1.0] * (8 - len(scale))
        else:
            heads = [float(scale)] * 8
        self.head_scales = [nx.parse_f32(s) for s in heads]
        for head, raw in spec.get("head_scale_raw", {}).items():
            self.head_scales[int(head)] = nx.parse_f32(raw)
        out_scale = spec.get("out_scale", "auto")
        if out_scale == "auto":
            out_scale = float(rng.choice([-1, 1]) * 2.0 ** rng.uniform(-7, -2))
        self.out_scale = nx.parse_f32(spec.get("out_scale_raw", out_scale))

        # Bias table
        self.bias_table = rng.uniform(-2, 2, size=(27, 8)).astype(np.float32)
        if "bias_range" in spec:
            span = float(spec["bias_range"])
            self.bias_table = rng.uniform(-span, span, size=(27, 8)).astype(np.float32)
        for offset, head, raw in spec.get("bias_values", []):
            self.bias_table[offset, head] = nx.bits_f32(nx.parse_f32(raw))

    def place(self, layout):
        n = max(self.count, 1)
        self.query_region = layout.place(self.name + ".queries", 8 * n, 32)
        self.qrow_region = layout.place(self.name + ".qrows", 64 * n, 64)
        kv_name = self.spec.get("kv_region")
        if kv_name:
            self.kv_region = layout.regions[kv_name + ".kv"]
        else:
            self.kv_region = layout.place(self.name + ".kv",
                                          1024 * max(self.build.pages, 1), 1024)
        self.out_region = layout.place(self.name + ".out", 256 * (n + 2), 256, pattern=True)
        self.bias_region = layout.place(self.name + ".bias", tm.BIAS_BYTES, 1024)
        misalign = self.spec.get("misalign", {})
        address = {key: getattr(self, key + "_region").address + misalign.get(key, 0)
                   for key in ("query", "qrow", "kv", "out", "bias")}
        coord = self.build.coords_region.address + misalign.get("coord", 0)
        words = tm.attn_descriptor(address["query"], address["qrow"], coord, address["kv"],
                                   address["out"], address["bias"], self.count, self.k,
                                   self.c, self.h, self.head_scales, self.out_scale,
                                   bias=self.bias, radius=self.radius,
                                   irq=int(self.spec.get("irq", 0)),
                                   wait=int(self.spec.get("wait", 0)))
        self.words = self.plan.override(words, self.spec)

    def kv_memory(self):
        memory = Memory()
        model = self.build.model
        if model.slots is None:
            return memory
        rows = np.zeros((model.pages * 8, 128), dtype=np.int8)
        filler = sub_rng(self.plan.seed, "kvfill", self.name)
        rows[:] = filler.integers(-128, 128, size=rows.shape)
        rows[model.slots, :64] = self.keys
        rows[model.slots, 64:] = self.values
        memory.write(self.kv_region.address, rows.tobytes())
        return memory

    def fill(self, memory, rng):
        memory.write(self.query_region.address, point_bytes(self.queries, rng))
        memory.write(self.qrow_region.address, self.qrows[:self.count].tobytes())
        memory.write(self.bias_region.address, self.bias_table.astype("<f4").tobytes())
        if not self.spec.get("kv_late"):
            for beat, data in self.kv_memory().beats.items():
                memory.beats[beat] = data

    def footprint(self):
        out = self.out_region.address
        qrows = self.qrow_region.address
        reads = [(self.query_region.address, self.query_region.address + 8 * self.count)]
        reads += [(qrows + 64 * j, qrows + 64 * j + 8) for j in range(self.count)]
        pages = self.model_pages()
        reads += [(self.build.coords_region.address + 64 * p,
                   self.build.coords_region.address + 64 * p + 8) for p in pages]
        reads += [(self.kv_region.address + 1024 * p, self.kv_region.address + 1024 * p + 8)
                  for p in pages]
        writes = [(out + 256 * j, out + 256 * j + 32) for j in range(self.count)]
        bias = [(self.bias_region.address, self.bias_region.address + tm.BIAS_BYTES)]
        return bias, reads, writes

    def model_pages(self):
        self.compute()
        return self.pages_touched

    def compute(self):
        if self.expected is not None:
            return
        build = self.build.model
        if build.slots is None:
            self.expected = []
            self.pages_touched = set()
            return
        radius = self.radius if self.radius is not None else None
        results, touched = tm.select_neighbors(build, self.queries, self.k, radius)
        bias_table = self.bias_table if self.bias else None
        for row, query in enumerate(results):
            ref, exact, wsum, weights = tm.attention_outputs(
                query, self.qrows[row], self.keys, self.values, self.c, self.h,
                self.head_scales, bias_table, self.out_scale)
            query.reference = ref
            query.model_out = nx.bf16_round(exact)
            query.wsum = wsum
            query.weights = weights
        self.expected = results
        self.pages_touched = touched

    def run(self, engine, execution):
        if engine.table is None:
            execution.code = tm.NO_TABLE
            return
        if engine.table is not self.build:
            raise ValueError(f"{self.name}: runs on table {engine.table.name}, "
                             f"not {self.build.name}")
        bias, reads, writes = self.footprint()
        if self.bias and engine.hits_error(bias, "r"):
            execution.code = tm.BUS_ERROR
            return
        if self.bias and not tm.bias_table_legal(self.bias_table[:, :self.h]):
            execution.code = tm.DESC_ERROR
            execution.cause = "bias"
            return
        if engine.hits_error(reads, "r") or engine.hits_error(writes, "w"):
            execution.code = tm.BUS_ERROR
            return
        self.compute()
        execution.result = self


class Plan:
    """Everything a case needs: memory, host script and expectations."""

    def __init__(self, case, seed):
        self.case = case
        self.seed = seed
        self.bias_en = int(case.get("bias_en", 1))
        self.radius_en = int(case.get("radius_en", 1))
        self._scenes = {}
        self._query_sets = {}
        self.jobs = {}
        for spec in case["jobs"]:
            if spec["op"] == "build":
                self.jobs[spec["name"]] = BuildJob(self, spec)
        for spec in case["jobs"]:
            if spec["op"] != "build":
                self.jobs[spec["name"]] = AttnJob(self, spec)
        self.jobs = {spec["name"]: self.jobs[spec["name"]] for spec in case["jobs"]}
        self.layout = Layout(sub_rng(seed, "layout"),
                             HIGH_HEAP_BASE if case.get("high_addresses") else HEAP_BASE)
        self.ring_log2 = int(case.get("ring_log2", 3))
        self.ring_base = number(case.get("ring_base", RING_BASE))
        self.ring = Region("ring", self.ring_base, 128 << self.ring_log2)
        for kind in ("build", "attn"):
            for job in self.jobs.values():
                if job.kind == kind:
                    job.place(self.layout)
        self.host = []
        self.stats = []
        self.status_checks = []
        self.snapshots = {}
        self.marks = []
        self.resets = []
        self.extra_files = {}
        self.notes = []
        self.run_host()

    # Inputs

    def scene(self, name):
        if name not in self._scenes:
            spec = self.case["scenes"][name]
            points = scenes.make_scene(spec, sub_rng(self.seed, "scene", name))
            self._scenes[name] = points
        return self._scenes[name]

    def query_set(self, name):
        if name not in self._query_sets:
            spec = self.case["queries"][name]
            rng = sub_rng(self.seed, "queries", name)
            if "scene" in spec:
                source = self.scene(spec["scene"])
                count = spec.get("count", len(source))
                if spec.get("pick", "random") == "first":
                    points = source[:count]
                else:
                    points = source[rng.choice(len(source), size=min(count, len(source)),
                                               replace=False)]
                jitter = int(spec.get("jitter", 0))
                if jitter:
                    points = points + rng.integers(-jitter, jitter + 1, size=points.shape)
                points = np.clip(points, -32768, 32767)
            else:
                points = np.zeros((0, 3), dtype=np.int32)
            if "append" in spec:
                extra = np.array(spec["append"], dtype=np.int32).reshape(-1, 3)
                points = np.concatenate([points, extra])
            points = np.asarray(points, dtype=np.int32)
            if "repeat" in spec:
                points = np.repeat(points, spec["repeat"], axis=0)
            order = tm.morton_sort(points, self.jobs[spec["build"]].edge)
            self._query_sets[name] = points[order]
        return self._query_sets[name]

    def override(self, words, spec):
        words = list(words)
        fields = spec.get("fields", {})
        if "opcode" in fields:
            words[0] = (words[0] & ~0xF) | (fields["opcode"] & 0xF)
        if "k_code" in fields:
            words[0] = (words[0] & ~(3 << 16)) | (fields["k_code"] << 16)
        if "c_log2" in fields:
            words[0] = (words[0] & ~(7 << 20)) | (fields["c_log2"] << 20)
        if "h_log2" in fields:
            words[0] = (words[0] & ~(3 << 24)) | (fields["h_log2"] << 24)
        for index, value in spec.get("words", {}).items():
            words[int(index)] = number(value) & 0xFFFFFFFF
        return words

    # Memory image

    def memory(self):
        memory = Memory()
        rng = sub_rng(self.seed, "fill")
        for region in self.layout.regions.values():
            if region.pattern:
                memory.fill_pattern(region.address, region.end)
        for job in self.jobs.values():
            job.fill(memory, rng)
        for index, name in self.initial_ring.items():
            memory.write(self.ring_base + 128 * index, words_bytes(self.jobs[name].words))
        return memory

    # Host script

    def emit(self, line):
        self.host.append(line)

    def reg(self, name):
        return f"0x{tm.REGS[name]:03x}"

    def write(self, engine, name, value):
        self.emit(f"write {self.reg(name)} 0x{value & 0xFFFFFFFF:x}")
        engine.write(name, value)

    def budget(self, executions):
        cycles = 20000
        for execution in executions:
            job = self.jobs.get(execution.job)
            if job is None:
                continue
            cycles += 40 * job.count * (4 if job.kind == "attn" else 1)
        return int(cycles * float(self.case.get("budget_scale", 1)))

    def stat(self, engine, name, register, mask=0xFFFFFFFF, expect=None):
        label = f"s{len(self.stats)}_{name}"
        value = engine.read(name) if expect is None else expect
        if name == "STATUS":
            mask &= engine.status_mask()
        self.emit(f"stat {label} {self.reg(register)}")
        self.stats.append((label, name, value, mask))

    def dump_regions(self, tag, names=None):
        files = {}
        regions = [self.ring] + [r for r in self.layout.regions.values() if r.pattern]
        if names is not None:
            regions = [r for r in regions if r.name in names]
        for region in regions:
            low = region.address & ~31
            high = (region.end + 31) & ~31
            file = f"{tag}_{region.name}.hex"
            self.emit(f"dump 0x{low:x} 0x{high:x} {file}")
            files[region.name] = file
        return files

    def region_address(self, step):
        if "region" in step:
            name = step["region"]
            if name.startswith("ring:"):
                index = int(name[5:])
                low = self.ring_base + 128 * index + step.get("offset", 0)
                return low, low + step.get("length", 128)
            region = self.layout.regions[name]
            low = region.address + step.get("offset", 0)
            return low, low + step.get("length", region.size - step.get("offset", 0))
        return number(step["lo"]), number(step["hi"])

    def run_host(self):
        engine = Engine(self, self.bias_en, self.radius_en)
        self.engine = engine
        size = 1 << self.ring_log2
        order = self.case.get("ring", [job["name"] for job in self.case["jobs"]])
        self.initial_ring = {}
        self.queue = list(order)
        self.loaded = {}
        self.reset_count = 0
        self.reset_history = []
        self.unwaited = []
        self.interrupted = set()
        steps = self.case.get("host")
        if steps is None:
            steps = [{"op": "submit", "count": len(order)}, {"op": "wait"}]
        if not self.case.get("no_init"):
            steps = [{"op": "init"}] + steps
        self.settled_at = 0

        for step in steps:
            self.do_step(engine, step, size)

        # Final checks and dumps
        engine.settle()
        self.final_checks(engine)
        self.final_dumps = self.dump_regions("final")
        self.final_all = None
        if self.case.get("dump_all"):
            self.final_all = "final_all.hex"
            self.emit(f"dump 0x0 0x{MEMORY_TOP:x} {self.final_all}")
        self.emit("end")

    def words(self, name):
        return self.jobs[name].words

    def run(self, engine, execution, words):
        self.jobs[execution.job].run(engine, execution)

    def do_step(self, engine, step, size):
        op = step["op"]
        if op == "init":
            self.write(engine, "RING_BASE_LO", self.ring_base)
            self.write(engine, "RING_BASE_HI", self.ring_base >> 32)
            self.write(engine, "RING_SIZE", self.ring_log2)
            self.write(engine, "IRQ_ENABLE", step.get("irq_enable", 3))
            self.write(engine, "CTRL", tm.CTRL_ENABLE)
        elif op == "submit":
            for _ in range(step.get("count", 1)):
                count = engine.tail
                index = count % size
                name = self.queue.pop(0) if self.queue else None
                if name is None:
                    raise ValueError("submit past the end of the ring order")
                if index not in self.initial_ring and engine.ring_slots.get(index) is None:
                    self.initial_ring[index] = name
                elif engine.ring_slots.get(index) != name:
                    self.reload(engine, index, name)
                engine.ring_slots[index] = name
                engine.tail = (engine.tail + 1) & 0xFFFFFFFF
                self.unwaited.append(name)
                if step.get("each"):
                    self.emit(f"write {self.reg('RING_TAIL')} 0x{engine.tail:x}")
                    if step.get("gap"):
                        self.emit(f"idle {step['gap']}")
            if not step.get("each"):
                self.emit(f"write {self.reg('RING_TAIL')} 0x{engine.tail:x}")
        elif op == "resubmit":
            engine.tail = (engine.tail + step.get("count", 1)) & 0xFFFFFFFF
            self.emit(f"write {self.reg('RING_TAIL')} 0x{engine.tail:x}")
        elif op == "release":
            value = number(step["value"]) if "value" in step else engine.release + step["add"]
            self.write(engine, "RING_RELEASE", value)
        elif op == "wait":
            self.unwaited = []
            start = len(engine.history)
            engine.settle()
            budget = step.get("max", self.budget(engine.history[start:]))
            self.emit(f"poll {self.reg('RING_HEAD')} 0xffffffff 0x{engine.head:x} {budget}")
            if step.get("head_only"):
                # Leave the outcome to the checker, so that a wrong one still gives its dumps
                self.emit(f"idle {step.get('settle', 200)}")
            else:
                state = int(engine.fetched) | (engine.halted << 1)
                self.emit(f"poll {self.reg('STATUS')} 0x3 0x{state:x} {budget}")
        elif op == "wait_irq":
            engine.settle()
            if not engine.irq_level():
                raise ValueError("wait_irq with no interrupt pending in the model")
            self.emit(f"wait_irq 1 {step.get('max', 200000)}")
        elif op == "idle":
            self.emit(f"idle {step['n']}")
        elif op == "wait_records":
            self.emit(f"wait_records {step['open']} {step.get('max', 200000)}")
        elif op == "abort":
            self.write(engine, "CTRL", engine.enable | tm.CTRL_ABORT)
        elif op == "resume":
            self.write(engine, "CTRL", engine.enable | tm.CTRL_RESUME)
        elif op == "enable":
            self.write(engine, "CTRL", int(step.get("value", 1)))
        elif op == "perf_clear":
            self.write(engine, "CTRL", engine.enable | tm.CTRL_PERF_CLEAR)
        elif op == "w1c":
            self.write(engine, "IRQ_STATUS", step["bits"])
        elif op == "write":
            name = step["reg"]
            value = number(step["value"])
            if "resp" in step:
                self.emit(f"write_resp {self.reg(name) if name in tm.REGS else name} "
                          f"0x{value:x} {step['resp']}")
            else:
                self.emit(f"write {self.reg(name)} 0x{value:x}")
            if name in tm.REGS:
                engine.write(name, value)
        elif op == "read":
            name = step["reg"]
            expect = number(step["expect"]) if "expect" in step else engine.read(name)
            mask = number(step.get("mask", 0xFFFFFFFF))
            self.emit(f"read {self.reg(name)} 0x{expect:x} 0x{mask:x}")
        elif op == "read_resp":
            self.emit(f"read_resp {step['addr']} {step['resp']}")
        elif op == "write_resp":
            self.emit(f"write_resp {step['addr']} {step['value']} {step['resp']}")
        elif op == "check":
            engine.settle()
            for name in step.get("regs", ["RING_HEAD", "STATUS", "IRQ_STATUS", "ERR_INFO",
                                          "ERR_HEAD"]):
                self.stat(engine, name, name)
        elif op == "mem_error":
            low, high = self.region_address(step)
            self.emit(f"mem_error 0x{low:x} 0x{high:x} {step['kind']}")
            engine.mem_error(low, high, step["kind"])
        elif op == "load_kv":
            job = self.jobs[step["job"]]
            file = f"kv_{job.name}.hex"
            self.extra_files[file] = job.kv_memory()
            self.emit(f"mem_load {file}")
        elif op == "mem_hold":
            self.emit(f"mem_hold {step.get('channels', 'w')} {RECORD_WRITE_ID} "
                      f"{step.get('after', 0)} {step['cycles']}")
        elif op == "reset_on":
            self.reset_on(engine, step, size)
        elif op == "rw_first":
            write_name = step["write"]
            read_name = step.get("read", write_name)
            value = number(step["value"]) & 0xFFFFFFFF
            engine.write(write_name, value)
            expect = engine.read(read_name)
            self.emit(f"rw_first {self.reg(write_name)} 0x{value:x} {self.reg(read_name)} "
                      f"0x{expect:x} 0xffffffff")
        elif op == "reset":
            if step.get("emit", True):
                self.emit(f"reset {step.get('n', 4)}")
            if step.get("check_memory"):
                job, index = self.interrupted_job(engine, ("build", "attn"))
                self.record_reset(engine, "cycle", job, index)
            engine.reset()
            self.reset_count += 1
            self.reset_history.append(len(engine.history))
            # Jobs the host did not wait for may have written part of their outputs
            self.interrupted.update(self.unwaited)
            self.unwaited = []
            # Memory keeps its descriptors, so the ring order starts again
            default_order = [j["name"] for j in self.case["jobs"]]
            self.queue = list(step.get("ring") or self.case.get("ring", default_order))
        elif op == "snapshot":
            engine.settle()
            self.snapshots[step["tag"]] = self.dump_regions(step["tag"], step.get("regions"))
        elif op == "mark":
            self.emit(f"mark {step['name']}")
            self.marks.append(step["name"])
        elif op == "stat":
            self.emit(f"stat {step['name']} {self.reg(step['reg'])}")
        elif op == "measure":
            name = step["job"]
            self.write(engine, "CTRL", engine.enable | tm.CTRL_PERF_CLEAR)
            self.do_step(engine, {"op": "mark", "name": f"{name}_start"}, size)
            self.do_step(engine, {"op": "submit", "count": 1}, size)
            self.do_step(engine, {"op": "wait"}, size)
            self.do_step(engine, {"op": "mark", "name": f"{name}_end"}, size)
            for register in ("PERF_PAGE_FETCH", "PERF_MAC_BUSY", "PERF_QUERIES",
                             "PERF_BUSY", "PERF_COORD_FETCH", "PERF_CAPPED",
                             "PERF_INSERT_STALL"):
                self.emit(f"stat {name}_{register} {self.reg(register)}")
        elif op == "raw":
            for line in step["lines"]:
                self.emit(line)
        else:
            raise ValueError(f"unknown host step {op}")

    def interrupted_job(self, engine, kinds):
        if self.extra_files:
            raise ValueError("reset after a mem_load: the memory check has no image for it")
        interrupted = [name for name in self.unwaited if name in self.jobs]
        if len(interrupted) != 1 or self.jobs[interrupted[0]].kind not in kinds:
            raise ValueError(f"a checked reset needs exactly one {' or '.join(kinds)} job "
                             f"in progress")
        job = self.jobs[interrupted[0]]
        index = next(i for i, name in engine.ring_slots.items() if name == job.name)
        return job, index

    def record_reset(self, engine, when, job, index):
        """Dump all of memory right after the reset for the reset rule."""
        file = f"reset{len(self.resets)}_memory.hex"
        self.emit(f"dump 0x0 0x{MEMORY_TOP:x} {file}")
        self.resets.append({"when": when, "file": file, "job": job.name, "index": index,
                            "completed": list(engine.history)})

    def reset_on(self, engine, step, size):
        """Reset on a condition at the memory port during an attention job."""
        when = step["when"]
        if when not in RESET_CONDITIONS:
            raise ValueError(f"unknown reset condition {when}")
        job, index = self.interrupted_job(engine, ("attn",))
        if when == "status_write":
            argument = self.ring_base + 128 * index + STATUS_OFFSET
        else:
            argument = int(step.get("min", 8))
        limit = int(step.get("limit", self.budget([Execution(0, index, job.name)])))
        cycles = int(step.get("n", 4))
        after = int(step.get("after_records", 0))
        self.emit(f"reset_on {when} 0x{argument:x} {after} {cycles} {limit}")
        self.record_reset(engine, when, job, index)
        self.do_step(engine, {"op": "reset", "n": 0, "emit": False, "ring": step.get("ring")},
                     size)

    def reload(self, engine, index, name):
        """Dump the retiring descriptor, then load its successor in the same slot."""
        address = self.ring_base + 128 * index
        previous = engine.ring_slots.get(index)
        tag = f"slot{index}_{len(self.status_checks)}"
        file = f"{tag}.hex"
        self.emit(f"dump 0x{address:x} 0x{address + 128:x} {file}")
        self.status_checks.append((file, index, self.last_execution(engine, index)))
        load = Memory()
        load.write(address, words_bytes(self.jobs[name].words))
        self.extra_files[f"desc_{tag}.hex"] = load
        self.emit(f"mem_load desc_{tag}.hex")
        del previous

    def last_execution(self, engine, index):
        for execution in reversed(engine.history):
            if execution.index == index:
                return execution
        return None

    def final_checks(self, engine):
        for name in ("RING_HEAD", "STATUS", "IRQ_STATUS", "ERR_INFO", "ERR_HEAD",
                     "RING_TAIL", "RING_RELEASE", "RING_SIZE", "RING_BASE_LO",
                     "RING_BASE_HI", "IRQ_ENABLE", "CTRL", "ID", "CONFIG"):
            self.stat(engine, name, name)
        if engine.occupancy is not None:
            self.stat(engine, "TABLE_OCCUPANCY", "TABLE_OCCUPANCY")
            self.stat(engine, "STASH_HIGH", "STASH_HIGH")
        for index in sorted(engine.ring_slots):
            self.status_checks.append(("final", index, self.last_execution(engine, index)))

    # Expected final state of every job

    def job_outcomes(self):
        """The last execution of every job, or None if it never ran."""
        outcome = {name: None for name in self.jobs}
        for execution in self.engine.history:
            outcome[execution.job] = execution
        return outcome
