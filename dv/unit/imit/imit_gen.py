#!/usr/bin/env python3
"""Stimulus and expected results for the gnl_imit unit tests."""

import argparse
import sys
import pathlib

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))
from imit_model import Imit  # noqa: E402

FS = 40.92e6
L1_BAND = 4.092e6
PULSE_WIDTH = 41
PULSE_PERIOD = 410


def adc(x):
    """4-bit mid-rise ADC, then the core format (1/16 step)."""
    code_i = np.clip(np.floor(x.real), -8, 7).astype(int)
    code_q = np.clip(np.floor(x.imag), -8, 7).astype(int)
    return 16 * code_i + 8, 16 * code_q + 8


def tone_and_noise(rng, n, freq, amp, tone_db):
    """A tone tone_db above the noise power in the 4.092 MHz band."""
    noise_power = amp ** 2 / 10 ** (tone_db / 10) * (FS / L1_BAND)
    sigma = np.sqrt(noise_power / 2)
    phase = 2 * np.pi * np.cumsum(freq) / FS
    noise = sigma * (rng.standard_normal(n) + 1j * rng.standard_normal(n))
    return amp * np.exp(1j * phase) + noise


def pulses(n, start, amp, freq):
    t = np.arange(n)
    on = ((t - start) % PULSE_PERIOD) < PULSE_WIDTH
    return on * amp * np.exp(2j * np.pi * freq * t / FS)


def gaps(rng, n):
    """Mostly back to back at three cycles, with random and long gaps."""
    gap = np.full(n, 3)
    pick = rng.random(n)
    gap[pick > 0.5] = rng.integers(4, 13, n)[pick > 0.5]
    gap[pick > 0.995] = rng.integers(20, 120, n)[pick > 0.995]
    return gap


def scenario(name, rng):
    cfg = dict(blank_en=0, blank_thresh=0, blank_holdoff=0, notch_en=[0, 0], notch_track=[0, 0],
               notch_freq_init=[0, 0], notch_mu_log2=4, notch_rho_log2=6)
    if name == "blank":
        n = 12000
        x = 2.0 * (rng.standard_normal(n) + 1j * rng.standard_normal(n))
        x += pulses(n, 100, 20.0, 1.5e6)
        i, q = adc(x)
        # Directed edge values around the threshold
        edge = [100, 101, -100, -101, -104, 104, 88, -88, 511, -512, 0, 99]
        for k, value in enumerate(edge):
            i[60 + 3 * k] = value
            q[61 + 3 * k] = value
        cfg.update(blank_en=1, blank_thresh=100, blank_holdoff=4, notch_en=[1, 1],
                   notch_track=[1, 1], notch_freq_init=[0, 0x4000])
        truth = np.zeros(n)
    elif name == "holdoff":
        n = 6000
        x = 1.5 * (rng.standard_normal(n) + 1j * rng.standard_normal(n))
        x += pulses(n, 7, 12.0, -0.8e6)
        i, q = adc(x)
        cfg.update(blank_en=1, blank_thresh=96, blank_holdoff=255)
        truth = np.zeros(n)
    elif name in ("tone", "sweep", "sweep_fast", "appear", "fixed"):
        n = 40920
        if name == "sweep":
            freq = np.linspace(0.2e6, 1.2e6, n)
        elif name == "sweep_fast":
            freq = np.linspace(-1.8e6, 1.8e6, n)
        elif name == "appear":
            freq = np.concatenate([np.full(n // 2, -0.6e6), np.linspace(-0.6e6, -0.1e6, n - n // 2)])
        else:
            freq = np.full(n, 1.1e6)
        x = tone_and_noise(rng, n, freq, 6.0, 30.0)
        if name == "appear":
            x[:n // 4] -= 6.0 * np.exp(2j * np.pi * np.cumsum(freq[:n // 4]) / FS)
        i, q = adc(x)
        if name == "fixed":
            cfg.update(notch_en=[1, 0], notch_track=[0, 1],
                       notch_freq_init=[round(1.1e6 / FS * 65536), 0x2000])
        else:
            cfg.update(notch_en=[1, 1], notch_track=[1, 1], notch_freq_init=[0, 0])
        truth = freq
    else:
        sys.exit(f"unknown scenario {name}")
    return cfg, i, q, truth


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("scenario")
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)
    cfg, i, q, truth = scenario(args.scenario, rng)
    gap = gaps(rng, len(i))

    model = Imit(cfg)
    with open("imit_cfg.txt", "w") as out:
        fields = [cfg["blank_en"], cfg["blank_thresh"], cfg["blank_holdoff"],
                  cfg["notch_en"][0], cfg["notch_en"][1], cfg["notch_track"][0],
                  cfg["notch_track"][1], cfg["notch_freq_init"][0], cfg["notch_freq_init"][1],
                  cfg["notch_mu_log2"], cfg["notch_rho_log2"], len(i)]
        out.write(" ".join(str(int(v)) for v in fields) + "\n")
    with open("imit_stim.txt", "w") as stim, open("imit_exp.txt", "w") as exp:
        for k in range(len(i)):
            blank, out_i, out_q = model.step(int(i[k]), int(q[k]))
            stim.write(f"{gap[k]} {int(i[k])} {int(q[k])}\n")
            exp.write(f"{int(blank)} {out_i} {out_q}\n")
        status = model.status()
        exp.write(f"{status['blank_count']} {status['notch_freq'][0]} {status['notch_freq'][1]} "
                  f"{status['notch_depth'][0]} {status['notch_depth'][1]}\n")
    np.save("imit_truth.npy", truth)
    np.save("imit_in.npy", i + 1j * q)
    print(f"scenario {args.scenario}: {len(i)} samples, model status {status}")


if __name__ == "__main__":
    main()
