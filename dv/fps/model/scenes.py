# Tychy-FPS scenes

import math
from dataclasses import dataclass

import numpy as np

from dv.model import scenes as base

from . import fps_model as fm

LOW = -32768
HIGH = 32767

IN_BASE = 0x01_0000_0000
VOX_BASE = 0x02_0000_0000
SMP_BASE = 0x03_0000_0000


@dataclass
class Scene:
    name: str
    points: np.ndarray
    job: fm.FpsJob


def make_job(points, mode, rng=None, edge=0, mean=0, stride=8, start=0, samples=1):
    """A job over the points, with 16-byte aligned arrays that start at random offsets."""
    shift = [0, 0, 0]
    if rng is not None:
        shift = [16 * int(v) for v in rng.integers(0, 4096, 3)]
    return fm.FpsJob(mode=mode, mean=mean, edge=edge, stride=stride, count=len(points),
                     start_index=start, samples=samples, in_addr=IN_BASE + shift[0],
                     vox_addr=VOX_BASE + shift[1], smp_addr=SMP_BASE + shift[2])


def _int16(values):
    return np.clip(np.asarray(values), LOW, HIGH).astype(np.int64)


# Lidar frames

def scan_order(points, columns=2048):
    """Points ordered as a spinning lidar sends them: by azimuth column, then elevation."""
    cloud = np.asarray(points, dtype=np.float64)
    azimuth = np.arctan2(cloud[:, 1], cloud[:, 0])
    column = np.floor((azimuth + math.pi) / (2 * math.pi) * columns).astype(np.int64)
    elevation = np.arctan2(cloud[:, 2], np.hypot(cloud[:, 0], cloud[:, 1]))
    order = np.lexsort((elevation, column))
    return np.asarray(points)[order]


def frame(rng, points=120000, rings=64):
    """A frame of ground rings, boxes and dense clusters, in scan order."""
    ground = points * 7 // 10
    objects = (points - ground) // 2
    parts = [
        base.sweep(rng, points=ground, rings=rings),
        base.boxes(rng, points=objects, count=12, extent=6000),
        base.cluster(rng, points=points - ground - objects, count=8, spread=60.0, extent=4000),
    ]
    cloud = np.concatenate(parts)
    short = points - len(cloud)
    if short > 0:
        cloud = np.concatenate([cloud, base.ground(rng, points=short, extent=3000)])
    return scan_order(_int16(cloud[:points]))


def small_scene(rng, points=2000, kind="cluster"):
    """A compact scene whose span stays under 2,048 on every axis."""
    if kind == "cluster":
        cloud = base.cluster(rng, points=points, count=5, spread=90.0, extent=600)
    elif kind == "boxes":
        cloud = base.boxes(rng, points=points, count=4, extent=500, size=(60, 300))
    else:
        cloud = base.ground(rng, points=points, extent=700)
    cloud = np.clip(cloud, -1000, 1000)
    return scan_order(_int16(cloud))


# Directed scenes

def one_point(rng):
    points = _int16(rng.integers(LOW, HIGH + 1, size=(1, 3)))
    return Scene("one_point", points, make_job(points, fm.VOXEL_SAMPLE, rng, edge=3, mean=1,
                                               samples=1))


def one_voxel(rng, count=1000, edge=6):
    corner = rng.integers(-200, 200, 3) << edge
    points = _int16(corner + rng.integers(0, 1 << edge, size=(count, 3)))
    return Scene("one_voxel", points, make_job(points, fm.VOXEL_SAMPLE, rng, edge=edge, mean=1,
                                               start=count // 2, samples=4))


def one_voxel_full_count(rng):
    """2^20 - 1 points in one voxel near the top of the range, MEAN: the widest sums."""
    count = fm.MAX_POINTS
    points = _int16(rng.integers(32000, HIGH + 1, size=(count, 3)))
    return Scene("one_voxel_full_count", points, make_job(points, fm.VOXEL, rng, edge=15,
                                                          mean=1))


def identical(rng, count=300):
    points = np.repeat(_int16(rng.integers(-5000, 5000, size=(1, 3))), count, axis=0)
    return Scene("identical", points, make_job(points, fm.SAMPLE, rng, start=count // 3,
                                               samples=count))


def full_store(rng):
    points = _int16(rng.integers(-20000, 20000, size=(fm.MAX_ENTRIES, 3)))
    return Scene("full_store", points, make_job(points, fm.SAMPLE, rng,
                                                start=int(rng.integers(0, fm.MAX_ENTRIES)),
                                                samples=fm.MAX_ENTRIES))


def odd_count(rng, count=1003, samples=200):
    points = small_scene(rng, count)
    return Scene("odd_count", points, make_job(points, fm.SAMPLE, rng, stride=16,
                                               start=count - 1, samples=samples))


def start_in_crowd(rng, crowd=1000, others=40, edge=5):
    """VOXEL_SAMPLE with S inside a voxel of many points and V far below N."""
    side = 1 << edge
    inside = _int16(np.array([7, -3, 2]) * side + rng.integers(0, side, size=(crowd, 3)))
    outside = _int16(rng.integers(-300, 300, size=(others, 3)) * side
                     + rng.integers(0, side, size=(others, 3)))
    points = np.concatenate([outside[:others // 2], inside, outside[others // 2:]])
    start = others // 2 + crowd // 2
    return Scene("start_in_crowd", points, make_job(points, fm.VOXEL_SAMPLE, rng, edge=edge,
                                                    mean=1, start=start, samples=others))


def corners(rng, edge):
    """Points at and beside the int16 corners, so keys reach both ends of every axis."""
    extremes = np.array([[x, y, z] for x in (LOW, HIGH) for y in (LOW, HIGH) for z in (LOW, HIGH)])
    beside = extremes - np.sign(extremes) * rng.integers(0, 3, size=extremes.shape)
    points = _int16(np.concatenate([extremes, beside, extremes[::-1]]))
    return Scene(f"corners_e{edge}", points, make_job(points, fm.VOXEL_SAMPLE, rng, edge=edge,
                                                      mean=1, start=3, samples=12))


def mean_halves(rng, edge=4):
    """Voxels whose means fall on exact halves, on both sides of zero."""
    side = 1 << edge
    groups = []
    for number, cell in enumerate(rng.integers(-40, 40, size=(24, 3))):
        low = cell * side
        if number % 3 == 0:
            # Pair one apart: every axis at k + 0.5
            offset = rng.integers(0, side - 1, 3)
            groups.append(low + np.stack([offset, offset + 1]))
        elif number % 3 == 1:
            # Four points, two and two, also at k + 0.5
            offset = rng.integers(0, side - 1, 3)
            groups.append(low + np.stack([offset, offset + 1, offset, offset + 1]))
        else:
            # Three points a third and two thirds away from a half
            offset = rng.integers(0, side - 2, 3)
            groups.append(low + np.stack([offset, offset + 1, offset + 1]))
    points = _int16(np.concatenate(groups))
    return Scene("mean_halves", points, make_job(points, fm.VOXEL, rng, edge=edge, mean=1))


def random_voxels(rng, count, edge=0):
    """count points in count distinct voxels of random keys."""
    keys = set()
    while len(keys) < count:
        for key in map(tuple, rng.integers(LOW, HIGH + 1, size=(count - len(keys), 3)) >> edge):
            keys.add(key)
    voxels = np.array(sorted(keys), dtype=np.int64)[rng.permutation(count)]
    return _int16((voxels << edge) + rng.integers(0, 1 << edge, size=voxels.shape))


def capacity(rng):
    points = random_voxels(rng, fm.MAX_VOXELS)
    return Scene("capacity", points, make_job(points, fm.VOXEL, rng))


def one_voxel_too_many(rng):
    points = random_voxels(rng, fm.MAX_VOXELS + 1)
    return Scene("one_voxel_too_many", points, make_job(points, fm.VOXEL, rng))


# Hash collisions

def hash_kernel():
    """48-bit key differences that change neither bucket: a basis over GF(2)."""
    rows = [fm.hash_rows(fm.TABLE0), fm.hash_rows(fm.TABLE1)]
    pivots = {}
    kernel = []
    for bit in range(fm.KEY_BITS):
        vector = rows[0][bit] | (rows[1][bit] << 12)
        combination = 1 << bit
        while vector:
            top = vector.bit_length() - 1
            if top not in pivots:
                pivots[top] = (vector, combination)
                break
            vector ^= pivots[top][0]
            combination ^= pivots[top][1]
        if not vector:
            kernel.append(combination)
    return kernel


def colliding_keys(rng, count):
    """count distinct 48-bit keys that share both buckets."""
    kernel = hash_kernel()
    origin = int(rng.integers(0, 1 << 48, dtype=np.uint64))
    keys = {origin}
    while len(keys) < count:
        mix = 0
        for vector in kernel:
            if rng.integers(0, 2):
                mix ^= vector
        keys.add(origin ^ mix)
    ordered = [origin] + sorted(keys - {origin})
    return ordered[:count]


def key_points(keys):
    """Points whose keys at edge 0 are the given 48-bit keys."""
    out = []
    for key in keys:
        coords = [(key >> shift) & 0xFFFF for shift in (0, 16, 32)]
        out.append([c - 65536 if c > HIGH else c for c in coords])
    return np.array(out, dtype=np.int64)


def bucket_overflow(rng, lead=200):
    """Keys that fill both their buckets and then the stash, and one more.

    The 25th key of one bucket pair finds no room: four keys go to each
    bucket, sixteen to the stash. Random points open other voxels first.
    """
    shared = key_points(colliding_keys(rng, 2 * fm.WAYS + fm.STASH + 1))

    # Keep filler keys out of the shared buckets, so exactly the 25th key fails
    first, second = fm.buckets(shared[:1])
    filler = random_voxels(rng, 2 * lead)
    other0, other1 = fm.buckets(filler)
    filler = filler[(other0 != first[0]) & (other1 != second[0])][:lead]
    points = np.concatenate([filler[:lead // 2], np.repeat(shared, 2, axis=0), filler[lead // 2:]])
    return Scene("bucket_overflow", points, make_job(points, fm.VOXEL, rng))


def directed(rng):
    """Every directed scene with its job, skipping the 2^20 - 1 point one."""
    return [
        one_point(rng), one_voxel(rng), identical(rng), odd_count(rng), start_in_crowd(rng),
        corners(rng, 0), corners(rng, 15), mean_halves(rng), capacity(rng),
        one_voxel_too_many(rng), bucket_overflow(rng), full_store(rng),
    ]
