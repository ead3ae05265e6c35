# Tychy-LHR transaction model

import math
from dataclasses import dataclass, field

import numpy as np

CHANNELS = 16
LANES = 4
LANE_CHANNELS = 4
BINS = 1024
TAPS = 7
TAP_HALF = 3
COUNT_MAX = 1023
TOTAL_MAX = (1 << 20) - 1
SLOT_BITS = 17
TDC_MAX = (1 << 14) - 1
AZ_CODES = 4096
QUARTER = 1024
RANGE_MAX = (1 << 18) - 1
SHOTS_MAX = 0xFFFF
DROPPED_MAX = 0xFFFF

EVENTS = 0
SHOT = 1
COLUMN = 2
RESERVED = 3

REC_POINT = 0
REC_COLUMN = 1

# Register offsets
REG_CTRL = 0x004
REG_STATUS = 0x008
REG_IRQ_STATUS = 0x00C
REG_IRQ_ENABLE = 0x010
REG_ERR_INDEX = 0x014
REG_CHAN_ENABLE = 0x020
REG_GATE_START = 0x024
REG_BIN_SHIFT = 0x028
REG_NUM_RETURNS = 0x02C
REG_WEIGHT_LO = 0x030
REG_WEIGHT_HI = 0x034
REG_THR_K = 0x038
REG_THR_FLOOR = 0x03C
REG_RANGE_SCALE = 0x040
REG_OUT_SHIFT = 0x044
REG_RING_BASE_LO = 0x050
REG_RING_BASE_HI = 0x054
REG_RING_SIZE = 0x058
REG_RING_WR = 0x05C
REG_RING_RD = 0x060
REG_CHAN_TABLE = 0x100


def _check(name, value, low, high):
    if not low <= value <= high:
        raise ValueError(f"{name} = {value} outside {low} .. {high}")


@dataclass
class Config:
    chan_enable: int = 0xFFFF
    gate_start: int = 0
    bin_shift: int = 0
    num_returns: int = 4
    weight: list = field(default_factory=lambda: [0] * TAPS)
    thr_k: int = 0
    thr_floor: int = 0
    range_scale: int = 0
    out_shift: int = 0
    ring_base: int = 0
    ring_size: int = 8
    range_offset: list = field(default_factory=lambda: [0] * CHANNELS)
    az_offset: list = field(default_factory=lambda: [0] * CHANNELS)
    cos_el: list = field(default_factory=lambda: [0] * CHANNELS)
    sin_el: list = field(default_factory=lambda: [0] * CHANNELS)

    def validate(self):
        _check("chan_enable", self.chan_enable, 0, 0xFFFF)
        _check("gate_start", self.gate_start, 0, TDC_MAX)
        _check("bin_shift", self.bin_shift, 0, 3)
        _check("num_returns", self.num_returns, 1, 4)
        if len(self.weight) != TAPS:
            raise ValueError("weight needs seven taps")
        for tap, value in enumerate(self.weight):
            _check(f"weight[{tap}]", value, 0, 255)
        _check("thr_k", self.thr_k, 0, 255)
        _check("thr_floor", self.thr_floor, 0, 0xFFFF)
        _check("range_scale", self.range_scale, 0, (1 << 24) - 1)
        _check("out_shift", self.out_shift, 0, 7)
        _check("ring_base", self.ring_base, 0, (1 << 40) - 1)
        if self.ring_base & 0xFFF:
            raise ValueError("ring_base must be 4 KiB aligned")
        _check("ring_size", self.ring_size, 8, 20)
        for name, low, high in (("range_offset", -32768, 32767), ("az_offset", 0, AZ_CODES - 1),
                                ("cos_el", -32768, 32767), ("sin_el", -32768, 32767)):
            table = getattr(self, name)
            if len(table) != CHANNELS:
                raise ValueError(f"{name} needs sixteen entries")
            for channel, value in enumerate(table):
                _check(f"{name}[{channel}]", value, low, high)

    def register_writes(self):
        self.validate()
        weight_lo = sum(self.weight[i] << (8 * i) for i in range(4))
        weight_hi = sum(self.weight[4 + i] << (8 * i) for i in range(3))
        writes = [
            (REG_CHAN_ENABLE, self.chan_enable),
            (REG_GATE_START, self.gate_start),
            (REG_BIN_SHIFT, self.bin_shift),
            (REG_NUM_RETURNS, self.num_returns),
            (REG_WEIGHT_LO, weight_lo),
            (REG_WEIGHT_HI, weight_hi),
            (REG_THR_K, self.thr_k),
            (REG_THR_FLOOR, self.thr_floor),
            (REG_RANGE_SCALE, self.range_scale),
            (REG_OUT_SHIFT, self.out_shift),
            (REG_RING_BASE_LO, self.ring_base & 0xFFFF_F000),
            (REG_RING_BASE_HI, (self.ring_base >> 32) & 0xFF),
            (REG_RING_SIZE, self.ring_size),
        ]
        for channel in range(CHANNELS):
            entry = REG_CHAN_TABLE + 16 * channel
            writes += [
                (entry + 0x0, self.range_offset[channel] & 0xFFFF),
                (entry + 0x4, self.az_offset[channel]),
                (entry + 0x8, self.cos_el[channel] & 0xFFFF),
                (entry + 0xC, self.sin_el[channel] & 0xFFFF),
            ]
        return writes


# Event beats

def pack_events(slots):
    if len(slots) != LANES:
        raise ValueError("an EVENTS beat has four slots")
    data = 0
    for lane, (valid, channel, code) in enumerate(slots):
        slot = (int(bool(valid)) << 16) | ((channel & 3) << 14) | (code & TDC_MAX)
        data |= slot << (SLOT_BITS * lane)
    return data


def unpack_events(data):
    events = []
    for lane in range(LANES):
        slot = (data >> (SLOT_BITS * lane)) & ((1 << SLOT_BITS) - 1)
        if slot >> 16:
            events.append((LANE_CHANNELS * lane + ((slot >> 14) & 3), slot & TDC_MAX))
    return events


@dataclass
class Column:
    number: int
    azimuth: int = 0
    shots: int = 0
    events: list = field(default_factory=list)


def split_columns(beats):
    columns = []
    current = None
    number = 0
    for kind, data in beats:
        if kind == COLUMN:
            if current is not None:
                current.azimuth = data & (AZ_CODES - 1)
                columns.append(current)
                number = (number + 1) & 0xFFFF
            current = Column(number)
        elif current is None or kind == RESERVED:
            continue
        elif kind == SHOT:
            current.shots = min(current.shots + 1, SHOTS_MAX)
        elif kind == EVENTS:
            current.events.extend(unpack_events(data))
    return columns


# Sine table and angles

def sine_table():
    return [min(32767, math.floor(32768 * math.sin(2 * math.pi * k / AZ_CODES) + 0.5))
            for k in range(QUARTER + 1)]


SIN = sine_table()


def sine(code):
    quadrant = (code >> 10) & 3
    index = code & (QUARTER - 1)
    if quadrant == 0:
        return SIN[index]
    if quadrant == 1:
        return SIN[QUARTER - index]
    if quadrant == 2:
        return -SIN[index]
    return -SIN[QUARTER - index]


def cosine(code):
    return sine((code + QUARTER) % AZ_CODES)


# Arithmetic steps of the process pass

def histogram(cfg, events):
    hist = np.zeros((CHANNELS, BINS), dtype=np.int64)
    totals = np.zeros(CHANNELS, dtype=np.int64)
    saturated = 0
    if not events:
        return hist, totals, saturated, 0, 0
    channel = np.array([c for c, _ in events], dtype=np.int64)
    code = np.array([k for _, k in events], dtype=np.int64)

    # Gate: disabled channel, negative difference or bin past 1023
    enabled = ((cfg.chan_enable >> channel) & 1) == 1
    diff = code - cfg.gate_start
    bins = diff >> cfg.bin_shift
    taken = enabled & (diff >= 0) & (bins < BINS)

    # Count raw increments, then saturate
    flat = np.bincount(channel[taken] * BINS + bins[taken], minlength=CHANNELS * BINS)
    raw = flat.reshape(CHANNELS, BINS)
    hist = np.minimum(raw, COUNT_MAX)
    over = (raw > COUNT_MAX).any(axis=1)
    saturated = sum(1 << c for c in range(CHANNELS) if over[c])
    totals = np.minimum(np.bincount(channel[taken], minlength=CHANNELS), TOTAL_MAX)
    count_taken = int(taken.sum())
    return hist, totals.astype(np.int64), saturated, count_taken, len(events) - count_taken


def matched_filter(weight, hist):
    hist = np.asarray(hist, dtype=np.int64)
    padded = np.zeros(hist.shape[:-1] + (BINS + 2 * (TAP_HALF + 1),), dtype=np.int64)
    padded[..., TAP_HALF + 1:TAP_HALF + 1 + BINS] = hist
    filtered = np.zeros(hist.shape[:-1] + (BINS + 2,), dtype=np.int64)
    for tap in range(TAPS):
        filtered += int(weight[tap]) * padded[..., tap:tap + BINS + 2]
    return filtered


def ambient(total):
    return int(total) >> 4


def threshold(cfg, total):
    a = ambient(total)
    filtered_ambient = (a * sum(cfg.weight)) >> 6
    root = math.isqrt(filtered_ambient)
    return filtered_ambient + ((cfg.thr_k * root) >> 4) + cfg.thr_floor


# Peaks of one channel, strongest first, as (bin, rank)
def find_returns(filtered, thr, num_returns):
    centre = filtered[1:BINS + 1]
    before = filtered[0:BINS]
    after = filtered[2:BINS + 2]
    peaks = np.flatnonzero((before < centre) & (centre >= after) & (centre > thr))
    order = peaks[np.lexsort((peaks, -centre[peaks]))]
    return [(int(b), rank) for rank, b in enumerate(order[:num_returns])]


def subbin(p, q):
    return (129 * p + q) // (2 * p + 2 * q)


def range_mm(cfg, channel, peak_bin, u):
    t = (cfg.gate_start << 6) + ((64 * peak_bin + u) << cfg.bin_shift)
    rr = ((t * cfg.range_scale) >> 22) - cfg.range_offset[channel]
    clamped = min(max(rr, 0), RANGE_MAX)
    return clamped, clamped != rr


def sat16(value):
    clamped = min(max(value, -32768), 32767)
    return clamped, clamped != value


def coordinates(cfg, channel, azimuth, distance):
    az = (azimuth + cfg.az_offset[channel]) % AZ_CODES
    shift = 15 + cfg.out_shift
    hz = (distance * cfg.cos_el[channel]) >> 15
    x, clip_x = sat16((hz * cosine(az)) >> shift)
    y, clip_y = sat16((hz * sine(az)) >> shift)
    z, clip_z = sat16((distance * cfg.sin_el[channel]) >> shift)
    return x, y, z, clip_x or clip_y or clip_z


# Records

def pack_point(x, y, z, intensity, distance, channel, rank, ambient_level, peak_bin, u,
               saturated, range_clipped, coord_clipped):
    word0 = (x & 0xFFFF) | ((y & 0xFFFF) << 16) | ((z & 0xFFFF) << 32) | ((intensity & 0xFFFF) << 48)
    word1 = ((distance & RANGE_MAX) | ((channel & 0xF) << 18) | ((rank & 3) << 22)
             | ((ambient_level & 0xFFFF) << 24) | ((peak_bin & 0x3FF) << 40) | ((u & 0x7F) << 50)
             | (int(bool(saturated)) << 57) | (int(bool(range_clipped)) << 58)
             | (int(bool(coord_clipped)) << 59) | (REC_POINT << 62))
    return word0 | (word1 << 64)


def pack_column(number, azimuth, shots, points, saturated, dropped):
    word0 = (number & 0xFFFF) | ((azimuth & 0xFFF) << 16) | ((shots & 0xFFFF) << 32) | ((points & 0xFFFF) << 48)
    word1 = (saturated & 0xFFFF) | ((dropped & 0xFFFF) << 16) | (REC_COLUMN << 62)
    return word0 | (word1 << 64)


def _signed16(value):
    return value - 0x10000 if value & 0x8000 else value


def record_type(rec):
    return (rec >> 126) & 3


def decode_point(rec):
    word0 = rec & ((1 << 64) - 1)
    word1 = rec >> 64
    return {
        "x": _signed16(word0 & 0xFFFF),
        "y": _signed16((word0 >> 16) & 0xFFFF),
        "z": _signed16((word0 >> 32) & 0xFFFF),
        "intensity": (word0 >> 48) & 0xFFFF,
        "range": word1 & RANGE_MAX,
        "channel": (word1 >> 18) & 0xF,
        "rank": (word1 >> 22) & 3,
        "ambient": (word1 >> 24) & 0xFFFF,
        "bin": (word1 >> 40) & 0x3FF,
        "subbin": (word1 >> 50) & 0x7F,
        "saturated": (word1 >> 57) & 1,
        "range_clipped": (word1 >> 58) & 1,
        "coord_clipped": (word1 >> 59) & 1,
        "zero": (word1 >> 60) & 3,
        "type": (word1 >> 62) & 3,
    }


def decode_column(rec):
    word0 = rec & ((1 << 64) - 1)
    word1 = rec >> 64
    return {
        "number": word0 & 0xFFFF,
        "azimuth": (word0 >> 16) & 0xFFF,
        "zero0": (word0 >> 28) & 0xF,
        "shots": (word0 >> 32) & 0xFFFF,
        "points": (word0 >> 48) & 0xFFFF,
        "saturated": word1 & 0xFFFF,
        "dropped": (word1 >> 16) & 0xFFFF,
        "zero1": (word1 >> 32) & ((1 << 30) - 1),
        "type": (word1 >> 62) & 3,
    }


# Column processing

@dataclass
class Return:
    channel: int
    bin: int
    rank: int
    f_prev: int
    f_peak: int
    f_next: int
    count: int
    subbin: int


@dataclass
class ColumnResult:
    points: list
    column_record: int
    hist: np.ndarray
    filtered: np.ndarray
    thresholds: list
    totals: list
    saturated: int
    taken: int
    gated: int
    ambient: list
    returns: list

    @property
    def records(self):
        return self.points + [self.column_record]


def process_column(cfg, column, dropped_before=0):
    hist, totals, saturated, taken, gated = histogram(cfg, column.events)
    filtered = matched_filter(cfg.weight, hist)
    thresholds = [threshold(cfg, totals[c]) for c in range(CHANNELS)]
    ambients = [ambient(totals[c]) for c in range(CHANNELS)]

    points = []
    returns = []
    for channel in range(CHANNELS):
        found = find_returns(filtered[channel], thresholds[channel], cfg.num_returns)
        for peak_bin, rank in sorted(found):
            f_prev = int(filtered[channel, peak_bin])
            f_peak = int(filtered[channel, peak_bin + 1])
            f_next = int(filtered[channel, peak_bin + 2])
            count = int(hist[channel, peak_bin])
            u = subbin(f_peak - f_prev, f_peak - f_next)
            distance, range_clipped = range_mm(cfg, channel, peak_bin, u)
            x, y, z, coord_clipped = coordinates(cfg, channel, column.azimuth, distance)
            intensity = max(0, (count << 6) - ambients[channel])
            points.append(pack_point(x, y, z, intensity, distance, channel, rank, ambients[channel],
                                     peak_bin, u, (saturated >> channel) & 1, range_clipped,
                                     coord_clipped))
            returns.append(Return(channel, peak_bin, rank, f_prev, f_peak, f_next, count, u))

    column_record = pack_column(column.number, column.azimuth, column.shots, len(points), saturated,
                                min(dropped_before, DROPPED_MAX))
    return ColumnResult(points, column_record, hist, filtered, thresholds,
                        [int(t) for t in totals], saturated, taken, gated, ambients, returns)


# Results of every column of a beat stream, with no drop
def run(cfg, beats):
    return [process_column(cfg, column) for column in split_columns(beats)]
