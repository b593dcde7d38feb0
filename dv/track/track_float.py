"""Floating-point model of one channel's carrier and code loops, one step per millisecond."""

import numpy as np

TRACK_RATE = 4.092e6
T = 1e-3
RATE_PER_HZ = 2**32 / TRACK_RATE
CARRIER_PER_CHIP = 1540.0

# 3-bit requantizer at 7.87% outer share and the 6-bit carrier table
IMPLEMENTATION_LOSS_DB = 0.2


def triangle(x):
    return np.maximum(0.0, 1.0 - np.abs(x))


def predict(loop, spacing, cn0_dbhz, ms, ramp, runs=2000, seed=1, code_start=0.0):
    """Slip flags and code errors (replica lag, chips) of seeded runs started at the true rates."""
    rng = np.random.default_rng(seed)
    cn0 = 10 ** ((cn0_dbhz - IMPLEMENTATION_LOSS_DB) / 10)
    sigma = np.sqrt(1.0 / (2.0 * cn0 * T))

    # Gains in Hz per cycle of discriminator, and code Hz per unit of normalized E-L power
    prop = 16 * loop["pll_k1"] / RATE_PER_HZ
    integ = loop["pll_k2"] / (16 * RATE_PER_HZ)
    fll = 16 * loop["fll_k1"] / RATE_PER_HZ if loop["fll_en"] else 0.0
    dll = 16 * loop["dll_k1"] * TRACK_RATE / 2**32

    # Early, prompt and late tap offsets, positive ahead of prompt
    offsets = np.array([spacing / 2, 0.0, -spacing / 2])

    # Tap noise, correlated through the chip triangle
    cov = triangle(offsets[:, None] - offsets[None, :])
    mix = np.linalg.cholesky(cov)

    doppler0 = rng.uniform(-4000.0, 4000.0, runs)
    slope = np.where(rng.integers(0, 2, runs) == 1, ramp, -ramp)
    bits = np.where(rng.integers(0, 2, (runs, ms // 20 + 2)) == 1, -1.0, 1.0)
    bit_offset = rng.integers(0, 20, runs)

    phase_err = np.zeros(runs)
    code_err = np.full(runs, float(code_start))
    rate = doppler0.copy()
    freq = doppler0.copy()
    code_rate_err = np.zeros(runs)
    pending = None
    previous = np.zeros(runs, dtype=complex)
    worst = np.zeros(runs)
    errors = np.zeros((ms, runs))
    for k in range(ms):
        t = k * T
        freq_err = doppler0 + slope * (t + T / 2) - rate
        x = np.pi * freq_err * T
        loss = np.sinc(x / np.pi)
        data = bits[np.arange(runs), (k + bit_offset) // 20]
        carrier = data * loss * np.exp(2j * np.pi * (phase_err + freq_err * T / 2))
        noise = sigma * (mix @ (rng.standard_normal((3, runs)) + 1j * rng.standard_normal((3, runs))))
        early, prompt, late = (triangle(code_err - offsets[j]) * carrier + noise[j] for j in range(3))

        # Both the carrier and the code phase run on for the millisecond
        phase_err = phase_err + freq_err * T
        code_err = code_err - code_rate_err * T
        worst = np.maximum(worst, np.abs(phase_err))
        errors[k] = code_err
        if pending is not None:
            rate, code_rate_err = pending

        folded = np.where(prompt.real < 0, -prompt, prompt)
        ep = np.angle(folded) / (2 * np.pi)
        product = np.conj(previous) * prompt
        product = np.where(product.real < 0, -product, product)
        ef = np.angle(product) / (2 * np.pi) if k > 0 else np.zeros(runs)
        freq = freq + integ * ep + fll * ef
        new_rate = freq + prop * ep
        pe, pl = np.abs(early) ** 2, np.abs(late) ** 2
        disc = (pe - pl) / (pe + pl)
        true_doppler = doppler0 + slope * (t + 1.5 * T)
        pending = (new_rate, (new_rate - true_doppler) / CARRIER_PER_CHIP + dll * disc)
        previous = prompt
    return worst >= 0.5, errors
