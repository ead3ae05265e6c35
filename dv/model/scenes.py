# Scene generators

import math

import numpy as np

from . import ty_model as tm

LIMIT = 32767


def _clip(points):
    return np.clip(np.rint(points), -32768, LIMIT).astype(np.int32)


def sweep(rng, points=3000, rings=16, height=180, scale=1.0):
    """Lidar rings on a ground plane, spacing growing with range."""
    elevation = np.linspace(math.radians(-24), math.radians(-3), rings)
    per_ring = max(1, points // rings)
    out = []
    for angle in elevation:
        reach = height / math.tan(-angle)
        azimuth = np.linspace(0, 2 * math.pi, per_ring, endpoint=False)
        azimuth = azimuth + rng.uniform(0, 2 * math.pi / per_ring)
        radius = reach * (1 + rng.normal(0, 0.01, per_ring))
        ring = np.stack([radius * np.cos(azimuth), radius * np.sin(azimuth),
                         -height + rng.normal(0, 1.5, per_ring)], axis=1)
        out.append(ring)
    cloud = np.concatenate(out)[:points] * scale
    return _clip(cloud)


def ground(rng, points=3000, extent=2000, level=-150, noise=2.0):
    """Flat ground plane with jitter."""
    xy = rng.uniform(-extent, extent, size=(points, 2))
    z = level + rng.normal(0, noise, size=(points, 1))
    return _clip(np.concatenate([xy, z], axis=1))


def boxes(rng, points=3000, count=6, extent=3000, size=(100, 600)):
    """Points on the faces of random boxes."""
    out = []
    per_box = max(1, points // count)
    for _ in range(count):
        centre = rng.uniform(-extent, extent, 3)
        half = rng.uniform(size[0], size[1], 3) / 2
        face = rng.integers(0, 6, per_box)
        uvw = rng.uniform(-1, 1, size=(per_box, 3))
        axis = face // 2
        uvw[np.arange(per_box), axis] = np.where(face % 2 == 0, -1.0, 1.0)
        out.append(centre + uvw * half)
    cloud = np.concatenate(out)
    extra = points - len(cloud)
    if extra > 0:
        cloud = np.concatenate([cloud, cloud[rng.integers(0, len(cloud), extra)] + 1])
    return _clip(cloud[:points])


def cluster(rng, points=3000, count=4, spread=40.0, extent=1500):
    """Dense Gaussian clusters."""
    centres = rng.uniform(-extent, extent, size=(count, 3))
    owner = rng.integers(0, count, points)
    cloud = centres[owner] + rng.normal(0, spread, size=(points, 3))
    return _clip(cloud)


def dense(rng, count=2, side=7, edge=5, density=20, gap=4, layout=1, core=False, points=None):
    """Cubes of voxels holding about `density` points each, before thinning."""
    size = 1 << edge
    place = np.random.default_rng(layout)
    span = side - 2 if core else side
    if points is None:
        points = density * span ** 3 * count
    per_cube = -(-points // count)
    out = []
    for number in range(count):
        # Place cubes apart along x, so no voxel neighbors two cubes
        corner = np.array([number * (side + gap), 0, 0]) + place.integers(-64, 64, 3)
        low = (corner + (1 if core else 0)) * size
        out.append(low + np.floor(rng.uniform(0, span * size, size=(per_cube, 3))))
    cloud = np.concatenate(out)[:points]
    return np.clip(cloud, -32768, LIMIT).astype(np.int32)


def uniform(rng, points=3000, low=-32768, high=32767):
    return rng.integers(low, high + 1, size=(points, 3)).astype(np.int32)


def grid(rng, edge=8, x=(0, 0), y=(0, 0), z=(0, 0), shell=False, offset=None):
    """One point a voxel over a box of voxels, x outermost and z innermost."""
    side = 1 << edge
    inside = side // 2 if offset is None else int(offset)
    out = []
    for vx in range(x[0], x[1] + 1):
        for vy in range(y[0], y[1] + 1):
            for vz in range(z[0], z[1] + 1):
                face = (vx in x) or (vy in y) or (vz in z)
                if shell and not face:
                    continue
                out.append((vx * side + inside, vy * side + inside, vz * side + inside))
    return np.array(out, dtype=np.int32).reshape(-1, 3)


def random_voxels(rng, points=1000, edge=8, low=-128, high=127):
    """One point in each of `points` distinct voxels drawn at random."""
    side = 1 << edge
    chosen = {}
    while len(chosen) < points:
        voxel = tuple(int(c) for c in rng.integers(low, high + 1, 3))
        chosen.setdefault(voxel, len(chosen))
    voxels = np.array(list(chosen), dtype=np.int64)
    inside = rng.integers(0, side, size=voxels.shape)
    return np.clip(voxels * side + inside, -32768, LIMIT).astype(np.int32)


def lattice(rng, count=(45, 45), spacing=100, origin=(-2200, -2200), level=0, noise=20):
    """Points on a square grid in x and y, z jittered around a level."""
    xs = origin[0] + spacing * np.arange(count[0])
    ys = origin[1] + spacing * np.arange(count[1])
    xy = np.array([(px, py) for px in xs for py in ys], dtype=np.int64).reshape(-1, 2)
    z = level + rng.integers(-noise, noise + 1, size=(len(xy), 1))
    return _clip(np.concatenate([xy, z], axis=1))


def limits(rng, points=64):
    """Largest and smallest coordinates with their neighbors."""
    corners = np.array([[x, y, z] for x in (-32768, LIMIT) for y in (-32768, LIMIT)
                        for z in (-32768, LIMIT)], dtype=np.int32)
    near = corners - np.sign(corners) * rng.integers(0, 3, size=corners.shape)
    rest = uniform(rng, max(0, points - 16))
    return np.concatenate([corners, near, rest])[:points].astype(np.int32)


def thin(points, edge, most):
    """Drop points past the first `most` of every voxel."""
    voxels = tm.quantize(points, edge)
    seen = {}
    keep = []
    for index, voxel in enumerate(map(tuple, voxels)):
        seen[voxel] = seen.get(voxel, 0) + 1
        if seen[voxel] <= most:
            keep.append(index)
    return points[keep]


def voxel_histogram(points, edge):
    """Number of voxels holding each count of points."""
    _, counts = np.unique(tm.quantize(points, edge), axis=0, return_counts=True)
    return dict(zip(*np.unique(counts, return_counts=True)))


def candidate_counts(build, queries):
    """Candidates of every query before the 256 cap, and full neighbor voxels."""
    voxels = tm.quantize(queries, build.edge)
    candidates = []
    full = []
    for voxel in map(tuple, voxels):
        total = 0
        complete = 0
        for dx, dy, dz in tm.OFFSETS:
            entry = build.table.find((int(voxel[0]) + dx, int(voxel[1]) + dy,
                                      int(voxel[2]) + dz))
            if entry is not None:
                total += entry["count"]
                complete += entry["count"] == tm.PAGE_POINTS
        candidates.append(total)
        full.append(complete)
    return np.array(candidates), np.array(full)


def null_space(masks, width=48):
    """Basis of the keys whose AND with every mask has even parity."""
    pivots = {}
    for mask in masks:
        for bit, row in pivots.items():
            if mask >> bit & 1:
                mask ^= row
        if mask:
            bit = mask.bit_length() - 1
            for other in pivots:
                if pivots[other] >> bit & 1:
                    pivots[other] ^= mask
            pivots[bit] = mask
    basis = []
    for free in range(width):
        if free in pivots:
            continue
        vector = 1 << free
        for bit, row in pivots.items():
            if row >> free & 1:
                vector |= 1 << bit
        basis.append(vector)
    return basis


def signed16(value):
    value &= 0xFFFF
    return value - 65536 if value > LIMIT else value


def collide(rng, count, bank=0):
    """Voxel keys, with edge 0, that share their bank and both rows."""
    basis = null_space(tm.ROW_MASKS[0] + tm.ROW_MASKS[1])
    start = int(rng.integers(0, 1 << 48))
    keys = set()
    while len(keys) < count:
        key = start
        for vector in basis:
            if rng.integers(0, 2):
                key ^= vector
        voxel = (signed16(key), signed16(key >> 16), signed16(key >> 32))
        if (sum(voxel) & 3) == bank:
            keys.add(voxel)
    ordered = sorted(keys)
    rng.shuffle(ordered)
    return np.array(ordered, dtype=np.int32)


def dense_voxel(rng, size=40, edge=4, neighbors=8, neighbor_size=30):
    """One voxel of `size` points with full neighbors, so the candidates pass 256."""
    side = 1 << edge
    origin = np.array([40, -20, 12]) * side
    main = origin + rng.integers(0, side, size=(size, 3))
    out = [main]
    for offset in tm.OFFSETS[1:neighbors + 1]:
        base = origin + np.array(offset) * side
        out.append(base + rng.integers(0, side, size=(neighbor_size, 3)))
    return np.concatenate(out).astype(np.int32)


def shared_page(rng, edge=4, origin=(100, -21, 10), queries=False):
    """A capped voxel group whose 256th candidate falls inside a 7-point page.

    The centre voxel and the neighbors before offset 7 hold 253 points, so a
    query there keeps 3 of the 7 points at offset 7. A query two voxels away
    in x sees only that page and needs all 7 of its points.
    """
    side = 1 << edge
    centre = np.array(origin)
    far = centre + np.array([-2, 1, -1])
    if queries:
        # Capped queries first, then the ones beside the shared page
        inside = centre * side + rng.integers(0, side, size=(3, 3))
        beside = far * side + np.array([side - 4, 0, 0]) + rng.integers(0, 4, size=(2, 3))
        return np.concatenate([inside, beside]).astype(np.int32)
    sizes = {0: 40, 1: 45, 2: 45, 3: 45, 5: 45, 6: 33, 7: 7}
    out = []
    for number, size in sizes.items():
        base = (centre + np.array(tm.OFFSETS[number])) * side
        out.append(base + rng.integers(0, side, size=(size, 3)))
    return np.concatenate(out).astype(np.int32)


def equal_distances(rng, centres=6, shell=5, edge=4):
    """Points on integer shells around centres, so many distances tie."""
    out = []
    vectors = [(a, b, c) for a in range(-shell, shell + 1) for b in range(-shell, shell + 1)
               for c in range(-shell, shell + 1) if a * a + b * b + c * c == shell * shell]
    for _ in range(centres):
        centre = rng.integers(-500, 500, 3) * (1 << edge) // 4
        out.append(centre)
        out.extend(centre + np.array(vectors))
        out.extend(centre + np.array(vectors))
    return np.array(out, dtype=np.int32)


def isolated(rng, points=200, lonely=6):
    """A sparse cloud with a few points far from the rest."""
    cloud = cluster(rng, points - lonely, count=2, spread=30, extent=800)
    far = rng.uniform(5000, 9000, size=(lonely, 3)) * rng.choice([-1, 1], size=(lonely, 3))
    return np.concatenate([cloud, _clip(far)]).astype(np.int32)


GENERATORS = {
    "sweep": sweep, "ground": ground, "boxes": boxes, "cluster": cluster,
    "dense": dense, "uniform": uniform, "limits": limits, "dense_voxel": dense_voxel,
    "equal_distances": equal_distances, "shared_page": shared_page, "isolated": isolated,
    "grid": grid, "random_voxels": random_voxels, "lattice": lattice,
}


def make_scene(spec, rng):
    """Points of a scene description."""
    kind = spec["kind"]
    options = {key: value for key, value in spec.items()
               if key not in ("kind", "thin_edge", "thin_most", "append", "shuffle",
                              "collide", "repeat", "points_list", "even_xy")}
    if kind == "list":
        points = np.array(spec["points_list"], dtype=np.int32).reshape(-1, 3)
    elif kind == "collide":
        points = collide(rng, **spec.get("collide", {}))
    elif kind == "concat":
        points = np.concatenate([make_scene(part, rng) for part in spec["parts"]])
    else:
        points = GENERATORS[kind](rng, **options)
    if "repeat" in spec:
        points = np.repeat(points, spec["repeat"], axis=0)
    if spec.get("shuffle"):
        points = points[rng.permutation(len(points))]
    if "thin_edge" in spec:
        points = thin(points, spec["thin_edge"], spec.get("thin_most", 8))
    if "append" in spec:
        points = np.concatenate([points, np.array(spec["append"], dtype=np.int32).reshape(-1, 3)])
    if spec.get("even_xy"):
        points = points.copy()
        points[:, :2] &= ~1
    return points.astype(np.int32)
