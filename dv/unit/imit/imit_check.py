#!/usr/bin/env python3
"""Notch figures from the simulated gnl_imit output: frequency error, depth, in-band suppression."""

import argparse
import sys

import numpy as np

FS = 40.92e6
L1_BAND = 4.092e6


def band_power(x):
    spectrum = np.fft.fft(x * np.hanning(len(x)))
    freq = np.fft.fftfreq(len(x), 1 / FS)
    return np.sum(np.abs(spectrum[np.abs(freq) <= L1_BAND / 2]) ** 2)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--max-freq-error", type=float, default=10e3, help="Hz, RMS over the second half")
    parser.add_argument("--min-suppression", type=float, default=25.0, help="dB in the 4.092 MHz band")
    args = parser.parse_args()

    trace = np.loadtxt("imit_trace.txt", dtype=np.int64, ndmin=2)
    out = np.loadtxt("imit_out.txt", dtype=np.int64, ndmin=2)
    truth = np.load("imit_truth.npy")
    x_in = np.load("imit_in.npy")
    n = len(truth)
    if len(trace) != n or len(out) != n:
        print(f"expected {n} outputs, got {len(out)}")
        return 1

    freq = np.where(trace[:, 0] >= 32768, trace[:, 0] - 65536, trace[:, 0]) * FS / 65536
    half = slice(n // 2, n)
    error = freq[half] - truth[half]
    rms = np.sqrt(np.mean(error ** 2))
    depth_db = trace[-1, 2] / 256 * 10 * np.log10(2)
    x_out = out[:, 1] + 1j * out[:, 2]
    suppression = 10 * np.log10(band_power(x_in[half]) / band_power(x_out[half]))
    print(f"notch 0: RMS frequency error {rms:.0f} Hz, worst {np.max(np.abs(error)):.0f} Hz, "
          f"reported depth {depth_db:.1f} dB, in-band power removed {suppression:.1f} dB")
    ok = rms <= args.max_freq_error and suppression >= args.min_suppression
    print("figures within limits" if ok else "figures outside limits")
    return 0 if ok else 1


if __name__ == "__main__":
    sys.exit(main())
