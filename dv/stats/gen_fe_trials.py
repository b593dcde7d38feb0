#!/usr/bin/env python3
"""Writes seeded 4-bit ADC streams with a tone or a pulse train for the sample path harness."""

import argparse
import json

import numpy as np

import stats_signal as sig

ADC_SAMPLES = 905_000

# Trials side by side in one run of the sample path harness (its PATHS)
HARNESS_PATHS = 4

# Tone 30 dB above the noise in the 4.092 MHz band, at the amplitude of the notch tests
TONE_AMPLITUDE = 6.0
TONE_NOISE = TONE_AMPLITUDE / np.sqrt(1000 * 4.092 / 40.92)

# Pulses of 41 in every 410 samples at +1.5 MHz and 20 ADC steps
PULSE_LENGTH = 41
PULSE_PERIOD = 410
PULSE_HZ = 1.5e6
PULSE_AMPLITUDE = 20.0
PULSE_NOISE = 2.0 * np.sqrt(2)


def draw(case, seed, trial):
    rng = np.random.default_rng([seed, trial])
    truth = sig.draw_truth(rng)
    if case == "tone":
        truth["tone_hz"] = float(rng.choice((-1, 1)) * rng.uniform(0.2e6, 1.5e6))
    else:
        truth["pulse_offset"] = int(rng.integers(0, PULSE_PERIOD))
    truth["interferer_phase"] = float(rng.uniform(0, 2 * np.pi))
    return truth, rng


def adc_codes(x):
    def part(v):
        return np.clip(np.floor(v), -8, 7).astype(np.int64) & 0xF
    return ((part(x.real) << 4) | part(x.imag)).astype(np.uint8)


def write_adc(case, seed, trial, cn0, present=True):
    """ADC stream of one trial in the harness format, one byte per sample (I high nibble)."""
    truth, rng = draw(case, seed, trial)
    n = np.arange(ADC_SAMPLES)
    noise_rms = TONE_NOISE if case == "tone" else PULSE_NOISE
    amplitude = noise_rms * np.sqrt(10 ** (cn0 / 10) / sig.ADC_RATE)
    x = noise_rms / np.sqrt(2) * (rng.standard_normal(ADC_SAMPLES) + 1j * rng.standard_normal(ADC_SAMPLES))
    if present:
        x += sig.signal_samples(truth, ADC_SAMPLES, sig.ADC_RATE, amplitude)
    if case == "tone":
        x += TONE_AMPLITUDE * np.exp(1j * (2 * np.pi * truth["tone_hz"] * n / sig.ADC_RATE
                                           + truth["interferer_phase"]))
    else:
        on = (n + truth["pulse_offset"]) % PULSE_PERIOD < PULSE_LENGTH
        x += on * PULSE_AMPLITUDE * np.exp(1j * (2 * np.pi * PULSE_HZ * n / sig.ADC_RATE
                                                 + truth["interferer_phase"]))
    adc_codes(x).tofile(adc_name(trial))


def adc_name(trial):
    return f"adc_{trial:04d}.bin"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--case", choices=("tone", "pulse"), required=True)
    parser.add_argument("--trials", type=int, default=100)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--cn0", type=float, default=42.0)
    parser.add_argument("--alpha", type=float, default=2.5)
    parser.add_argument("--nc", type=int, default=10)
    parser.add_argument("--absent", action="store_true", help="noise and interferer only, for false verification")
    parser.add_argument("--write", type=int, nargs="*", help="trials whose ADC file is written now, "
                        "by default those of the test's own harness run")
    args = parser.parse_args()

    sig.check_code_tables()
    truths = []
    with open("jobs.txt", "w") as jobs:
        for trial in range(args.trials):
            truth, _ = draw(args.case, args.seed, trial)
            init_b = sig.ca_code_cfg(truth["prn"])["init_b"]
            jobs.write(f"{trial} {init_b:x} {args.nc} {int(round(args.alpha * 4096))} 3 2 3 2\n")
            truth.pop("bits")
            truths.append(dict(trial=trial, present=not args.absent, cn0=args.cn0, alpha=args.alpha,
                               nc=args.nc, case=args.case, seed=args.seed, **truth))
    with open("truth.json", "w") as out:
        json.dump(truths, out, indent=1)
    if args.write is None:
        args.write = range(min(HARNESS_PATHS, args.trials))
    for trial in args.write:
        write_adc(args.case, args.seed, trial, args.cn0, not args.absent)


if __name__ == "__main__":
    main()
