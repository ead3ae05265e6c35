# Tychy-LHR detection scoring and independent peak check

import math
from fractions import Fraction

import numpy as np
from scipy.signal import correlate, find_peaks

from . import lhr_model as lm

DETECTION_TARGET = 0.99
PRECISION_TARGET = 0.99
FALSE_TARGET = 0.01
PRECISION_BINS = 0.25
MIN_PHOTONS = 200
MAX_SPREAD = 0.125


def resolve_window(sigma):
    return max(8.0, 6.0 * sigma)


def point_bin(fields):
    return fields["bin"] + (fields["subbin"] - 32) / 64.0


def _detections(records):
    by_channel = {}
    for rec in records:
        if lm.record_type(rec) != lm.REC_POINT:
            continue
        fields = lm.decode_point(rec)
        by_channel.setdefault(fields["channel"], []).append(point_bin(fields))
    return by_channel


def _match(found, expected, window):
    pairs = sorted((abs(f - e.bin), i, j) for i, f in enumerate(found)
                   for j, e in enumerate(expected) if abs(f - e.bin) <= window)
    used_found, used_expected, matches = set(), set(), {}
    for error, i, j in pairs:
        if i in used_found or j in used_expected:
            continue
        used_found.add(i)
        used_expected.add(j)
        matches[j] = found[i] - expected[j].bin
    return matches, len(found) - len(used_found)


def target_returns(returns, sigma, min_photons=MIN_PHOTONS):
    window = resolve_window(sigma)
    chosen = []
    for index, candidate in enumerate(returns):
        if candidate.photons < min_photons or candidate.spread > MAX_SPREAD:
            continue
        crowded = any(abs(other.bin - candidate.bin) < window
                      for k, other in enumerate(returns) if k != index)
        if not crowded:
            chosen.append(index)
    return chosen


def score(cfg, records_by_column, truth, sigma=1.0, min_photons=MIN_PHOTONS, match_bins=3.0):
    if isinstance(records_by_column, dict):
        columns = records_by_column
    else:
        columns = dict(enumerate(records_by_column))
    targets = detected = within = 0
    channels = false_channels = unmatched = excluded = 0
    errors = []
    missing_columns = []
    for number, column_truth in enumerate(truth):
        if number not in columns:
            missing_columns.append(number)
            continue
        found = _detections(columns[number])
        for channel in range(lm.CHANNELS):
            if not (cfg.chan_enable >> channel) & 1:
                continue
            expected = column_truth[channel]
            seen = found.get(channel, [])
            matches, extra = _match(seen, expected, match_bins)
            channels += 1
            if extra:
                false_channels += 1
                unmatched += extra
            chosen = target_returns(expected, sigma, min_photons)
            excluded += len(expected) - len(chosen)
            for index in chosen:
                targets += 1
                if index in matches:
                    detected += 1
                    error = matches[index]
                    errors.append(error)
                    if abs(error) <= PRECISION_BINS:
                        within += 1
    errors = np.array(errors)
    result = {
        "targets": targets,
        "detected": detected,
        "detection_rate": detected / targets if targets else math.nan,
        "within": within,
        "within_share": within / detected if detected else math.nan,
        "channels": channels,
        "false_channels": false_channels,
        "false_share": false_channels / channels if channels else math.nan,
        "unmatched_returns": unmatched,
        "excluded_returns": excluded,
        "missing_columns": missing_columns,
        "error_mean": float(errors.mean()) if len(errors) else math.nan,
        "error_std": float(errors.std()) if len(errors) else math.nan,
        "error_max": float(np.abs(errors).max()) if len(errors) else math.nan,
    }
    result["meets"] = (not missing_columns and targets > 0
                       and result["detection_rate"] >= DETECTION_TARGET
                       and result["within_share"] >= PRECISION_TARGET
                       and result["false_share"] <= FALSE_TARGET)
    return result


def format_score(result):
    return (f"targets {result['targets']} detected {result['detection_rate']:.4f} "
            f"within 1/4 bin {result['within_share']:.4f} "
            f"false channels {result['false_share']:.4f} "
            f"({result['false_channels']}/{result['channels']}) "
            f"error mean {result['error_mean']:+.4f} std {result['error_std']:.4f} "
            f"max {result['error_max']:.3f} bins")


# Independent check of one column's peaks

def _shoulders(filtered, thr):
    # Plateaus that rise again, or run to the last value, are peaks by the first-bin rule but
    # find_peaks skips them, so they are found here from runs of equal values
    found = []
    start = 0
    size = len(filtered)
    while start < size:
        end = start
        while end + 1 < size and filtered[end + 1] == filtered[start]:
            end += 1
        if (end > start and start > 0 and filtered[start - 1] < filtered[start]
                and filtered[start] > thr and (end == size - 1 or filtered[end + 1] > filtered[end])):
            found.append(start)
        start = end + 1
    return found


def find_peaks_check(cfg, result):
    mismatches = []
    weight = np.array(cfg.weight, dtype=np.int64)
    returns_by_channel = {}
    for ret in result.returns:
        returns_by_channel.setdefault(ret.channel, []).append(ret)

    for channel in range(lm.CHANNELS):
        hist = np.asarray(result.hist[channel], dtype=np.int64)
        padded = np.concatenate([np.zeros(lm.TAP_HALF + 1, np.int64), hist,
                                 np.zeros(lm.TAP_HALF + 1, np.int64)])
        filtered = correlate(padded, weight, mode="valid", method="direct")
        if not np.array_equal(filtered, result.filtered[channel]):
            first = int(np.flatnonzero(filtered != result.filtered[channel])[0])
            mismatches.append({"channel": channel, "kind": "filter", "bin": first - 1})
            continue

        # Threshold from the floating-point root, floored and corrected at exact squares
        total = int(result.totals[channel])
        level = (total // 16) * sum(cfg.weight) // 64
        root = int(np.floor(np.sqrt(float(level))))
        while root * root > level:
            root -= 1
        while (root + 1) * (root + 1) <= level:
            root += 1
        thr = level + (cfg.thr_k * root) // 16 + cfg.thr_floor
        if thr != result.thresholds[channel]:
            mismatches.append({"channel": channel, "kind": "threshold", "bin": None,
                               "expected": thr, "model": result.thresholds[channel]})
            continue

        # Peaks from find_peaks at each plateau's left edge, then the strongest
        indices, properties = find_peaks(filtered, height=thr + 1, plateau_size=1)
        candidates = set(int(k) for k in properties["left_edges"])
        candidates |= set(_shoulders(filtered, thr))
        candidates = [k for k in candidates if 1 <= k <= lm.BINS]
        ranked = sorted(candidates, key=lambda k: (-int(filtered[k]), k))[:cfg.num_returns]
        expected = sorted((k - 1, rank) for rank, k in enumerate(ranked))
        model = sorted((r.bin, r.rank) for r in returns_by_channel.get(channel, []))
        if expected != model:
            mismatches.append({"channel": channel, "kind": "peaks", "bin": None,
                               "expected": expected, "model": model})
            continue

        # Parabola vertex, rounded half up to 1/64 bin
        for ret in returns_by_channel.get(channel, []):
            k = ret.bin + 1
            left, peak, right = (int(filtered[k - 1]), int(filtered[k]), int(filtered[k + 1]))
            offset = Fraction(right - left, 2 * (2 * peak - left - right))
            u = math.floor(64 * offset + 32 + Fraction(1, 2))
            if u != ret.subbin or not 0 <= u <= 64:
                mismatches.append({"channel": channel, "kind": "subbin", "bin": ret.bin,
                                   "expected": u, "model": ret.subbin})
    return mismatches
