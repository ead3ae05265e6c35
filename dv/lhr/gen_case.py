#!/usr/bin/env python3
"""Tychy-LHR case generation"""

import argparse
import json
import math
import re
import sys
from pathlib import Path

import numpy as np

from dv.lhr.model import lhr_model as lm
from dv.lhr.model import scenes

REG = {
    "ID": 0x000, "CTRL": 0x004, "STATUS": 0x008, "IRQ_STATUS": 0x00C, "IRQ_ENABLE": 0x010,
    "ERR_INDEX": 0x014, "CHAN_ENABLE": 0x020, "GATE_START": 0x024, "BIN_SHIFT": 0x028,
    "NUM_RETURNS": 0x02C, "WEIGHT_LO": 0x030, "WEIGHT_HI": 0x034, "THR_K": 0x038,
    "THR_FLOOR": 0x03C, "RANGE_SCALE": 0x040, "OUT_SHIFT": 0x044, "RING_BASE_LO": 0x050,
    "RING_BASE_HI": 0x054, "RING_SIZE": 0x058, "RING_WR": 0x05C, "RING_RD": 0x060,
    "EVT_TAKEN": 0x080, "EVT_GATED": 0x084, "EVT_LOST": 0x088, "SHOTS": 0x08C, "COLUMNS": 0x090,
    "DROPPED": 0x094, "POINTS": 0x098, "SAT_CHANNELS": 0x09C, "RING_WAIT": 0x0A0,
}
BLOCK_ID = 0x4C480100
PROCESS_CYCLES = 4160
CLEAR_LIMIT = 1100
OKAY = 0
SLVERR = 2


# Configuration

def directed_config(rng, **overrides):
    """A plausible 16-channel set-up for directed cases."""
    elevations = [math.radians(-15.0 + 2.0 * c) for c in range(lm.CHANNELS)]
    cfg = lm.Config(
        chan_enable=0xFFFF,
        gate_start=int(rng.integers(0, 400)),
        bin_shift=0,
        num_returns=4,
        weight=[1, 3, 6, 8, 6, 3, 1],
        thr_k=48,
        thr_floor=40,
        range_scale=int(round(18.737 / 2 * 65536)),
        out_shift=0,
        ring_base=(0x50_0000_0000 + int(rng.integers(0, 1 << 16)) * 4096),
        ring_size=10,
        range_offset=[int(v) for v in rng.integers(-200, 200, lm.CHANNELS)],
        az_offset=[int(v) for v in rng.integers(0, lm.AZ_CODES, lm.CHANNELS)],
        cos_el=[min(32767, round(32768 * math.cos(e))) for e in elevations],
        sin_el=[min(32767, max(-32768, round(32768 * math.sin(e)))) for e in elevations],
    )
    for name, value in overrides.items():
        if not hasattr(cfg, name):
            raise ValueError(f"no configuration field '{name}'")
        setattr(cfg, name, value)
    cfg.validate()
    return cfg


def random_floor(rng):
    """A threshold floor, one time in four anywhere in its range."""
    if rng.integers(0, 4) == 0:
        return int(rng.integers(0, 1 << 16))
    return int(rng.integers(0, 200))


def random_config(rng):
    """Every configuration field drawn at random over its legal range."""
    weight = [int(w) for w in rng.integers(0, 256, lm.TAPS)]
    if rng.integers(0, 2):
        weight = [int(w) for w in rng.integers(0, 16, lm.TAPS)]
    return directed_config(
        rng,
        chan_enable=int(rng.integers(0, 1 << 16)) | int(rng.integers(0, 1 << 16)),
        gate_start=int(rng.integers(0, 3000)),
        bin_shift=int(rng.integers(0, 4)),
        num_returns=int(rng.integers(1, 5)),
        weight=weight,
        thr_k=int(rng.integers(0, 256)),
        thr_floor=random_floor(rng),
        range_scale=int(rng.integers(0, 1 << 24)),
        out_shift=int(rng.integers(0, 8)),
        ring_size=int(rng.integers(8, 13)),
        range_offset=[int(v) for v in rng.integers(-32768, 32768, lm.CHANNELS)],
        cos_el=[int(v) for v in rng.integers(-32768, 32768, lm.CHANNELS)],
        sin_el=[int(v) for v in rng.integers(-32768, 32768, lm.CHANNELS)],
    )


def config_to_json(cfg):
    return {name: getattr(cfg, name) for name in cfg.__dataclass_fields__}


def config_from_json(data):
    return lm.Config(**data)


# Beats

def code_of_bin(rng, cfg, bins):
    bins = np.asarray(bins, dtype=np.int64)
    jitter = rng.integers(0, 1 << cfg.bin_shift, len(bins)) if cfg.bin_shift else 0
    return cfg.gate_start + (bins << cfg.bin_shift) + jitter


def counts_to_events(rng, cfg, counts):
    """Events of a column from wanted counts per channel: {channel: array of 1024}."""
    lanes = [[] for _ in range(lm.LANES)]
    for channel, hist in counts.items():
        bins = np.repeat(np.arange(lm.BINS), np.asarray(hist, dtype=np.int64))
        codes = code_of_bin(rng, cfg, bins)
        lane = channel // lm.LANE_CHANNELS
        lanes[lane].extend((channel % lm.LANE_CHANNELS, int(c)) for c in codes)
    for lane in lanes:
        order = rng.permutation(len(lane))
        lane[:] = [lane[i] for i in order]
    return lanes


def pulse(rng, centre, photons, sigma):
    """Counts of a Gaussian pulse of a given number of photons, as an array of 1024."""
    draws = rng.normal(centre + 0.5, sigma, int(photons))
    bins = np.floor(draws).astype(np.int64)
    bins = bins[(bins >= 0) & (bins < lm.BINS)]
    return np.bincount(bins, minlength=lm.BINS)


def ambient(rng, mean):
    return rng.poisson(mean, lm.BINS)


def events_beats(lanes, rng, spread=0):
    """Beats of four slots, slot l carrying lane l's next event."""
    depth = max((len(lane) for lane in lanes), default=0)
    beats = []
    for i in range(depth):
        slots = []
        for lane in lanes:
            if i < len(lane):
                slots.append((1, lane[i][0], lane[i][1]))
            else:
                slots.append((0, int(rng.integers(0, 4)), int(rng.integers(0, 1 << 14))))
        gap = int(rng.integers(0, spread + 1)) if spread else 0
        beats.append([gap, lm.EVENTS, lm.pack_events(slots)])
    return beats


def column_beats(rng, lanes, azimuth, shots=0, spread=0, reserved=0, period=None, exact=False,
                 tail=None):
    """One column's beats ending with its COLUMN beat; period pads the COLUMN beat's gap."""
    beats = events_beats(lanes, rng, spread)
    for _ in range(shots):
        position = int(rng.integers(0, len(beats) + 1))
        beats.insert(position, [0, lm.SHOT, int(rng.integers(0, 1 << 62))])
    for _ in range(reserved):
        position = int(rng.integers(0, len(beats) + 1))
        beats.insert(position, [0, lm.RESERVED, int(rng.integers(0, 1 << 62))])
    if tail:
        beats += tail
    # Bits above the azimuth are ignored, so fill them
    column_data = (int(rng.integers(0, 1 << 50)) << 12) | (azimuth & 0xFFF)
    beats.append([0, lm.COLUMN, column_data])
    length = sum(gap + 1 for gap, _, _ in beats)
    if period is not None:
        if exact and length > period:
            raise ValueError(f"column needs {length} cycles, more than {period}")
        beats[-1][0] += max(0, period - length)
    return beats


def opener(rng, lost_events=0, lead=0):
    """Beats before the first COLUMN beat (their events are lost), then that beat."""
    beats = []
    for _ in range(lost_events):
        slots = [(1, int(rng.integers(0, 4)), int(rng.integers(0, 1 << 14))) for _ in range(4)]
        beats.append([int(rng.integers(0, 3)), lm.EVENTS, lm.pack_events(slots)])
    # Beats spread over the lead cycles, with SHOT beats among them. COLUMN beats stay out,
    # because the clear pass has no shortest length and one after it would open a column.
    for cycle in range(0, lead, 8):
        kind = [lm.EVENTS, lm.EVENTS, lm.SHOT][int(rng.integers(0, 3))]
        slots = [(1, int(rng.integers(0, 4)), int(rng.integers(0, 1 << 14))) for _ in range(4)]
        beats.append([7, kind, lm.pack_events(slots) if kind == lm.EVENTS else 0])
    beats.append([int(rng.integers(1, 8)), lm.COLUMN, int(rng.integers(0, 4096))])
    return beats


# Directed column contents: each returns {channel: counts}

def content_scene_like(rng, cfg, peaks=2, photons=(300, 600), sigma=1.0, amb=0.5):
    counts = {}
    for channel in range(lm.CHANNELS):
        hist = ambient(rng, amb)
        for _ in range(peaks):
            centre = float(rng.uniform(20, lm.BINS - 20))
            hist = hist + pulse(rng, centre, rng.integers(*photons), sigma)
        counts[channel] = hist
    return counts


def content_edges(rng, cfg):
    counts = {}
    for channel in range(lm.CHANNELS):
        hist = ambient(rng, 0.2)
        spots = [0, 1, 1022, 1023]
        centre = spots[channel % 4]
        hist[centre] += 300 + channel * 7
        if centre in (0, 1023):
            # A shoulder on the inside makes the edge bin a strict maximum
            hist[1 if centre == 0 else 1022] += 60
        else:
            hist[centre - 1 if centre == 1 else centre + 1] += 80
        counts[channel] = hist
    return counts


def content_many_peaks(rng, cfg, peaks=9):
    counts = {}
    for channel in range(lm.CHANNELS):
        hist = ambient(rng, 0.3)
        centres = rng.choice(np.arange(30, lm.BINS - 30, 40), peaks, replace=False)
        for k, centre in enumerate(sorted(centres)):
            hist[centre] += 100 + 25 * int(rng.integers(0, 12))
            hist[centre + 1] += 30
        counts[channel] = hist
    return counts


def content_equal_peaks(rng, cfg):
    counts = {}
    for channel in range(lm.CHANNELS):
        hist = np.zeros(lm.BINS, dtype=np.int64)
        centres = sorted(rng.choice(np.arange(40, lm.BINS - 40, 60), 6, replace=False))
        for centre in centres:
            hist[centre - 1:centre + 2] += [40, 200, 40]
        counts[channel] = hist
    return counts


def content_no_peak(rng, cfg):
    counts = {}
    for channel in range(lm.CHANNELS):
        if channel % 3 == 0:
            counts[channel] = np.zeros(lm.BINS, dtype=np.int64)
        elif channel % 3 == 1:
            counts[channel] = ambient(rng, 1.5)
        else:
            hist = ambient(rng, 0.5)
            hist = hist + pulse(rng, float(rng.uniform(50, 970)), 400, 1.0)
            counts[channel] = hist
    return counts


def content_saturated(rng, cfg):
    counts = {}
    for channel in range(lm.CHANNELS):
        hist = ambient(rng, 0.5)
        if channel % 2 == 0:
            centre = int(rng.integers(50, 970))
            hist[centre - 2:centre + 3] += [300, 900, 1500, 1100, 200]
        else:
            hist = hist + pulse(rng, float(rng.uniform(50, 970)), 600, 1.5)
        counts[channel] = hist
    return counts


def content_random(rng, cfg):
    """Each channel with its own ambient, a few pulses of random width and height, and
    sometimes a spike past the count limit."""
    counts = {}
    for channel in range(lm.CHANNELS):
        hist = ambient(rng, float(rng.uniform(0, 2.5)))
        for _ in range(int(rng.integers(0, 7))):
            hist = hist + pulse(rng, float(rng.uniform(-3, lm.BINS + 3)),
                                int(rng.integers(20, 900)), float(rng.uniform(0.3, 3)))
        if rng.integers(0, 6) == 0:
            hist[int(rng.integers(0, lm.BINS))] += int(rng.integers(900, 1500))
        counts[channel] = hist
    return counts


CONTENTS = {
    "random": content_random,
    "scene_like": content_scene_like,
    "edges": content_edges,
    "many_peaks": content_many_peaks,
    "equal_peaks": content_equal_peaks,
    "no_peak": content_no_peak,
    "saturated": content_saturated,
}


def directed_beats(rng, cfg, spec):
    """A run of directed columns from a content generator."""
    columns = spec.get("columns", 3)
    period = spec.get("period")
    beats = opener(rng, spec.get("lost_events", 2), spec.get("lead", 0))
    azimuth = int(rng.integers(0, 4096))
    generate = CONTENTS[spec["content"]]
    options = spec.get("options", {})
    for _ in range(columns):
        lanes = counts_to_events(rng, cfg, generate(rng, cfg, **options))
        add_noise(rng, cfg, lanes, spec.get("gated", 0))
        beats += column_beats(rng, lanes, azimuth, shots=spec.get("shots", 8),
                              spread=spec.get("spread", 0), reserved=spec.get("reserved", 2),
                              period=period)
        azimuth = (azimuth + spec.get("az_step", 3)) % 4096
    return beats


def add_noise(rng, cfg, lanes, count):
    """Events outside the gate, on either side; they are counted as gated."""
    span = lm.BINS << cfg.bin_shift
    for _ in range(count):
        lane = int(rng.integers(0, lm.LANES))
        if cfg.gate_start > 0 and rng.integers(0, 2):
            code = int(rng.integers(0, cfg.gate_start))
        elif cfg.gate_start + span <= lm.TDC_MAX:
            code = int(rng.integers(cfg.gate_start + span, lm.TDC_MAX + 1))
        else:
            continue
        position = int(rng.integers(0, len(lanes[lane]) + 1))
        lanes[lane].insert(position, (int(rng.integers(0, 4)), code))


def one_bin_beats(rng, cfg, spec):
    """Every slot of every beat on one bin of one channel a lane, for whole columns."""
    beats = opener(rng, 0)
    azimuth = int(rng.integers(0, 4096))
    for column in range(spec.get("columns", 2)):
        events = spec["events"][column % len(spec["events"])]
        lanes = []
        for lane in range(lm.LANES):
            channel_in_lane = int(rng.integers(0, 4)) if spec.get("random_channel") else 0
            peak = int(rng.integers(8, lm.BINS - 8))
            code = int(code_of_bin(rng, cfg, [peak])[0])
            lanes.append([(channel_in_lane, code)] * events)
        period = spec.get("period")
        beats += column_beats(rng, lanes, azimuth, shots=spec.get("shots", 4), period=period,
                              exact=spec.get("exact", False), reserved=0)
        azimuth = (azimuth + 5) % 4096
    return beats


def last_event_beats(rng, cfg, spec):
    """Events on the first and last words of each lane right before and after COLUMN beats."""
    beats = opener(rng, 0)
    azimuth = int(rng.integers(0, 4096))
    for column in range(spec.get("columns", 4)):
        counts = {}
        for channel in range(lm.CHANNELS):
            hist = ambient(rng, 0.3)
            hist[0:4] += [120, 160, 90, 40]
            hist[1020:1024] += [30, 80, 150, 110]
            counts[channel] = hist
        lanes = counts_to_events(rng, cfg, counts)
        # Last beats of the column: one event on word 0 of every lane, bins 0 to 3 in turn
        tail = []
        for k in range(spec.get("tail_beats", 6)):
            slots = [(1, 0, int(code_of_bin(rng, cfg, [k % 4])[0])) for _ in range(lm.LANES)]
            tail.append([0, lm.EVENTS, lm.pack_events(slots)])
        beats += column_beats(rng, lanes, azimuth, shots=2, reserved=0, tail=tail,
                              period=spec.get("period"))
        azimuth = (azimuth + 7) % 4096
        # First beats of the next column straight after the COLUMN beat
        for k in range(spec.get("head_beats", 3)):
            slots = [(1, 0, int(code_of_bin(rng, cfg, [k % 4])[0])) for _ in range(lm.LANES)]
            beats.append([0, lm.EVENTS, lm.pack_events(slots)])
    return beats


def scene_beats(rng, cfg, spec):
    options = dict(spec.get("options", {}))
    beats, truth = scenes.render(spec["scene"], rng, cfg, spec.get("columns", 10), **options)
    return [list(b) for b in beats], truth


def short_columns_beats(rng, cfg, spec):
    """Columns shorter than the process pass; periods drawn from a list."""
    beats = opener(rng, 0)
    azimuth = int(rng.integers(0, 4096))
    periods = spec["periods"]
    for column in range(spec.get("columns", 8)):
        counts = content_scene_like(rng, cfg, peaks=1, photons=(200, 300), amb=0.05)
        lanes = counts_to_events(rng, cfg, counts)
        beats += column_beats(rng, lanes, azimuth, shots=3, reserved=0,
                              period=periods[column % len(periods)])
        azimuth = (azimuth + 2) % 4096
    return beats


def train_beats(rng, cfg, spec):
    """Segments of columns: [count, peaks a channel (0 for an empty column), period]."""
    beats = opener(rng, 0)
    azimuth = int(rng.integers(0, 4096))
    for count, peaks, period in spec["segments"]:
        for _ in range(count):
            if peaks:
                counts = content_scene_like(rng, cfg, peaks=peaks, photons=(300, 500), amb=0.2)
                lanes = counts_to_events(rng, cfg, counts)
            else:
                lanes = [[] for _ in range(lm.LANES)]
            beats += column_beats(rng, lanes, azimuth, shots=spec.get("shots", 0), reserved=0,
                                  period=period)
            azimuth = (azimuth + 1) % 4096
    return beats


def shots_beats(rng, cfg, spec):
    """Columns with more SHOT beats than the column's 16-bit shot count holds."""
    beats = opener(rng, 0)
    for shots in spec["shots"]:
        counts = content_scene_like(rng, cfg, peaks=1, photons=(300, 400), amb=0.1)
        lanes = counts_to_events(rng, cfg, counts)
        beats += column_beats(rng, lanes, int(rng.integers(0, 4096)), shots=shots, reserved=0,
                              period=spec.get("period"))
    return beats


PATTERNS = {
    "train": train_beats,
    "shots": shots_beats,
    "directed": directed_beats,
    "one_bin": one_bin_beats,
    "last_event": last_event_beats,
    "short_columns": short_columns_beats,
}


def model_column(cfg, column):
    """The model's records of one column. A column without events has no return, so its
    record is packed directly; the first such column is checked against the full model."""
    global empty_checked
    if not column.events and empty_checked:
        record = lm.pack_column(column.number, column.azimuth, column.shots, 0, 0, 0)
        return {"number": column.number, "points": [], "column": f"{record:032x}",
                "taken": 0, "gated": 0, "saturated": 0}
    result = lm.process_column(cfg, column)
    entry = {"number": column.number, "points": [f"{p:032x}" for p in result.points],
             "column": f"{result.column_record:032x}", "taken": int(result.taken),
             "gated": int(result.gated), "saturated": int(result.saturated)}
    if not column.events:
        record = lm.pack_column(column.number, column.azimuth, column.shots, 0, 0, 0)
        if result.points or result.column_record != record:
            raise ValueError("an empty column gave returns in the model")
        empty_checked = True
    return entry


empty_checked = False


def make_beats(rng, cfg, spec):
    if spec["kind"] == "scene":
        return scene_beats(rng, cfg, spec)
    return PATTERNS[spec["kind"]](rng, cfg, spec), None


def trim_tail(beats):
    """Drop whatever follows the last COLUMN beat, so the open column at the end is empty."""
    last = max(i for i, b in enumerate(beats) if b[1] == lm.COLUMN)
    return beats[:last + 1]


# Host script

def fmt(value):
    return f"0x{value:x}"


def config_writes(cfg):
    return [f"write {fmt(addr)} {fmt(value)} {OKAY}" for addr, value in cfg.register_writes()]


def host_run(run_no, cfg, run):
    reader = run.get("reader", {})
    lines = [f"# run {run_no}", f"run_begin {run_no} {fmt(cfg.ring_base)} {cfg.ring_size}"]
    lines += run.get("before_config", [])
    if not run.get("keep_config"):
        lines += config_writes(cfg)
        lines.append(f"read {fmt(REG['RING_SIZE'])} {cfg.ring_size} 0x1f {OKAY}")
    lines += run.get("before", [])
    lines += [f"write {fmt(REG['IRQ_ENABLE'])} {run.get('irq_enable', 7)} {OKAY}",
              f"write {fmt(REG['IRQ_STATUS'])} 7 {OKAY}",
              f"write {fmt(REG['CTRL'])} 2 {OKAY}",
              f"poll {fmt(REG['STATUS'])} 0 1 20000"]
    if run.get("start_sync"):
        lines.append(f"sync {run['start_sync']}")
    lines.append(f"write {fmt(REG['CTRL'])} 1 {OKAY}")
    if run.get("clear_wait", True):
        lines += [f"read {fmt(REG['RING_WR'])} 0 0xffffffff {OKAY}",
                  f"read {fmt(REG['RING_RD'])} 0 0xffffffff {OKAY}",
                  f"poll {fmt(REG['STATUS'])} 0 2 {CLEAR_LIMIT}"]
    else:
        lines.append(f"sensor {run_no}")
    lines += run.get("after_start", [])
    lines.append(f"reader_start {reader.get('poll', 16)} {reader.get('batch', 1 << 20)}")
    if run.get("clear_wait", True):
        lines.append(f"sensor {run_no}")
    lines += run.get("during", [])
    limit = run.get("limit", 3_000_000)
    lines.append(f"sensor_wait {limit}")
    lines += run.get("after_sensor", [])
    if run.get("mode", "full") != "reset":
        lines.append(f"drain {limit}")
        if run.get("stop_sync"):
            lines.append(f"sync {run['stop_sync']}")
        lines += [f"write {fmt(REG['CTRL'])} 0 {OKAY}",
                  f"poll {fmt(REG['STATUS'])} 0 1 {limit}",
                  f"drain {limit}",
                  f"counters run{run_no}",
                  f"read_log IRQ_STATUS {fmt(REG['IRQ_STATUS'])}",
                  "wait 2",
                  "irq_log IRQ",
                  f"read_log STATUS {fmt(REG['STATUS'])}",
                  f"read_log RING_WR {fmt(REG['RING_WR'])}",
                  f"read_log ERR_INDEX {fmt(REG['ERR_INDEX'])}"]
    lines += run.get("after", [])
    return lines


def reset_checks():
    """Register values right after a reset; the first one is read in the first cycle after it."""
    lines = [f"read {fmt(REG['ID'])} {fmt(BLOCK_ID)} 0xffffffff {OKAY}",
             f"read {fmt(REG['CTRL'])} 0 0xffffffff {OKAY}",
             f"read {fmt(REG['IRQ_STATUS'])} 0 0xffffffff {OKAY}",
             f"read {fmt(REG['IRQ_ENABLE'])} 0 0xffffffff {OKAY}",
             f"read {fmt(REG['ERR_INDEX'])} 0 0xffffffff {OKAY}",
             f"read {fmt(REG['CHAN_ENABLE'])} 0xffff 0xffffffff {OKAY}",
             f"read {fmt(REG['NUM_RETURNS'])} 4 0xffffffff {OKAY}",
             f"read {fmt(REG['RING_SIZE'])} 8 0xffffffff {OKAY}",
             f"read {fmt(REG['RING_WR'])} 0 0xffffffff {OKAY}",
             f"read {fmt(REG['RING_RD'])} 0 0xffffffff {OKAY}",
             f"read {fmt(REG['GATE_START'])} 0 0xffffffff {OKAY}",
             f"read {fmt(REG['WEIGHT_LO'])} 0 0xffffffff {OKAY}"]
    lines += [f"read {fmt(0x080 + 4 * c)} 0 0xffffffff {OKAY}" for c in range(9)]
    lines.append(f"poll {fmt(REG['STATUS'])} 0 0x37 {CLEAR_LIMIT + 100}")
    return lines


def expand(lines, cfg):
    """Fill in script placeholders.

    {NAME} is a register offset, {cfg.field} a configuration value, {reg:0x24} the value the
    configuration writes to that offset, {events:BIN} a beat of four events on BIN of channel
    0 of every lane, and {column:AZ} a COLUMN beat's data. @reset_checks expands to the reads
    that follow a reset.
    """
    values = {f"cfg.{k}": v for k, v in config_to_json(cfg).items() if isinstance(v, int)}
    programmed = dict(cfg.register_writes())

    def replace(match):
        key = match.group(1)
        if key in REG:
            return fmt(REG[key])
        if key in values:
            return fmt(values[key])
        if key.startswith("reg:"):
            name = key[4:]
            return fmt(programmed[REG[name] if name in REG else int(name, 0)])
        if key.startswith("events:"):
            code = cfg.gate_start + (int(key[7:]) << cfg.bin_shift)
            return f"{lm.pack_events([(1, 0, code)] * lm.LANES):x}"
        if key.startswith("column:"):
            return f"{int(key[7:]) & 0xFFF:x}"
        raise ValueError(f"unknown placeholder {{{key}}}")

    out = []
    for line in lines:
        if line.strip() == "@reset_checks":
            out += reset_checks()
        else:
            out.append(re.sub(r"\{([^{}]+)\}", replace, line))
    return out


# Case

def build(case, seed, out_dir):
    rng = np.random.default_rng(seed)
    out_dir.mkdir(parents=True, exist_ok=True)
    host = [f"# {case.get('description', '')}".rstrip()]
    host += expand(case.get("prologue", []), directed_config(np.random.default_rng(0)))
    expected = {"seed": seed, "runs": []}
    for run_no, run in enumerate(case["runs"]):
        print(f"gen: run {run_no} {run['beats']['kind']}", flush=True)
        cfg_spec = dict(run.get("config", {}))
        if run["beats"]["kind"] == "scene" or "sensor" in run:
            cfg = scenes.sensor_config(**run.get("sensor", {}))
            cfg.ring_base = 0x40_0000_0000 + int(rng.integers(0, 1 << 16)) * 4096
            for name, value in cfg_spec.items():
                setattr(cfg, name, value)
            cfg.validate()
        elif run.get("random_config"):
            cfg = random_config(rng)
            for name, value in cfg_spec.items():
                setattr(cfg, name, value)
            cfg.validate()
        else:
            cfg = directed_config(rng, **cfg_spec)
        beats, truth = make_beats(rng, cfg, run["beats"])
        beats = trim_tail(beats)
        with open(out_dir / f"beats_{run_no}.txt", "w") as handle:
            for gap, kind, data in beats:
                handle.write(f"{gap} {kind} {data:017x}\n")

        # Model results of every column the run closes
        columns = lm.split_columns([(kind, data) for _, kind, data in beats])
        results = [model_column(cfg, column) for column in columns]
        print(f"gen: run {run_no}: {len(beats)} beats, {len(columns)} columns, "
              f"{sum(len(r['points']) for r in results)} points", flush=True)
        entry = {"config": config_to_json(cfg), "columns": results,
                 "mode": run.get("mode", "full"), "checks": run.get("checks", {}),
                 "extra_counts": run.get("extra_counts", {}),
                 "expect_counts": run.get("expect_counts", {}),
                 "irq_enable": run.get("irq_enable", 7)}
        if truth is not None:
            entry["truth"] = [[[[r.range_mm, r.bin, r.photons, r.spread] for r in channel]
                               for channel in column] for column in truth]
            entry["sigma"] = run["beats"].get("options", {}).get("sigma", 1.0)
        expected["runs"].append(entry)
        host += expand(host_run(run_no, cfg, run), cfg)
    host += expand(case.get("epilogue", []), directed_config(np.random.default_rng(0)))
    host.append("end")
    (out_dir / "host.txt").write_text("\n".join(host) + "\n")
    (out_dir / "expected.json").write_text(json.dumps(expected))
    print(f"gen: wrote {out_dir}", flush=True)


def main():
    parser = argparse.ArgumentParser(description="Generate one Tychy-LHR top-level case.")
    parser.add_argument("case", help="case JSON")
    parser.add_argument("--seed", type=int, required=True)
    parser.add_argument("--out", required=True, help="test build folder")
    args = parser.parse_args()
    case = json.loads(Path(args.case).read_text())
    build(case, args.seed, Path(args.out))
    return 0


if __name__ == "__main__":
    sys.exit(main())
