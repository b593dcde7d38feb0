"""Bit-exact sample path: DC removal, blanker, notches, decimation, requantizers and snapshot bytes."""

import math

import numpy as np

SMP_MIN = -512
SMP_MAX = 511
CAPTURE_ALIGN = 40920
SNAP_SAMPLES = 40920
SNAP_WORDS = 1279
SNAP_BYTES_PER_WORD = 32

CORDIC_X0 = 159188
CORDIC_ATAN = [round(math.atan(2.0 ** -i) * 2 ** 24 / (2 * math.pi)) for i in range(16)]
CORDIC_START = [(CORDIC_X0, 0), (0, CORDIC_X0), (-CORDIC_X0, 0), (0, -CORDIC_X0)]
NOTCH_FRAME = 6


def sat(value, low, high):
    return low if value < low else high if value > high else value


# Front end

class DcLoop:
    """DC loop of one component. The output of sample n subtracts the estimate after sample n-2."""

    def __init__(self, shift):
        self.shift = shift
        self.acc = 0
        self.lagged = 0

    def output(self, code):
        return 16 * int(code) - ((self.lagged + 2 ** 14) >> 15)

    def update(self, code, blank, escape=0):
        self.lagged = self.acc
        if self.shift and (not blank or escape):
            self.acc += (16 * int(code) * 2 ** 15 - self.acc) >> self.shift


class DcEscape:
    """Escape flag of one band, set for the window after a mostly blanked histogram window."""

    def __init__(self, win_log2=0, blank_limit=0):
        self.mask = (1 << win_log2) - 1
        self.limit = (blank_limit << win_log2) >> 8
        self.blanked = 0
        self.flag = 0

    def step(self, sc, blank):
        """Flag of sample sc, then the count of its window."""
        flag = self.flag
        self.blanked += int(blank)
        if sc & self.mask == self.mask:
            self.flag = int(self.blanked > self.limit)
            self.blanked = 0
        return flag


def recovery_bound(shift, win_log2, thresh, holdoff, error, noise=0, blank_limit=0, pulses=None):
    """Samples from the start of the blanking until the escape has ended and the error is within thresh.

    error is the larger of the I and Q errors at the first blanked sample, and noise the largest excursion
    of the codes about their mean, both in sample LSBs. pulses holds the length, period and largest distance
    from the offset (in LSBs) of a pulse train that runs through the escape, or None.
    """
    margin = thresh - noise
    extra = 0
    if pulses:
        length, period, distance = pulses
        a = 1 - 2.0 ** -shift
        margin -= distance * (1 - a ** length) / (1 - a ** period)
        extra = (blank_limit << win_log2) >> 8
    if margin <= 0:
        raise ValueError(f"no bound: noise and pulses leave no margin under a threshold of {thresh}")
    settle = math.ceil(2 ** shift * math.log(error / margin)) if error > margin else 0
    return 3 * (1 << win_log2) + extra + settle + holdoff


def event_bound(pulse, start, train, shift, win_log2, blank_limit, thresh, holdoff, error, noise):
    """Recovery bound from sample start, taking in the pulse train when one of its pulses arrives inside
    the bound without it.

    An error within thresh less the noise blanks nothing but the pulses, so the loop holds on them and
    the bound without pulses stands.
    """
    bound = recovery_bound(shift, win_log2, thresh, holdoff, error, noise)
    if train and error > thresh - noise and np.any(pulse[start:start + bound]):
        bound = recovery_bound(shift, win_log2, thresh, holdoff, error, noise, blank_limit, train)
    return bound


def dc_recovery(codes, out, blank, escape, pulse, start, stop, thresh, holdoff):
    """Recovery of one band from sample start, looked at up to stop (exclusive).

    codes and out hold the I and Q codes and DC-removed outputs, blank the blank decisions seen, escape the
    escape flags, pulse the samples of the pulse train. The mean of each component is taken over the
    samples from start to stop outside the pulses. Returns the error and noise at start in LSBs, and the
    offsets from start after which the escape stays off, the blanking follows the pulses alone and every
    estimate stays within thresh less the noise (recovered) or within half an ADC step (settled), or None,
    and the largest distance of a pulse code from the mean.
    """
    codes = np.asarray(codes[start:stop], dtype=np.int64)
    dc = 16 * codes - np.asarray(out[start:stop], dtype=np.int64)
    pulse = np.asarray(pulse, dtype=bool)
    quiet = ~pulse[start:stop]
    mean = 16 * codes[quiet].mean(axis=0)
    noise = float(np.abs(16 * codes[quiet] - mean).max())
    error = float(np.abs(mean - dc[0]).max())
    loud = pulse[start:stop]
    distance = float(np.abs(16 * codes[loud] - mean).max()) if loud.any() else 0.0
    pulse_blank = np.array([pulse[max(0, n - holdoff):n + 1].any() for n in range(start, stop)])
    common = (np.asarray(escape[start:stop]) == 0) & (np.asarray(blank[start:stop]) == pulse_blank)
    offsets = []
    for tolerance in (thresh - noise, 8):
        good = common & np.all(np.abs(dc - mean) <= tolerance, axis=1)
        bad = np.nonzero(~good)[0]
        last = bad[-1] + 1 if len(bad) else 0
        offsets.append(None if last >= stop - start else int(last))
    return error, noise, offsets[0], offsets[1], distance


def dc_removal(codes, shift):
    """DC-removed samples of one component, codes -8..7, 4 fractional bits out."""
    if not shift:
        # The loop is off and its estimate stays at zero
        return 16 * np.asarray(codes, dtype=np.int64)
    # DcLoop's arithmetic on plain integers in one loop, because its method
    # calls per sample took much of a long check's time
    out = []
    acc = 0
    lagged = 0
    for code in np.asarray(codes).astype(np.int64).tolist():
        out.append(16 * code - ((lagged + 2 ** 14) >> 15))
        lagged = acc
        acc += (16 * code * 2 ** 15 - acc) >> shift
    return np.array(out, dtype=np.int64)


def dc_removal_blanked(ci, cq, shift, imit, win_log2=0, blank_limit=0):
    """DC removal of one band run sample by sample with its blanker, which decides on the DC-removed sample.

    Row n is SC n. The escape flag of each sample is returned as a fourth column of the blanker output.
    """
    loops = (DcLoop(shift), DcLoop(shift))
    escape = DcEscape(win_log2, blank_limit)
    fe = np.empty((len(ci), 2), dtype=np.int64)
    cleaned = np.empty((len(ci), 3), dtype=np.int64)
    flags = np.empty(len(ci), dtype=np.int64)
    for n, (a, b) in enumerate(zip(ci, cq)):
        fe[n] = loops[0].output(a), loops[1].output(b)
        cleaned[n] = imit.step(int(fe[n, 0]), int(fe[n, 1]))
        flags[n] = escape.step(n, cleaned[n, 2])
        loops[0].update(a, cleaned[n, 2], flags[n])
        loops[1].update(b, cleaned[n, 2], flags[n])
    return fe, cleaned, flags


def time_marks(marks):
    """Index of every sample flagged by a rising mark."""
    flags = []
    previous = 0
    for n, mark in enumerate(marks):
        if mark and not previous:
            flags.append(n)
        previous = mark
    return flags


# Interference mitigation

def cordic(p):
    x, y = CORDIC_START[p >> 14]
    z = (p & 0x3FFF) << 8
    for i in range(16):
        if z >= 0:
            x, y, z = x - (y >> i), y + (x >> i), z - CORDIC_ATAN[i]
        else:
            x, y, z = x + (y >> i), y - (x >> i), z + CORDIC_ATAN[i]
    return (x + 8) >> 4, (y + 8) >> 4


def log_power(p):
    if p < 2:
        return 0
    e = p.bit_length() - 1
    m = (p << 8 >> e) & 0xFF
    return 256 * e + m


class Notch:
    def __init__(self, enable, track, freq_init, mu, rho):
        self.enable = enable
        self.track = track
        self.freq_init = freq_init & 0xFFFF
        self.mu = mu
        self.rho = min(max(rho, 1), 12)
        self.z0 = (0, 0)
        self.c = (0, 0)
        self.cordic_result = (0, 0)
        self.v = (0, 0)
        self.y = (0, 0)
        self.w = 0
        self.steps = [0, 0]
        self.first = True
        self.power_in = 0
        self.power_out = 0

    def _smooth(self, power, a, b):
        s = ((a >> 4) ** 2 + (b >> 4) ** 2) >> 2
        return (power + s - (power >> 10)) & 0xFFFFFFFF

    def step(self, n, x):
        # Centre word, two samples late
        if self.first or not self.enable or not self.track:
            self.w = self.freq_init << 16
        else:
            self.w = (self.w - self.steps[0]) & 0xFFFFFFFF
        self.first = False

        # Zero then pole
        xr, xi = x
        vr, vi = self.v
        ur, ui = xr - vr, xi - vi
        zr, zi = self.z0
        cr, ci = self.c
        yr_old, yi_old = self.y
        yr = sat((ur * 2 ** 14 + 2 ** 13 + cr * yr_old - ci * yi_old) >> 14, -32768, 32767)
        yi = sat((ui * 2 ** 14 + 2 ** 13 + cr * yi_old + ci * yr_old) >> 14, -32768, 32767)
        self.v = ((zr * xr - zi * xi + 2 ** 13) >> 14, (zr * xi + zi * xr + 2 ** 13) >> 14)
        self.y = (yr, yi)

        # LMS step from this sample's gradient
        g = yr * vi - yi * vr
        self.steps = [self.steps[1], (g >> self.mu) & 0xFFFFFFFF]

        # Coefficient refresh every frame
        if n % NOTCH_FRAME == 0:
            self.z0 = self.cordic_result
            r = self.rho
            self.c = (self.z0[0] - (self.z0[0] >> r), self.z0[1] - (self.z0[1] >> r))
            self.cordic_result = cordic(self.w >> 16)

        out = (yr, yi) if self.enable else x
        self.power_in = self._smooth(self.power_in, xr, xi)
        self.power_out = self._smooth(self.power_out, out[0], out[1])
        return out

    @property
    def freq(self):
        return self.w >> 16

    @property
    def depth(self):
        return max(0, log_power(self.power_in) - log_power(self.power_out))


class Imit:
    """One band of gnl_imit. cfg holds the imit_cfg_t fields by name."""

    def __init__(self, cfg):
        self.cfg = cfg
        self.holdoff = 0
        self.blank_count = 0
        self.notches = [Notch(cfg["notch_en"] >> k & 1, cfg["notch_track"] >> k & 1, cfg["notch_freq_init"][k],
                              cfg["notch_mu_log2"], cfg["notch_rho_log2"]) for k in range(2)]
        self.n = 0

    def step(self, i, q):
        cfg = self.cfg
        if cfg["blank_en"]:
            trigger = abs(i) > cfg["blank_thresh"] or abs(q) > cfg["blank_thresh"]
            if trigger:
                blank = True
                self.holdoff = cfg["blank_holdoff"]
            else:
                blank = self.holdoff != 0
                if self.holdoff:
                    self.holdoff -= 1
        else:
            blank = False
            self.holdoff = 0
        if blank:
            self.blank_count = min(self.blank_count + 1, 2 ** 32 - 1)

        x = (0, 0) if blank else (i * 16, q * 16)
        for notch in self.notches:
            x = notch.step(self.n, x)
        self.n += 1
        if blank:
            return 0, 0, 1
        return sat((x[0] + 8) >> 4, SMP_MIN, SMP_MAX), sat((x[1] + 8) >> 4, SMP_MIN, SMP_MAX), 0

    def run(self, i, q):
        cfg = self.cfg
        if not cfg["blank_en"] and not cfg["notch_en"]:
            # Both notches pass their input and the output rounding undoes the shift by four
            zero = np.zeros(len(i), dtype=np.int64)
            return np.stack([np.asarray(i, dtype=np.int64), np.asarray(q, dtype=np.int64), zero], axis=1)
        out = np.array([self.step(int(a), int(b)) for a, b in zip(i, q)], dtype=np.int64)
        return out.reshape(-1, 3)


IMIT_OFF = dict(blank_en=0, blank_thresh=0, blank_holdoff=0, notch_en=0, notch_track=0, notch_freq_init=(0, 0),
                notch_mu_log2=0, notch_rho_log2=0)


# Decimation and requantization

def integrate(i, q, blank, span, blank_min):
    """Integrate and dump over span inputs, blanked inputs adding zero."""
    count = len(i) // span
    keep = 1 - blank[:count * span]
    si = (i[:count * span] * keep).reshape(count, span).sum(axis=1)
    sq = (q[:count * span] * keep).reshape(count, span).sum(axis=1)
    sb = blank[:count * span].reshape(count, span).sum(axis=1) >= blank_min
    return si, sq, sb.astype(np.int64)


class Requantizer:
    def __init__(self, target=0, loop_log2=0, freeze=0, manual=0):
        self.target = target
        self.loop_log2 = loop_log2
        self.freeze = freeze
        self.manual = manual
        self.acc = 32 << 16

    def code(self, s, step):
        sign = 1 if s < 0 else 0
        size = -s - 1 if sign else s
        if size >= 3 * step:
            mag = 3
        elif size >= 2 * step:
            mag = 2
        elif size >= step:
            mag = 1
        else:
            mag = 0
        return (sign << 2) | mag

    def step(self, si, sq, blank):
        if self.freeze:
            self.acc = self.manual << 16
        level = self.acc >> 16
        ci = self.code(si, level)
        cq = self.code(sq, level)
        if not blank and not self.freeze:
            outer = int((ci & 3) == 3) + int((cq & 3) == 3)
            delta = (outer * 2 ** 16 - 2 * self.target) >> self.loop_log2
            self.acc = sat(self.acc + delta, 2 ** 16, 2 ** 24 - 1)
        return (ci << 4) | (cq << 1) | blank

    def run(self, si, sq, sb):
        if self.freeze:
            self.acc = self.manual << 16
            level = self.manual
            return (self.codes(si, level) << 4) | (self.codes(sq, level) << 1) | np.asarray(sb, dtype=np.int64)
        return np.array([self.step(int(a), int(b), int(c)) for a, b, c in zip(si, sq, sb)], dtype=np.int64)

    @staticmethod
    def codes(s, step):
        """code() over an array."""
        s = np.asarray(s, dtype=np.int64)
        sign = (s < 0).astype(np.int64)
        size = np.where(sign == 1, -s - 1, s)
        mag = (size >= step).astype(np.int64) + (size >= 2 * step) + (size >= 3 * step)
        return (sign << 2) | mag

    @property
    def level(self):
        return self.acc >> 16


def pairs(samples):
    """pair_t values {s1, s0} from a stream of smp3_t values."""
    count = len(samples) // 2
    return samples[0:2 * count:2] | (samples[1:2 * count:2] << 7)


def snap_byte(smp3):
    """snap_byte_t {parity, blank, q, i} from one smp3_t {i, q, blank}."""
    i = (smp3 >> 4) & 7
    q = (smp3 >> 1) & 7
    blank = smp3 & 1
    low = i | (q << 3) | (blank << 6)
    return low | ((bin(low).count("1") & 1) << 7)


def snapshot_words(acq_samples):
    """Snapshot words 0 to 1278 from the 40,920 acquisition samples of a capture."""
    data = bytearray(SNAP_WORDS * SNAP_BYTES_PER_WORD)
    for k, smp in enumerate(acq_samples[:SNAP_SAMPLES]):
        data[k] = snap_byte(int(smp))
    return [int.from_bytes(data[SNAP_BYTES_PER_WORD * a:SNAP_BYTES_PER_WORD * (a + 1)], "little")
            for a in range(SNAP_WORDS)]


def first_capture_sc(sc_after):
    """SC of the first aligned sample at or after sc_after."""
    return -(-sc_after // CAPTURE_ALIGN) * CAPTURE_ALIGN


class SamplePath:
    """Both bands from ADC codes (one row per SC) to pairs and acquisition samples."""

    def __init__(self, dc_shift=(0, 0), imit=(IMIT_OFF, IMIT_OFF), rq=None, en_l5=True, win_log2=(0, 0),
                 blank_limit=(0, 0)):
        self.dc_shift = dc_shift
        self.imit_cfg = imit
        self.rq = rq or {name: dict(freeze=1, manual=32) for name in ("l1_trk", "l1_acq", "l5_trk")}
        self.en_l5 = en_l5
        self.win_log2 = win_log2
        self.blank_limit = blank_limit

    def run(self, codes):
        """codes is an (N, 4) array of l1_i, l1_q, l5_i, l5_q, row n being SC n."""
        out = {}
        bands = ("l1", "l5") if self.en_l5 else ("l1",)
        for band_index, band in enumerate(bands):
            ci = codes[:, 2 * band_index]
            cq = codes[:, 2 * band_index + 1]
            imit = Imit(self.imit_cfg[band_index])
            if imit.cfg["blank_en"]:
                fe, cleaned, escape = dc_removal_blanked(ci, cq, self.dc_shift[band_index], imit,
                                                         self.win_log2[band_index], self.blank_limit[band_index])
            else:
                # Nothing is blanked, so no window starts the escape
                fe = np.stack([dc_removal(ci, self.dc_shift[band_index]),
                               dc_removal(cq, self.dc_shift[band_index])], axis=1)
                cleaned = imit.run(fe[:, 0], fe[:, 1])
                escape = np.zeros(len(ci), dtype=np.int64)
            out[f"{band}_fe"] = fe
            out[f"{band}_imit"] = cleaned
            out[f"{band}_imit_state"] = imit
            out[f"{band}_escape"] = escape
        i, q, b = (out["l1_imit"][:, k] for k in range(3))
        trk = Requantizer(**self.rq["l1_trk"]).run(*integrate(i, q, b, 10, 5))
        acq = Requantizer(**self.rq["l1_acq"]).run(*integrate(i, q, b, 20, 10))
        out["l1_pairs"] = pairs(trk)
        out["l1_acq"] = acq
        if self.en_l5:
            i, q, b = (out["l5_imit"][:, k] for k in range(3))
            out["l5_pairs"] = pairs(Requantizer(**self.rq["l5_trk"]).run(*integrate(i, q, b, 2, 1)))
        return out
