# Tychy-LHR synthetic scans

import math
from dataclasses import dataclass

import numpy as np
from scipy.special import ndtr

from . import lhr_model as lm

LIGHT_MM_PER_NS = 299.792458
TDC_NS = 0.125
BIN_SHIFT = 2
GATE_START = 64
HEIGHT_MM = 1800.0
ELEVATIONS_DEG = [-15.0 + 2.0 * c for c in range(lm.CHANNELS)]
AZ_STAGGER = [2 * (c % 4) for c in range(lm.CHANNELS)]
RANGE_OFFSETS = [40 * ((5 * c) % 7) - 120 for c in range(lm.CHANNELS)]
WEIGHT_MAX = 8
NOISE_SIGMAS = 6.0
FLOOR_WEIGHTS = 8
EDGE_BINS = 8


@dataclass
class TrueReturn:
    range_mm: float
    bin: float
    photons: int
    spread: float = 0.0


# Sensor set-up

def pulse_shape(sigma):
    taps = np.arange(lm.TAPS) - lm.TAP_HALF
    return ndtr((taps + 0.5) / sigma) - ndtr((taps - 0.5) / sigma)


def matched_weights(sigma, peak=WEIGHT_MAX):
    shape = pulse_shape(sigma)
    return [int(w) for w in np.rint(peak * shape / shape.max())]


def sensor_config(sigma=1.0, num_returns=4, out_shift=0, ring_base=0x8000_0000, ring_size=12,
                  noise_sigmas=NOISE_SIGMAS, chan_enable=0xFFFF, weight_max=WEIGHT_MAX):
    weight = matched_weights(sigma, weight_max)
    total = sum(weight)
    energy = sum(w * w for w in weight)

    # Put the threshold noise_sigmas standard deviations of the filtered ambient above it. The
    # ambient's variance is a * energy and the threshold root is of a * total, hence the ratio.
    thr_k = min(255, int(round(16 * noise_sigmas * math.sqrt(energy / total))))
    mm_per_code = LIGHT_MM_PER_NS * TDC_NS / 2
    cfg = lm.Config(
        chan_enable=chan_enable,
        gate_start=GATE_START,
        bin_shift=BIN_SHIFT,
        num_returns=num_returns,
        weight=weight,
        thr_k=thr_k,
        thr_floor=FLOOR_WEIGHTS * max(weight),
        range_scale=int(round(mm_per_code * 65536)),
        out_shift=out_shift,
        ring_base=ring_base,
        ring_size=ring_size,
        range_offset=list(RANGE_OFFSETS),
        az_offset=list(AZ_STAGGER),
        cos_el=[min(32767, int(round(32768 * math.cos(math.radians(e))))) for e in ELEVATIONS_DEG],
        sin_el=[int(round(32768 * math.sin(math.radians(e)))) for e in ELEVATIONS_DEG],
    )
    cfg.validate()
    return cfg


def elevation(cfg, channel):
    return math.atan2(cfg.sin_el[channel], cfg.cos_el[channel])


# Range and time conversions, the inverse of the range formula

def tdc_of_range(cfg, channel, range_mm):
    return (range_mm + cfg.range_offset[channel]) * 65536.0 / cfg.range_scale


def bin_of_tdc(cfg, tdc):
    return (tdc - cfg.gate_start) / (1 << cfg.bin_shift) - 0.5


def bin_of_range(cfg, channel, range_mm):
    return bin_of_tdc(cfg, tdc_of_range(cfg, channel, range_mm))


# Scene geometry: the ground, boxes standing on it and vertical walls. Each surface gives the
# distance along a set of unit rays from one origin, infinite where a ray misses it.

class Ground:
    def hit(self, origin, directions):
        down = directions[:, 2] < 0
        distance = np.full(len(directions), np.inf)
        distance[down] = -origin[2] / directions[down, 2]
        return distance


class Box:
    def __init__(self, centre, size, height, yaw):
        self.centre = np.array([centre[0], centre[1], 0.0])
        self.low = np.array([-size[0] / 2, -size[1] / 2, 0.0])
        self.high = np.array([size[0] / 2, size[1] / 2, height])
        self.rotation = np.array([[math.cos(yaw), math.sin(yaw), 0.0],
                                  [-math.sin(yaw), math.cos(yaw), 0.0],
                                  [0.0, 0.0, 1.0]])

    def hit(self, origin, directions):
        local_origin = self.rotation @ (origin - self.centre)
        local = directions @ self.rotation.T
        with np.errstate(divide="ignore", invalid="ignore"):
            t0 = (self.low - local_origin) / local
            t1 = (self.high - local_origin) / local
        # Rays parallel to a slab are inside it or miss the box
        parallel = np.abs(local) < 1e-12
        inside = (self.low <= local_origin) & (local_origin <= self.high)
        t0 = np.where(parallel, np.where(inside, -np.inf, np.inf), t0)
        t1 = np.where(parallel, np.where(inside, np.inf, -np.inf), t1)
        near = np.minimum(t0, t1).max(axis=1)
        far = np.maximum(t0, t1).min(axis=1)
        return np.where((near <= far) & (near > 0), near, np.inf)


class Wall:
    def __init__(self, start, end, height):
        self.start = np.asarray(start, dtype=float)
        self.end = np.asarray(end, dtype=float)
        self.height = height

    def hit(self, origin, directions):
        along = self.end - self.start
        planar = directions[:, :2]
        offset = self.start - origin[:2]
        denominator = planar[:, 0] * along[1] - planar[:, 1] * along[0]
        with np.errstate(divide="ignore", invalid="ignore"):
            t = (offset[0] * along[1] - offset[1] * along[0]) / denominator
            s = (offset[0] * planar[:, 1] - offset[1] * planar[:, 0]) / denominator
        z = origin[2] + t * directions[:, 2]
        good = (np.abs(denominator) > 1e-12) & (t > 0) & (s >= 0) & (s <= 1)
        good &= (z >= 0) & (z <= self.height)
        return np.where(good, t, np.inf)


def _polar(range_mm, code):
    angle = 2 * math.pi * code / lm.AZ_CODES
    return (range_mm * math.cos(angle), range_mm * math.sin(angle))


def _edges(rng, az_start, az_step, first, last, count):
    # Put every vertical edge within 0.4 to 0.6 of a column's sweep, so that both parts of a
    # straddling beam keep at least 40 % of its photons. Channels whose azimuth offsets are
    # multiples of the step see the same split.
    steps = np.sort(rng.choice(np.arange(first, last), size=count, replace=False))
    return [az_start + az_step * (int(k) + rng.uniform(0.4, 0.6)) for k in steps]


def build_scene(kind, rng, az_start, az_step, sweeps):
    surfaces = [Ground()]
    if kind == "ground":
        return surfaces
    if kind == "boxes":
        # Face each box to the sensor and keep its top above the sensor, so that no beam
        # grazes a face and smears its return over several bins
        edges = _edges(rng, az_start, az_step, 0, sweeps, 2 * max(1, sweeps // 4))
        for left, right in zip(edges[0::2], edges[1::2]):
            front = rng.uniform(6000, 40000)
            depth = rng.uniform(800, 3000)
            half = front * math.tan(math.pi * (right - left) / lm.AZ_CODES)
            centre = (left + right) / 2
            surfaces.append(Box(_polar(front + depth / 2, centre), (depth, 2 * half),
                                rng.uniform(2000, 3500), 2 * math.pi * centre / lm.AZ_CODES))
        return surfaces
    if kind == "walls":
        # Stand short near walls in front of a far wall that covers the whole scan
        far = rng.uniform(30000, 45000)
        reach = 0.1 * lm.AZ_CODES
        surfaces.append(Wall(_polar(far, az_start - reach),
                             _polar(far, az_start + az_step * sweeps + reach), 6000.0))
        edges = _edges(rng, az_start, az_step, 0, sweeps, 2 * max(1, sweeps // 4))
        for left, right in zip(edges[0::2], edges[1::2]):
            near = rng.uniform(8000, far - 6000)
            surfaces.append(Wall(_polar(near, left), _polar(near, right), rng.uniform(2500, 6000)))
        return surfaces
    raise ValueError(f"unknown scene kind {kind}")


def first_hit(surfaces, origin, directions):
    distances = np.stack([surface.hit(origin, directions) for surface in surfaces])
    which = distances.argmin(axis=0)
    nearest = distances[which, np.arange(len(directions))]
    return nearest, np.where(np.isfinite(nearest), which, -1)


# Rendering

def default_photons(sigma):
    # Scale the signal with the pulse width squared, because the range error falls as sigma
    # over the root of the photon count. 850 sigma^2 photons, or 340 sigma^2 in the weaker part
    # of a split beam, hold it near 0.05 bin. Keep the mean peak bin under 900 counts to
    # avoid saturation.
    low = max(600.0, 850.0 * sigma * sigma)
    peak_share = float(pulse_shape(sigma)[lm.TAP_HALF])
    return (low, max(low, min(2 * low, 900.0 / peak_share)))


def _pack_column_events(shots, shot, channel, code):
    # Order each lane's events of a shot in time, one event a slot, and count beats per shot
    lane = channel // lm.LANE_CHANNELS
    order = np.lexsort((code, lane, shot))
    shot, lane, channel, code = shot[order], lane[order], channel[order], code[order]
    group = shot * lm.LANES + lane
    sizes = np.bincount(group, minlength=shots * lm.LANES)
    starts = np.concatenate([[0], np.cumsum(sizes)[:-1]])
    row = np.arange(len(group)) - starts[group]
    depth = sizes.reshape(shots, lm.LANES).max(axis=1)
    first = np.concatenate([[0], np.cumsum(depth)[:-1]])
    slots = np.zeros((int(depth.sum()), lm.LANES), dtype=np.int64)
    slot = (1 << 16) | ((channel % lm.LANE_CHANNELS) << 14) | code
    slots[first[shot] + row, lane] = slot
    low = (slots[:, 0] | (slots[:, 1] << 17) | (slots[:, 2] << 34)).tolist()
    high = slots[:, 3].tolist()
    data = [lo | (hi << 51) for lo, hi in zip(low, high)]
    return [data[first[s]:first[s] + depth[s]] for s in range(shots)]


def render(kind, rng, cfg, columns, sigma=1.0, shots=100, ambient=0.5, photons=None,
           az_start=0, az_step=2, column_cycles=None, dense=False, opener=True):
    if not 0.5 <= sigma <= 2.0:
        raise ValueError("pulse sigma must lie in 0.5 .. 2 bins")
    if photons is None:
        photons = default_photons(sigma)
    scale = 1 << cfg.bin_shift
    sigma_tdc = sigma * scale
    gate_end = cfg.gate_start + lm.BINS * scale
    ambient_low = max(0, cfg.gate_start - 64)
    ambient_high = min(lm.TDC_MAX + 1, gate_end + 64)
    ambient_mean = ambient * (ambient_high - ambient_low) / scale
    origin = np.array([0.0, 0.0, HEIGHT_MM])
    sweeps = columns + -(-max(cfg.az_offset) // az_step)
    surfaces = build_scene(kind, rng, az_start, az_step, sweeps)
    strength = {}
    sweep = az_step * (np.arange(shots) + 0.5) / shots

    beats = []
    truth = []
    last_cycle = -1
    if opener:
        beats.append((0, lm.COLUMN, az_start & (lm.AZ_CODES - 1)))
        last_cycle = 0
    for column in range(columns):
        azimuth = (az_start + column * az_step) % lm.AZ_CODES
        column_truth = []
        event_shot, event_channel, event_code = [], [], []

        for channel in range(lm.CHANNELS):
            el = elevation(cfg, channel)
            returns = []

            # Trace each shot's ray, sweeping the azimuth step across the column
            az = 2 * math.pi * (azimuth + cfg.az_offset[channel] + sweep) / lm.AZ_CODES
            directions = np.stack([math.cos(el) * np.cos(az), math.cos(el) * np.sin(az),
                                   np.full(shots, math.sin(el))], axis=1)
            distance, which = first_hit(surfaces, origin, directions)

            # Draw signal photons of each surface in the beam
            for surface in sorted(set(which.tolist()) - {-1}):
                hit_shots = np.flatnonzero(which == surface)
                hit_range = distance[hit_shots]
                bins = bin_of_range(cfg, channel, hit_range)
                if not EDGE_BINS <= bins.mean() <= lm.BINS - 1 - EDGE_BINS:
                    continue
                key = (surface, channel)
                if key not in strength:
                    strength[key] = rng.uniform(*photons)
                counts = rng.poisson(strength[key] / shots, len(hit_shots))
                total = int(counts.sum())
                if total == 0:
                    continue
                centre = float((counts * bins).sum() / total)
                spread = math.sqrt(float((counts * (bins - centre) ** 2).sum() / total))
                returns.append(TrueReturn(float((counts * hit_range).sum() / total), centre, total,
                                          spread))
                owner = np.repeat(hit_shots, counts)
                times = np.repeat(tdc_of_range(cfg, channel, hit_range), counts)
                codes = np.floor(times + rng.normal(0, sigma_tdc, total)).astype(np.int64)
                keep = (codes >= 0) & (codes <= lm.TDC_MAX)
                event_shot.append(owner[keep])
                event_code.append(codes[keep])
                event_channel.append(np.full(int(keep.sum()), channel))

            # Spread ambient photons over the shots, a little past both gate edges
            count = rng.poisson(ambient_mean)
            event_code.append(rng.integers(ambient_low, ambient_high, count))
            event_shot.append(rng.integers(0, shots, count))
            event_channel.append(np.full(count, channel))
            column_truth.append(sorted(returns, key=lambda r: r.bin))

        shot_beats = _pack_column_events(
            shots, np.concatenate(event_shot).astype(np.int64),
            np.concatenate(event_channel).astype(np.int64),
            np.concatenate(event_code).astype(np.int64))
        needed = sum(1 + len(b) for b in shot_beats) + 1
        if dense:
            length = needed
        elif column_cycles is None:
            length = max(4160, -(-(needed + needed // 16) // 64) * 64)
        else:
            length = column_cycles

        # Place each shot at its share of the column, its event beats straight after it
        start = last_cycle + 1
        cycle = start
        for shot in range(shots):
            slot = start + (0 if dense else (shot * (length - 1)) // shots)
            cycle = max(cycle, slot)
            for kind_code, data in [(lm.SHOT, 0)] + [(lm.EVENTS, d) for d in shot_beats[shot]]:
                beats.append((cycle - last_cycle - 1, kind_code, data))
                last_cycle = cycle
                cycle += 1
        if column_cycles is not None and cycle > start + length - 1:
            raise ValueError(f"column {column} needs {cycle - start + 1} cycles, more than its "
                             f"budget of {length}")
        end = max(cycle, start + length - 1)
        beats.append((end - last_cycle - 1, lm.COLUMN, azimuth))
        last_cycle = end
        truth.append(column_truth)
    return beats, truth


def column_lengths(beats_with_gaps):
    lengths = []
    cycle = -1
    last_column = None
    for gap, kind, _ in beats_with_gaps:
        cycle += gap + 1
        if kind == lm.COLUMN:
            if last_column is not None:
                lengths.append(cycle - last_column)
            last_column = cycle
    return lengths


def strip_gaps(beats_with_gaps):
    return [(kind, data) for _, kind, data in beats_with_gaps]
