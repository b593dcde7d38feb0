"""NumPy model of the acquisition correlator, written from its specification."""

import math

import numpy as np

PARTIALS = 31
FFT_N = 64
BEATS = 16


def cos_table():
    return np.array([math.floor(24 * math.cos(2 * math.pi * (p + 0.5) / 32) + 0.5)
                     for p in range(32)], dtype=np.int64)


def byte_fields(byte):
    """Split snapshot bytes into levels, blank flag and parity error flag."""
    byte = np.asarray(byte, dtype=np.int64)
    i_mag = byte & 3
    i_sign = (byte >> 2) & 1
    q_mag = (byte >> 3) & 3
    q_sign = (byte >> 5) & 1
    blank = (byte >> 6) & 1
    level_i = np.where(i_sign == 1, -(2 * i_mag + 1), 2 * i_mag + 1)
    level_q = np.where(q_sign == 1, -(2 * q_mag + 1), 2 * q_mag + 1)
    ones = np.zeros_like(byte)
    for bit in range(8):
        ones += (byte >> bit) & 1
    return level_i, level_q, blank, (ones & 1)


def make_byte(level_i, level_q, blank):
    """Snapshot byte with even parity from odd levels in -7..7."""
    level_i = np.asarray(level_i, dtype=np.int64)
    level_q = np.asarray(level_q, dtype=np.int64)
    value = (((np.abs(level_i) - 1) // 2) | ((level_i < 0) << 2) |
             (((np.abs(level_q) - 1) // 2) << 3) | ((level_q < 0) << 5) |
             (np.asarray(blank, dtype=np.int64) << 6))
    parity = np.zeros_like(value)
    for bit in range(7):
        parity ^= (value >> bit) & 1
    return value | (parity << 7)


def rotate(level_i, level_q, blank, rate):
    """Rotated sample components for one pass, phase 0 at the first sample."""
    n = np.arange(len(level_i), dtype=np.int64)
    phase = (n * (rate % (1 << 32))) % (1 << 32)
    index = phase >> 27
    table = cos_table()
    c = table[index]
    s = table[(index - 8) % 32]
    rot_i = (level_i * c + level_q * s + 16) >> 5
    rot_q = (level_q * c - level_i * s + 16) >> 5
    rot_i = np.where(blank == 1, 0, rot_i)
    rot_q = np.where(blank == 1, 0, rot_q)
    return rot_i, rot_q


def pass_partials(snapshot, code, lanes, start_bin, nc_ms, snap_ms, rate):
    """Partials [ms][lane][partial] of I and Q for one pass."""
    chips = len(code)
    ms_samples = 2 * chips
    per_partial = ms_samples // PARTIALS
    first = snap_ms * ms_samples
    data = np.asarray(snapshot[first:first + nc_ms * ms_samples])
    level_i, level_q, blank, _ = byte_fields(data)
    rot_i, rot_q = rotate(level_i, level_q, blank, rate)
    code = np.asarray(code, dtype=np.int64)
    m = np.arange(ms_samples)
    out_i = np.zeros((nc_ms, lanes, PARTIALS), dtype=np.int64)
    out_q = np.zeros((nc_ms, lanes, PARTIALS), dtype=np.int64)
    for lane in range(lanes):
        code_bin = (start_bin + lane) % ms_samples
        sign = 1 - 2 * code[((m + code_bin) % ms_samples) // 2]
        for ms in range(nc_ms):
            seg = slice(ms * ms_samples, (ms + 1) * ms_samples)
            prod_i = (rot_i[seg] * sign).reshape(PARTIALS, per_partial).sum(axis=1)
            prod_q = (rot_q[seg] * sign).reshape(PARTIALS, per_partial).sum(axis=1)
            out_i[ms, lane] = prod_i
            out_q[ms, lane] = prod_q
    return out_i, out_q


def pass_stream(snapshot, code, lanes, start_bin, nc_ms, snap_ms, rate, last_pass, number, resume=0,
                more_segments=0):
    """Stream beats of one pass or segment: (lane, first_ms, last_ms, mask, four (i, q) points)."""
    ms_samples = 2 * len(code)
    out_i, out_q = pass_partials(snapshot, code, lanes, start_bin, nc_ms, snap_ms, rate)
    beats = []
    for ms in range(nc_ms):
        for lane in range(lanes):
            # lanes of the last pass past the job's own 2 CODE_CHIPS bins repeat its first bins
            mask = int(bool(last_pass) and number * lanes + lane >= ms_samples)
            for beat in range(BEATS):
                points = []
                for k in range(4):
                    point = 4 * beat + k
                    if point < PARTIALS:
                        points.append((int(out_i[ms, lane, point]), int(out_q[ms, lane, point])))
                    else:
                        points.append((0, 0))
                first = int(ms == 0 and not resume)
                last = int(ms == nc_ms - 1 and not more_segments)
                beats.append((lane, first, last, mask, points))
    return beats
