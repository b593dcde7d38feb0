#!/usr/bin/env python3
"""Write a front-end sample file for the top-level testbench."""

import argparse
import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[1] / "model"))
import gnl_signal as sig  # noqa: E402


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", default="samples.txt")
    parser.add_argument("--count", type=int, default=8192)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--mode", choices=("raw", "rf"), default="raw")
    parser.add_argument("--sigma", type=float, default=2.0, help="noise per part, ADC steps")
    parser.add_argument("--dc", type=float, nargs=2, default=(0.0, 0.0), help="L1 I and Q offset, ADC steps")
    parser.add_argument("--prn", type=int, default=0)
    parser.add_argument("--cn0", type=float, default=45.0)
    parser.add_argument("--doppler", type=float, default=0.0)
    parser.add_argument("--code-phase", type=float, default=0.0)
    parser.add_argument("--tone-db", type=float, default=None)
    parser.add_argument("--tone-hz", type=float, default=1.0e6)
    parser.add_argument("--pulse-duty", type=float, default=0.0)
    parser.add_argument("--pulse-period", type=int, default=4092)
    parser.add_argument("--marks", type=int, nargs="*", default=[])
    args = parser.parse_args()

    rng = np.random.default_rng(args.seed)
    bands = []
    for band in range(2):
        x = sig.noise(rng, args.count, args.sigma)
        if band == 0:
            x = x + complex(*args.dc)
            if args.prn:
                x = x + sig.gps_signal(args.count, args.prn, args.cn0, args.doppler, args.code_phase,
                                       sigma=args.sigma)
            if args.tone_db is not None:
                amp = sig.amplitude_for_tone(args.tone_db, args.sigma)
                x = x + sig.tone(args.count, args.tone_hz, amp)
            if args.pulse_duty > 0:
                x = x + sig.pulses(args.count, args.pulse_period, args.pulse_duty, 40 * args.sigma, rng)
        if args.mode == "raw":
            bands.append(sig.adc_codes(x, 1.0))
        else:
            bands.append(sig.rf_units(x))
    sig.write_sample_file(args.out, bands[0][0], bands[0][1], bands[1][0], bands[1][1], args.marks)
    return 0


if __name__ == "__main__":
    sys.exit(main())
