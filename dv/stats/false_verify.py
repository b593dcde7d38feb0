#!/usr/bin/env python3
"""False verification of noise-only peaks on the bit-exact acquisition model."""

import argparse
import concurrent.futures
import math
import pathlib
import sys

import numpy as np
from scipy import stats

HERE = pathlib.Path(__file__).resolve().parent
sys.path[:0] = [str(HERE), str(HERE.parents[0] / "model")]
import gnl_acq_model as acq  # noqa: E402
import model_detect  # noqa: E402
import stats_signal as sig  # noqa: E402

LANES = 128
CODE_BINS = 2 * sig.CODE_CHIPS
SNAP_MS = 20
STEADY_MS = 19
STEADY_LEVEL = 2.0
STEADY_MARGIN = 2.0


def test_crossing(alpha, v_ms):
    """Probability that a noise cell of a V ms test crosses R = alpha x floor (the Erlang tail)."""
    return float(stats.gamma.sf(alpha * v_ms, v_ms))


def false_verification(alpha, a_tests, b_needed, v_ms):
    """Probability that a noise-only peak crosses in at least B of its A tests."""
    p = test_crossing(alpha, v_ms)
    return sum(math.comb(a_tests, i) * p ** i * (1 - p) ** (a_tests - i) for i in range(b_needed, a_tests + 1))


def steady_expected(cells=CODE_BINS * 64):
    """Noise cells whose mean over STEADY_MS milliseconds exceeds STEADY_LEVEL floors."""
    return cells * float(stats.gamma.sf(STEADY_LEVEL * STEADY_MS, STEADY_MS))


def steady_cells(levels, prn):
    """Cells above STEADY_LEVEL floors on average over the snapshot, in double precision. Noise that repeats
    every millisecond (an offset, or a residue locked to an interferer) raises this count."""
    replica = np.fft.fft(model_detect.half_chip_replica(prn))
    m = sig.MS_SAMPLES
    mean = np.zeros((64, m))
    for ms in range(STEADY_MS):
        cells = np.abs(model_detect.ms_cells(levels[ms * m:(ms + 1) * m], replica)) ** 2
        mean += cells / cells.mean()
    return int((mean / STEADY_MS > STEADY_LEVEL).sum())


def snapshot_levels(seed, index):
    """Levels of a noise-only 3-bit snapshot, drawn as the detection trials draw theirs."""
    rng = np.random.default_rng([seed, index])
    truth = sig.draw_truth(rng)
    data = sig.snapshot_bytes(sig.snapshot_3bit(truth, 0.0, rng, signal=False))
    padded = np.zeros(sig.SNAP_WORDS * 32, dtype=np.uint8)
    padded[:len(data)] = data
    words = [int.from_bytes(padded[32 * a:32 * (a + 1)].tobytes(), "little") for a in range(sig.SNAP_WORDS)]
    return acq.snapshot_levels(words), truth["prn"]


def snapshot_counts(seed, index, alpha_q, a_tests, b_needed, v_ms, first_ms):
    """Every cell of the test windows taken as a peak: its tests run as gnl_det runs them."""
    levels, prn = snapshot_levels(seed, index)
    steady = steady_cells((levels[0] + 1j * levels[1]) * (1 - levels[2]), prn)
    chips = acq.code_buffer(sig.ca_code_cfg(prn), sig.CODE_CHIPS)
    passed = np.zeros((CODE_BINS // LANES + 1, LANES, 64), dtype=np.int64)
    crossings = 0
    cells = 0
    for window in range(passed.shape[0]):
        start = window * LANES
        for test in range(a_tests):
            part_i, part_q = acq.pass_partials(levels, chips, start, v_ms, first_ms + test * v_ms, 0, LANES,
                                               sig.CODE_CHIPS)
            values = acq.pass_cells(part_i, part_q)
            _, threshold = acq.floor_and_threshold(values, np.ones(LANES, dtype=bool), alpha_q)
            crossed = values > threshold
            passed[window] += crossed
            crossings += int(crossed.sum())
            cells += crossed.size

    # Bins past 2,045 repeat the first ones, so they are left out
    peaks = passed.reshape(-1, 64)[:CODE_BINS]
    verified = int((peaks >= b_needed).sum())
    return crossings, cells, verified, peaks.shape[0] * 64, steady


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--seed", type=int, default=61)
    parser.add_argument("--snapshots", type=int, default=32)
    parser.add_argument("--alpha", type=float, default=2.5)
    parser.add_argument("--tests", type=int, nargs=3, default=(3, 2, 3), metavar=("A", "B", "V"))
    parser.add_argument("--nc", type=int, default=10)
    parser.add_argument("--tolerance", type=float, default=0.10)
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--result", default="model_result.txt")
    args = parser.parse_args()

    a_tests, b_needed, v_ms = args.tests
    if args.nc + a_tests * v_ms > SNAP_MS:
        sys.exit("the tests must fit in the snapshot after the search")
    alpha_q = int(round(args.alpha * 4096))
    alpha = alpha_q / 4096

    with concurrent.futures.ProcessPoolExecutor(max_workers=args.jobs) as pool:
        rows = list(pool.map(snapshot_counts, [args.seed] * args.snapshots, range(args.snapshots),
                             [alpha_q] * args.snapshots, [a_tests] * args.snapshots,
                             [b_needed] * args.snapshots, [v_ms] * args.snapshots, [args.nc] * args.snapshots))
    crossings, cells, verified, peaks = (sum(r[k] for r in rows) for k in range(4))

    # Against the closed forms
    lines = []
    failed = 0
    p_test = test_crossing(alpha, v_ms)
    p_false = false_verification(alpha, a_tests, b_needed, v_ms)
    for label, seen, count, want in (("test crossing", crossings, cells, p_test),
                                     (f"{b_needed} of {a_tests} false verification", verified, peaks, p_false)):
        rate = seen / count
        ok = abs(rate / want - 1) <= args.tolerance
        failed += not ok
        lines.append(f"{'PASS' if ok else 'FAIL'} {label}, alpha {alpha:g}, V = {v_ms} ms: {seen}/{count} = "
                     f"{rate:.4e}, closed form {want:.4e}, ratio {rate / want:.3f} "
                     f"(within {100 * args.tolerance:.0f}%)")
    steady = [r[4] for r in rows]
    limit = STEADY_MARGIN * steady_expected()
    ok = max(steady) <= limit
    failed += not ok
    lines.append(f"{'PASS' if ok else 'FAIL'} cells above {STEADY_LEVEL:g} floors over {STEADY_MS} ms: "
                 f"{min(steady)} to {max(steady)} per snapshot, closed form {steady_expected():.1f}, "
                 f"limit {limit:.0f}")
    per_snapshot = [r[2] / r[3] / p_false for r in rows]
    lines.append(f"per-snapshot ratio of false verifications to the closed form: mean {np.mean(per_snapshot):.3f}, "
                 f"standard error {np.std(per_snapshot, ddof=1) / math.sqrt(len(rows)):.3f} over {len(rows)} "
                 f"snapshots")
    lines.append("all checks passed" if not failed else f"{failed} checks failed")
    text = "\n".join(lines) + "\n"
    print(text, end="")
    pathlib.Path(args.result).write_text(text)
    return 0


if __name__ == "__main__":
    sys.exit(main())
