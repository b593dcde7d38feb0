#!/usr/bin/env python3
"""Galileo E1 figures of the loop engine: noise constant, discriminator scale, move counter statistics and the
lock state of a channel on noise alone."""

import argparse

import numpy as np
from scipy.stats import beta, norm

NOISE_L1 = 4564403
JUMP_LIMIT = 6
BLOCK_MS = 20
SPACING = 26 / 256
RECOMMENDED = 64 / 256
SPACINGS = (13, 26, 38, 51, 64, 85)
SIDE_TAP = 128 / 256
LOCK_E1 = 22938 / 65536
LOCK_L1 = 32768 / 65536
PERIODS = 5
CONFIDENCE = 0.999

# Correlation shapes on a grid of 1/GRID chip
GRID = 1200
SAMPLE = 0.25


def pulse(kind):
    t = (np.arange(GRID) + 0.5) / GRID
    boc = np.where(t < 0.5, 1.0, -1.0)
    boc6 = np.where((t * 6) % 1 < 0.5, 1.0, -1.0)
    if kind == "ca":
        return np.ones(GRID)
    if kind == "boc":
        return boc
    sign = 1.0 if kind == "e1b" else -1.0
    return np.sqrt(10 / 11) * boc + sign * np.sqrt(1 / 11) * boc6


def shape(signal, replica):
    """Mean product of the 4.092 Msps signal and the weighted replica at each delay.

    Both are the ideal waveforms averaged over one sample (the decimator's sum
    and the replica's edge weights), so the random-code correlation is the
    pulse correlation smoothed by a triangle of one sample each side.
    """
    a = np.concatenate([pulse(signal), np.zeros(GRID)])
    b = np.concatenate([pulse(replica), np.zeros(GRID)])
    full = np.correlate(a, b, "full") / GRID
    lags = (np.arange(len(full)) - (2 * GRID - 1)) / GRID
    half = int(SAMPLE * GRID)
    u = np.arange(-half, half + 1) / GRID
    w = 1 - np.abs(u) / SAMPLE
    smooth = np.convolve(full, w / w.sum(), "same")
    # positive delay: the replica lags the signal
    return lambda tau: np.interp(-np.asarray(tau, dtype=float), lags, smooth)


def weight_mean_square(kind, rng, samples=400000):
    """Mean square of the datapath's chip factor h (1/16 units) at random code phases."""
    rate = 2 ** 30 + rng.integers(-4000, 4000, samples)
    start = rng.integers(0, 2 ** 40, samples)
    end = start + rate
    unit = 256 if kind == "ca" else 128
    ps = start >> 24
    pe = end >> 24
    edge = (pe // unit) != (ps // unit)
    x = ((pe % unit) << 24) | (end % (1 << 24))
    e = np.array([32 - int(r).bit_length() for r in rate])
    top = ((rate << e) % (1 << 32)) >> 16
    rec = (2 ** 31 - 1) // top
    xt = ((x << e) % (1 << 32)) >> 16
    m = np.minimum(32, (xt * rec + 2 ** 25) >> 26)
    m = np.where(edge, m, 0)
    # differing values across the edge: half the chip edges, every mid-chip edge
    second = (pe // unit) % 2 == 1 if kind != "ca" else np.zeros(samples, bool)
    differ = np.where(second, True, rng.integers(0, 2, samples) == 1)
    h = np.where(differ, 16 - m, 16)
    return float(np.mean(h.astype(float) ** 2))


def scale(kind, spacing):
    f = shape(kind, "ca" if kind == "ca" else "boc")
    p = f(0.0)
    d = 1e-3

    def disc(e):
        return f(e - spacing) ** 2 - f(e + spacing) ** 2

    return (disc(d) - disc(-d)) / (2 * d) / p ** 2, p


def block_up_probability(cn0_dbhz, tau, rng, blocks=200000):
    """Chance that max(|VE|^2, |VL|^2) summed over a block exceeds |P|^2 summed, E1-C signal."""
    f = shape("e1c", "boc")
    g = shape("boc", "boc")
    taus = np.array([tau - SIDE_TAP, tau, tau + SIDE_TAP])
    gain = g(0.0)
    amp = np.sqrt(10 ** (cn0_dbhz / 10) * 1e-3 / gain) * f(taus)
    lag = taus[:, None] - taus[None, :]
    cov = g(lag.ravel()).reshape(3, 3) / gain
    root = np.linalg.cholesky(cov + 1e-12 * np.eye(3))
    up = 0
    done = 0
    while done < blocks:
        n = min(20000, blocks - done)
        noise = (rng.standard_normal((n, BLOCK_MS, 3)) + 1j * rng.standard_normal((n, BLOCK_MS, 3))) / np.sqrt(2)
        taps = amp + noise @ root.T
        power = np.sum(np.abs(taps) ** 2, axis=1)
        up += int(np.sum(np.maximum(power[:, 0], power[:, 2]) > power[:, 1]))
        done += n
    return up / blocks


def first_passage(p, limit, steps=2000):
    """Distribution of blocks until the counter first reaches the limit from 0."""
    state = np.zeros(limit + 1)
    state[0] = 1.0
    reached = np.zeros(steps)
    for n in range(steps):
        new = np.zeros(limit + 1)
        new[1:] += p * state[:-1]
        new[:-1] += (1 - p) * state[1:]
        new[0] += (1 - p) * state[0]
        reached[n] = new[limit]
        new[limit] = 0.0
        state = new
    return reached


def mean_passage(p, limit):
    """Mean blocks from 0 to the limit, from the chain's linear equations."""
    a = np.zeros((limit, limit))
    b = np.ones(limit)
    for k in range(limit):
        a[k, k] = 1.0
        if k + 1 < limit:
            a[k, k + 1] -= p
        if k == 0:
            a[k, 0] -= 1 - p
        else:
            a[k, k - 1] -= 1 - p
    return float(np.linalg.solve(a, b)[0])


def noise_lock_chain(threshold, periods=PERIODS, cell=1 / 800, lags=200):
    """Lock state of an E1 channel on noise alone, as a Markov chain of the filtered metric and the mode.

    A block's metric is (A - B) / (A + B), A and B the I^2 and Q^2 sums of its
    code periods, chi-square with `periods` degrees each, so (lk + 1) / 2 is
    Beta(periods / 2, periods / 2) whatever the carrier does. The filter keeps
    3/4 of the old value. Lock is declared above the threshold and dropped
    below half of it. The metric is held on cells of `cell`, whose edges fall
    on both thresholds.
    """
    edges = np.linspace(-1.0, 1.0, int(round(2 / cell)) + 1)
    mid = (edges[:-1] + edges[1:]) / 2
    size = len(mid)
    half = periods / 2

    def cdf(lk):
        return beta.cdf((np.clip(lk, -1.0, 1.0) + 1) / 2, half, half)

    move = cdf((edges[None, 1:] - 0.75 * mid[:, None]) / 0.25) - cdf((edges[None, :-1] - 0.75 * mid[:, None]) / 0.25)
    above = mid > threshold
    below = mid < threshold / 2

    # States 0..size-1 wait, size..2 size-1 lock
    step = np.zeros((2 * size, 2 * size))
    step[:size, :size] = move * ~above
    step[:size, size:] = move * above
    step[size:, :size] = move * below
    step[size:, size:] = move * ~below
    state = np.zeros(2 * size)
    state[np.searchsorted(edges, 0.0) - 1] = 1.0
    for _ in range(300):
        state = state @ step
    lock = state[size:].sum()
    entry = state[:size] @ step[:size, size:].sum(axis=1)
    level = np.concatenate([mid, mid])
    spread = np.sqrt(state @ level ** 2 - (state @ level) ** 2)

    # Variance of a lock fraction over the binomial one, from the autocovariance
    ind = np.concatenate([np.zeros(size), np.ones(size)])
    joint = state * ind
    cov = []
    for _ in range(lags):
        cov.append(joint @ ind - lock * lock)
        joint = joint @ step
    factor = 1 + 2 * sum(cov[1:]) / cov[0]

    # Length of a false lock, from the cells it starts on
    held = (state[:size] @ step[:size, size:]) / entry
    survive = []
    for _ in range(60):
        survive.append(held.sum())
        held = held @ step[size:, size:]
    tail = {q: next(k + 1 for k, p in enumerate(survive) if p < q) - 1 for q in (1e-2, 1e-4)}
    return dict(lock=lock, above=float(state @ np.concatenate([above, above])), entry=entry,
                stretch=lock / entry, factor=factor, spread=spread, tail=tail)


def noise_lock_figures(blocks):
    z = norm.ppf(0.5 + CONFIDENCE / 2)
    for name, threshold in (("E1", LOCK_E1), ("L1 reset", LOCK_L1)):
        f = noise_lock_chain(threshold)
        print(f"noise alone, {name} threshold {threshold:.4f}: metric deviation {f['spread']:.3f}, above the "
              f"threshold {f['above']:.5f} of blocks, in lock {f['lock']:.5f}, lock entries {f['entry']:.6f} per "
              f"block (one in {1 / f['entry']:.0f}, {BLOCK_MS / f['entry'] / 1000:.1f} s), mean lock "
              f"{f['stretch']:.2f} blocks ({f['stretch'] * BLOCK_MS:.0f} ms), variance of the lock fraction "
              f"{f['factor']:.2f} times the binomial one; one lock in 100 lasts {f['tail'][1e-2]} blocks or more, "
              f"one in 10^4 {f['tail'][1e-4]} or more")
        for rel in (0.25, 0.5):
            n_lock = z * z * f["factor"] * (1 - f["lock"]) / (f["lock"] * rel * rel)
            n_entry = z * z / (f["entry"] * rel * rel)
            print(f"  within {rel:.0%} at {CONFIDENCE:.1%}: {n_lock:.0f} blocks for the lock fraction, "
                  f"{n_entry:.0f} for the entry count")
        rel_lock = z * np.sqrt(f["factor"] * (1 - f["lock"]) / (f["lock"] * blocks))
        rel_entry = z / np.sqrt(f["entry"] * blocks)
        print(f"  {blocks} blocks hold the lock fraction within {rel_lock:.0%} and the entries within "
              f"{rel_entry:.0%} at {CONFIDENCE:.1%}")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--blocks", type=int, default=200000)
    parser.add_argument("--noise-lock", type=int, default=0, metavar="BLOCKS",
                        help="only the lock figures on noise alone, with the bounds of a test of BLOCKS blocks")
    args = parser.parse_args()
    if args.noise_lock:
        noise_lock_figures(args.noise_lock)
        return
    rng = np.random.default_rng(1)

    ca = weight_mean_square("ca", rng)
    e1 = weight_mean_square("boc", rng)
    print(f"mean h^2: C/A {ca:.1f}, E1 {e1:.1f}, ratio {e1 / ca:.4f}")
    print(f"NOISE_E1 = round({NOISE_L1} x {e1 / ca:.5f}) = {round(NOISE_L1 * e1 / ca)}")

    for kind, spacing in (("ca", 0.5), ("boc", SPACING), ("e1b", SPACING), ("e1c", SPACING)):
        k, p = scale(kind, spacing)
        print(f"{kind}: prompt {p:.4f}, discriminator scale K = {k:.3f} at +-{spacing * 256:.0f}/256")
    k, _ = scale("boc", SPACING)
    print(f"DISC_E1 = round(2^17 / {k:.3f}) = {round(2 ** 17 / k)}")
    for step in SPACINGS:
        ks = [scale(kind, step / 256)[0] for kind in ("boc", "e1b", "e1c")]
        print(f"+-{step}/256: K = {ks[0]:.3f} (E1-B {ks[1]:.3f}, E1-C {ks[2]:.3f}), slope of D {ks[0] / k:.4f}, "
              f"dll_k1 for 1.006 Hz {66 * k / ks[0]:.1f}")

    f = shape("e1c", "boc")
    taus = np.linspace(0.3, 0.9, 6001)
    p_main = block_up_probability(30, 0.0, rng, args.blocks)
    mean_main = mean_passage(p_main, JUMP_LIMIT)
    print(f"per-block up-probability, main peak 30 dB-Hz {p_main:.4f}; false-move interval {mean_main:.0f} "
          f"blocks, {mean_main * BLOCK_MS / 3.6e6:.1f} h")
    for spacing in (SPACING, RECOMMENDED):
        disc = f(taus - spacing) ** 2 - f(taus + spacing) ** 2
        # the stable zero of early minus late beyond the side peak's turn
        crossings = taus[np.nonzero(np.diff(np.sign(disc)))[0]]
        lock = crossings[np.argmin(np.abs(crossings - 0.6))]
        p_side = block_up_probability(35, lock, rng, args.blocks)
        dist = first_passage(p_side, JUMP_LIMIT)
        cdf = np.cumsum(dist)
        mean_side = mean_passage(p_side, JUMP_LIMIT)
        worst = int(np.argmax(cdf >= 1 - 1e-4)) + 1
        print(f"+-{spacing * 256:.0f}/256: side-peak lock point {lock:.3f} chip, up-probability at 35 dB-Hz "
              f"{p_side:.4f}, escape mean {mean_side:.2f} blocks ({mean_side * BLOCK_MS:.0f} ms) after lock, "
              f"1 - 1e-4 quantile {worst} blocks")


if __name__ == "__main__":
    main()
