#!/usr/bin/env python3
"""Writes seeded 3-bit snapshots and the job list for the acquisition harness."""

import argparse
import concurrent.futures
import json

import numpy as np

import stats_signal as sig


def write_trial(seed, trial, present, cn0):
    rng = np.random.default_rng([seed, trial])
    truth = sig.draw_truth(rng)
    quant = sig.snapshot_3bit(truth, cn0, rng, signal=present)
    sig.write_snapshot(f"snap_{trial:04d}.hex", sig.snapshot_bytes(quant))
    code_bin, dopp_bin = sig.truth_bins(truth)
    truth.pop("bits")
    return dict(trial=trial, present=present, cn0=cn0, seed=seed, code_bin=code_bin, dopp_bin=dopp_bin,
                **truth)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--trials", type=int, default=100)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--cn0", type=float, default=40.0)
    parser.add_argument("--absent", type=int, default=0, help="trials from this index on are noise only")
    parser.add_argument("--noise-only", action="store_true")
    parser.add_argument("--nc", type=int, default=10)
    parser.add_argument("--alpha", type=float, default=2.5)
    parser.add_argument("--tests", type=int, nargs=3, default=(3, 2, 3), metavar=("A", "B", "V"))
    parser.add_argument("--peaks", type=int, default=2)
    args = parser.parse_args()

    sig.check_code_tables()
    alpha_q = int(round(args.alpha * 4096))
    present = [not args.noise_only and not (args.absent and trial >= args.absent)
               for trial in range(args.trials)]
    with concurrent.futures.ProcessPoolExecutor(max_workers=3) as pool:
        truths = list(pool.map(write_trial, [args.seed] * args.trials, range(args.trials), present,
                               [args.cn0] * args.trials))
    with open("jobs.txt", "w") as jobs:
        for truth in truths:
            init_b = sig.ca_code_cfg(truth["prn"])["init_b"]
            jobs.write(f"{truth['trial']} {init_b:x} {args.nc} {alpha_q} {args.tests[0]} {args.tests[1]} "
                       f"{args.tests[2]} {args.peaks}\n")
            truth.update(alpha=args.alpha, nc=args.nc, tests=args.tests, peaks=args.peaks)
    with open("truth.json", "w") as out:
        json.dump(truths, out, indent=1)


if __name__ == "__main__":
    main()
