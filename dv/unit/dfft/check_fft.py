#!/usr/bin/env python3
"""Compare the FFT outputs of the simulation with numpy.fft within the rounding bound."""

import sys

import numpy as np

BOUND = 16.0


def signed(v, bits):
    v = int(v, 16)
    return v - (1 << bits) if v >> (bits - 1) else v


def main():
    lines = open("fft_in.txt").read().split("\n")
    count = int(lines[0])
    out = [l.split() for l in open("fft_out.txt").read().split("\n") if l.strip()]
    if len(out) != count:
        print(f"expected {count} frames, got {len(out)}")
        return 1
    worst = 0.0
    for f in range(count):
        words = lines[1 + f].split()
        x = np.array([signed(words[2 * n], 10) + 1j * signed(words[2 * n + 1], 10) for n in range(64)])
        x[31:] = 0
        ref = np.fft.fft(x)
        got = np.array([signed(out[f][2 * k], 16) + 1j * signed(out[f][2 * k + 1], 16) for k in range(64)])
        worst = max(worst, float(np.max(np.abs(got - ref))))
    print(f"worst error against numpy.fft: {worst:.3f} (bound {BOUND})")
    return 0 if worst <= BOUND else 1


if __name__ == "__main__":
    sys.exit(main())
