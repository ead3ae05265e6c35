# Tychy-PTA transaction-level model

import math

import numpy as np

from . import numerics as nx

# Error codes
OK = 0
DESC_ERROR = 1
NO_TABLE = 2
TABLE_FULL = 3
POOL_FULL = 4
BUS_ERROR = 5
ABORTED = 6
ERROR_NAMES = {OK: "OK", DESC_ERROR: "DESC_ERROR", NO_TABLE: "NO_TABLE",
               TABLE_FULL: "TABLE_FULL", POOL_FULL: "POOL_FULL",
               BUS_ERROR: "BUS_ERROR", ABORTED: "ABORTED"}

OP_BUILD = 1
OP_ATTN = 2

# Register map
REGS = {
    "ID": 0x000, "CONFIG": 0x004, "CTRL": 0x008, "STATUS": 0x00C,
    "IRQ_STATUS": 0x010, "IRQ_ENABLE": 0x014, "RING_BASE_LO": 0x018,
    "RING_BASE_HI": 0x01C, "RING_SIZE": 0x020, "RING_TAIL": 0x024,
    "RING_RELEASE": 0x028, "RING_HEAD": 0x02C, "ERR_INFO": 0x030,
    "ERR_HEAD": 0x034, "PERF_BUSY": 0x040, "PERF_QUERIES": 0x044,
    "PERF_PAGE_FETCH": 0x048, "PERF_COORD_FETCH": 0x04C,
    "PERF_MAC_BUSY": 0x050, "PERF_CAPPED": 0x054,
    "TABLE_OCCUPANCY": 0x058, "STASH_HIGH": 0x05C,
    "PERF_INSERT_STALL": 0x060,
}
ID_VALUE = 0x54590100
CTRL_ENABLE = 1
CTRL_ABORT = 2
CTRL_RESUME = 4
CTRL_PERF_CLEAR = 8

# Table geometry
BANKS = 4
TABLES = 2
ROWS = 512
WAYS = 4
STASH = 16
CAPACITY = BANKS * TABLES * ROWS * WAYS + STASH
PAGE_POINTS = 8
MAX_CAND = 256
BIAS_BYTES = 27 * 32

# Neighbor offsets: own voxel, then dz outermost and dx innermost
OFFSETS = [(0, 0, 0)] + [(dx, dy, dz) for dz in (-1, 0, 1) for dy in (-1, 0, 1)
                         for dx in (-1, 0, 1) if (dx, dy, dz) != (0, 0, 0)]

FLAG_CAP = 1
FLAG_FEW = 2
FLAG_NONE = 4


# Hash placement

# Row masks of the two choice tables, bit i of a row first
ROW_MASKS = (
    (0xFE1D_1CFA_EA28, 0xB528_4070_347B, 0x42BE_345E_1FD8, 0x217A_788D_64B8,
     0x421F_2B96_9463, 0x5E76_ACAF_1D51, 0x6F78_9C5E_2ECF, 0x6F04_D1A5_49CA,
     0xA27B_14C8_1458),
    (0x8DB9_4ED2_AE45, 0xA61B_8D78_0701, 0x87B6_AE6C_083A, 0x11A4_31A9_53D6,
     0x1FD6_2C5A_F6C8, 0xD103_44B3_A296, 0x9202_B148_1552, 0x3DDD_6074_0D3A,
     0xEE36_0A03_81E4),
)


def voxel_key(vx, vy, vz):
    """48-bit key {vz, vy, vx} of 16-bit two's complement vectors."""
    return ((vz & 0xFFFF) << 32) | ((vy & 0xFFFF) << 16) | (vx & 0xFFFF)


def row_of(key, table):
    row = 0
    for bit, mask in enumerate(ROW_MASKS[table]):
        row |= (bin(key & mask).count("1") & 1) << bit
    return row


def hash_place(vx, vy, vz):
    """Bank and the two rows of a voxel."""
    key = voxel_key(vx, vy, vz)
    bank = (vx + vy + vz) & 3
    return bank, row_of(key, 0), row_of(key, 1)


def bucket_number(bank, table, row):
    return (bank * 2 + table) * ROWS + row


def quantize(points, edge):
    return np.asarray(points, dtype=np.int32) >> edge


class HashTable:
    def __init__(self):
        self.buckets = {}
        self.stash = []
        self.entries = {}

    def find(self, key):
        return self.entries.get(key)

    def insert(self, key):
        """Return the rank of one more point of key, or None on TABLE_FULL."""
        entry = self.entries.get(key)
        if entry is not None:
            entry["count"] += 1
            return entry["count"] - 1

        # Place a new voxel in the emptier bucket, table 0 on a tie
        bank, row0, row1 = hash_place(*key)
        first = bucket_number(bank, 0, row0)
        second = bucket_number(bank, 1, row1)
        fill0 = len(self.buckets.get(first, ()))
        fill1 = len(self.buckets.get(second, ()))
        if min(fill0, fill1) < WAYS:
            bucket = first if fill0 <= fill1 else second
            ways = self.buckets.setdefault(bucket, [])
            entry = {"key": key, "count": 1, "where": ("bucket", bucket, len(ways))}
            ways.append(key)
        elif len(self.stash) < STASH:
            entry = {"key": key, "count": 1, "where": ("stash", len(self.stash))}
            self.stash.append(key)
        else:
            return None
        self.entries[key] = entry
        return 0

    def walk_order(self):
        for bucket in sorted(self.buckets):
            for key in self.buckets[bucket]:
                yield key
        for key in self.stash:
            yield key


class BuildResult:
    pass


def run_build(points, edge, pool):
    """Count pass, allocation walk and placement of one build job."""
    points = np.asarray(points, dtype=np.int32).reshape(-1, 3)
    count = len(points)
    voxels = quantize(points, edge)
    result = BuildResult()
    result.edge = edge
    result.points = points
    result.count = count
    result.table = HashTable()
    result.ranks = np.zeros(count, dtype=np.int64)
    result.error = OK
    result.fail_index = None
    result.pages = 0
    result.slots = None

    # Count pass
    for index in range(count):
        key = (int(voxels[index, 0]), int(voxels[index, 1]), int(voxels[index, 2]))
        rank = result.table.insert(key)
        if rank is None:
            result.error = TABLE_FULL
            result.fail_index = index
            break
        result.ranks[index] = rank
    result.voxels = len(result.table.entries)
    result.stash_used = len(result.table.stash)
    if result.error:
        return result

    # Allocation walk
    total = 0
    for key in result.table.walk_order():
        entry = result.table.entries[key]
        entry["base"] = total
        total += -(-entry["count"] // PAGE_POINTS)
    result.pages = total
    if total > pool:
        result.error = POOL_FULL
        return result

    # Placement pass
    bases = np.array([result.table.entries[(int(v[0]), int(v[1]), int(v[2]))]["base"]
                      for v in voxels], dtype=np.int64).reshape(-1)
    result.slots = bases * PAGE_POINTS + result.ranks
    result.slot_point = np.full(total * PAGE_POINTS, -1, dtype=np.int64)
    result.slot_point[result.slots] = np.arange(count)
    return result


# Attention

class Query:
    pass


def gather_candidates(build, voxel):
    """Candidate point indices, offsets and pages of one voxel group."""
    table = build.table
    indices = []
    offsets = []
    pages = []
    for number, (dx, dy, dz) in enumerate(OFFSETS):
        key = (voxel[0] + dx, voxel[1] + dy, voxel[2] + dz)
        if any(c < -32768 or c > 32767 for c in key):
            continue
        entry = table.find(key)
        if entry is None:
            continue
        for page in range(-(-entry["count"] // PAGE_POINTS)):
            used = min(PAGE_POINTS, entry["count"] - page * PAGE_POINTS)
            for position in range(used):
                slot = (entry["base"] + page) * PAGE_POINTS + position
                indices.append(int(build.slot_point[slot]))
                offsets.append(number)
                pages.append(entry["base"] + page)
    capped = len(indices) > MAX_CAND
    return (np.array(indices[:MAX_CAND], dtype=np.int64),
            np.array(offsets[:MAX_CAND], dtype=np.int64),
            np.array(pages[:MAX_CAND], dtype=np.int64), capped)


def select_neighbors(build, query_points, k, radius_sq=None):
    """Exact kNN over the 27-voxel candidates of every query."""
    queries = np.asarray(query_points, dtype=np.int64).reshape(-1, 3)
    voxels = queries >> build.edge
    results = []
    previous = None
    group = None
    pages_touched = set()
    for row in range(len(queries)):
        voxel = (int(voxels[row, 0]), int(voxels[row, 1]), int(voxels[row, 2]))
        if voxel != previous:
            group = gather_candidates(build, voxel)
            previous = voxel
            pages_touched.update(int(p) for p in group[2])
        indices, offsets, _, capped = group
        diff = build.points[indices].astype(np.int64) - queries[row]
        dist = (diff * diff).sum(axis=1)
        keep = np.ones(len(indices), dtype=bool)
        if radius_sq is not None:
            keep = dist <= radius_sq
        found = int(keep.sum())
        kept_idx = indices[keep]
        kept_dist = dist[keep]
        kept_off = offsets[keep]
        order = np.lexsort((kept_idx, kept_dist))[:k]
        query = Query()
        query.found = found
        query.capped = capped
        query.selected = kept_idx[order]
        query.distances = kept_dist[order]
        query.offsets = kept_off[order]
        query.flags = ((FLAG_CAP if capped else 0)
                       | (FLAG_FEW if len(order) < k else 0)
                       | (FLAG_NONE if len(order) == 0 else 0))
        results.append(query)
    return results, pages_touched


def softmax_weights(logits, scale, biases):
    """UQ0.16 weights following the datapath rules, with exp and 1/S in float64."""
    logits = np.asarray(logits, dtype=np.int64)
    if len(logits) == 0:
        return np.zeros(0, dtype=np.int64)
    scale32 = np.float32(scale)
    bias32 = np.asarray(biases, dtype=np.float32)
    z = (logits.astype(np.float32) * scale32).astype(np.float32) + bias32
    ref = int(np.argmax(z))
    bias_diff = (bias32 - bias32[ref]).astype(np.float32)
    e = ((logits - logits[ref]).astype(np.float32) * scale32).astype(np.float32) + bias_diff
    a = (e - e.max()).astype(np.float32)
    p = np.exp(a.astype(np.float64)).astype(np.float32)
    p = np.where(p < nx.F32_MIN_NORMAL, np.float32(0), p)
    total = np.float32(0)
    for term in p:
        total = np.float32(total + term)
    recip = np.float32(1.0 / float(total))
    w = nx.round_half_even(p.astype(np.float64) * float(recip) * 65536.0)
    return np.minimum(w, 0xFFFF).astype(np.int64)


def attention_outputs(query, q_row, keys, values, c, h, head_scales, bias_table,
                      out_scale):
    """Float64 reference outputs, UQ0.16 weights and model outputs of one query."""
    d = c // h
    selected = query.selected
    reference = np.zeros(c, dtype=np.float64)
    exact = np.zeros(c, dtype=np.float64)
    wsum = np.zeros(8, dtype=np.int64)
    weights = np.zeros((h, len(selected)), dtype=np.int64)
    if len(selected) == 0:
        return reference, exact, wsum, weights
    k_rows = keys[selected][:, :c].astype(np.int64)
    v_rows = values[selected][:, :c].astype(np.int64)
    q = np.asarray(q_row[:c], dtype=np.int64)
    out_scale64 = float(nx.bits_f32(out_scale))
    for head in range(h):
        channels = slice(head * d, (head + 1) * d)
        logits = k_rows[:, channels] @ q[channels]
        scale = nx.bits_f32(head_scales[head])
        if bias_table is not None:
            biases = bias_table[query.offsets, head]
        else:
            biases = np.zeros(len(selected), dtype=np.float32)

        # Float64 reference
        z = logits.astype(np.float64) * float(scale) + biases.astype(np.float64)
        p = np.exp(z - z.max())
        reference[channels] = (p / p.sum()) @ v_rows[:, channels] * out_scale64

        # UQ0.16 weights and the exact accumulator
        w = softmax_weights(logits, scale, biases)
        weights[head] = w
        wsum[head] = int(w.sum())
        acc = w @ v_rows[:, channels]
        exact[channels] = acc.astype(np.float64) * out_scale64 * 2.0 ** -16
    return reference, exact, wsum, weights


# Descriptors

def addr_words(address):
    return [address & 0xFFFFFFFF, (address >> 32) & 0xFF]


def word_addr(words, index):
    return words[index] | ((words[index + 1] & 0xFF) << 32)


def build_descriptor(points_addr, slot_addr, coord_addr, count, edge, pool,
                     irq=0, wait=0):
    words = [0] * 32
    words[0] = OP_BUILD | (irq << 8) | (wait << 9)
    words[1] = (count & 0xFFFF) | ((edge & 0xF) << 16)
    words[2:4] = addr_words(points_addr)
    words[4:6] = addr_words(slot_addr)
    words[6:8] = addr_words(coord_addr)
    words[14] = pool & 0xFFFF
    return words


def attn_descriptor(query_addr, qrow_addr, coord_addr, kv_addr, out_addr, bias_addr,
                    count, k, c, h, head_scales, out_scale, bias=0, radius=None,
                    irq=0, wait=0):
    words = [0] * 32
    k_code = {8: 0, 16: 1, 32: 2}.get(k, 3)
    words[0] = (OP_ATTN | (irq << 8) | (wait << 9) | (bias << 10)
                | ((radius is not None) << 11) | (k_code << 16)
                | (int(math.log2(c)) << 20) | (int(math.log2(h)) << 24))
    words[1] = count & 0xFFFF
    words[2:4] = addr_words(query_addr)
    words[4:6] = addr_words(qrow_addr)
    words[6:8] = addr_words(coord_addr)
    words[8:10] = addr_words(kv_addr)
    words[10:12] = addr_words(out_addr)
    words[12:14] = addr_words(bias_addr)
    words[14] = (radius or 0) & 0xFFFFFFFF
    words[15] = out_scale
    for head in range(8):
        words[16 + head] = head_scales[head]
    return words


def scale_legal(bits, allow_negative):
    value = float(nx.bits_f32(bits))
    if not math.isfinite(value):
        return False
    if value < 0 and not allow_negative:
        return False
    return 2.0 ** -100 <= abs(value) < 2.0 ** 101


def decode(words):
    """Fields of a descriptor as the engine reads them."""
    w0 = words[0]
    fields = {
        "opcode": w0 & 0xF, "irq": (w0 >> 8) & 1, "wait": (w0 >> 9) & 1,
        "bias": (w0 >> 10) & 1, "radius": (w0 >> 11) & 1,
        "k_code": (w0 >> 16) & 3, "c_log2": (w0 >> 20) & 7, "h_log2": (w0 >> 24) & 3,
        "count": words[1] & 0xFFFF, "edge": (words[1] >> 16) & 0xF,
        "src": word_addr(words, 2), "aux": word_addr(words, 4),
        "coord": word_addr(words, 6), "kv": word_addr(words, 8),
        "out": word_addr(words, 10), "bias_addr": word_addr(words, 12),
        "pool": words[14] & 0xFFFF, "radius_sq": words[14],
        "out_scale": words[15], "head_scales": list(words[16:24]),
    }
    if fields["opcode"] == OP_ATTN:
        fields["k"] = 8 << fields["k_code"]
        fields["c"] = 1 << fields["c_log2"]
        fields["h"] = 1 << fields["h_log2"]
    return fields


def validate(words, bias_en=1, radius_en=1):
    """DESC_ERROR or OK from the validation rules."""
    f = decode(words)
    if f["opcode"] == OP_BUILD:
        if f["src"] % 32 or f["aux"] % 32 or f["coord"] % 64:
            return DESC_ERROR
        return OK
    if f["opcode"] != OP_ATTN:
        return DESC_ERROR
    if f["k_code"] == 3 or not 2 <= f["c_log2"] <= 6:
        return DESC_ERROR
    if f["h_log2"] > f["c_log2"] - 2:
        return DESC_ERROR
    if (f["bias"] and not bias_en) or (f["radius"] and not radius_en):
        return DESC_ERROR
    if f["src"] % 32 or f["aux"] % 64 or f["coord"] % 64:
        return DESC_ERROR
    if f["kv"] % 1024 or f["out"] % 256:
        return DESC_ERROR
    if f["bias"] and f["bias_addr"] % 1024:
        return DESC_ERROR
    for head in range(f["h"]):
        if not scale_legal(f["head_scales"][head], allow_negative=False):
            return DESC_ERROR
    if not scale_legal(f["out_scale"], allow_negative=True):
        return DESC_ERROR
    return OK


def bias_table_legal(table):
    values = np.asarray(table, dtype=np.float32).astype(np.float64)
    return bool(np.all(np.isfinite(values)) and np.all(np.abs(values) < 2.0 ** 100))


def morton_key(voxel):
    """Interleaved offset-binary voxel coordinates, x in the lowest bit."""
    code = 0
    ux, uy, uz = [(c + 32768) & 0xFFFF for c in voxel]
    for bit in range(16):
        code |= ((ux >> bit) & 1) << (3 * bit)
        code |= ((uy >> bit) & 1) << (3 * bit + 1)
        code |= ((uz >> bit) & 1) << (3 * bit + 2)
    return code


def morton_sort(points, edge):
    voxels = quantize(points, edge)
    keys = [morton_key(tuple(int(c) for c in v)) for v in voxels]
    return np.array(sorted(range(len(keys)), key=lambda i: (keys[i], i)), dtype=np.int64)
