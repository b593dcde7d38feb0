#!/usr/bin/env python3
"""Floating-point correlator and noncentral chi-square prediction of the detection figure."""

import argparse
import concurrent.futures
import json
import math

import numpy as np
from scipy import integrate
from scipy.stats import gamma, ncx2, norm

import stats_signal as sig

M = sig.MS_SAMPLES
PARTIAL = 66
PARTIALS = 31
FFT_N = 64
LANES = 128


def half_chip_replica(prn):
    """+1/-1 replica indexed by half-chip, as the lanes read the code buffer."""
    chips = 1.0 - 2.0 * sig.ca_code(prn).astype(np.float64)
    return chips[np.arange(M) // 2]


def ms_cells(x, replica_fft):
    """|FFT|^2 of the zero-padded partials of one millisecond for every code bin, shape (64, M)."""
    blocks = np.zeros((PARTIALS, M), dtype=np.complex128)
    for j in range(PARTIALS):
        blocks[j, j * PARTIAL:(j + 1) * PARTIAL] = x[j * PARTIAL:(j + 1) * PARTIAL]
    # partial_j(b) = sum_m x_j[m] c[(m + b) mod M], a circular cross-correlation
    partials = np.fft.ifft(np.conj(np.fft.fft(np.conj(blocks), axis=1)) * replica_fft, axis=1)
    spectrum = np.fft.fft(partials, n=FFT_N, axis=0)
    return spectrum


def near_cells(x, replica, bins):
    """The same cells as ms_cells for a few code bins only, shape (64, len(bins)), by direct correlation."""
    index = (np.arange(M)[None, :] + np.asarray(bins)[:, None]) % M
    partials = (x[None, :] * replica[index]).reshape(len(bins), PARTIALS, PARTIAL).sum(axis=2)
    return np.fft.fft(partials, n=FFT_N, axis=1).T


def search_cells(spectra, first_ms, count):
    return sum(np.abs(spectra[ms]) ** 2 for ms in range(first_ms, first_ms + count))


def float_trial(spectra, truth):
    """Max selection over all cells, then A-of-B verification, in double precision."""
    a_tests, b_needed, v_ms = truth["tests"]
    nc = truth["nc"]
    cells = search_cells(spectra, 0, nc)
    best_d = np.argmax(cells, axis=0)
    best_v = cells[best_d, np.arange(M)]
    peaks = []
    for b in np.argsort(-best_v):
        if all(min((b - p) % M, (p - b) % M) > 1 for p, _ in peaks):
            peaks.append((int(b), int(best_d[b])))
        if len(peaks) == 4:
            break
    for b, k in peaks[:truth["peaks"]]:
        lanes = (b - LANES // 2 + np.arange(LANES)) % M
        crossed = 0
        for t in range(a_tests):
            test = search_cells(spectra, nc + t * v_ms, v_ms)[:, lanes]
            crossed += test[k, LANES // 2] > truth["alpha"] * test.mean()
        if crossed >= b_needed:
            return b, (k - FFT_N if k >= FFT_N // 2 else k)
    return None


def quantizer_efficiency():
    """Signal-to-noise efficiency of the 3-bit requantizer at its target step (Bussgang gain)."""
    z = norm.isf(sig.OUTER_SHARE / 2) / 3
    edges = np.array([0, z, 2 * z, 3 * z, np.inf])
    levels = np.array([1, 3, 5, 7])
    p = norm.cdf(edges[1:]) - norm.cdf(edges[:-1])
    mean_xq = 2 * np.sum(levels * (norm.pdf(edges[:-1]) - norm.pdf(edges[1:])))
    mean_q2 = 2 * np.sum(levels ** 2 * p)
    return mean_xq ** 2 / mean_q2


def signal_lambdas(truth, replica):
    """Noncentrality of the search cells around the truth and of each verification test."""
    a_tests, _, v_ms = truth["tests"]
    nc = truth["nc"]
    amplitude = math.sqrt(10 ** (truth["cn0"] / 10) / sig.ACQ_RATE)
    bits = sig.draw_truth(np.random.default_rng([truth["seed"], truth["trial"]]))["bits"]
    s = sig.signal_samples(dict(truth, bits=bits), sig.SNAP_SAMPLES, sig.ACQ_RATE, amplitude)
    scale = 2.0 / (PARTIALS * PARTIAL)
    code0 = int(round(truth["code_bin"])) % M
    dopp0 = int(round(truth["dopp_bin"]))
    near = [(code0 + db) % M for db in (-1, 0, 1)]
    dopps = [(dopp0 + dd) % FFT_N for dd in (-1, 0, 1)]
    search = np.zeros((3, 3))
    tests = np.zeros((a_tests, 3, 3))
    for ms in range(nc + a_tests * v_ms):
        power = np.abs(near_cells(s[ms * M:(ms + 1) * M], replica, near)[dopps]) ** 2 * scale
        if ms < nc:
            search += power
        else:
            tests[(ms - nc) // v_ms] += power
    return search, tests


def theory_trial(truth, replica, eta):
    """Parallel search of "Performance of low-complexity code acquisition for direct-sequence spread
    spectrum systems" (Yu and Collings), section 3.1: maximum selection with every cell taken as
    independent, a second chance when one noise cell beats the signal, then B of A tests."""
    a_tests, b_needed, v_ms = truth["tests"]
    nc, alpha = truth["nc"], truth["alpha"]
    cells = M * FFT_N
    y = np.linspace(0, 8 * nc + 200, 4001)
    noise_cdf = gamma.cdf(y, nc, scale=2)
    noise_max = noise_cdf ** cells
    noise_second = noise_max + cells * (1 - noise_cdf) * noise_cdf ** (cells - 1)
    search, tests = signal_lambdas(truth, replica)
    hit_cdf = np.prod([ncx2.cdf(y, 2 * nc, eta * lam) for lam in search.ravel()], axis=0)
    hit_pdf = np.gradient(hit_cdf, y)
    selected = integrate.trapezoid(hit_pdf * noise_second, y)
    peak = np.unravel_index(np.argmax(search), search.shape)
    cross = [ncx2.sf(2 * alpha * v_ms, 2 * v_ms, eta * tests[t][peak]) for t in range(a_tests)]
    verify = sum(math.prod(cross[t] if (mask >> t) & 1 else 1 - cross[t] for t in range(a_tests))
                 for mask in range(1 << a_tests) if bin(mask).count("1") >= b_needed)
    return selected * verify


def model_trial(truth):
    replica = half_chip_replica(truth["prn"])
    replica_fft = np.fft.fft(replica)
    levels = sig.snapshot_levels(sig.read_snapshot(f"snap_{truth['trial']:04d}.hex"))
    a_tests, _, v_ms = truth["tests"]
    spectra = [ms_cells(levels[ms * M:(ms + 1) * M], replica_fft)
               for ms in range(truth["nc"] + a_tests * v_ms)]
    verified = float_trial(spectra, truth)
    code0, dopp0 = round(truth["code_bin"]) % M, round(truth["dopp_bin"])
    hit = (verified is not None and min((verified[0] - code0) % M, (code0 - verified[0]) % M) <= 1
           and abs(verified[1] - dopp0) <= 1)
    return hit, theory_trial(truth, replica, quantizer_efficiency())


def report(truths, rtl_rate=None, jobs=3):
    with concurrent.futures.ProcessPoolExecutor(max_workers=jobs) as pool:
        outcome = list(pool.map(model_trial, truths))
    hits = np.array([h for h, _ in outcome])
    theory = float(np.mean([p for _, p in outcome]))
    count = len(truths)
    eta = quantizer_efficiency()
    print(f"float correlator on the same snapshots: {hits.sum()}/{count} = {100 * hits.mean():.1f}%")
    print(f"ncx2 prediction: {100 * theory:.1f}% (3-bit loss {-10 * math.log10(eta):.2f} dB)")
    if rtl_rate is not None:
        sigma = math.sqrt(max(theory * (1 - theory), 1e-4) / count)
        print(f"RTL {100 * rtl_rate:.1f}% against the prediction: {(rtl_rate - theory) / sigma:+.1f} sigma")
    return hits, theory


def theory_at(truth, cn0):
    return theory_trial(dict(truth, cn0=cn0), half_chip_replica(truth["prn"]), quantizer_efficiency())


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--truth", default="truth.json")
    parser.add_argument("--sweep", type=float, nargs="*", help="theory only, at these C/N0 in dB-Hz")
    args = parser.parse_args()
    truths = json.load(open(args.truth))
    if not args.sweep:
        report(truths)
        return
    with concurrent.futures.ProcessPoolExecutor(max_workers=3) as pool:
        for cn0 in args.sweep:
            figure = np.mean(list(pool.map(theory_at, truths, [cn0] * len(truths))))
            print(f"{cn0:.1f} dB-Hz: ncx2 prediction {100 * figure:.1f}%")


if __name__ == "__main__":
    main()
