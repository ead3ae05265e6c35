#!/usr/bin/env python3
"""Write record inputs and the expected output bursts for the output writer testbench."""

import argparse
import math
import struct

import ml_dtypes
import numpy as np

LANES = 16
MAX_K = 32
MAX_H = 8


def bf16_bits(acc, scale_bits):
    """Round acc * scale * 2^-16 once to BF16, from the exact product."""
    if acc == 0:
        return 0
    scale_sign = scale_bits >> 31
    exponent = (scale_bits >> 23) & 0xFF
    significand = (1 << 23) | (scale_bits & 0x7FFFFF)
    magnitude = abs(acc) * significand
    power = exponent - 127 - 23 - 16
    # Round to odd at 53 bits, so that the single rounding below to 8 bits stays exact.
    excess = magnitude.bit_length() - 53
    if excess > 0:
        sticky = int((magnitude & ((1 << excess) - 1)) != 0)
        magnitude = (magnitude >> excess) | sticky
        power += excess
    value = math.ldexp(float(magnitude), power)
    if (acc < 0) != bool(scale_sign):
        value = -value
    return int(np.array(value, dtype=ml_dtypes.bfloat16).view(np.uint16))


def fp32_bits(value):
    return struct.unpack("<I", struct.pack("<f", value))[0]


def random_acc(rng):
    pick = rng.integers(0, 8)
    if pick == 0:
        return int(rng.choice([0, 1, -1, 2**31 - 1, -(2**31), 2**30, -(2**30), 255, -256, 65536]))
    if pick == 1:
        # Values with a run of ones past the BF16 fraction, near halfway cases
        bits = int(rng.integers(8, 31))
        base = (1 << bits) | (int(rng.integers(0, 128)) << (bits - 7)) | (1 << (bits - 8))
        return base if rng.random() < 0.5 else -base
    if pick == 2:
        return int(rng.integers(-1000, 1000))
    return int(rng.integers(-(2**31), 2**31))


def random_scale(rng):
    pick = rng.integers(0, 6)
    if pick == 0:
        return int(rng.choice([fp32_bits(1.0), fp32_bits(-1.0), fp32_bits(2.0**-100), fp32_bits(-(2.0**-100)),
                               0x71FFFFFF, 0xF1FFFFFF, fp32_bits(1.0 + 2.0**-23), 0x3FFFFFFF]))
    exponent = int(rng.integers(27, 228))
    return (int(rng.integers(0, 2)) << 31) | (exponent << 23) | int(rng.integers(0, 1 << 23))


def le_beat(words16):
    value = 0
    for i, w in enumerate(words16):
        value |= (w & 0xFFFF) << (16 * i)
    return value


def write_segment(out, rng, kcode, c_log2, h_log2, scale, out_addr, count, first_qidx):
    k = 8 << kcode
    channels = 1 << c_log2
    heads = 1 << h_log2
    idx_beats = 2 if k == 32 else 1
    value_beats = max(1, channels // LANES)
    out.write(f"S {kcode} {c_log2} {h_log2} {scale:08x} {out_addr:010x} {count}\n")
    for j in range(count):
        qidx = first_qidx + j
        found = int(rng.integers(0, 257))
        nsel = min(k, found)
        flags = int(rng.integers(0, 2)) | (int(nsel < k) << 1) | (int(nsel == 0) << 2)
        idx = [int(v) for v in rng.integers(0, 65535, size=nsel)] + [0xFFFF] * (MAX_K - nsel)
        if rng.random() < 0.3:
            # Entries past k that the selector would not send, to check that they are replaced
            idx = idx[:k] + [int(v) for v in rng.integers(0, 65535, size=MAX_K - k)] if k < MAX_K else idx
        out.write(f"M {qidx} {found} {nsel} {flags} " + " ".join(str(v) for v in idx) + "\n")
        wsum = [int(v) for v in rng.integers(0, 1 << 24, size=MAX_H)]
        accs = [[random_acc(rng) for _ in range(LANES)] for _ in range(value_beats)]
        out.write(f"R {value_beats}\n")
        for b in range(value_beats):
            first = int(b == 0)
            last = int(b == value_beats - 1)
            side = wsum if first else [int(v) for v in rng.integers(0, 1 << 24, size=MAX_H)]
            out.write(f"V {first} {last} " + " ".join(str(v) for v in side) + " "
                      + " ".join(str(v) for v in accs[b]) + "\n")
        beats = []
        header = qidx | (found << 32) | (nsel << 48) | (flags << 56)
        for h in range(MAX_H):
            if h < heads:
                header |= wsum[h] << (64 + 24 * h)
        beats.append(header)
        for b in range(idx_beats):
            words = [idx[16 * b + i] if 16 * b + i < k else 0xFFFF for i in range(16)]
            beats.append(le_beat(words))
        for b in range(value_beats):
            words = []
            for lane in range(LANES):
                channel = b * LANES + lane
                words.append(bf16_bits(accs[b][lane], scale) if channel < channels else 0)
            beats.append(le_beat(words))
        addr = out_addr + 256 * qidx
        out.write(f"W {addr:010x} {len(beats) - 1}\n")
        for beat in beats:
            out.write(f"D {beat:064x}\n")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)
    with open(args.out, "w") as out:
        segments = 0
        for kcode in (0, 1, 2):
            for c_log2 in (2, 3, 4, 5, 6):
                h_log2 = int(rng.integers(0, min(3, c_log2 - 2) + 1))
                out_addr = int(rng.integers(0, 1 << 31)) << 8
                write_segment(out, rng, kcode, c_log2, h_log2, random_scale(rng), out_addr,
                              int(rng.integers(4, 20)), int(rng.integers(0, 1000)))
                segments += 1
        write_segment(out, rng, 2, 6, 3, random_scale(rng), 0x40_0000_0000 - 256 * 200, 120, 0)
        segments += 1
        # Power-of-two scales keep the halfway patterns of the accumulators exact
        for scale in (fp32_bits(1.0), fp32_bits(-(2.0**-100)), fp32_bits(2.0**100)):
            write_segment(out, rng, 1, 6, 2, scale, int(rng.integers(0, 1 << 31)) << 8, 40, 0)
            segments += 1
        segments += 1
        write_segment(out, rng, 1, 6, 3, fp32_bits(-0.75), 0x12_3456_7800, 0, 0)
        segments += 1
        print(f"gen_vectors: wrote {segments} segments to {args.out}")


if __name__ == "__main__":
    main()
