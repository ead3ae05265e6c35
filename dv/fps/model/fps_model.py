# Tychy-FPS transaction model

from dataclasses import dataclass, field

import numpy as np

# Job modes and result codes
VOXEL = 0
SAMPLE = 1
VOXEL_SAMPLE = 2

ERR_NONE = 0
ERR_BAD_JOB = 1
ERR_VOXEL_FULL = 2
ERR_READ = 3
ERR_WRITE = 4

# Limits
MAX_POINTS = (1 << 20) - 1
MAX_ENTRIES = 16384
MAX_VOXELS = 16384
EDGE_MAX = 15
ADDR_MASK = (1 << 40) - 1
RECORD_BYTES = 16
BEAT_BYTES = 16
COORD_OFFSET = 32768

# Hash table
BUCKETS = 4096
WAYS = 4
STASH = 16
KEY_BITS = 48
TABLE0 = 0
TABLE1 = 1
IN_STASH = 2

# Distances
DIST_START = (1 << 34) - 1
DIST_RECORD_MAX = (1 << 32) - 1

# Register offsets
REG_ID = 0x000
REG_CTRL = 0x004
REG_STATUS = 0x008
REG_IRQ_STATUS = 0x00C
REG_IRQ_ENABLE = 0x010
REG_MODE = 0x020
REG_COUNT = 0x024
REG_START_INDEX = 0x028
REG_SAMPLES = 0x02C
REG_IN_ADDR_LO = 0x030
REG_IN_ADDR_HI = 0x034
REG_VOX_ADDR_LO = 0x038
REG_VOX_ADDR_HI = 0x03C
REG_SMP_ADDR_LO = 0x040
REG_SMP_ADDR_HI = 0x044
REG_RES_VOXELS = 0x050
REG_RES_SAMPLES = 0x054
REG_RES_FLAGS = 0x058
REG_COUNTERS = 0x080

BLOCK_ID = 0x46500100
CTRL_START = 0x1
CTRL_ABORT = 0x2
STATUS_BUSY = 0x1
STATUS_CLEARING = 0x2
STATUS_ABORTED = 0x4
STATUS_PHASE_SHIFT = 4
STATUS_ERROR_SHIFT = 8
IRQ_DONE = 0x1
IRQ_ERROR = 0x2
FLAG_SHORT = 0x1

COUNTER_NAMES = (
    "CNT_CLEAR_WAIT", "CNT_READ", "CNT_FINISH", "CNT_SAMPLE", "CNT_FLUSH", "CNT_POINTS",
    "CNT_VOX_STALL", "CNT_ACC_STALL", "CNT_RD_BEATS", "CNT_WR_BEATS", "CNT_DRAIN",
)
COUNTER_OFFSETS = {name: REG_COUNTERS + 4 * number for number, name in enumerate(COUNTER_NAMES)}
EXACT_COUNTERS = ("CNT_POINTS", "CNT_RD_BEATS", "CNT_WR_BEATS")

# Bit-exact layout of both record kinds
VOX_RECORD = np.dtype([("x", "<i2"), ("y", "<i2"), ("z", "<i2"), ("pad", "<u2"),
                       ("count", "<u4"), ("first", "<u4")])
SMP_RECORD = np.dtype([("x", "<i2"), ("y", "<i2"), ("z", "<i2"), ("pad", "<u2"),
                       ("index", "<u4"), ("distance", "<u4")])


# Job registers

@dataclass
class FpsJob:
    """A job as software writes it into the job registers.

    Fields are raw register values, so a job may fail the checks. Fields wider
    than their register are cut to it, as the register would hold them
    (`held`): mode to 2 bits, edge to 4, stride to 8, counts to 32 and
    addresses to 40.
    """
    mode: int = VOXEL
    mean: int = 0
    edge: int = 0
    stride: int = 8
    count: int = 1
    start_index: int = 0
    samples: int = 1
    in_addr: int = 0
    vox_addr: int = 0
    smp_addr: int = 0

    def held(self):
        """The job as the registers hold it."""
        return FpsJob(mode=self.mode & 0x3, mean=self.mean & 0x1, edge=self.edge & 0xF,
                      stride=self.stride & 0xFF, count=self.count & 0xFFFFFFFF,
                      start_index=self.start_index & 0xFFFFFFFF,
                      samples=self.samples & 0xFFFFFFFF, in_addr=self.in_addr & ADDR_MASK,
                      vox_addr=self.vox_addr & ADDR_MASK, smp_addr=self.smp_addr & ADDR_MASK)

    def mode_word(self):
        held = self.held()
        return held.mode | (held.mean << 4) | (held.edge << 8) | (held.stride << 16)

    def register_writes(self):
        """(offset, value) pairs that load the job, in offset order, without START."""
        held = self.held()
        return [
            (REG_MODE, self.mode_word()),
            (REG_COUNT, held.count),
            (REG_START_INDEX, held.start_index),
            (REG_SAMPLES, held.samples),
            (REG_IN_ADDR_LO, held.in_addr & 0xFFFFFFFF),
            (REG_IN_ADDR_HI, held.in_addr >> 32),
            (REG_VOX_ADDR_LO, held.vox_addr & 0xFFFFFFFF),
            (REG_VOX_ADDR_HI, held.vox_addr >> 32),
            (REG_SMP_ADDR_LO, held.smp_addr & 0xFFFFFFFF),
            (REG_SMP_ADDR_HI, held.smp_addr >> 32),
        ]

    def voxel_mode(self):
        return self.held().mode in (VOXEL, VOXEL_SAMPLE)

    def sampling_mode(self):
        return self.held().mode in (SAMPLE, VOXEL_SAMPLE)


def job_failures(job):
    """Names of the job checks that fail, empty for a good job."""
    held = job.held()
    failures = []
    if held.mode not in (VOXEL, SAMPLE, VOXEL_SAMPLE):
        failures.append("mode")
    if held.stride not in (8, 16):
        failures.append("stride")
    limit = MAX_ENTRIES if held.mode == SAMPLE else MAX_POINTS
    if not 1 <= held.count <= limit:
        failures.append("count")
    if held.mode in (SAMPLE, VOXEL_SAMPLE):
        if held.start_index >= held.count:
            failures.append("start_index")
        if not 1 <= held.samples <= held.count:
            failures.append("samples")
    if held.in_addr % 16:
        failures.append("in_addr")
    if held.mode in (VOXEL, VOXEL_SAMPLE) and held.vox_addr % 16:
        failures.append("vox_addr")
    if held.mode in (SAMPLE, VOXEL_SAMPLE) and held.smp_addr % 16:
        failures.append("smp_addr")
    return failures


def check_job(job):
    """True when the job passes every check at START, False for BAD_JOB."""
    return not job_failures(job)


# Hash placement

def splitmix64(seed):
    z = (seed + 0x9E3779B97F4A7C15) & 0xFFFFFFFFFFFFFFFF
    z = ((z ^ (z >> 30)) * 0xBF58476D1CE4E5B9) & 0xFFFFFFFFFFFFFFFF
    z = ((z ^ (z >> 27)) * 0x94D049BB133111EB) & 0xFFFFFFFFFFFFFFFF
    return z ^ (z >> 31)


def hash_rows(table):
    """Rows r_t(0..47) of one choice table."""
    return [splitmix64(64 * table + bit) & (BUCKETS - 1) for bit in range(KEY_BITS)]


# Build per-byte XOR tables, so a bucket is six lookups rather than 48 bit tests
def _byte_tables(table):
    rows = hash_rows(table)
    out = np.zeros((KEY_BITS // 8, 256), dtype=np.int64)
    for byte in range(KEY_BITS // 8):
        for value in range(256):
            bucket = 0
            for bit in range(8):
                if value >> bit & 1:
                    bucket ^= rows[8 * byte + bit]
            out[byte, value] = bucket
    return out


_BYTE_TABLES = (_byte_tables(TABLE0), _byte_tables(TABLE1))


def quantize(points, edge):
    """Voxel coordinates (x >>> E, y >>> E, z >>> E) of int16 points."""
    return np.asarray(points, dtype=np.int64) >> int(edge)


def pack_keys(voxels):
    """48-bit keys {z', y', x'} of quantized coordinates."""
    voxels = np.asarray(voxels, dtype=np.int64).reshape(-1, 3) & 0xFFFF
    return voxels[:, 0] | (voxels[:, 1] << 16) | (voxels[:, 2] << 32)


def bucket_of(keys, table):
    """Bucket of each 48-bit key in one choice table."""
    keys = np.asarray(keys, dtype=np.int64)
    bucket = np.zeros(keys.shape, dtype=np.int64)
    for byte in range(KEY_BITS // 8):
        bucket ^= _BYTE_TABLES[table][byte][(keys >> (8 * byte)) & 0xFF]
    return bucket


def buckets(voxels):
    """(table 0 bucket, table 1 bucket) arrays of quantized coordinates."""
    keys = pack_keys(voxels)
    return bucket_of(keys, TABLE0), bucket_of(keys, TABLE1)


@dataclass
class Placement:
    table: np.ndarray
    bucket: np.ndarray
    fill0: np.ndarray
    fill1: np.ndarray
    stash: int
    full: bool


def place(voxel_keys):
    """Insert new keys in order, stopping at the first key that finds no room.

    Returns the table (0, 1 or 2 for the stash) and bucket of every key placed,
    the fill of every bucket and of the stash, and whether a key found no room.
    A key past the 16,384th voxel also counts as no room.
    """
    keys = np.asarray(voxel_keys, dtype=np.int64)
    first = bucket_of(keys, TABLE0).tolist()
    second = bucket_of(keys, TABLE1).tolist()
    fill0 = [0] * BUCKETS
    fill1 = [0] * BUCKETS
    stash = 0
    table = []
    where = []
    full = False
    for one, two in zip(first, second):
        if len(table) == MAX_VOXELS:
            full = True
            break
        count0 = fill0[one]
        count1 = fill1[two]
        if count0 == WAYS and count1 == WAYS:
            if stash == STASH:
                full = True
                break
            stash += 1
            table.append(IN_STASH)
            where.append(stash - 1)
        elif count0 <= count1:
            fill0[one] += 1
            table.append(TABLE0)
            where.append(one)
        else:
            fill1[two] += 1
            table.append(TABLE1)
            where.append(two)
    return Placement(np.array(table, dtype=np.int64), np.array(where, dtype=np.int64),
                     np.array(fill0), np.array(fill1), stash, full)


# Voxel pass

@dataclass
class VoxelPass:
    slots: np.ndarray
    keys: np.ndarray
    placement: Placement
    full_index: int
    counts: np.ndarray
    first: np.ndarray
    sums: np.ndarray
    representatives: np.ndarray


def voxel_pass(points, edge, mean):
    """Slots, counts, first indices and representatives of the voxel pass.

    The VOXEL_FULL point and every later one get slot -1. full_index is
    that point, or -1 when every point found its voxel.
    """
    points = np.asarray(points, dtype=np.int64).reshape(-1, 3)
    voxel_keys = pack_keys(quantize(points, edge))

    # Number voxels by first appearance
    seen = {}
    opener = []
    slot_list = []
    for index, key in enumerate(voxel_keys.tolist()):
        slot = seen.get(key)
        if slot is None:
            slot = len(opener)
            seen[key] = slot
            opener.append(index)
        slot_list.append(slot)
    slots = np.array(slot_list, dtype=np.int64)
    opener = np.array(opener, dtype=np.int64)

    # Place keys and find the first one that fails
    placement = place(voxel_keys[opener])
    full_index = -1
    placed = len(placement.table)
    if placement.full:
        full_index = int(opener[placed])
        slots[full_index:] = -1
    keys = voxel_keys[opener[:placed]]
    first = opener[:placed]

    # Accumulate the points that went in
    taken = slots[:full_index] if full_index >= 0 else slots
    counts = np.bincount(taken, minlength=placed).astype(np.int64)
    sums = _exact_sums(points[:len(taken)], taken, placed)

    # Form representatives
    if mean:
        representatives = (2 * sums + counts[:, None]) // (2 * counts[:, None]) - COORD_OFFSET
    else:
        representatives = points[first] if placed else np.zeros((0, 3), dtype=np.int64)
    return VoxelPass(slots, keys, placement, full_index, counts, first, sums,
                     representatives.astype(np.int64))


def _exact_sums(points, slots, voxels):
    # Sum in int64 with np.add.at, because float bincount loses bits past 2^53
    sums = np.zeros((voxels, 3), dtype=np.int64)
    if voxels:
        np.add.at(sums, slots, points + COORD_OFFSET)
    return sums


# Farthest-point sampling

@dataclass
class Sampling:
    indices: np.ndarray
    distances: np.ndarray


def sample(entries, first, count):
    """Exact FPS over entries from entry `first`, `count` samples.

    distances[j] is d of s_j when it was chosen, exact and unsaturated; the
    first sample carries the start value 2^34 - 1.
    """
    entries = np.asarray(entries, dtype=np.int64).reshape(-1, 3)
    total = len(entries)
    distance = np.full(total, DIST_START, dtype=np.int64)
    taken = np.zeros(total, dtype=bool)
    indices = np.empty(count, dtype=np.int64)
    chosen = np.empty(count, dtype=np.int64)
    indices[0] = first
    chosen[0] = DIST_START
    taken[first] = True
    newest = first
    x, y, z = entries[:, 0], entries[:, 1], entries[:, 2]
    for j in range(1, count):
        dx = x - x[newest]
        dy = y - y[newest]
        dz = z - z[newest]
        np.minimum(distance, dx * dx + dy * dy + dz * dz, out=distance)

        # Pick the largest untaken distance, where argmax keeps the lowest index
        offered = np.where(taken, -1, distance)
        newest = int(np.argmax(offered))
        indices[j] = newest
        chosen[j] = distance[newest]
        taken[newest] = True
    return Sampling(indices, chosen)


# Records

def voxel_records(representatives, counts, first):
    records = np.zeros(len(counts), dtype=VOX_RECORD)
    if len(counts):
        records["x"] = representatives[:, 0]
        records["y"] = representatives[:, 1]
        records["z"] = representatives[:, 2]
        records["count"] = counts
        records["first"] = first
    return records.view(np.uint8).reshape(-1, RECORD_BYTES)


def sample_records(entries, indices, distances):
    records = np.zeros(len(indices), dtype=SMP_RECORD)
    if len(indices):
        chosen = np.asarray(entries, dtype=np.int64)[indices]
        records["x"] = chosen[:, 0]
        records["y"] = chosen[:, 1]
        records["z"] = chosen[:, 2]
        records["index"] = indices
        records["distance"] = np.minimum(distances, DIST_RECORD_MAX)
    return records.view(np.uint8).reshape(-1, RECORD_BYTES)


def _rows(records):
    return np.ascontiguousarray(records, dtype=np.uint8).reshape(-1, RECORD_BYTES)


def unpack_voxel_records(records):
    """Structured view (x, y, z, pad, count, first) of (V, 16) voxel records."""
    return _rows(records).view(VOX_RECORD)[:, 0]


def unpack_sample_records(records):
    """Structured view (x, y, z, pad, index, distance) of (T, 16) sample records."""
    return _rows(records).view(SMP_RECORD)[:, 0]


# Job results

@dataclass
class FpsResult:
    """Everything a job leaves behind, as the specification gives it.

    error: 0 NONE, 1 BAD_JOB or 2 VOXEL_FULL. full_index: the point that
    caused VOXEL_FULL, else -1. voxels (V) and samples (T) are what the pass
    formed, also on an error. vox_records (V, 16) and smp_records (T, 16) are
    uint8 records as memory holds them; on an error they are the records that
    would have been written, and none is expected in memory. registers maps
    offsets of RES_VOXELS, RES_SAMPLES and RES_FLAGS to their values after
    the job (zero on an error). counters maps the exact counters to their
    values, or to None where the job ends early and the value depends on
    timing; counter_bounds then gives (low, high).
    """
    job: FpsJob
    error: int = ERR_NONE
    failures: list = field(default_factory=list)
    full_index: int = -1
    voxels: int = 0
    samples: int = 0
    short: bool = False
    vox_records: np.ndarray = field(default_factory=lambda: np.zeros((0, RECORD_BYTES), np.uint8))
    smp_records: np.ndarray = field(default_factory=lambda: np.zeros((0, RECORD_BYTES), np.uint8))
    slots: np.ndarray = None
    start_slot: int = -1
    first_sample: int = -1
    voxel_counts: np.ndarray = None
    voxel_first: np.ndarray = None
    voxel_keys: np.ndarray = None
    representatives: np.ndarray = None
    placement: Placement = None
    entries: np.ndarray = None
    sample_indices: np.ndarray = None
    sample_distances: np.ndarray = None
    counters: dict = field(default_factory=dict)
    counter_bounds: dict = field(default_factory=dict)
    registers: dict = field(default_factory=dict)
    status_error: int = ERR_NONE
    irq_status: int = 0
    aborted: bool = False

    @property
    def done(self):
        return self.error == ERR_NONE and not self.aborted

    def status(self):
        """STATUS after the job, with CLEARING (bit 1) left out: see status_mask()."""
        return (self.status_error << STATUS_ERROR_SHIFT) | (STATUS_ABORTED if self.aborted else 0)

    @staticmethod
    def status_mask():
        """Bits of STATUS that status() predicts. CLEARING depends on timing."""
        return 0xFFFFFFFF & ~STATUS_CLEARING

    def record_writes(self):
        """{address: 16 bytes} of every record a finished job leaves in memory."""
        writes = {}
        if not self.done:
            return writes
        held = self.job.held()
        for number, record in enumerate(self.vox_records):
            writes[(held.vox_addr + RECORD_BYTES * number) & ADDR_MASK] = bytes(record)
        for number, record in enumerate(self.smp_records):
            writes[(held.smp_addr + RECORD_BYTES * number) & ADDR_MASK] = bytes(record)
        return writes

    def record_addresses(self):
        """{address: final record} of every record the job may write.

        Use it for a job that the testbench stops with a bus error, ABORT or a
        reset, where each address holds its old contents or this record. A job
        that ends with BAD_JOB or VOXEL_FULL writes nothing, so it has none.
        """
        if self.error in (ERR_BAD_JOB, ERR_VOXEL_FULL):
            return {}
        held = self.job.held()
        writes = {}
        if held.mode != SAMPLE:
            for number, record in enumerate(self.vox_records):
                writes[(held.vox_addr + RECORD_BYTES * number) & ADDR_MASK] = bytes(record)
        for number, record in enumerate(self.smp_records):
            writes[(held.smp_addr + RECORD_BYTES * number) & ADDR_MASK] = bytes(record)
        return writes

    def register_checks(self):
        """(offset, expected, mask) of every register the job fixes, read after BUSY falls.

        Covers STATUS (CLEARING masked), the three result registers and the
        exact counters that the job fixes. IRQ_STATUS is left out, because
        START leaves it alone: irq_status gives the bit the job sets.
        """
        checks = [(REG_STATUS, self.status(), self.status_mask())]
        checks += [(offset, value, 0xFFFFFFFF) for offset, value in sorted(self.registers.items())]
        for name in EXACT_COUNTERS:
            value = self.counters.get(name)
            if value is not None:
                checks.append((COUNTER_OFFSETS[name], min(value, 0xFFFFFFFF), 0xFFFFFFFF))
        return checks


def read_beats(count, stride):
    return -(-count * stride // BEAT_BYTES)


def run_job(points, job):
    """Run a job on the (N, 3) int16 points the block will read."""
    result = FpsResult(job=job)
    result.failures = job_failures(job)
    if result.failures:
        result.error = ERR_BAD_JOB
        result.counters = {name: 0 for name in EXACT_COUNTERS}
        return _finish(result)

    held = job.held()
    points = np.asarray(points, dtype=np.int64).reshape(-1, 3)
    if len(points) != held.count:
        raise ValueError(f"{len(points)} points for a job of N = {held.count}")
    if len(points) and (points.min() < -COORD_OFFSET or points.max() >= COORD_OFFSET):
        raise ValueError("points outside the int16 range")

    # Voxel pass or load
    if held.mode == SAMPLE:
        entries = points
        result.first_sample = held.start_index
    else:
        voxels = voxel_pass(points, held.edge, held.mean)
        result.slots = voxels.slots
        result.voxel_counts = voxels.counts
        result.voxel_first = voxels.first
        result.voxel_keys = voxels.keys
        result.representatives = voxels.representatives
        result.placement = voxels.placement
        result.voxels = len(voxels.counts)
        result.vox_records = voxel_records(voxels.representatives, voxels.counts, voxels.first)
        result.full_index = voxels.full_index
        if voxels.full_index >= 0:
            result.error = ERR_VOXEL_FULL
            _early_counters(result, held, voxels.full_index)
            return _finish(result)
        result.start_slot = int(voxels.slots[held.start_index]) if held.mode == VOXEL_SAMPLE else -1
        result.first_sample = result.start_slot
        entries = voxels.representatives

    # Farthest-point sampling
    if held.mode in (SAMPLE, VOXEL_SAMPLE):
        result.entries = entries
        result.samples = min(held.samples, len(entries))
        result.short = held.mode == VOXEL_SAMPLE and held.samples > len(entries)
        picked = sample(entries, result.first_sample, result.samples)
        result.sample_indices = picked.indices
        result.sample_distances = picked.distances
        result.smp_records = sample_records(entries, picked.indices, picked.distances)

    records = (result.voxels if held.mode != SAMPLE else 0) + result.samples
    result.counters = {
        "CNT_POINTS": held.count,
        "CNT_RD_BEATS": read_beats(held.count, held.stride),
        "CNT_WR_BEATS": records,
    }
    return _finish(result)


def stop_job(points, job, error=ERR_NONE, aborted=False):
    """Expected state after a job that the testbench ends with a bus error or ABORT.

    error is READ_ERROR, WRITE_ERROR or NONE. The result registers stay zero,
    STATUS holds the error and ABORTED, IRQ_STATUS.ERROR is set for any error
    (with or without ABORTED) and no bit for an abort alone. Counters get
    bounds only. The records are those of the finished job, for
    check_memory(..., complete=False).
    """
    result = run_job(points, job)
    if result.error != ERR_NONE:
        return result
    held = job.held()
    records = result.counters["CNT_WR_BEATS"]
    result.error = error
    result.counters = {name: None for name in EXACT_COUNTERS}
    result.counter_bounds = {
        "CNT_POINTS": (0, held.count),
        "CNT_RD_BEATS": (0, read_beats(held.count, held.stride)),
        "CNT_WR_BEATS": (0, records),
    }
    result.aborted = aborted
    result.status_error = error
    result.irq_status = IRQ_ERROR if error else 0
    result.registers = {REG_RES_VOXELS: 0, REG_RES_SAMPLES: 0, REG_RES_FLAGS: 0}
    return result


def _early_counters(result, held, full_index):
    # The failing point was delivered, and the reader may have run past it before the drain
    result.counters = {"CNT_POINTS": None, "CNT_RD_BEATS": None, "CNT_WR_BEATS": 0}
    result.counter_bounds = {
        "CNT_POINTS": (full_index + 1, held.count),
        "CNT_RD_BEATS": (read_beats(full_index + 1, held.stride),
                         read_beats(held.count, held.stride)),
        "CNT_WR_BEATS": (0, 0),
    }


def _finish(result):
    result.status_error = result.error
    if result.error == ERR_NONE:
        held = result.job.held()
        result.irq_status = IRQ_DONE
        result.registers = {
            REG_RES_VOXELS: result.voxels if held.mode != SAMPLE else 0,
            REG_RES_SAMPLES: result.samples if held.mode != VOXEL else 0,
            REG_RES_FLAGS: FLAG_SHORT if result.short else 0,
        }
    else:
        result.irq_status = IRQ_ERROR
        result.registers = {REG_RES_VOXELS: 0, REG_RES_SAMPLES: 0, REG_RES_FLAGS: 0}
    for name, value in result.counters.items():
        if value is not None and name not in result.counter_bounds:
            result.counter_bounds[name] = (value, value)
    return result


# Memory images

def point_bytes(points, stride, rng):
    """The input array as bytes: x, y, z little-endian, random filler after them."""
    points = np.asarray(points, dtype=np.int64).reshape(-1, 3)
    raw = rng.integers(0, 256, size=(len(points), stride), dtype=np.uint8)
    coords = points.astype("<i2").view(np.uint8).reshape(-1, 6)
    raw[:, :6] = coords
    return raw.reshape(-1)


def lay_points(memory, points, job, rng):
    """Write the points into a memory image at IN_ADDR with the job's stride.

    memory is a dict {16-byte aligned address: 16 bytes}. Bytes of the input
    beats past the last point get random filler too.
    """
    held = job.held()
    data = point_bytes(points, held.stride, rng)
    beats = read_beats(len(points), held.stride)
    tail = beats * BEAT_BYTES - len(data)
    if tail:
        data = np.concatenate([data, rng.integers(0, 256, tail, dtype=np.uint8)])
    for beat in range(beats):
        address = (held.in_addr + BEAT_BYTES * beat) & ADDR_MASK
        memory[address] = bytes(data[BEAT_BYTES * beat:BEAT_BYTES * (beat + 1)])
    return memory


def read_points(memory, job):
    """Points as the block reads them from a memory image (absent beats read as zero)."""
    held = job.held()
    beats = read_beats(held.count, held.stride)
    data = bytearray()
    for beat in range(beats):
        data += memory.get((held.in_addr + BEAT_BYTES * beat) & ADDR_MASK, bytes(BEAT_BYTES))
    raw = np.frombuffer(bytes(data), dtype=np.uint8)[:held.count * held.stride]
    raw = raw.reshape(held.count, held.stride)[:, :6].copy()
    return raw.view("<i2").reshape(held.count, 3).astype(np.int64)


def check_memory(before, after, result, complete=None):
    """Problems (strings) found in a memory image after a job, empty when it is right.

    before and after are dicts {16-byte aligned address: 16 bytes}; an address
    absent from one reads as zero there. When the job is done (or complete is
    True) every record address must hold its final record; otherwise each
    record address holds its old contents or its final record. Every other
    address must be unchanged.
    """
    if complete is None:
        complete = result.done
    finals = result.record_addresses()
    zero = bytes(BEAT_BYTES)
    problems = []
    for address in sorted(set(before) | set(after) | set(finals)):
        old = before.get(address, zero)
        new = after.get(address, zero)
        final = finals.get(address)
        if final is None:
            if new != old:
                problems.append(f"{address:#012x}: written outside the records "
                                f"(old {old[::-1].hex()}, now {new[::-1].hex()})")
        elif complete and new != final:
            problems.append(f"{address:#012x}: record holds {new[::-1].hex()}, "
                            f"expected {final[::-1].hex()}")
        elif not complete and new not in (old, final):
            problems.append(f"{address:#012x}: holds {new[::-1].hex()}, neither old "
                            f"{old[::-1].hex()} nor final {final[::-1].hex()}")
    return problems
