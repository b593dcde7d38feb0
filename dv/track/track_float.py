"""Floating-point model of one channel's carrier and code loops, one step per millisecond."""

import numpy as np

TRACK_RATE = 4.092e6
T = 1e-3
RATE_PER_HZ = 2**32 / TRACK_RATE
CARRIER_PER_CHIP = 1540.0
BLOCK_MS = 20

# 3-bit requantizer at 7.87% outer share and the 6-bit carrier table
IMPLEMENTATION_LOSS_DB = 0.2


def triangle(x):
    return np.maximum(0.0, 1.0 - np.abs(x))


def gains(loop):
    """Loop gains in Hz per cycle of discriminator, and code Hz per chip of DLL discriminator."""
    return dict(prop=16 * loop["pll_k1"] / RATE_PER_HZ,
                integ=loop["pll_k2"] / (16 * RATE_PER_HZ),
                fll=16 * loop["fll_k1"] / RATE_PER_HZ,
                dll=loop["dll_k1"] * 64 * TRACK_RATE / 2**32)


def predict(loop, spacing, cn0_dbhz, ms, ramp, runs=2000, seed=1, code_start=0.0, settle_ms=0):
    """Seeded runs started at the true rates and phases (code_start chips of replica lag).
    Returns the slip flag of each run over settle_ms + ms, and the code errors of the last ms."""
    rng = np.random.default_rng(seed)
    g = gains(loop)
    cn0 = 10 ** ((cn0_dbhz - IMPLEMENTATION_LOSS_DB) / 10)
    sigma = np.sqrt(1.0 / (2.0 * cn0 * T))
    noise_power = 2 * sigma**2
    lock_thresh = loop["lock_thresh"] / 65536

    # Early, prompt and late tap offsets, positive ahead of prompt
    offsets = np.array([spacing / 2, 0.0, -spacing / 2])

    # Tap noise, correlated through the chip triangle
    cov = triangle(offsets[:, None] - offsets[None, :])
    mix = np.linalg.cholesky(cov)

    total = settle_ms + ms
    doppler0 = rng.uniform(-4000.0, 4000.0, runs)
    slope = np.where(rng.integers(0, 2, runs) == 1, ramp, -ramp)
    bits = np.where(rng.integers(0, 2, (runs, total // 20 + 2)) == 1, -1.0, 1.0)
    bit_offset = rng.integers(0, 20, runs)

    phase_err = np.zeros(runs)
    code_err = np.full(runs, float(code_start))
    rate = doppler0.copy()
    freq = doppler0.copy()
    acc = np.zeros(runs)
    code_rate_err = np.zeros(runs)
    pending = None
    previous = np.zeros(runs, dtype=complex)
    pavg = np.zeros(runs)
    fll_state = np.ones(runs, dtype=int)
    lockm = np.zeros(runs)
    block = np.zeros(runs, dtype=complex)
    worst = np.zeros(runs)
    errors = np.zeros((ms, runs))
    for k in range(total):
        t = k * T
        freq_err = doppler0 + slope * (t + T / 2) - rate
        loss = np.sinc(freq_err * T)
        data = bits[np.arange(runs), (k + bit_offset) // 20]
        carrier = data * loss * np.exp(2j * np.pi * (phase_err + freq_err * T / 2))
        noise = sigma * (mix @ (rng.standard_normal((3, runs)) + 1j * rng.standard_normal((3, runs))))
        early, prompt, late = (triangle(code_err - offsets[j]) * carrier + noise[j] for j in range(3))

        # Both the carrier and the code phase run on for the millisecond
        phase_err = phase_err + freq_err * T
        code_err = code_err - code_rate_err * T
        worst = np.maximum(worst, np.abs(phase_err))
        if k >= settle_ms:
            errors[k - settle_ms] = code_err
        if pending is not None:
            rate, code_rate_err = pending

        # Prompt signal power, a running mean over the first 64 dumps and then a 1/64 filter
        dumps = min(k + 1, 64)
        weight = 2.0 ** -min(int(np.log2(dumps)), 6)
        pavg = pavg + (np.abs(prompt) ** 2 - pavg) * weight
        signal = np.maximum(pavg - noise_power, noise_power / 4)
        amplitude = np.sqrt(signal)

        # Carrier loop, decision-directed phase discriminator, FLL assist on strong signals only
        qs = np.where(prompt.real < 0, -prompt.imag, prompt.imag)
        ep = np.clip(qs / (2 * amplitude), -1.0, 1.0) / np.pi
        product = np.conj(previous) * prompt
        product = np.where(product.real < 0, -product, product)
        ef = np.angle(product) / (2 * np.pi) if k > 0 else np.zeros(runs)
        fon = (loop["fll_en"] != 0) & ((fll_state & 1) == 1) & (dumps >= 16) & (pavg > 7 * noise_power)
        acc = np.where(fon, acc, acc + g["integ"] * ep)
        freq = freq + g["integ"] * ep + acc / 64 + np.where(fon, g["fll"] * ef, 0.0)
        new_rate = freq + g["prop"] * ep

        # Code loop normalized by the prompt's signal power
        pe, pl = np.abs(early) ** 2, np.abs(late) ** 2
        disc = np.clip((pe - pl) / (2 * signal), -4.0, 4.0)
        true_doppler = doppler0 + slope * (t + 1.5 * T)
        pending = (new_rate, (new_rate - true_doppler) / CARRIER_PER_CHIP + g["dll"] * disc)
        previous = prompt

        # Lock metric over 20 ms blocks and the FLL hand-over
        block = block + prompt
        if k % BLOCK_MS == BLOCK_MS - 1:
            lk = (block.real**2 - block.imag**2) / np.maximum(np.abs(block) ** 2, 1e-30)
            lockm = lockm + (lk - lockm) / 4
            lost = ((fll_state & 2) == 2) & (lockm < lock_thresh / 2)
            fll_state = np.where(lockm > lock_thresh, 2, np.where(lost, 3, fll_state))
            block = np.zeros(runs, dtype=complex)
    return worst >= 0.5, errors
