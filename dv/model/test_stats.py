#!/usr/bin/env python3
"""Statistics of the floating-point correlator against detection theory."""

import argparse
import math
import pathlib
import sys

import numpy as np
from scipy import stats

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))
import gnl_checks as checks  # noqa: E402
import gnl_signal as sig  # noqa: E402
import gnl_stats as st  # noqa: E402

LANES = 128
SIGMA = 1.0


def pass_floors(cells):
    """Per-pass floor: the mean of each block of 128 code bins, as the detector measures it."""
    floors = np.empty(cells.shape[0])
    for start in range(0, cells.shape[0], LANES):
        floors[start:start + LANES] = cells[start:start + LANES].mean()
    return floors


def crossing_rate(chk, rng, replica, nc_ms, alpha, min_cells, quant_step):
    """Noise-only crossing rate with R = alpha x floor against the Erlang tail."""
    crossings = 0
    cells_seen = 0
    while cells_seen < min_cells:
        x = sig.noise(rng, nc_ms * st.MS_SAMPLES, SIGMA)
        if quant_step:
            x = st.quantize3(x, quant_step)
        cells = st.search(x.astype(np.complex64), replica, nc_ms)
        floors = pass_floors(cells)
        crossings += int((cells > alpha * floors[:, None]).sum())
        cells_seen += cells.size
    rate = crossings / cells_seen
    theory = st.crossing_probability(alpha * nc_ms, nc_ms)
    label = "3-bit" if quant_step else "float"
    chk.check(abs(rate / theory - 1) <= 0.25,
              f"H0 crossing rate NC={nc_ms} alpha={alpha} {label}: {rate:.5f} over {cells_seen} cells, "
              f"theory {theory:.5f} ({crossings} crossings)")


def h1_distribution(chk, rng, chips, nc_ms, cn0, trials):
    """The on-bin signal cell follows the scaled noncentral chi-square."""
    code_bin = 300
    row = st.replica_matrix(chips)[code_bin:code_bin + 1]
    samples = nc_ms * st.MS_SAMPLES
    clean = st.acq_signal(samples, 1, cn0, 0.0, code_bin, 0.3, SIGMA)
    mu = st.ms_cells(clean[:st.MS_SAMPLES], row)[0, 0]
    noise_cell = 2 * SIGMA ** 2 * st.MS_SAMPLES
    m = mu / noise_cell
    values = np.empty(trials)
    for trial in range(trials):
        x = clean + sig.noise(rng, samples, SIGMA)
        values[trial] = st.search(x, row, nc_ms)[0, 0] / noise_cell
    model = st.h1_cell(m, nc_ms)
    ks = stats.kstest(values, model.cdf)
    chk.check(ks.pvalue > 1e-3,
              f"H1 cell NC={nc_ms} at {cn0} dB-Hz: mean {values.mean():.2f}, ncx2 mean {model.mean():.2f}, "
              f"KS p={ks.pvalue:.3f}")
    return m


def detection_trials(chk, rng, chips, replica, trials, cn0, nc_ms, alpha_verify, a_tests, b_needed, v_ms,
                     verify_peaks, quant_step):
    """Maximum selection over all cells, then A-of-B verification on fresh ms."""
    detected = 0
    expected = 0.0
    fresh_ms = a_tests * v_ms
    for trial in range(trials):
        doppler = rng.uniform(-10e3, 10e3)
        code_bin = int(rng.integers(0, st.CODE_BINS))
        sub_bin = rng.uniform(-0.5, 0.5)
        phase = rng.uniform(0, 2 * np.pi)
        samples = (nc_ms + fresh_ms) * st.MS_SAMPLES
        clean = st.acq_signal(samples, 1, cn0, doppler, code_bin + sub_bin, phase, SIGMA)
        x = clean + sig.noise(rng, samples, SIGMA)
        if quant_step:
            x = st.quantize3(x, quant_step)
        x = x.astype(np.complex64)
        cells = st.search(x, replica, nc_ms)

        # Four-peak list, one code bin apart
        order = np.argsort(cells, axis=None)[::-1]
        peaks = []
        for flat in order:
            b, d = divmod(int(flat), st.FFT_N)
            if all(min(abs(b - p) % st.CODE_BINS, st.CODE_BINS - abs(b - p) % st.CODE_BINS) > 1 for p, _ in peaks):
                peaks.append((b, d))
            if len(peaks) == 4:
                break

        # Verification, each test on its own pass floor
        found = False
        for b, d in peaks[:verify_peaks]:
            window = (b - LANES // 2 + np.arange(LANES)) % st.CODE_BINS
            passed = 0
            for test in range(a_tests):
                start = (nc_ms + test * v_ms) * st.MS_SAMPLES
                test_cells = st.search(x[start:start + v_ms * st.MS_SAMPLES], replica[window], v_ms)
                if test_cells[LANES // 2, d] > alpha_verify * test_cells.mean():
                    passed += 1
            if passed >= b_needed:
                offset = abs(b - code_bin) % st.CODE_BINS
                doppler_bin = d if d < 32 else d - 64
                found = min(offset, st.CODE_BINS - offset) <= 1 and abs(doppler_bin * st.BIN_HZ - doppler) < st.BIN_HZ
                break
        detected += found

        # Theory for this trial's own signal loss
        near = [(code_bin + k) % st.CODE_BINS for k in (-1, 0, 1)]
        clean_cells = st.search(clean.astype(np.complex64), replica[near], 1)
        m = clean_cells.max() / (2 * SIGMA ** 2 * st.MS_SAMPLES)
        pd1 = st.max_selection_probability(st.h1_cell(m, nc_ms), nc_ms, cells.size - 1)
        p1 = st.h1_cell(m, v_ms).sf(alpha_verify * v_ms)
        expected += pd1 * st.verify_probability(p1, a_tests, b_needed)

    rate = detected / trials
    theory = expected / trials
    spread = 3 * math.sqrt(max(theory * (1 - theory), 0.01) / trials)
    label = "3-bit" if quant_step else "float"
    chk.check(abs(rate - theory) <= spread + 0.02,
              f"detection at {cn0} dB-Hz NC={nc_ms} {label}: {detected}/{trials}, theory {theory:.3f}")
    chk.check(rate >= 0.9, f"detection at {cn0} dB-Hz meets 90%: {rate:.2f}")


def acquisition_time(chk, rng):
    """Closed-form mean acquisition time against a Monte Carlo of the same chain."""
    for pd1, pd2, pf2 in ((0.9, 0.95, 0.05), (0.5, 0.8, 0.2), (0.99, 0.99, 0.01)):
        closed = st.mean_acquisition_time(pd1, pd2, pf2, 3, 100)
        times = st.simulate_acquisition_time(pd1, pd2, pf2, 3, 100, rng, 20000)
        error = abs(times.mean() / closed - 1)
        chk.check(error < 0.05, f"mean acquisition time PD1={pd1} PD2={pd2} PF2={pf2}: "
                  f"closed form {closed:.2f}, Monte Carlo {times.mean():.2f} dwells")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--seed", type=int, default=2026)
    parser.add_argument("--trials", type=int, default=100)
    parser.add_argument("--alpha-verify", type=float, default=2.5)
    parser.add_argument("--quick", action="store_true")
    parser.add_argument("--result", default="model_result.txt")
    args = parser.parse_args()

    rng = np.random.default_rng(args.seed)
    chips = sig.ca_code(1)
    replica = st.replica_matrix(chips).astype(np.float32)
    chk = checks.Checker()

    # Noise only
    crossing_rate(chk, rng, replica, 1, 4.5, 100_000, 0.0)
    crossing_rate(chk, rng, replica, 1, 4.5, 100_000, 0.6)
    if not args.quick:
        crossing_rate(chk, rng, replica, 10, 1.8, 100_000, 0.0)

    # Signal cell distribution and the paper's closed forms
    h1_distribution(chk, rng, chips, 1, 40.0, 300)
    h1_distribution(chk, rng, chips, 10, 40.0, 300)
    acquisition_time(chk, rng)

    # Detection at 40 dB-Hz, 1 ms coherent, 10 ms non-coherent, default verification
    trials = 20 if args.quick else args.trials
    detection_trials(chk, rng, chips, replica, trials, 40.0, 10, args.alpha_verify, 3, 2, 3, 2, 0.6)

    chk.write(args.result)
    return 1 if chk.failed else 0


if __name__ == "__main__":
    sys.exit(main())
