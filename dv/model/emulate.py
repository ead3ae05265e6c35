# Ideal run of a case, for testing the checker

import os

import numpy as np

from . import numerics as nx
from . import ty_model as tm
from .case import words_bytes
from .memimage import Memory


def status_words(plan, execution):
    job = plan.jobs[execution.job]
    words = [execution.code | (1 << 31), 0, 0, 0, 1, 0, 0, 0]
    if job.kind == "build" and execution.code == tm.OK:
        words[1:4] = [job.count, job.model.voxels, job.model.pages]
    elif job.kind == "build" and execution.code == tm.POOL_FULL:
        words[2:4] = [job.model.voxels, job.model.pages]
    elif job.kind == "attn" and execution.code == tm.OK:
        words[1] = job.count
        words[2] = sum(1 for q in job.expected if q.capped)
        words[3] = len(job.pages_touched)
    return words


def apply(plan, memory, execution):
    job = plan.jobs[execution.job]
    if execution.code == tm.OK and job.kind == "build":
        model = job.model
        memory.write(job.slots_region.address, model.slots.astype("<u4").tobytes())
        for slot in np.flatnonzero(model.slot_point >= 0):
            point = int(model.slot_point[slot])
            record = list(model.points[point]) + [point]
            memory.write(job.coords_region.address + 8 * int(slot),
                         np.array(record, dtype=np.int64).astype("<u2").tobytes())
    elif execution.code == tm.POOL_FULL:
        memory.write(job.slots_region.address, job.model.ranks.astype("<u4").tobytes())
    elif execution.code == tm.OK:
        k_beats = -(-job.k // 16)
        c_beats = -(-job.c // 16)
        for j, query in enumerate(job.expected):
            header = bytearray(32)
            header[0:4] = j.to_bytes(4, "little")
            header[4:6] = query.found.to_bytes(2, "little")
            header[6] = len(query.selected)
            header[7] = query.flags
            for head in range(8):
                header[8 + 3 * head:11 + 3 * head] = int(query.wsum[head]).to_bytes(3, "little")
            indices = np.full(16 * k_beats, 0xFFFF, dtype="<u2")
            indices[:len(query.selected)] = query.selected
            values = np.zeros(16 * c_beats, dtype="<u2")
            values[:job.c] = nx.bf16_bits(query.model_out)
            memory.write(job.out_region.address + 256 * j,
                         bytes(header) + indices.tobytes() + values.tobytes())
    address = plan.ring_base + 128 * execution.index
    if not execution.status_failed:
        memory.write(address + 96, words_bytes(status_words(plan, execution)))


def run(plan, directory):
    """Write the sim.log and dumps that a faultless design would give."""
    memory = plan.memory()
    for execution in plan.engine.history:
        apply(plan, memory, execution)
    outcomes = plan.job_outcomes()
    with open(os.path.join(directory, "sim.log"), "w") as log:
        for label, name, value, mask in plan.stats:
            log.write(f"STAT {label} {value}\n")
        for job in plan.jobs.values():
            log.write(f"MARK {job.name}_start 1000\n")
            log.write(f"MARK {job.name}_end {1000 + 12 * job.count}\n")
            if job.kind == "attn":
                # Fetch nothing in a job that fails, as the status words above say
                ran = outcomes[job.name] is not None and outcomes[job.name].code == tm.OK
                fetches = len(job.model_pages()) if ran else 0
                log.write(f"STAT {job.name}_PERF_PAGE_FETCH {fetches}\n")
                log.write(f"STAT {job.name}_PERF_MAC_BUSY {10 * job.count}\n")
            else:
                log.write(f"STAT {job.name}_PERF_INSERT_STALL 0\n")
        # Record write responses at each status write and reset
        responses = 0
        cut = list(plan.reset_history)
        for number, execution in enumerate(plan.engine.history):
            for _ in range(cut.count(number)):
                log.write(f"BCOUNT reset 0x0 {responses}\n")
            job = plan.jobs[execution.job]
            if job.kind == "attn" and execution.code == tm.OK:
                responses += job.count
            address = plan.ring_base + 128 * execution.index + 96
            log.write(f"BCOUNT status 0x{address:010x} {responses}\n")
        log.write("RESULT cycles 1\nSIM PASS\n")
    # Descriptors dumped before their slot was reused hold their own status
    early = {}
    for file, index, execution in plan.status_checks:
        if file != "final":
            image = Memory()
            address = plan.ring_base + 128 * index
            if execution is not None:
                image.write(address, words_bytes(plan.jobs[execution.job].words))
                if not execution.status_failed:
                    image.write(address + 96, words_bytes(status_words(plan, execution)))
            early[file] = image
    for line in plan.host:
        fields = line.split()
        if fields[0] == "dump" and fields[3] in early:
            early[fields[3]].save(os.path.join(directory, fields[3]))
        elif fields[0] == "dump":
            low, high = int(fields[1], 0), int(fields[2], 0)
            image = Memory()
            image.beats = {a: d for a, d in memory.beats.items() if low <= a < high}
            image.save(os.path.join(directory, fields[3]))
