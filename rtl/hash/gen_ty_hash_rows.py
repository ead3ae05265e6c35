#!/usr/bin/env python3
"""Write the row masks of the voxel hash table as a SystemVerilog package.

--table replays the placement rule on walls, planes, shells, solids, lines and
random keys and prints the voxels placed before TABLE_FULL. --scan N checks the
first N seeds and prints the ones that pass, with their worst figure.
"""
import argparse
import random
from pathlib import Path

ROW_BITS = 9
TABLES = 2
KEY_BITS = 48
WAYS = 4
STASH = 16
LOW = -32768
HIGH = 32767
MASK64 = (1 << 64) - 1

# Seed of the masks, the best of --scan 2000
SEED = 503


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


# Placement rule
def key48(voxel):
    x, y, z = voxel
    return (x & 0xFFFF) | ((y & 0xFFFF) << 16) | ((z & 0xFFFF) << 32)


def bank_of(voxel):
    return sum(voxel) & 3


class Rows:
    def __init__(self, masks):
        self.luts = []
        for table in masks:
            luts = []
            for byte in range(KEY_BITS // 8):
                lut = []
                for value in range(256):
                    row = 0
                    for bit, mask in enumerate(table):
                        row |= (bin((mask >> (8 * byte)) & value).count("1") & 1) << bit
                    lut.append(row)
                luts.append(lut)
            self.luts.append(luts)

    def __call__(self, voxel):
        key = key48(voxel)
        rows = []
        for luts in self.luts:
            row = 0
            for byte, lut in enumerate(luts):
                row ^= lut[(key >> (8 * byte)) & 0xFF]
            rows.append(row)
        return rows


def placed(voxels, rows):
    """Distinct voxels inserted before TABLE_FULL."""
    fill = {}
    stash = 0
    for count, voxel in enumerate(voxels):
        bank = bank_of(voxel)
        row = rows(voxel)
        used = [fill.get((bank, t, row[t]), 0) for t in range(TABLES)]
        if min(used) == WAYS:
            if stash == STASH:
                return count
            stash += 1
            continue
        table = 1 if used[1] < used[0] else 0
        bucket = (bank, table, row[table])
        fill[bucket] = used[table] + 1
    return len(voxels)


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


def moved(voxels, where):
    """The shape at negative coordinates, mirrored, shifted or against a grid edge."""
    if where == "negative":
        return [(x - 1000, y - 1000, z - 1000) for x, y, z in voxels]
    if where == "mirrored":
        return [(-1 - x, -1 - y, -1 - z) for x, y, z in voxels]
    if where == "shifted":
        return [(x + 333, y - 517, z + 77) for x, y, z in voxels]
    axis = [[v[a] for v in voxels] for a in range(3)]
    if where == "high edge":
        step = [HIGH - max(a) for a in axis]
    else:
        step = [LOW - min(a) for a in axis]
    return [(x + step[0], y + step[1], z + step[2]) for x, y, z in voxels]


def shapes():
    """Frames up to half the entries, then the same kinds grown past the table."""
    frames = [
        ("Wall along x, 200 x 12 at vy 30", wall_x(-100, 99, 30, -7, 4)),
        ("Wall along x, 400 x 20 at vy 30", wall_x(-200, 199, 30, -11, 8)),
        ("Wall along y, 400 x 20 at vx -30", wall_y(-200, 199, -30, -11, 8)),
        ("Ground 90 x 90, vz -1 or 0", rough_plane(-45, 44, -45, 44, 1)),
        ("Ground 64 x 64, vz -1 and 0", plane(-32, 31, -32, 31, (-1, 0))),
        ("Plane 90 x 90 at vz 5", plane(-45, 44, -45, 44, (5,))),
        ("Box shell, 0 to 39", shell(0, 39)),
        ("Solid cube, 0 to 19", cube(0, 19)),
        ("Vertical line, 8,192", [(0, 0, z) for z in range(-4096, 4096)]),
        ("Random, 8,192", random_voxels(8192, 1)),
        ("Random, 9,000", random_voxels(9000, 2)),
    ]
    grown = [
        ("Wall along x, 820 x 20", wall_x(-410, 409, 30, -11, 8)),
        ("Wall along y, 820 x 20", wall_y(-410, 409, 30, -11, 8)),
        ("Wall along x, 1,640 x 10", wall_x(-820, 819, 7, 0, 9)),
        ("Plane 128 x 128 at vz 0", plane(-64, 63, -64, 63, (0,))),
        ("Ground 90 x 90, vz -1 and 0", plane(-45, 44, -45, 44, (-1, 0))),
        ("Box shell, 0 to 59", shell(0, 59)),
        ("Solid cube, 0 to 25", cube(0, 25)),
        ("Random, 16,400", random_voxels(16400, 4)),
        ("Random in 32^3, 16,400", random_voxels(16400, 5, -16, 15)),
    ]
    return frames, grown


PLACES = ("", "negative", "mirrored", "shifted", "high edge", "low edge")


def worst(rows, cases, places=PLACES):
    result = None
    for name, voxels in cases:
        for where in places:
            if where and name.startswith("Random"):
                continue
            got = placed(moved(voxels, where) if where else voxels, rows)
            if result is None or got < result[0]:
                result = (got, f"{name} {where}".strip())
    return result


def table(rows):
    frames, grown = shapes()
    print(f"{'Shape':36s} {'Voxels':>7s} " + " ".join(f"{p or 'as is':>9s}" for p in PLACES),
          flush=True)
    for name, voxels in frames + grown:
        places = PLACES[:1] if name.startswith("Random") else PLACES
        figures = [placed(moved(voxels, where) if where else voxels, rows) for where in places]
        print(f"{name:36s} {len(voxels):7d} " + " ".join(f"{f:>9d}" for f in figures), flush=True)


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
    parser.add_argument("--scan", type=int, default=0, help="check the first N seeds")
    args = parser.parse_args()

    if args.scan:
        grown = shapes()[1]
        for seed in range(1, args.scan + 1):
            masks = masks_of(seed)
            if structure_ok(masks):
                print(f"seed {seed}: worst {worst(Rows(masks), grown)}", flush=True)
        return

    masks = masks_of(SEED)
    if not structure_ok(masks):
        raise SystemExit(f"gen_ty_hash_rows: seed {SEED} fails the rank checks")
    if args.table:
        table(Rows(masks))
        return
    args.out.write_text(package(masks))
    print(f"gen_ty_hash_rows: wrote {args.out}")


if __name__ == "__main__":
    main()
