#!/usr/bin/env python3
"""Write candidate blocks and the expected top-k results for the selector testbench."""

import argparse

import numpy as np

LANES = 16
KEY_INVALID = (1 << 51) - 1
K_OF = {0: 8, 1: 16, 2: 32}


def make_query(rng, qidx, nblocks, valid_share, spread, far_share):
    query = rng.integers(-32768, 32768, size=3)
    ncand = nblocks * LANES
    idx = rng.choice(65535, size=ncand, replace=False)
    offset = rng.integers(-spread, spread + 1, size=(ncand, 3))
    coords = np.clip(query + offset, -32768, 32767)
    far = rng.random(ncand) < far_share
    coords[far] = rng.integers(-32768, 32768, size=(int(far.sum()), 3))
    valid = rng.random(ncand) < valid_share
    slot = rng.integers(0, 128, size=ncand)
    pos = rng.integers(0, 8, size=ncand)
    off = rng.integers(0, 27, size=ncand)
    return {
        "qidx": qidx,
        "query": query,
        "coords": coords,
        "idx": idx,
        "valid": valid,
        "slot": slot,
        "pos": pos,
        "off": off,
        "nblocks": nblocks,
        "capped": int(rng.random() < 0.2),
    }


def expected(q, k, radius_on, radius_sq):
    delta = q["coords"].astype(np.int64) - q["query"].astype(np.int64)
    dist = (delta * delta).sum(axis=1)
    keep = q["valid"].copy()
    if radius_on:
        keep &= dist <= radius_sq
    keys = (dist << 16) | q["idx"].astype(np.int64)
    order = np.argsort(np.where(keep, keys, KEY_INVALID), kind="stable")
    found = int(keep.sum())
    nsel = min(k, found)
    chosen = order[:nsel]
    flags = q["capped"] | (int(nsel < k) << 1) | (int(nsel == 0) << 2)
    return found, nsel, flags, [(int(keys[c]), int(q["slot"][c]), int(q["pos"][c]), int(q["off"][c])) for c in chosen]


def write_segment(out, rng, name, kcode, queries, radius_on=0, radius_sq=0, full_rate=0):
    k = K_OF[kcode]
    out.write(f"S {kcode} {radius_on} {radius_sq} {len(queries)} {full_rate} {name}\n")
    for q in queries:
        qx, qy, qz = (int(v) for v in q["query"])
        out.write(f"Q {q['qidx']} {qx} {qy} {qz} {q['nblocks']}\n")
        for b in range(q["nblocks"]):
            first = int(b == 0)
            last = int(b == q["nblocks"] - 1)
            capped = q["capped"] if (last or rng.random() < 0.5) else 0
            fields = [f"B {first} {last} {capped}"]
            for lane in range(LANES):
                c = b * LANES + lane
                x, y, z = (int(v) for v in q["coords"][c])
                fields.append(f"{int(q['valid'][c])} {x} {y} {z} {q['idx'][c]} {q['slot'][c]} {q['pos'][c]} {q['off'][c]}")
            out.write(" ".join(fields) + "\n")
        found, nsel, flags, sel = expected(q, k, radius_on, radius_sq)
        line = [f"E {found} {nsel} {flags}"]
        for key, slot, pos, off in sel:
            line.append(f"{key:013x} {slot} {pos} {off}")
        out.write(" ".join(line) + "\n")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)

    qidx = 0

    def batch(count, blocks, valid_share=0.9, spread=3, far_share=0.05):
        nonlocal qidx
        queries = []
        for _ in range(count):
            nb = int(rng.integers(blocks[0], blocks[1] + 1))
            queries.append(make_query(rng, qidx, nb, valid_share, spread, far_share))
            qidx = (qidx + 1) & 0xFFFF
        return queries

    def pattern(repeats, sizes, valid_share=0.9, spread=3, far_share=0.05):
        nonlocal qidx
        queries = []
        for _ in range(repeats):
            for nb in sizes:
                queries.append(make_query(rng, qidx, nb, valid_share, spread, far_share))
                qidx = (qidx + 1) & 0xFFFF
        return queries

    with open(args.out, "w") as out:
        for kcode in (0, 1, 2):
            print(f"gen_vectors: k = {K_OF[kcode]}")
            write_segment(out, rng, f"mixed_k{K_OF[kcode]}", kcode, batch(60, (1, 16)))
            write_segment(out, rng, f"ties_k{K_OF[kcode]}", kcode, batch(30, (1, 16), spread=1, far_share=0.0))
            write_segment(out, rng, f"few_k{K_OF[kcode]}", kcode, batch(30, (1, 4), valid_share=0.08))
            write_segment(out, rng, f"none_k{K_OF[kcode]}", kcode, batch(10, (1, 3), valid_share=0.0))
            write_segment(out, rng, f"radius_k{K_OF[kcode]}", kcode, batch(30, (1, 16), spread=40, far_share=0.2),
                          radius_on=1, radius_sq=1200)
            write_segment(out, rng, f"wide_k{K_OF[kcode]}", kcode, batch(10, (1, 16), spread=32767, far_share=0.5))
            write_segment(out, rng, f"rate14_k{K_OF[kcode]}", kcode, batch(40, (14, 14)), full_rate=1)
            write_segment(out, rng, f"rate2_k{K_OF[kcode]}", kcode, batch(40, (2, 2)), full_rate=1)
            write_segment(out, rng, f"ratemix_k{K_OF[kcode]}", kcode, batch(300, (1, 14)), full_rate=1)
            for lead in (14, 13):
                write_segment(out, rng, f"rate{lead}_1_1_1_k{K_OF[kcode]}", kcode, pattern(40, (lead, 1, 1, 1)),
                              full_rate=1)
            write_segment(out, rng, f"long_k{K_OF[kcode]}", kcode, batch(20, (17, 30), valid_share=0.5))
            write_segment(out, rng, f"early_k{K_OF[kcode]}", kcode, pattern(10, (2, 30, 1, 24), valid_share=0.5))
            write_segment(out, rng, f"backpressure_k{K_OF[kcode]}", kcode, batch(40, (1, 16)), full_rate=2)
        print("gen_vectors: k changing between jobs")
        for job, kcode in enumerate((2, 0, 1, 2, 1, 0, 0, 2)):
            write_segment(out, rng, f"kswap{job}_k{K_OF[kcode]}", kcode, batch(12, (1, 16)))
        print(f"gen_vectors: wrote {args.out}")


if __name__ == "__main__":
    main()
