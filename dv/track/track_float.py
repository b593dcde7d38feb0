"""Floating-point model of the carrier and code loops of many channels at once, one step per millisecond."""

import numpy as np

TRACK_RATE = 4.092e6
T = 1e-3
RATE_PER_HZ = 2**32 / TRACK_RATE
CARRIER_PER_CHIP = 1540.0
BLOCK_MS = 20
BIT_SYNC_COUNT = 32

# 3-bit requantizer at 7.87% outer share and the 6-bit carrier table
IMPLEMENTATION_LOSS_DB = 0.2

# Carrier modes and the pull-in schedule of the loop specification
WAIT, PULL, LOCK = 0, 1, 2
LONG_SUMS_MS = 192
LAST_BLOCK = 119
WAIT_BLOCKS = 25
WEAK_LEVEL = 1.25
LOCKED_STAGE = 5

# One unit of the pull-in discriminator is 2^-16 cycle per millisecond
DISC_PER_HZ = 65.536


def triangle(x):
    return np.maximum(0.0, 1.0 - np.abs(x))


def gains(loop):
    """Loop gains in Hz per cycle of discriminator, code Hz per chip of DLL discriminator, and the
    pull-in's frequency steps in Hz per unit of its discriminator."""
    freq_unit = 256 * RATE_PER_HZ
    return dict(prop=16 * loop["pll_k1"] / RATE_PER_HZ,
                integ=loop["pll_k2"] / (16 * RATE_PER_HZ),
                dll=loop["dll_k1"] * 64 * TRACK_RATE / 2**32,
                fll_unit=1.0 / freq_unit)


class Loops:
    """The update program's carrier and code loops, lock metric, bit sync and carrier modes in floating
    point. Frequencies are in Hz, and acc in Hz so that a 64th of it is added to freq every millisecond,
    as in the specification."""

    def __init__(self, loop, runs, rate, noise_power, pull_in):
        self.loop = loop
        self.g = gains(loop)
        self.noise_power = noise_power
        self.lock_thresh = loop["lock_thresh"] / 65536
        self.rate = rate.copy()
        self.freq = rate.copy()
        self.acc = np.zeros(runs)
        self.mode = np.full(runs, PULL if pull_in else WAIT)
        self.weak = np.zeros(runs, dtype=bool)
        self.gone = np.zeros(runs, dtype=bool)
        self.count = np.zeros(runs, dtype=int)
        self.fcnt = np.zeros(runs, dtype=int)
        self.sum_now = np.zeros(runs, dtype=complex)
        self.sum_last = np.zeros(runs, dtype=complex)
        self.products = np.zeros(runs, dtype=complex)
        self.pavg = np.zeros(runs)
        self.lockm = np.zeros(runs)
        self.block = np.zeros(runs, dtype=complex)
        self.half = np.zeros(runs, dtype=complex)
        self.block_power = np.zeros(runs)
        self.bin = np.zeros(runs, dtype=int)
        self.sync = np.zeros(runs, dtype=bool)
        self.edge = np.zeros(runs, dtype=int)
        self.hist = np.zeros((runs, BLOCK_MS), dtype=int)
        self.previous = np.zeros(runs, dtype=complex)
        self.dumps = 0
        self.index = np.arange(runs)

    def locked(self):
        return self.mode == LOCK

    def step(self, early, prompt, late):
        """One dump. Returns the new carrier rate and the DLL's code rate term (chips per second)."""
        g = self.g
        self.dumps += 1
        was_locked = self.locked()

        # Prompt signal power, a running mean over the first 64 dumps and then a 1/64 filter
        weight = 2.0 ** -min(int(np.log2(min(self.dumps, 64))), 6)
        self.pavg = self.pavg + (np.abs(prompt) ** 2 - self.pavg) * weight
        signal = np.maximum(self.pavg - self.noise_power, self.noise_power / 4)
        amplitude = np.sqrt(signal)

        # Carrier loop
        mode = np.where((self.mode == PULL) & (self.loop["fll_en"] == 0), WAIT, self.mode)
        qs = np.where(prompt.real < 0, -prompt.imag, prompt.imag)
        ep = np.clip(qs / (2 * amplitude), -1.0, 1.0) / np.pi
        t1 = np.where(self.gone, 0.0, g["prop"] * ep)
        t2 = np.where(self.gone, 0.0, g["integ"] * ep)
        self.acc = np.where((mode == LOCK) & ~self.weak, self.acc + t2, self.acc)
        self.freq = self.freq + t2 + self.acc / 64
        mode = self.pull_in(prompt, mode)
        self.mode = mode
        self.rate = self.freq + t1

        # Code loop normalized by the prompt's signal power
        disc = np.clip((np.abs(early) ** 2 - np.abs(late) ** 2) / (2 * signal), -4.0, 4.0)
        dll = np.where(self.gone, 0.0, g["dll"] * disc)

        # Bit sync on L1, counted while locked
        flip = (prompt.real < 0) != (self.previous.real < 0)
        counting = was_locked & ~self.sync & flip
        self.hist[self.index[counting], self.bin[counting]] += 1
        found = counting & (self.hist[self.index, self.bin] >= BIT_SYNC_COUNT)
        self.edge = np.where(found, self.bin, self.edge)
        self.sync |= found
        self.block = np.where(found, 0.0, self.block)
        self.block_power = np.where(found, 0.0, self.block_power)

        # Lock metric and carrier modes over 20 ms blocks, aligned to the bits once they are found
        self.block = self.block + prompt
        self.block_power = self.block_power + np.abs(prompt) ** 2
        position = (self.bin - np.where(self.sync, self.edge, 0)) % BLOCK_MS
        self.half = np.where(position == BLOCK_MS // 2 - 1, self.block, self.half)
        end = position == BLOCK_MS - 1
        if end.any():
            self.block_end(end)
        self.bin = (self.bin + 1) % BLOCK_MS
        self.previous = prompt
        return self.rate, dll

    def pull_in(self, prompt, mode):
        g = self.g
        act = mode == PULL
        if not act.any():
            return mode
        n = self.fcnt
        long_sums = n >= LONG_SUMS_MS
        self.sum_last = np.where(act & (n == LONG_SUMS_MS), 0.0, self.sum_last)
        self.sum_now = np.where(act, self.sum_now + prompt, self.sum_now)
        close = act & np.where(long_sums, n % 4 == 3, True)
        self.products = np.where(close, self.products + np.conj(self.sum_last) * self.sum_now, self.products)
        self.sum_last = np.where(close, self.sum_now, self.sum_last)
        self.sum_now = np.where(close, 0.0, self.sum_now)

        step = act & (n % 8 == 7)
        if step.any():
            blk = n >> 3
            cycles = np.angle(self.products) / (2 * np.pi)
            err = cycles * 65536 / np.where(long_sums, 4, 1)
            stage = np.floor(np.log2(blk + 8)).astype(int) - 3
            stage = np.where(self.lockm > self.lock_thresh / 2, LOCKED_STAGE, stage)
            kf = self.loop["fll_k1"] / 2.0 ** stage
            apply = step & ~self.weak
            self.freq = np.where(apply, self.freq + kf * err * g["fll_unit"], self.freq)
            self.products = np.where(step, 0.0, self.products)
            last = step & (blk == LAST_BLOCK)
            mode = np.where(last, WAIT, mode)
            self.count = np.where(last, 0, self.count)
        self.fcnt = np.where(act, n + 1, self.fcnt)
        return mode

    def block_end(self, end):
        # Lock metric over the two 10 ms halves of the block, added non-coherently
        first, second = self.half, self.block - self.half
        num = first.real**2 - first.imag**2 + second.real**2 - second.imag**2
        lk = num / np.maximum(np.abs(first) ** 2 + np.abs(second) ** 2, 1e-30)
        self.lockm = np.where(end, self.lockm + (lk - self.lockm) / 4, self.lockm)
        weak = self.block_power < WEAK_LEVEL * BLOCK_MS * self.noise_power
        mode, count = self.mode, self.count
        lost = end & (mode == LOCK) & (self.lockm < self.lock_thresh / 2)
        gained = end & (((mode == PULL) & (self.lockm > 1.5 * self.lock_thresh))
                        | ((mode == WAIT) & (self.lockm > self.lock_thresh)))
        waiting = end & (mode == WAIT) & ~gained & ~weak
        count = np.where(lost, 0, np.where(waiting, count + 1, count))
        again = waiting & (count >= WAIT_BLOCKS) & (self.loop["fll_en"] != 0)
        mode = np.where(lost, WAIT, np.where(gained, LOCK, np.where(again, PULL, mode)))
        count = np.where(again, 0, count)
        self.fcnt = np.where(again, LONG_SUMS_MS, self.fcnt)
        for name in ("products", "sum_now", "sum_last"):
            setattr(self, name, np.where(again, 0.0, getattr(self, name)))
        self.mode, self.count = mode, count
        self.gone = np.where(end, weak & self.weak, self.gone)
        self.weak = np.where(end, weak, self.weak)
        self.block = np.where(end, 0.0, self.block)
        self.block_power = np.where(end, 0.0, self.block_power)


class Signal:
    """Early, prompt and late taps of many channels with a Doppler ramp, 50 bit/s data and noise whose
    taps are correlated through the chip triangle."""

    def __init__(self, rng, runs, cn0_dbhz, spacing, doppler, ramp, code_start, total_ms):
        self.rng = rng
        cn0 = 10 ** ((cn0_dbhz - IMPLEMENTATION_LOSS_DB) / 10)
        self.sigma = np.sqrt(1.0 / (2.0 * cn0 * T))
        self.noise_power = 2 * self.sigma**2
        self.offsets = np.array([spacing / 2, 0.0, -spacing / 2])
        self.mix = np.linalg.cholesky(triangle(self.offsets[:, None] - self.offsets[None, :]))
        self.doppler0 = doppler
        self.slope = ramp
        self.bits = np.where(rng.integers(0, 2, (runs, total_ms // BLOCK_MS + 2)) == 1, -1.0, 1.0)
        self.bit_offset = rng.integers(0, BLOCK_MS, runs)
        self.phase_err = rng.uniform(0.0, 1.0, runs)
        self.code_err = np.asarray(code_start, dtype=float) * np.ones(runs)
        self.gain = np.ones(runs)
        self.runs = runs

    def taps(self, k, rate):
        t = k * T
        self.freq_err = self.doppler0 + self.slope * (t + T / 2) - rate
        loss = np.sinc(self.freq_err * T)
        data = self.bits[np.arange(self.runs), (k + self.bit_offset) // BLOCK_MS]
        carrier = self.gain * data * loss * np.exp(2j * np.pi * (self.phase_err + self.freq_err * T / 2))
        noise = self.sigma * (self.mix @ (self.rng.standard_normal((3, self.runs))
                                          + 1j * self.rng.standard_normal((3, self.runs))))
        return [triangle(self.code_err - self.offsets[j]) * carrier + noise[j] for j in range(3)]

    def advance(self, code_rate_err):
        self.phase_err = self.phase_err + self.freq_err * T
        self.code_err = self.code_err - code_rate_err * T

    def doppler(self, k):
        return self.doppler0 + self.slope * (k * T + 1.5 * T)


def predict(loop, spacing, cn0_dbhz, ms, ramp, runs=2000, seed=1, code_start=0.0, settle_ms=0):
    """Seeded runs started at the true rates and phases (code_start chips of replica lag).
    Returns the slip flag of each run over settle_ms + ms, and the code errors of the last ms."""
    rng = np.random.default_rng(seed)
    total = settle_ms + ms
    doppler0 = rng.uniform(-4000.0, 4000.0, runs)
    slope = np.where(rng.integers(0, 2, runs) == 1, ramp, -ramp)
    sig = Signal(rng, runs, cn0_dbhz, spacing, doppler0, slope, code_start, total)
    sig.phase_err = np.zeros(runs)
    loops = Loops(loop, runs, doppler0.copy(), sig.noise_power, False)
    rate, code_rate_err = doppler0.copy(), np.zeros(runs)
    pending = None
    worst = np.zeros(runs)
    errors = np.zeros((ms, runs))
    for k in range(total):
        early, prompt, late = sig.taps(k, rate)

        # Both the carrier and the code phase run on for the millisecond
        sig.advance(code_rate_err)
        worst = np.maximum(worst, np.abs(sig.phase_err))
        if k >= settle_ms:
            errors[k - settle_ms] = sig.code_err
        if pending is not None:
            rate, code_rate_err = pending
        new_rate, dll = loops.step(early, prompt, late)
        pending = (new_rate, (new_rate - sig.doppler(k)) / CARRIER_PER_CHIP + dll)
    return worst >= 0.5, errors


def pullin(loop, cn0_dbhz, offset, ramp, lock_ms, hold_ms, runs=1000, seed=1, spacing=1.0):
    """Hand-offs offset Hz off the true Doppler (both signs), ramping at plus or minus ramp Hz/s, with the
    code within a quarter chip. Returns each run's first lock in ms (or -1) and whether it held lock for
    hold_ms from there."""
    rng = np.random.default_rng(seed)
    total = lock_ms + hold_ms
    doppler0 = rng.uniform(-4000.0, 4000.0, runs)
    sign = np.where(np.arange(runs) % 2 == 1, 1.0, -1.0)
    slope = np.where(np.arange(runs) % 4 < 2, ramp, -ramp)
    sig = Signal(rng, runs, cn0_dbhz, spacing, doppler0, slope, rng.uniform(-0.25, 0.25, runs), total)
    start = doppler0 - sign * offset
    loops = Loops(loop, runs, start, sig.noise_power, True)
    rate, code_rate_err = start.copy(), np.zeros(runs)
    pending = None
    first = np.full(runs, -1)
    lost = np.zeros(runs, dtype=bool)
    for k in range(total):
        early, prompt, late = sig.taps(k, rate)
        sig.advance(code_rate_err)
        if pending is not None:
            rate, code_rate_err = pending
        new_rate, dll = loops.step(early, prompt, late)
        pending = (new_rate, (new_rate - sig.doppler(k)) / CARRIER_PER_CHIP + dll)
        locked = loops.locked()
        first = np.where((first < 0) & locked, k, first)
        lost |= (first >= 0) & (k < first + hold_ms) & ~locked
    held = (first >= 0) & (first <= lock_ms) & ~lost
    return first, held
