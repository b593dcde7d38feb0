#!/usr/bin/env python3
"""Snapshots, code and jobs for the acquisition harness, and the records the models expect."""

import argparse
import os
import sys

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
for sub in ("det", "acq", "code"):
    sys.path.insert(0, os.path.join(HERE, "..", sub))
import acq_model  # noqa: E402
import det_model  # noqa: E402
import gen_code  # noqa: E402

CODE_CHIPS = 1023
BINS = 2 * CODE_CHIPS
FS = 2.046e6
SNAP_SAMPLES = 1280 * 32
NUM_SNAPS = 5
BIN_HZ = 484.375
FIELDS = ["index", "kind", "tag", "centre_rate", "start_bin", "bin_count", "nc_ms", "a_tests", "b_needed",
          "v_ms", "verify_peaks", "alpha", "search_thresh_en", "new_capture", "handoff_en", "handoff_ch",
          "attempts", "attempt", "force_capture"]


def snapshot(rng, chips, code_bin, doppler_hz, cn0_dbhz, flip_sample=None, parity_sample=None):
    """C/A signal with carrier and code Doppler, noise, and 3-bit odd levels."""
    n = np.arange(SNAP_SAMPLES)
    # received chip at sample n is chip (n + code_bin) / 2, advanced by the code Doppler
    phase = (n + code_bin) / 2.0 + n / 2.0 * doppler_hz / 1575.42e6
    chip = np.asarray(chips)[np.floor(phase).astype(np.int64) % CODE_CHIPS]
    amp = np.sqrt(2 * 10 ** (cn0_dbhz / 10) / FS)
    data = np.ones(SNAP_SAMPLES)
    if flip_sample is not None:
        data[flip_sample:] = -1
    sig = amp * data * (1 - 2 * chip) * np.exp(2j * np.pi * doppler_hz * n / FS + 1j * rng.uniform(0, 6.28))
    x = sig + rng.normal(size=SNAP_SAMPLES) + 1j * rng.normal(size=SNAP_SAMPLES)
    level_i = np.clip(2 * np.floor(x.real / 0.6) + 1, -7, 7).astype(np.int64)
    level_q = np.clip(2 * np.floor(x.imag / 0.6) + 1, -7, 7).astype(np.int64)
    snap = acq_model.make_byte(level_i, level_q, np.zeros(SNAP_SAMPLES, dtype=np.int64))
    if parity_sample is not None:
        snap[parity_sample] ^= 0x80
    return snap


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--lanes", type=int, required=True)
    parser.add_argument("--case", required=True,
                        choices=["full", "exact", "midbin", "edge", "bitflip", "parity", "nc1", "nc24", "wrap"])
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--prn", type=int, default=7)
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)
    lanes = args.lanes

    chips = gen_code.direct_ca(args.prn)
    true_bin = int(rng.integers(0, BINS))
    k_true = 9
    doppler = k_true * BIN_HZ + 120.0
    cn0 = 47.0
    flip = parity = None
    if args.case == "midbin":
        doppler = (k_true + 0.5) * BIN_HZ
    elif args.case == "edge":
        k_true = -32
        doppler = -31.9 * BIN_HZ
    elif args.case == "bitflip":
        flip = 4 * BINS + 1000
    elif args.case == "parity":
        parity = 2 * BINS + 77
    if args.case == "exact":
        true_bin = 2040
    # the last pass crosses bin 2,045 and the signal sits on one of its wrapped lanes
    if args.case == "wrap":
        true_bin = 45 if lanes == 128 else 2
    # no Doppler bin, so the verification window stays on the true bin across the captures
    if args.case == "nc24":
        k_true = 0
        doppler = 120.0

    snaps = [snapshot(rng, chips, true_bin, doppler, cn0, flip, parity) for _ in range(NUM_SNAPS)]
    full = args.case == "full"
    start = 0 if full else (true_bin - 24) % BINS
    count = BINS if full else 64
    nc_ms, v_ms = 10, 3
    # 1 ms passes and tests back to back over 16 passes, as a full 128-lane search would run them
    if args.case == "nc1":
        start, count, nc_ms, v_ms = (true_bin - 70) % BINS, 16 * lanes, 1, 1
    # two passes of two segments each, every segment on its own capture
    if args.case == "nc24":
        start, count, nc_ms = (true_bin - 12) % BINS, 2 * lanes, 24
    if args.case == "wrap":
        start, count = (2000, 100) if lanes == 128 else (2036, 16)
    job = dict(index=1, kind=0, tag=0x200 + args.prn, centre_rate=0, start_bin=start, bin_count=count,
               nc_ms=nc_ms, a_tests=3, b_needed=2, v_ms=v_ms, verify_peaks=2, alpha=int(2.5 * 4096),
               search_thresh_en=0, new_capture=0, handoff_en=1, handoff_ch=5, attempts=1, attempt=0,
               force_capture=0, cap_abort=0, parity_at=0 if parity is not None else -1)

    with open("code_cfg.hex", "w") as f:
        f.write(f"{gen_code.pack_cfg(gen_code.ca_cfg(args.prn)):x}\n")
    for c, snap in enumerate(snaps, 1):
        with open(f"snap_{c}.hex", "w") as f:
            for word in range(1280):
                chunk = snap[word * 32:(word + 1) * 32]
                f.write("".join(f"{int(b):02x}" for b in reversed(chunk)) + "\n")
    with open("det_jobs.txt", "w") as f:
        f.write("1\n" + " ".join(str(job[k]) for k in FIELDS) + "\n")
    with open("truth.txt", "w") as f:
        f.write(f"{args.case} {true_bin} {k_true % 64} {lanes}\n")

    # Bit-exact expectation from the correlator and detection models, small builds only
    if lanes <= 8:
        det = det_model.DetModel(lanes, CODE_CHIPS)

        def source(model, job_):
            def partial(_bin, spec):
                p_start, p_nc, p_snap = spec
                snap = snaps[min(model.captures, len(snaps)) - 1]
                ms0 = p_snap - model.captures * det_model.SNAP_MS
                return acq_model.pass_partials(snap, chips, lanes, p_start, p_nc, ms0, job_["centre_rate"])
            partial.whole_pass = True
            return partial

        det.partial_source = source
        rec, ho = det.run_job(job)
        with open("det_expect.txt", "w") as fe:
            peaks = " ".join(f"{b} {k} {v}" for b, k, v in rec["peaks"])
            fe.write(f"res {rec['job']} {rec['tag']} {rec['status']} {rec['attempt']} {rec['saturated']} "
                     f"{rec['handoff']} {rec['capture_sc']} {peaks} {rec['floor']} {rec['threshold']} "
                     f"{rec['crossings']} {rec['tests_run']} {rec['tests_passed']} {rec['peaks_verified']}\n")
            if ho:
                fe.write(f"ho {ho['job']} {ho['ch']} {ho['code_bin']} {ho['dopp']} {ho['snap_sc']}\n")
            for p_start, p_nc, p_snap, p_resume, p_more in det.pass_log:
                fe.write(f"pass {p_start} {p_nc} {p_snap} {p_resume} {p_more}\n")
    return 0


if __name__ == "__main__":
    sys.exit(main())
