"""Bit-exact model of gnl_imit, written from doc/spec/imit.rst."""

import math

SMP_MAX = 511
SMP_MIN = -512
X0 = 159188
ATAN = [round(math.atan(2.0 ** -i) * 2 ** 24 / (2 * math.pi)) for i in range(16)]
CORDIC_STEPS = 16
FRAME_WINDOWS = 6
POWER_LOG2 = 10


def wrap(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


def sat(value, lo, hi):
    return lo if value < lo else hi if value > hi else value


def cordic(angle):
    """cos and sin of angle / 2**16 cycles, rounded to 14 fractional bits."""
    start = [(X0, 0), (0, X0), (-X0, 0), (0, -X0)]
    x, y = start[angle >> 14]
    z = (angle & 0x3FFF) << 8
    for i in range(CORDIC_STEPS):
        if z >= 0:
            x, y, z = x - (y >> i), y + (x >> i), z - ATAN[i]
        else:
            x, y, z = x + (y >> i), y - (x >> i), z + ATAN[i]
    return wrap((x + 8) >> 4, 16), wrap((y + 8) >> 4, 16)


def log_power(power):
    if power == 0:
        return 0
    msb = power.bit_length() - 1
    return msb * 256 + (((power << (31 - msb)) >> 23) & 0xFF)


class Blanker:
    def __init__(self, en, thresh, holdoff):
        self.en = en
        self.thresh = thresh
        self.holdoff = holdoff
        self.count = 0
        self.blanked = 0

    def step(self, i, q):
        trig = self.en and (abs(i) > self.thresh or abs(q) > self.thresh)
        blank = trig or self.count != 0
        if not self.en:
            self.count = 0
        elif trig:
            self.count = self.holdoff
        elif self.count:
            self.count -= 1
        if blank:
            self.blanked = min(self.blanked + 1, 2 ** 32 - 1)
        return blank


class Notch:
    def __init__(self, en, track, freq_init, mu_log2, rho_log2):
        self.en = en
        self.track = track
        self.init = freq_init & 0xFFFF
        self.mu = mu_log2
        self.rho = sat(rho_log2, 1, 12)
        self.v = (0, 0)
        self.vg = (0, 0)
        self.y = (0, 0)
        self.step_w = 0
        self.w = 0
        self.first = True
        self.z0 = (0, 0)
        self.c = (0, 0)
        self.zn = (0, 0)
        self.pending = (0, 0)
        self.n = 0
        self.p_in = 0
        self.p_out = 0

    def step(self, xr, xi):
        # first cycle of the window
        ur, ui = xr - self.v[0], xi - self.v[1]
        if self.first or not self.en or not self.track:
            w_new = self.init << 16
        else:
            w_new = (self.w - self.step_w) & 0xFFFFFFFF
        z0r, z0i = self.z0
        cr, ci = self.c
        yr, yi = self.y
        vr, vi = self.vg
        zero_re = z0r * xr - z0i * xi
        zero_im = z0r * xi + z0i * xr
        pole_re = cr * yr - ci * yi
        pole_im = cr * yi + ci * yr
        grad = yr * vi - yi * vr
        phase = self.n % FRAME_WINDOWS
        if phase == 0:
            self.z0 = self.zn
            self.c = tuple(wrap(z - (z >> self.rho), 16) for z in self.zn)
            self.pending = cordic(w_new >> 16)
        self.w = w_new
        self.first = False

        # third cycle
        half = 1 << 13
        v_new = (wrap((zero_re + half) >> 14, 17), wrap((zero_im + half) >> 14, 17))
        y_new = (sat(((ur << 14) + half + pole_re) >> 14, -32768, 32767),
                 sat(((ui << 14) + half + pole_im) >> 14, -32768, 32767))
        self.vg = self.v
        self.v = v_new
        self.y = y_new
        self.step_w = (grad >> self.mu) & 0xFFFFFFFF
        out = y_new if self.en else (xr, xi)
        if phase == FRAME_WINDOWS - 1:
            self.zn = self.pending
        self.n += 1

        # power estimates
        s_in = ((xr >> 4) ** 2 + (xi >> 4) ** 2) >> 2
        s_out = ((out[0] >> 4) ** 2 + (out[1] >> 4) ** 2) >> 2
        self.p_in = self.p_in + s_in - (self.p_in >> POWER_LOG2)
        self.p_out = self.p_out + s_out - (self.p_out >> POWER_LOG2)
        return out

    @property
    def freq(self):
        return self.w >> 16

    @property
    def depth(self):
        return max(0, log_power(self.p_in) - log_power(self.p_out))


class Imit:
    """One band: blanker, two notches, rounding back to 10 bits."""

    def __init__(self, cfg):
        self.blanker = Blanker(cfg["blank_en"], cfg["blank_thresh"], cfg["blank_holdoff"])
        self.notches = [Notch(cfg["notch_en"][k], cfg["notch_track"][k], cfg["notch_freq_init"][k],
                              cfg["notch_mu_log2"], cfg["notch_rho_log2"]) for k in range(2)]

    def step(self, i, q):
        blank = self.blanker.step(i, q)
        xr, xi = (0, 0) if blank else (i << 4, q << 4)
        for notch in self.notches:
            xr, xi = notch.step(xr, xi)
        if blank:
            return blank, 0, 0
        return (blank, sat((xr + 8) >> 4, SMP_MIN, SMP_MAX), sat((xi + 8) >> 4, SMP_MIN, SMP_MAX))

    def status(self):
        return {
            "blank_count": self.blanker.blanked,
            "notch_freq": [n.freq for n in self.notches],
            "notch_depth": [n.depth for n in self.notches],
        }
