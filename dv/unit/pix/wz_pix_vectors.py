#!/usr/bin/env python3
# =============================================================================
# wz_pix_vectors.py : Expected depth vectors for the pixel path testbenches
# =============================================================================
"""Writes hex vector files from the project's depth model.

conv.hex  : format, zfix, expected sample word
plane.hex : format, samples log2, quad, A, B, C, then 32 zfix and 32 sample words
"""

import argparse
import os
import sys

import numpy as np

sys.dont_write_bytecode = True
sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "model"))
import wz_formats as fm  # noqa: E402

FORMATS = [fm.FMT_D16, fm.FMT_D24S8, fm.FMT_D32FS8]


def sample_word(d, fmt):
    return (int(d) << 8) & 0xFFFFFFFF if fmt == fm.FMT_D24S8 else int(d)


def conv_values(rng, count):
    fixed = [0, 1, 2, 3, 0x7FFF_FFFF, 0x8000_0000, 0x8000_0001, 0xFFFF_FFFF, 0xFFFF_FFFE,
             1 << 32, 0xFFFF_FF80, 0xFFFF_FF7F, 0xFFFF_FF81, 0x00FF_FFFF, 0x0100_0000,
             0x0100_0001, 0x0100_0003, 0x0100_0002]
    # ties and near ties of the unorm roundings
    for n in (16, 24):
        for d in (0, 1, 2, 77, (1 << n) - 2, (1 << n) - 1):
            for delta in (-1, 0, 1):
                v = ((2 * d + 1) << 31) // ((1 << n) - 1) + delta
                if 0 <= v <= 1 << 32:
                    fixed.append(v)
    randoms = list(rng.integers(0, (1 << 32) + 1, size=count, dtype=np.int64))
    small = list(rng.integers(0, 1 << 12, size=count // 8, dtype=np.int64))
    return [int(v) for v in fixed + randoms + small]


def write_conv(path, rng, count):
    values = conv_values(rng, count)
    with open(path, "w", encoding="ascii") as out:
        for fmt in FORMATS:
            words = fm.zfix_to_format(np.array(values, dtype=np.int64), fmt)
            for v, d in zip(values, words):
                out.write(f"{fmt:x} {v:09x} {sample_word(d, fmt):08x}\n")


def random_plane(rng, kind):
    if kind == 0:
        # planes that stay near [0, 1] over the tile
        a = int(rng.integers(-(1 << 31), (1 << 33)))
        b = int(rng.integers(-(1 << 24), 1 << 24))
        c = int(rng.integers(-(1 << 24), 1 << 24))
    elif kind == 1:
        a = int(rng.integers(-(1 << 35), 1 << 35))
        b = int(rng.integers(-(1 << 31), 1 << 31))
        c = int(rng.integers(-(1 << 31), 1 << 31))
    else:
        a = int(rng.choice([-(1 << 35), (1 << 35) - 1, 0, 1 << 32]))
        b = int(rng.choice([-(1 << 31), (1 << 31) - 1, 0, 1]))
        c = int(rng.choice([-(1 << 31), (1 << 31) - 1, 0, -1]))
    return a, b, c


def write_plane(path, rng, count):
    with open(path, "w", encoding="ascii") as out:
        for index in range(count):
            fmt = FORMATS[index % 3]
            samples_log2 = (index // 3) % 4
            samples = 1 << samples_log2
            quad = int(rng.integers(0, 16))
            a, b, c = random_plane(rng, index % 5 if index % 5 < 3 else 0)
            sx, sy = fm.sample_offsets(samples)
            zfix = np.zeros(32, dtype=np.int64)
            words = np.zeros(32, dtype=np.int64)
            for pixel in range(4):
                morton = quad * 4 + pixel
                z = fm.plane_zfix(a, b, c, sx[morton], sy[morton])
                d = fm.zfix_to_format(z, fmt)
                for s in range(samples):
                    zfix[pixel * 8 + s] = z[s]
                    words[pixel * 8 + s] = sample_word(d[s], fmt)
            fields = [f"{fmt:x}", f"{samples_log2:x}", f"{quad:x}", f"{a & ((1 << 36) - 1):09x}",
                      f"{b & 0xFFFFFFFF:08x}", f"{c & 0xFFFFFFFF:08x}"]
            fields += [f"{int(v):09x}" for v in zfix]
            fields += [f"{int(w):08x}" for w in words]
            out.write(" ".join(fields) + "\n")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--count", type=int, default=4000)
    args = parser.parse_args()
    os.makedirs(args.out, exist_ok=True)
    rng = np.random.default_rng(args.seed)
    write_conv(os.path.join(args.out, "conv.hex"), rng, args.count)
    write_plane(os.path.join(args.out, "plane.hex"), rng, args.count // 4)


if __name__ == "__main__":
    main()
