#!/usr/bin/env python3
"""Stimulus table and control file for the gnl_dec unit tests."""

import argparse
import json
import sys

import numpy as np

TABLE = 50000
SCENARIOS = {
    # samples, capture starts, restart, requantizer settings (loop_log2, target, freeze, manual)
    "stream": dict(samples=200000, cap=[-1, -1], restart=-1,
                   rq=[[6, 5160, 0, 0], [4, 5160, 0, 0], [8, 3000, 0, 0]]),
    "capture": dict(samples=1000000, cap=[0, 123457], restart=60000,
                    rq=[[5, 5160, 0, 0], [3, 6000, 0, 0], [7, 5160, 0, 0]]),
    "freeze": dict(samples=100000, cap=[-1, -1], restart=-1,
                   rq=[[6, 5160, 1, 40], [4, 5160, 1, 0], [0, 65535, 0, 0]]),
    # A restart with a sample in the next cycle aborts the first capture, and a
    # core reset lands while the second is writing. The first sample after the
    # reset comes with a capture start, which must wait for SC 40,920.
    "reset": dict(samples=1070000, cap=[0, 60001], restart=50000, tight=1,
                  reset=200000, reset_capture=1,
                  rq=[[5, 5160, 0, 0], [3, 6000, 0, 0], [7, 5160, 0, 0]]),
}


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("scenario", choices=sorted(SCENARIOS))
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    sc = SCENARIOS[args.scenario]
    rng = np.random.default_rng(args.seed)

    gap = np.full(TABLE, 3)
    pick = rng.random(TABLE)
    gap[pick > 0.6] = rng.integers(4, 11, TABLE)[pick > 0.6]
    gap[pick > 0.998] = rng.integers(20, 200, TABLE)[pick > 0.998]

    def band(sigma):
        i = np.clip(np.round(rng.normal(0, sigma, TABLE)), -512, 511).astype(int)
        q = np.clip(np.round(rng.normal(0, sigma, TABLE)), -512, 511).astype(int)
        burst = np.convolve(rng.random(TABLE) < 0.004, np.ones(12), mode="same") > 0
        # Full-scale values at a few points test the sum widths
        i[rng.integers(0, TABLE, 50)] = 511
        q[rng.integers(0, TABLE, 50)] = -512
        return i, q, burst.astype(int)

    l1i, l1q, l1b = band(40.0)
    l5i, l5q, l5b = band(25.0)
    with open("dec_tab.txt", "w") as out:
        out.write(f"{TABLE}\n")
        for k in range(TABLE):
            out.write(f"{gap[k]} {l1i[k]} {l1q[k]} {l1b[k]} {l5i[k]} {l5q[k]} {l5b[k]}\n")
    with open("dec_ctl.txt", "w") as out:
        out.write(f"{sc['samples']} {sc['cap'][0]} {sc['restart']} {sc['cap'][1]} "
                  f"{sc.get('reset', -1)} {sc.get('tight', 0)} {sc.get('reset_capture', 0)}\n")
        for rq in sc["rq"]:
            out.write(" ".join(str(v) for v in rq) + "\n")
    with open("dec_scenario.json", "w") as out:
        json.dump(sc, out)
    print(f"scenario {args.scenario}: {sc['samples']} samples")


if __name__ == "__main__":
    sys.exit(main())
