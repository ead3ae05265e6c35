#!/usr/bin/env python3
"""Write the row masks of the voxel hash table as a SystemVerilog package.

--table replays the placement rule on walls, facades, planes, shells, solids,
lines and random keys and prints the voxels placed before TABLE_FULL. --scan N
checks N seeds from --start and prints the ones whose frames of half the
entries all build, with their worst grown figures. --floor drops a seed as soon
as a grown shape ends below it.
"""
import argparse
import itertools
import random
from pathlib import Path

import numpy as np

ROW_BITS = 9
TABLES = 2
KEY_BITS = 48
WAYS = 4
STASH = 16
LOW = -32768
HIGH = 32767
MASK64 = (1 << 64) - 1
ROWS = 1 << ROW_BITS
BUCKETS = 4 * TABLES * ROWS

# Seed of the masks, from --scan 400000 --floor 11353
SEED = 138287


# Masks from a splitmix64 stream
def splitmix64(state):
    state = (state + 0x9E3779B97F4A7C15) & MASK64
    value = state
    value = ((value ^ (value >> 30)) * 0xBF58476D1CE4E5B9) & MASK64
    value = ((value ^ (value >> 27)) * 0x94D049BB133111EB) & MASK64
    return state, value ^ (value >> 31)


def masks_of(seed):
    state = seed
    masks = []
    for _ in range(TABLES):
        table = []
        for _ in range(ROW_BITS):
            state, value = splitmix64(state)
            table.append(value & ((1 << KEY_BITS) - 1))
        masks.append(table)
    return masks


def rank(vectors):
    basis = []
    for vector in vectors:
        for row in basis:
            vector = min(vector, vector ^ row)
        if vector:
            basis.append(vector)
    return len(basis)


def low_bits(masks, width):
    """Masks cut down to the low bits of each coordinate, packed."""
    bits = [axis * 16 + i for axis in range(3) for i in range(width)]
    return [sum(((mask >> bit) & 1) << n for n, bit in enumerate(bits)) for mask in masks]


def structure_ok(masks):
    """Each table maps an aligned 8^3 block onto its rows, and both tables a 64^3 block onto pairs."""
    for table in masks:
        if rank(table) != ROW_BITS or rank(low_bits(table, 3)) != ROW_BITS:
            return False
    both = masks[0] + masks[1]
    return rank(both) == TABLES * ROW_BITS and rank(low_bits(both, 6)) == TABLES * ROW_BITS


def ports_even(masks):
    """Row bit 0 of table 0 picks the drain port, so a line and a wall must split about evenly."""
    for voxels in ([(0, 0, z) for z in range(1024)], wall_x(-100, 99, 30, -7, 4)):
        keys = keys_of(np.array(voxels))
        share = np.mean(np.bitwise_count(keys & np.uint64(masks[0][0])) & 1)
        if not 0.45 <= share <= 0.55:
            return False
    return True


# Placement rule
def keys_of(voxels):
    """48-bit keys {vz, vy, vx} of an N x 3 array of voxels."""
    fields = (voxels & 0xFFFF).astype(np.uint64)
    return fields[:, 0] | (fields[:, 1] << np.uint64(16)) | (fields[:, 2] << np.uint64(32))


def buckets_of(voxels, masks):
    """Bucket numbers of each voxel in the two choice tables, as lists."""
    keys = keys_of(voxels)
    bank = voxels.sum(axis=1) & 3
    result = []
    for t, table_masks in enumerate(masks):
        row = np.zeros(len(voxels), dtype=np.int64)
        for bit, mask in enumerate(table_masks):
            parity = np.bitwise_count(keys & np.uint64(mask)) & 1
            row |= parity.astype(np.int64) << bit
        result.append(((bank * TABLES + t) * ROWS + row).tolist())
    return result


def placed(voxels, masks, limit=None):
    """Distinct voxels inserted before TABLE_FULL, counting at most limit."""
    first, second = buckets_of(voxels[:limit], masks)
    fill = [0] * BUCKETS
    stash = 0
    for count, (zero, one) in enumerate(zip(first, second)):
        used_zero = fill[zero]
        used_one = fill[one]
        if used_one < used_zero:
            fill[one] = used_one + 1
        elif used_zero < WAYS:
            fill[zero] = used_zero + 1
        elif stash < STASH:
            stash += 1
        else:
            return count
    return len(first)


# Shapes, distinct voxels in input order
def wall_x(x0, x1, y, z0, z1):
    return [(x, y, z) for x in range(x0, x1 + 1) for z in range(z0, z1 + 1)]


def wall_y(y0, y1, x, z0, z1):
    return [(x, y, z) for y in range(y0, y1 + 1) for z in range(z0, z1 + 1)]


def plane(x0, x1, y0, y1, layers):
    return [(x, y, z) for x in range(x0, x1 + 1) for y in range(y0, y1 + 1) for z in layers]


def rough_plane(x0, x1, y0, y1, seed):
    pick = random.Random(seed)
    return [(x, y, pick.choice((-1, 0))) for x in range(x0, x1 + 1) for y in range(y0, y1 + 1)]


def shell(lo, hi):
    side = range(lo, hi + 1)
    return [(x, y, z) for x in side for y in side for z in side
            if x in (lo, hi) or y in (lo, hi) or z in (lo, hi)]


def cube(lo, hi):
    side = range(lo, hi + 1)
    return [(x, y, z) for x in side for y in side for z in side]


def random_voxels(count, seed, lo=LOW, hi=HIGH):
    pick = random.Random(seed)
    seen = set()
    out = []
    while len(out) < count:
        voxel = (pick.randint(lo, hi), pick.randint(lo, hi), pick.randint(lo, hi))
        if voxel not in seen:
            seen.add(voxel)
            out.append(voxel)
    return out


def square(outer, inner, offset, side=91, count=8192):
    """A side x side square from offset along two axes, outer axis first, cut to count voxels."""
    voxels = []
    for i in range(side):
        for j in range(side):
            voxel = list(offset)
            voxel[outer] += i
            voxel[inner] += j
            voxels.append(tuple(voxel))
    return voxels[:count]


# Window corners on the two axes of a plane, then whole offsets off the origin planes
STARTS = (-64, -45, -30, -7, 0, 7, 33, 100)
OFFSETS = ((1000, -30, 7), (12345, 321, -2000))


def windows(outer, inner):
    corners = []
    for a in STARTS:
        for b in STARTS:
            corner = [0, 0, 0]
            corner[outer] = a
            corner[inner] = b
            corners.append(tuple(corner))
    return [square(outer, inner, corner) for corner in corners + list(OFFSETS)]


def scattered(count, seed):
    """Squares of 8,192 voxels or fewer in every axis order, at random offsets."""
    pick = random.Random(seed)
    squares = []
    for outer, inner in itertools.permutations(range(3), 2):
        for _ in range(count):
            offset = [pick.randint(-3000, 3000) for _ in range(3)]
            squares.append(square(outer, inner, offset, side=pick.choice((91, 100, 128))))
    return squares


def scaled(voxels, step):
    return [(step * x, step * y, step * z) for x, y, z in voxels]


def axis_orders(voxels):
    """The shape with its axes in every order, at a few offsets."""
    offsets = ((0, 0, 0), (-4096, -4096, -4096), (1000, -30, 7), (12345, 321, -2000),
               (LOW, LOW, LOW))
    out = []
    for axes in itertools.permutations(range(3)):
        for offset in offsets:
            out.append([tuple(v[a] + o for a, o in zip(axes, offset)) for v in voxels])
    return out


def moved(voxels, where):
    """The shape at negative coordinates, mirrored, shifted or against a grid edge."""
    if where == "negative":
        return voxels - 1000
    if where == "mirrored":
        return -1 - voxels
    if where == "shifted":
        return voxels + (333, -517, 77)
    if where == "high edge":
        return voxels + (HIGH - voxels.max(axis=0))
    return voxels + (LOW - voxels.min(axis=0))


def shapes():
    """Frames up to half the entries, the same kinds grown past the table, and
    grown shapes that reach only two banks or one.

    Each entry is a name and a list of voxel lists, one for most shapes and one
    per corner for the square windows.
    """
    frames = [
        ("Facade in y-z, 86 x 86 at vx 0", [wall_y(-30, 55, 0, 100, 185)]),
        ("Squares in y-z, 8,192", windows(1, 2)),
        ("Squares in x-z, 8,192", windows(0, 2)),
        ("Squares in x-y, 8,192", windows(0, 1)),
        ("Squares at random offsets, 8,192", scattered(16, 3)),
        ("Lines of 8,192, each axis order", axis_orders([(0, 0, z) for z in range(8192)])),
        ("Walls 683 x 12, each axis order", axis_orders(wall_x(0, 682, 0, 0, 11)[:8192])),
        ("Planes 91 x 91, each axis order", axis_orders(plane(0, 90, 0, 90, (0,))[:8192])),
        ("Slabs 46 x 45 x 4, each axis order", axis_orders(plane(0, 45, 0, 44, range(4))[:8192])),
        ("Wall along x, 200 x 12 at vy 30", [wall_x(-100, 99, 30, -7, 4)]),
        ("Wall along x, 400 x 20 at vy 30", [wall_x(-200, 199, 30, -11, 8)]),
        ("Wall along y, 400 x 20 at vx -30", [wall_y(-200, 199, -30, -11, 8)]),
        ("Ground 90 x 90, vz -1 or 0", [rough_plane(-45, 44, -45, 44, 1)]),
        ("Ground 64 x 64, vz -1 and 0", [plane(-32, 31, -32, 31, (-1, 0))]),
        ("Plane 90 x 90 at vz 5", [plane(-45, 44, -45, 44, (5,))]),
        ("Box shell, 0 to 39", [shell(0, 39)]),
        ("Solid cube, 0 to 19", [cube(0, 19)]),
        ("Vertical line, 8,192", [[(0, 0, z) for z in range(-4096, 4096)]]),
        ("Random, 8,192", [random_voxels(8192, 1)]),
        ("Random, 9,000", [random_voxels(9000, 2)]),
    ]
    grown = [
        ("Wall along x, 820 x 20", [wall_x(-410, 409, 30, -11, 8)]),
        ("Wall along y, 820 x 20", [wall_y(-410, 409, 30, -11, 8)]),
        ("Wall along x, 1,640 x 10", [wall_x(-820, 819, 7, 0, 9)]),
        ("Plane 128 x 128 at vz 0", [plane(-64, 63, -64, 63, (0,))]),
        ("Ground 90 x 90, vz -1 and 0", [plane(-45, 44, -45, 44, (-1, 0))]),
        ("Box shell, 0 to 59", [shell(0, 59)]),
        ("Solid cube, 0 to 25", [cube(0, 25)]),
        ("Random, 16,400", [random_voxels(16400, 4)]),
        ("Random in 32^3, 16,400", [random_voxels(16400, 5, -16, 15)]),
    ]
    banked = [
        ("Even, plane 128 x 128 at vz 0", [scaled(plane(-64, 63, -64, 63, (0,)), 2)]),
        ("Even, block 60 x 60 x 8", [scaled(plane(-30, 29, -30, 29, range(-4, 4)), 2)]),
        ("Line along (1, -1, 0), 16,000", [[(i, -i, 0) for i in range(-8000, 8000)]]),
        ("Multiples of 4, block 40 x 40 x 16", [scaled(plane(-20, 19, -20, 19, range(-8, 8)), 4)]),
    ]
    return frames, grown, banked


PLACES = ("", "negative", "mirrored", "shifted", "high edge", "low edge")


def places_of(name):
    return PLACES[:1] if name.startswith("Random") else PLACES


def cases_of(groups):
    """Every voxel list of the groups at every place, as (name, voxels, place)."""
    cases = []
    for name, members in groups:
        for voxels in members:
            array = np.array(voxels, dtype=np.int64)
            cases += [(name, array, where) for where in places_of(name)]
    return cases


def run_case(case, masks, limit=None):
    name, voxels, where = case
    return placed(moved(voxels, where) if where else voxels, masks, limit)


def first_short(cases, masks, limit=None):
    """Index of the first case that places fewer voxels than it has, or than limit."""
    for index, case in enumerate(cases):
        want = len(case[1]) if limit is None else min(limit, len(case[1]))
        if run_case(case, masks, limit) < want:
            return index
    return None


def worst(cases, masks):
    got, name, where = min((run_case(case, masks), case[0], case[2]) for case in cases)
    return got, f"{name} {where}".strip()


def scan(first, count, floor):
    frames, grown, banked = (cases_of(groups) for groups in shapes())
    for seed in range(first, first + count):
        if seed % 10000 == 0:
            print(f"seed {seed}: scanning", flush=True)
        masks = masks_of(seed)
        if not (structure_ok(masks) and ports_even(masks)):
            continue

        # Move a case that drops a seed to the front, so the hardest cases run first.
        # The grown shapes go first under a floor because few seeds reach it.
        stages = [(frames, None)]
        if floor:
            stages.insert(0, (grown, floor))
        dropped = False
        for cases, limit in stages:
            index = first_short(cases, masks, limit)
            if index is not None:
                cases.insert(0, cases.pop(index))
                dropped = True
                break
        if not dropped:
            print(f"seed {seed}: frames build, worst grown {worst(grown, masks)}, "
                  f"in fewer banks {worst(banked, masks)}", flush=True)


def table(masks):
    frames, grown, banked = shapes()
    print(f"{'Shape':38s} {'Voxels':>7s} " + " ".join(f"{p or 'as is':>9s}" for p in PLACES),
          flush=True)
    for name, members in frames + grown + banked:
        cases = cases_of([(name, members)])
        figures = []
        for where in places_of(name):
            figures.append(min(run_case(case, masks) for case in cases if case[2] == where))
        size = min(len(voxels) for voxels in members)
        print(f"{name:38s} {size:7d} " + " ".join(f"{f:>9d}" for f in figures), flush=True)


def package(masks):
    lines = [
        "// Hash row masks",
        "// Generated by rtl/hash/gen_ty_hash_rows.py, do not edit.",
        "",
        "package ty_hash_rows_pkg;",
        "",
        f"  localparam int unsigned ROW_MASK_BITS = {ROW_BITS};",
        f"  localparam int unsigned ROW_KEY_W = {KEY_BITS};",
        "",
        f"  // Row bit i of table t is the parity of the key {{z, y, x}} and ROW_MASKS[t][i], seed {SEED}",
        "  localparam logic [ROW_KEY_W-1:0] ROW_MASKS[2][ROW_MASK_BITS] = '{",
    ]
    for t, table_masks in enumerate(masks):
        lines.append("      '{")
        for i, mask in enumerate(table_masks):
            end = "," if i < ROW_BITS - 1 else ""
            lines.append(f"          48'h{mask >> 32:04X}_{(mask >> 16) & 0xFFFF:04X}_{mask & 0xFFFF:04X}{end}")
        lines.append("      }," if t == 0 else "      }")
    lines += ["  };", "", "endpackage", ""]
    return "\n".join(lines)


def main():
    parser = argparse.ArgumentParser(description=__doc__,
                                     formatter_class=argparse.RawDescriptionHelpFormatter)
    parser.add_argument("--out", type=Path,
                        default=Path(__file__).resolve().parent / "ty_hash_rows_pkg.sv")
    parser.add_argument("--table", action="store_true", help="print the capacity table")
    parser.add_argument("--scan", type=int, default=0, help="check this many seeds")
    parser.add_argument("--start", type=int, default=1, help="first seed of the scan")
    parser.add_argument("--floor", type=int, default=0,
                        help="drop a seed whose grown shapes end below this")
    args = parser.parse_args()

    if args.scan:
        scan(args.start, args.scan, args.floor)
        return

    masks = masks_of(SEED)
    if not (structure_ok(masks) and ports_even(masks)):
        raise SystemExit(f"gen_ty_hash_rows: seed {SEED} fails the rank or drain port checks")
    if args.table:
        table(masks)
        return
    args.out.write_text(package(masks))
    print(f"gen_ty_hash_rows: wrote {args.out}")


if __name__ == "__main__":
    main()
