#!/usr/bin/env python3
"""Vectors for the FFT testbench: random, full-scale and impulse lanes."""

import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import dfft_model as model  # noqa: E402

FRAMES = 200


def main():
    rng = np.random.default_rng(20261)
    frames = []
    for n in range(31):
        re = np.zeros(31, dtype=np.int64)
        im = np.zeros(31, dtype=np.int64)
        re[n] = 511 if n % 2 else -512
        im[n] = -300 + 17 * n
        frames.append((re, im))
    frames.append((np.full(31, -512), np.full(31, -512)))
    frames.append((np.full(31, 511), np.full(31, -512)))
    while len(frames) < FRAMES:
        scale = int(rng.choice([8, 64, 512]))
        frames.append((rng.integers(-scale, scale, 31), rng.integers(-scale, scale, 31)))

    with open("fft_in.txt", "w") as fin, open("fft_exp.txt", "w") as fexp:
        fin.write(f"{len(frames)}\n")
        for re, im in frames:
            # points 31..63 carry junk that the FFT must ignore
            pre = list(re) + list(rng.integers(-512, 512, 33))
            pim = list(im) + list(rng.integers(-512, 512, 33))
            fin.write(" ".join(f"{int(v) & 0x3ff:03x}" for pair in zip(pre, pim) for v in pair) + "\n")
            xr, xi = model.fft64(pre, pim)
            fexp.write(" ".join(f"{int(xr[k]) & 0xffff:04x} {int(xi[k]) & 0xffff:04x}" for k in range(64)) + "\n")
            # the model itself against floating point
            ref = np.fft.fft(np.concatenate([np.asarray(re) + 1j * np.asarray(im), np.zeros(33)]))
            err = np.max(np.abs(xr + 1j * xi - ref))
            if err > 16.0:
                print(f"model error {err} above bound")
                return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
