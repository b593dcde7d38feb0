"""Bit-exact model of gnl_dec, written from doc/spec/dec.rst."""

import numpy as np

LEVEL_RESET = 32
ACC_MIN = 1 << 16
ACC_MAX = (1 << 24) - 1
SNAP_SAMPLES = 40920
CAPTURE_ALIGN = 40920


class Requantizer:
    def __init__(self, loop_log2, target, freeze, manual):
        self.loop_log2 = loop_log2
        self.target = target
        self.freeze = freeze
        self.manual = manual
        self.acc = LEVEL_RESET << 16

    @property
    def level(self):
        return self.manual if self.freeze else self.acc >> 16

    def step(self, re, im, blank):
        t1 = self.level
        mags = []
        for value in (re, im):
            size = value if value >= 0 else -value - 1
            mags.append(3 if size >= 3 * t1 else 2 if size >= 2 * t1 else 1 if size >= t1 else 0)
        outer = (mags[0] == 3) + (mags[1] == 3)
        if not blank and not self.freeze:
            delta = ((outer << 16) - 2 * self.target) >> self.loop_log2
            self.acc = min(max(self.acc + delta, ACC_MIN), ACC_MAX)
        return (int(re < 0), mags[0], int(im < 0), mags[1], int(blank))


def code(smp):
    """Pack (sign_i, mag_i, sign_q, mag_q, blank) as smp3_t: {i, q, blank}."""
    sign_i, mag_i, sign_q, mag_q, blank = smp
    return (sign_i << 6) | (mag_i << 4) | (sign_q << 3) | (mag_q << 1) | blank


def snap_byte(smp):
    sign_i, mag_i, sign_q, mag_q, blank = smp
    value = (blank << 6) | (sign_q << 5) | (mag_q << 3) | (sign_i << 2) | mag_i
    parity = bin(value).count("1") & 1
    return value | (parity << 7)


def boxcar(i, q, blank, length):
    """Sums over consecutive groups of `length` samples, blanked samples as zero."""
    count = len(i) // length
    keep = 1 - blank[:count * length]
    si = (i[:count * length] * keep).reshape(count, length).sum(axis=1)
    sq = (q[:count * length] * keep).reshape(count, length).sum(axis=1)
    nb = blank[:count * length].reshape(count, length).sum(axis=1)
    return si, sq, nb


def run_stream(si, sq, blanks, rq):
    return [rq.step(int(a), int(b), bool(c)) for a, b, c in zip(si, sq, blanks)]


def l1_streams(i, q, blank, cfg_trk, cfg_acq):
    """Tracking samples (10 inputs each) and acquisition samples (20 inputs each)."""
    rq_trk = Requantizer(*cfg_trk)
    rq_acq = Requantizer(*cfg_acq)
    ti, tq, tb = boxcar(i, q, blank, 10)
    trk = run_stream(ti, tq, tb >= 5, rq_trk)
    ai, aq, ab = boxcar(i, q, blank, 20)
    acq = run_stream(ai, aq, ab >= 10, rq_acq)
    return trk, acq, rq_trk.level, rq_acq.level


def l5_stream(i, q, blank, cfg):
    si, sq, nb = boxcar(i, q, blank, 2)
    rq = Requantizer(*cfg)
    return run_stream(si, sq, nb >= 1, rq), rq.level


def pairs(samples):
    """(sc_index, word) per pair, word = {s1, s0} as pair_t."""
    return [(n, (code(samples[2 * n + 1]) << 7) | code(samples[2 * n]))
            for n in range(len(samples) // 2)]


def capture_start(first_sc_after_start):
    """Index of the first acquisition sample stored by a capture."""
    sc = -(-first_sc_after_start // CAPTURE_ALIGN) * CAPTURE_ALIGN
    return sc // 20


def snapshot_words(acq, m0):
    data = [snap_byte(acq[m0 + k]) for k in range(SNAP_SAMPLES)]
    data += [0] * (-len(data) % 32)
    words = []
    for a in range(len(data) // 32):
        word = 0
        for k in range(32):
            word |= data[32 * a + k] << (8 * k)
        words.append(word)
    return words


def as_arrays(table, count):
    reps = -(-count // len(table))
    return np.tile(table, (reps, 1))[:count]
