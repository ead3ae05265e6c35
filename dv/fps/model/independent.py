# Tychy-FPS independent checks

from dataclasses import dataclass

import numpy as np

FLOAT32_SPAN = 2048


# Voxel grouping by unique keys

@dataclass
class Grouping:
    voxels: np.ndarray
    counts: np.ndarray
    first: np.ndarray
    inverse: np.ndarray
    first_points: np.ndarray
    means: np.ndarray


def group(points, edge):
    """Voxels in first-appearance order, with counts, first indices and rounded means.

    inverse gives each point's voxel number. Means are rounded to nearest with
    halves up, in float64, which is exact for int16 points and up to 2^20
    points a voxel.
    """
    points = np.asarray(points).astype(np.int64).reshape(-1, 3)
    cells = np.floor_divide(points, 2 ** int(edge))
    unique, index, inverse, counts = np.unique(cells, axis=0, return_index=True,
                                               return_inverse=True, return_counts=True)
    inverse = inverse.reshape(-1)

    # Renumber from sorted-key order to first-appearance order
    order = np.argsort(index, kind="stable")
    renumber = np.empty_like(order)
    renumber[order] = np.arange(len(order))
    inverse = renumber[inverse]
    counts = counts[order]
    first = index[order]

    totals = np.stack([np.bincount(inverse, weights=points[:, axis].astype(np.float64),
                                   minlength=len(order)) for axis in range(3)], axis=1)
    means = np.floor(totals / counts[:, None] + 0.5).astype(np.int64)
    return Grouping(unique[order], counts, first, inverse, points[first], means)


# Float64 farthest-point sampling

@dataclass
class Fps:
    indices: np.ndarray
    distances: np.ndarray
    largest: np.ndarray
    runner_up: np.ndarray


def fps_float64(points, start, count, top_two=True):
    """Farthest-point sampling in float64, lowest index on a tie.

    With top_two it also gives each iteration's largest and second largest
    distance over all points, taken ones included (they are at distance 0 by
    then).
    """
    cloud = np.asarray(points, dtype=np.float64).reshape(-1, 3)
    nearest = np.full(len(cloud), np.inf)
    used = np.zeros(len(cloud), dtype=bool)
    picks = [int(start)]
    chosen = [np.inf]
    largest = []
    runner_up = []
    used[start] = True
    for _ in range(1, count):
        gap = cloud - cloud[picks[-1]]
        nearest = np.minimum(nearest, np.einsum("ij,ij->i", gap, gap))
        if top_two:
            if len(nearest) > 1:
                ranked = np.partition(nearest, len(nearest) - 2)[-2:]
            else:
                ranked = [-1.0, nearest[0]]
            largest.append(ranked[1])
            runner_up.append(ranked[0])
        pick = int(np.argmax(np.where(used, -np.inf, nearest)))
        picks.append(pick)
        chosen.append(nearest[pick])
        used[pick] = True
    return Fps(np.array(picks, dtype=np.int64), np.array(chosen), np.array(largest),
               np.array(runner_up))


# fpsample comparison

def fpsample_applies(points, start, count):
    """(True, '') when fpsample's float32 and last-maximum rule must agree with exact FPS.

    Otherwise (False, reason): a per-axis span of 2,048 or more, or an
    iteration whose two largest distances are equal.
    """
    cloud = np.asarray(points, dtype=np.int64).reshape(-1, 3)
    span = cloud.max(axis=0) - cloud.min(axis=0)
    if np.any(span >= FLOAT32_SPAN):
        return False, f"span {span.tolist()} reaches {FLOAT32_SPAN}"
    run = fps_float64(cloud, start, count)
    ties = np.flatnonzero(run.largest == run.runner_up)
    if len(ties):
        return False, f"two largest distances equal at iteration {int(ties[0]) + 1}"
    return True, ""


def fpsample_indices(points, start, count):
    """Sample indices from fpsample.fps_sampling (vanilla FPS) with start_idx."""
    import fpsample

    cloud = np.asarray(points, dtype=np.float32).reshape(-1, 3)
    return np.asarray(fpsample.fps_sampling(cloud, int(count), start_idx=int(start)),
                      dtype=np.int64)


# Hash placement, bit by bit

MASK64 = (1 << 64) - 1


def _mixed(seed):
    value = (seed + 0x9E3779B97F4A7C15) & MASK64
    for shift, factor in ((30, 0xBF58476D1CE4E5B9), (27, 0x94D049BB133111EB)):
        value = ((value ^ (value >> shift)) * factor) & MASK64
    return value ^ (value >> 31)


def table_overflow(points, edge, capacity=16384, ways=4, stash=16):
    """(index of the first point that finds no room or -1, voxels placed, stash fill).

    A plain dictionary of bucket fills, one bit of the key at a time.
    """
    rows = [[_mixed(64 * table + bit) % 4096 for bit in range(48)] for table in (0, 1)]
    fills = [{}, {}]
    known = set()
    in_stash = 0
    for index, point in enumerate(np.asarray(points).tolist()):
        cell = tuple(int(c) // 2 ** int(edge) for c in point)
        if cell in known:
            continue
        word = sum((c % 65536) << (16 * axis) for axis, c in enumerate(cell))
        homes = []
        for table in (0, 1):
            bucket = 0
            for bit in range(48):
                if word >> bit & 1:
                    bucket ^= rows[table][bit]
            homes.append(bucket)
        counts = [fills[table].get(homes[table], 0) for table in (0, 1)]
        if len(known) == capacity:
            return index, len(known), in_stash
        if min(counts) < ways:
            table = 0 if counts[0] <= counts[1] else 1
            fills[table][homes[table]] = counts[table] + 1
        elif in_stash < stash:
            in_stash += 1
        else:
            return index, len(known), in_stash
        known.add(cell)
    return -1, len(known), in_stash
