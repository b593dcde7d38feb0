#!/usr/bin/env python3
"""Checks of the Galileo E1 test signal against the CBOC(6,1,1/11) and BOC(1,1) correlation shapes."""

import argparse
import math
import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))
import gnl_checks as checks  # noqa: E402
import gnl_path as path  # noqa: E402
import gnl_signal as sig  # noqa: E402
import gnl_track as track  # noqa: E402

PER_CHIP = 40
DECIMATION = 10


def samples(chips, component, first, count, symbols=None, secondary=None):
    """Front-end samples of one component from code position first, the code sliding
    0.8 chip against the sample grid over two code periods, so that every sub-sample phase is seen."""
    edges = first + np.arange(count + 1) * (1.0 + 1e-4) / PER_CHIP
    return sig.e1_interval_mean(chips, edges[:-1], edges[1:], component, symbols, secondary), edges


def correlation(signal, chips, edges, delays, decimate=False):
    """Mean product of the signal with the BOC(1,1) replica delayed by each delay (chips),
    both integrated over DECIMATION inputs first when decimate is set."""
    blank = np.zeros(len(signal), dtype=np.int64)
    if decimate:
        signal, _, _ = path.integrate(signal, signal, blank, DECIMATION, 1)
        signal = signal / DECIMATION
    out = []
    for delay in delays:
        replica = sig.e1_interval_mean(chips, edges[:-1] - delay, edges[1:] - delay, sig.SIG_CA)
        if decimate:
            replica, _, _ = path.integrate(replica, replica, blank, DECIMATION, 1)
            replica = replica / DECIMATION
        out.append(np.mean(signal * replica))
    return np.array(out)


def zero_crossing(delays, values):
    """First delay past zero at which the normalized correlation turns negative, by linear interpolation."""
    for k in range(1, len(delays)):
        if values[k] < 0 <= values[k - 1]:
            return delays[k - 1] + (delays[k] - delays[k - 1]) * values[k - 1] / (values[k - 1] - values[k])
    return math.nan


def check_shape(chk, rng):
    """Correlation with the BOC(1,1) replica before and after the decimator, on both components."""
    chips = sig.e1_code(rng)
    count = 2 * sig.E1_CHIPS * PER_CHIP
    delays = np.arange(-PER_CHIP, PER_CHIP + 1) / PER_CHIP
    first = rng.uniform(0, sig.E1_CHIPS)
    boc, edges = samples(chips, sig.SIG_CA, first, count)
    boc_peak = np.mean(boc * boc)
    losses = []
    for component, name in ((sig.SIG_E1B, "E1-B"), (sig.SIG_E1C, "E1-C")):
        signal, _ = samples(chips, component, first, count)
        full = correlation(signal, chips, edges, delays)
        peak = full[PER_CHIP]
        loss = 20 * math.log10(boc_peak / peak)
        chk.check(np.argmax(full) == PER_CHIP, f"{name}: correlation peak at {delays[np.argmax(full)]:+.3f} chip")
        losses.append(loss)
        chk.check(abs(loss - 10 * math.log10(1.1)) < 0.05,
                  f"{name}: CBOC loss against BOC(1,1) {loss:.3f} dB, expected 0.414 dB")
        norm = full / peak
        for side in (-1, 1):
            value = norm[PER_CHIP + side * PER_CHIP // 2]
            chk.check(abs(value + 0.5) < 0.03, f"{name}: side peak at {side * 0.5:+.1f} chip {value:+.3f}, "
                      "expected -0.5")
        crossing = zero_crossing(delays[PER_CHIP:], norm[PER_CHIP:])
        chk.check(0.31 < crossing < 0.36, f"{name}: correlation crosses zero at {crossing:.3f} chip, expected 1/3")

        # Past the decimator a sample integrates a quarter chip, so the peak drops to 3/4 and the
        # side peaks move out
        dec = correlation(signal, chips, edges, delays, decimate=True)
        ratio = dec[PER_CHIP] / peak
        side = np.argmin(dec[PER_CHIP:]) / PER_CHIP
        depth = dec[PER_CHIP:].min() / dec[PER_CHIP]
        chk.check(np.argmax(dec) == PER_CHIP and abs(ratio - 0.75) < 0.03,
                  f"{name}: after the decimator the peak is {ratio:.3f} of the input's, expected 0.75")
        chk.check(0.54 <= side <= 0.6 and abs(depth + 0.49) < 0.03,
                  f"{name}: after the decimator the late side peak is {depth:+.3f} of the peak at "
                  f"{side:.3f} chip, expected -0.49 near 0.57 chip")

    # Averaging over a sample leaves a small BOC(6,1) cross term of opposite sign on the two components
    mean_loss = sum(losses) / 2
    chk.check(abs(mean_loss - 10 * math.log10(1.1)) < 0.01,
              f"mean CBOC loss of the two components {mean_loss:.3f} dB, expected 0.414 dB")

    # Unit power at the waveform, and BOC(6,1) parts of opposite signs on the two components
    frac = (np.arange(12 * 64) + 0.5) / (12 * 64)
    for component, name in ((sig.SIG_E1B, "E1-B"), (sig.SIG_E1C, "E1-C")):
        power = np.mean(sig.cboc_subcarrier(frac, component) ** 2)
        chk.check(abs(power - 1.0) < 1e-9, f"{name}: subcarrier power {power:.6f}, expected 1")
    cross = np.mean(sig.cboc_subcarrier(frac, sig.SIG_E1B) * sig.cboc_subcarrier(frac, sig.SIG_E1C))
    chk.check(abs(cross - 9 / 11) < 1e-9, f"E1-B and E1-C subcarriers correlate to {cross:.6f}, expected 9/11")


def check_modulation(chk, rng):
    """Data symbols and secondary chips change with the code period, one per 4,092 chips."""
    chips = sig.e1_code(rng)
    periods = 2 * sig.E1_SEC_CHIPS + 3
    start = -2 * sig.E1_CHIPS
    position = start + (np.arange((periods) * sig.E1_CHIPS * 4) + 0.5) / 4
    symbols = rng.choice([-1.0, 1.0], 7)
    secondary = sig.secondary_chips()
    for component, name in ((sig.SIG_E1B, "E1-B"), (sig.SIG_E1C, "E1-C")):
        value = sig.e1_values(chips, position, component, symbols=symbols, secondary=secondary)
        replica = sig.e1_values(chips, position, sig.SIG_CA)
        sums = (value * replica).reshape(periods, -1).sum(axis=1) / (sig.E1_CHIPS * 4 * sig.CBOC_A)
        index = np.arange(periods) + start // sig.E1_CHIPS
        if component == sig.SIG_E1B:
            want = symbols[index % len(symbols)]
        else:
            want = 1.0 - 2.0 * secondary[index % len(secondary)]
        chk.check(np.allclose(sums, want, atol=1e-9),
                  f"{name}: each code period carries its {'symbol' if component == sig.SIG_E1B else 'secondary chip'}")

    word = sum(int(c) << k for k, c in enumerate(secondary))
    chk.check(len(secondary) == 25 and word == sig.E1C_SECONDARY, "secondary code has 25 chips, chip k in bit k")


def check_interval_mean(chk, rng):
    """The analytic interval mean used by the tracking harness against a fine numeric mean."""
    chips = sig.e1_code(rng)
    secondary = sig.secondary_chips()
    start = rng.uniform(0, 4 * sig.E1_CHIPS, 300)
    end = start + rng.uniform(0.01, 0.99, 300)
    worst = 0.0
    for component in (sig.SIG_E1B, sig.SIG_E1C):
        mean = sig.e1_interval_mean(chips, start, end, component, symbols=[1, -1, -1], secondary=secondary)
        for k in range(len(start)):
            fine = np.linspace(start[k], end[k], 4096, endpoint=False) + (end[k] - start[k]) / 8192
            ref = sig.e1_values(chips, fine, component, symbols=[1, -1, -1], secondary=secondary).mean()
            worst = max(worst, abs(ref - mean[k]))
    chk.check(worst < 2e-3, f"interval mean against a 4,096-point mean, largest difference {worst:.5f}")


def check_sample_path(chk, rng):
    """An E1-C source at the L1 front end, through the sample path model to 3-bit tracking samples,
    correlates with its BOC(1,1) replica on the true delay. Eight 1 ms runs at code phases
    1/16 chip apart cover the sample grid."""
    chips = sig.e1_code(rng)
    count = 40920
    delays = np.arange(-24, 25) / 32
    values = np.zeros(len(delays))
    for run in range(8):
        channel = dict(band=0, sig=sig.SIG_E1C, cn0=55.0, doppler=0.0, carrier_phase=0.0,
                       code_phase=1234.0 + run / 16, code=track.memory_code_cfg(sig.E1_CHIPS, 0), chips=chips,
                       secondary=sig.secondary_chips())
        x = track.band_signal([channel], 0, count, rng, 2.0)
        i, q = sig.adc_codes(x, 1.0)
        codes = np.stack([i, q, np.zeros_like(i), np.zeros_like(i)], axis=1)
        pairs = track.sample_path_pairs(codes, en_l5=False)[0]
        levels = np.array([(1 - 2 * f[0]) * (2 * f[1] + 1) for value in pairs for f in track.pair_fields(int(value))],
                          dtype=np.float64)

        # Sample n integrates inputs 10n to 10n + 9, and the replica does too
        edges = track.code_position(channel, np.arange(len(levels) * DECIMATION + 1))
        for k, delay in enumerate(delays):
            replica = sig.e1_interval_mean(chips, edges[:-1] - delay, edges[1:] - delay, sig.SIG_CA)
            values[k] += np.mean(levels * replica.reshape(-1, DECIMATION).mean(axis=1))
    best = delays[np.argmax(values)]
    chk.check(best == 0, f"through the sample path the correlation peaks at {best:+.4f} chip")
    side = values[np.abs(np.abs(delays) - 0.5) < 1e-9] / values.max()
    chk.check(np.all(np.abs(side + 0.47) < 0.09),
              f"through the sample path the side peaks at 0.5 chip are {np.round(side, 3)} of the peak")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--result", default="model_result.txt")
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)
    chk = checks.Checker()
    check_shape(chk, rng)
    check_modulation(chk, rng)
    check_interval_mean(chk, rng)
    check_sample_path(chk, rng)
    chk.write(args.result)
    return 1 if chk.failed else 0


if __name__ == "__main__":
    sys.exit(main())
