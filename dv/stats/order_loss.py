#!/usr/bin/env python3
"""Search outcome of the top-level peak-order stimulus on the bit-exact models, and the DC loop's signal loss."""

import argparse
import concurrent.futures
import math
import pathlib
import sys

import numpy as np
from scipy.signal import lfilter

HERE = pathlib.Path(__file__).resolve().parent
sys.path[:0] = [str(HERE.parents[0] / "model")]
import gnl_acq_model as acq  # noqa: E402
import gnl_path as path  # noqa: E402
import gnl_signal as sig  # noqa: E402
import gnl_stats as st  # noqa: E402

# Stimulus of gen_acq_tests.py (order case) and where the top testbench puts it:
# file sample 0 reaches the core at SC 106 (its file_sc.txt), the capture starts at SC 40,920.
PRN = 3
CN0 = 48.0
DOPPLER = -1700.0
NOISE = 2.0
FILE_SC = 106
CAPTURE_SC = 40920
RQ_ACQ = 85
LANES = 8
JOB = dict(start_bin=0, bin_count=2046, nc_ms=1, a_tests=3, b_needed=2, v_ms=1, verify_peaks=2, alpha=0x4800,
           search_thresh_en=0, centre_rate=0, attempts=1)


def snapshot(seed, code, dc_shift):
    """Snapshot words of one stimulus through DC removal, decimation and the frozen 3-bit requantizer."""
    count = CAPTURE_SC + 20 * 40920 + 3000
    rng = np.random.default_rng(seed)
    x = sig.noise(rng, count, NOISE) + sig.gps_signal(count, PRN, CN0, DOPPLER, code, sigma=NOISE)
    l1_i, l1_q = sig.adc_codes(x, 1.0)
    l1_i[0], l1_q[0] = 3, -2

    # Rows indexed by SC, zero before the file arrives
    rows = CAPTURE_SC + 20 * 40920
    codes = np.zeros((rows, 2), dtype=np.int64)
    codes[FILE_SC:, 0] = l1_i[:rows - FILE_SC]
    codes[FILE_SC:, 1] = l1_q[:rows - FILE_SC]
    fe_i = path.dc_removal(codes[:, 0], dc_shift)
    fe_q = path.dc_removal(codes[:, 1], dc_shift)
    si, sq, sb = path.integrate(fe_i, fe_q, np.zeros(rows, dtype=np.int64), 20, 10)
    samples = path.Requantizer(freeze=1, manual=RQ_ACQ).run(si, sq, sb)
    first = CAPTURE_SC // 20
    return path.snapshot_words(samples[first:first + 40920])


def outcome(seed, code, dc_shift):
    levels = acq.snapshot_levels(snapshot(seed, code, dc_shift))
    chips = acq.code_buffer(acq.ca_code_cfg(PRN), 1023)
    result = acq.SearchModel(JOB, LANES, 1023, levels, chips, CAPTURE_SC).run()
    peaks = " ".join(f"({p['bin']}, {p['dopp']}, {p['value'] / result['floor']:.1f})" for p in result["peaks"])
    return (f"seed {seed} code {code} dc_shift {dc_shift}: {result['status']}, tests passed "
            f"{result['tests_passed']} of {result['tests_run']}, peaks (bin, Doppler, cell/floor) {peaks}")


def dc_loop_loss(dc_shift, code=1010.4):
    """Loss of the best 1 ms signal cell against the noise, DC loop on against off, in double precision."""
    count = 42 * 40920
    replica = st.replica_matrix(sig.ca_code(PRN))
    signal = sig.gps_signal(count, PRN, CN0, DOPPLER, code, sigma=NOISE)
    noise = sig.noise(np.random.default_rng(1), count, NOISE)
    ratios = []
    for shift in (0, dc_shift):
        def loop(x):
            if shift == 0:
                return x
            # Sample n takes off the estimate after sample n-2. The stimulus has no
            # pulses, so the loop never holds on a blanked sample here.
            gain = 2.0 ** -shift
            return x - lfilter([0, 0, gain], [1, gain - 1], x)
        s = loop(signal)[40920:].reshape(-1, 20).sum(axis=1)
        n = loop(noise)[40920:].reshape(-1, 20).sum(axis=1)
        cells = st.ms_cells(s[:2046], replica)
        ratios.append(cells.max() / (np.mean(np.abs(n) ** 2) * 2046))
    return ratios[1], 10 * math.log10(ratios[0] / ratios[1])


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--seeds", type=int, nargs=2, default=(38, 38), metavar=("FIRST", "LAST"))
    parser.add_argument("--code", type=float, default=1011.4)
    parser.add_argument("--dc-shift", type=int, default=4)
    parser.add_argument("--jobs", type=int, default=2)
    args = parser.parse_args()

    ratio, loss = dc_loop_loss(args.dc_shift, args.code)
    print(f"dc_shift {args.dc_shift}: best 1 ms signal cell {ratio:.1f} times the noise mean, "
          f"{loss:.2f} dB below the loop off, corner {40.92e6 * 2.0 ** -args.dc_shift / (2 * math.pi) / 1e3:.1f} kHz")
    seeds = range(args.seeds[0], args.seeds[1] + 1)
    with concurrent.futures.ProcessPoolExecutor(max_workers=args.jobs) as pool:
        for line in pool.map(outcome, seeds, [args.code] * len(seeds), [args.dc_shift] * len(seeds)):
            print(line, flush=True)
    return 0


if __name__ == "__main__":
    sys.exit(main())
