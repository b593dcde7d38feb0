"""Bit-exact NumPy model of the Doppler FFT, magnitude and NC accumulation."""

import numpy as np

N = 64
PAR = 4
PARTIALS = 31
TW_FRAC = 14
NC_MAX = (1 << 32) - 1


def bitrev(value, bits):
    out = 0
    for _ in range(bits):
        out = (out << 1) | (value & 1)
        value >>= 1
    return out


# Twiddle W64^m = COS[m] - j SIN[m], scaled by 2^14
COS = np.array([int(np.round((1 << TW_FRAC) * np.cos(2 * np.pi * m / N))) for m in range(N)], dtype=np.int64)
SIN = np.array([int(np.round((1 << TW_FRAC) * np.sin(2 * np.pi * m / N))) for m in range(N)], dtype=np.int64)


def twiddle(re, im, m):
    """Multiply (re + j im) by W64^m and round half up."""
    c = COS[m % N]
    s = SIN[m % N]
    half = 1 << (TW_FRAC - 1)
    out_re = (re * c + im * s + half) >> TW_FRAC
    out_im = (im * c - re * s + half) >> TW_FRAC
    return out_re, out_im


def neg_j(re, im):
    return im, -re


def check16(*values):
    for v in values:
        assert -32768 <= int(v) <= 32767, "16-bit overflow in FFT model"


def path_fft16(re, im):
    """One path's 16-point radix-2^2 DIF, natural in, bit-reversed out."""
    re = [int(v) for v in re]
    im = [int(v) for v in im]
    # stage 1, span 8
    a_re, a_im = [0] * 16, [0] * 16
    for i in range(8):
        a_re[i], a_im[i] = re[i] + re[i + 8], im[i] + im[i + 8]
        a_re[i + 8], a_im[i + 8] = re[i] - re[i + 8], im[i] - im[i + 8]
    # stage 2, span 4, -j on the second input of the lower half
    b_re, b_im = [0] * 16, [0] * 16
    for blk in (0, 8):
        for r in range(4):
            xr, xi = a_re[blk + r], a_im[blk + r]
            yr, yi = a_re[blk + r + 4], a_im[blk + r + 4]
            if blk == 8:
                yr, yi = neg_j(yr, yi)
            b_re[blk + r], b_im[blk + r] = xr + yr, xi + yi
            b_re[blk + r + 4], b_im[blk + r + 4] = xr - yr, xi - yi
    # W16 twiddle, exponent (i mod 4) * bitrev2(i >> 2), in W64 steps of 4
    for i in range(16):
        m = 4 * ((i & 3) * bitrev(i >> 2, 2))
        b_re[i], b_im[i] = twiddle(b_re[i], b_im[i], m)
    check16(*b_re, *b_im)
    # stage 3, span 2, -j on the difference of odd pairs
    c_re, c_im = [0] * 16, [0] * 16
    for blk in range(0, 16, 4):
        for t in range(2):
            xr, xi = b_re[blk + t], b_im[blk + t]
            yr, yi = b_re[blk + t + 2], b_im[blk + t + 2]
            c_re[blk + t], c_im[blk + t] = xr + yr, xi + yi
            dr, di = xr - yr, xi - yi
            if t == 1:
                dr, di = neg_j(dr, di)
            c_re[blk + t + 2], c_im[blk + t + 2] = dr, di
    # stage 4, span 1
    d_re, d_im = [0] * 16, [0] * 16
    for blk in range(0, 16, 2):
        xr, xi = c_re[blk], c_im[blk]
        yr, yi = c_re[blk + 1], c_im[blk + 1]
        d_re[blk], d_im[blk] = xr + yr, xi + yi
        d_re[blk + 1], d_im[blk + 1] = xr - yr, xi - yi
    check16(*d_re, *d_im)
    return d_re, d_im


def fft64(re, im):
    """64-point transform of the zero-padded partials, returns int arrays X[k]."""
    re = [int(v) if n < PARTIALS else 0 for n, v in enumerate(re)]
    im = [int(v) if n < PARTIALS else 0 for n, v in enumerate(im)]
    paths = []
    for j in range(PAR):
        pr, pi = path_fft16(re[j::PAR], im[j::PAR])
        # W64^(j * k1) where position i carries k1 = bitrev4(i)
        tw = [twiddle(pr[i], pi[i], j * bitrev(i, 4)) for i in range(16)]
        paths.append(tw)
    out_re = np.zeros(N, dtype=np.int64)
    out_im = np.zeros(N, dtype=np.int64)
    for i in range(16):
        k1 = bitrev(i, 4)
        y = [paths[j][i] for j in range(PAR)]
        t0 = (y[0][0] + y[2][0], y[0][1] + y[2][1])
        t2 = (y[0][0] - y[2][0], y[0][1] - y[2][1])
        t1 = (y[1][0] + y[3][0], y[1][1] + y[3][1])
        t3 = neg_j(y[1][0] - y[3][0], y[1][1] - y[3][1])
        z = {0: (t0[0] + t1[0], t0[1] + t1[1]),
             2: (t0[0] - t1[0], t0[1] - t1[1]),
             1: (t2[0] + t3[0], t2[1] + t3[1]),
             3: (t2[0] - t3[0], t2[1] - t3[1])}
        for k2, (zr, zi) in z.items():
            check16(zr, zi)
            out_re[k1 + 16 * k2] = zr
            out_im[k1 + 16 * k2] = zi
    return out_re, out_im


def magnitude(re, im):
    return np.asarray(re, dtype=np.int64) ** 2 + np.asarray(im, dtype=np.int64) ** 2


def nc_add(old, new):
    return np.minimum(np.asarray(old, dtype=np.int64) + np.asarray(new, dtype=np.int64), NC_MAX)


def dopp_of_bin(k):
    return k if k < 32 else k - 64


class NcModel:
    """Cells of one pass, lanes x 64, accumulated millisecond by millisecond."""

    def __init__(self, lanes):
        self.lanes = lanes
        self.cells = np.zeros((lanes, N), dtype=np.int64)

    def add_ms(self, partial_re, partial_im, first):
        """partial_re/im: lanes x 31. Returns nothing; updates the cells."""
        for lane in range(self.lanes):
            xr, xi = fft64(list(partial_re[lane]) + [0] * 33, list(partial_im[lane]) + [0] * 33)
            mag = magnitude(xr, xi)
            self.cells[lane] = mag if first else nc_add(self.cells[lane], mag)
