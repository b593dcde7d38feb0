"""C/A and E1 tracking signals at 4.092 Msps with a Doppler ramp, data bits and 3-bit samples."""

import math
import pathlib
import sys
from statistics import NormalDist

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[1] / "model"))
import gnl_signal as sig  # noqa: E402

TRACK_RATE = 4.092e6
CHIP_RATE = 1.023e6
L1_HZ = 1575.42e6
CA_CHIPS = 1023
SC_PER_SAMPLE = 10
PAIR_SC = 20
MS_PAIRS = 2046
BIT_MS = 20

# Share of I and Q values in the outer levels at the requantizer's nominal target (5160 / 2^16)
OUTER_SHARE = 5160 / 65536

# G2 phase selector taps, IS-GPS-200 table 3-Ia
G2_TAPS = {
    1: (2, 6), 2: (3, 7), 3: (4, 8), 4: (5, 9), 5: (1, 9), 6: (2, 10), 7: (1, 8), 8: (2, 9),
    9: (3, 10), 10: (2, 3), 11: (3, 4), 12: (5, 6), 13: (6, 7), 14: (7, 8), 15: (8, 9),
    16: (9, 10), 17: (1, 4), 18: (2, 5), 19: (3, 6), 20: (4, 7), 21: (5, 8), 22: (6, 9),
    23: (1, 3), 24: (4, 6), 25: (5, 7), 26: (6, 8), 27: (7, 9), 28: (8, 10), 29: (1, 6),
    30: (2, 7), 31: (3, 8), 32: (4, 9),
}


def ca_chips(prn):
    """C/A chips (0/1) and the G2i sequence, both from the phase selector."""
    g1 = [1] * 10
    g2 = [1] * 10
    first, second = G2_TAPS[prn]
    chips = np.zeros(CA_CHIPS, dtype=np.uint8)
    g2i = np.zeros(CA_CHIPS, dtype=np.uint8)
    for n in range(CA_CHIPS):
        g2i[n] = g2[first - 1] ^ g2[second - 1]
        chips[n] = g1[9] ^ g2i[n]
        g1 = [g1[2] ^ g1[9]] + g1[:9]
        g2 = [g2[1] ^ g2[2] ^ g2[5] ^ g2[7] ^ g2[8] ^ g2[9]] + g2[:9]
    return chips, g2i


def ca_code_cfg(prn):
    """code_cfg_t fields that make gnl_code produce this PRN."""
    _, g2i = ca_chips(prn)
    init_b = 0
    for stage in range(1, 11):
        init_b |= int(g2i[10 - stage]) << (stage - 1)
    return dict(poly_a=0x204, poly_b=0x3A6, init_a=0x3FF, init_b=init_b, stages_a=10, stages_b=10,
                len_a=CA_CHIPS, code_len=CA_CHIPS, out_inv=0, use_mem=0, mem_base=0)


def lfsr_chips(cfg, count):
    """Chips of a code_cfg_t by the Fibonacci convention, stage n being the output."""

    def step(state, poly, stages):
        feedback = bin(state & poly).count("1") & 1
        return ((state << 1) | feedback) & ((1 << stages) - 1)

    a, b = cfg["init_a"], cfg["init_b"]
    out = np.zeros(count, dtype=np.uint8)
    for n in range(count):
        out[n] = ((a >> (cfg["stages_a"] - 1)) ^ (b >> (cfg["stages_b"] - 1)) ^ cfg["out_inv"]) & 1
        a = step(a, cfg["poly_a"], cfg["stages_a"])
        b = step(b, cfg["poly_b"], cfg["stages_b"])
    return out


class Trajectory:
    """Carrier and code phase of the received signal, with t = 0 at SC 0."""

    def __init__(self, start_sc, doppler_hz, ramp_hz_s, carrier_cycles, code_chips):
        self.t_start = start_sc / SC_PER_SAMPLE / TRACK_RATE
        self.doppler = doppler_hz
        self.ramp = ramp_hz_s
        self.carrier0 = carrier_cycles
        self.code0 = code_chips

    def carrier(self, t):
        dt = t - self.t_start
        return self.carrier0 + self.doppler * dt + 0.5 * self.ramp * dt * dt

    def code(self, t):
        dt = t - self.t_start
        return self.code0 + CHIP_RATE * (dt + (self.doppler * dt + 0.5 * self.ramp * dt * dt) / L1_HZ)

    def doppler_at(self, t):
        return self.doppler + self.ramp * (t - self.t_start)


def amplitude(cn0_dbhz):
    """Signal amplitude against complex noise of unit variance per component."""
    return math.sqrt(2.0 * 10 ** (cn0_dbhz / 10) / TRACK_RATE)


def signal(traj, chips, bits, bit_offset, count, level):
    """Samples 0 to count-1 of one signal, each the mean over its interval, noise free."""
    m = np.arange(count + 1, dtype=np.float64)
    edges = traj.code(m / TRACK_RATE)
    start, end = edges[:-1], edges[1:]
    floors = np.floor(edges)
    first = floors[:-1]
    second = floors[1:]
    weight = np.where(second > first, (end - second) / (end - start), 0.0)

    def chip_value(index):
        index = index.astype(np.int64)
        period = np.floor_divide(index, CA_CHIPS)
        data = bits[np.floor_divide(period + bit_offset, BIT_MS) + 1]
        return (1.0 - 2.0 * chips[np.mod(index, CA_CHIPS)]) * data

    # Each sample's second chip is the next sample's first, so the chips are looked up once
    values = chip_value(floors)
    code = (1.0 - weight) * values[:-1] + weight * values[1:]
    phase = traj.carrier((m[:-1] + 0.5) / TRACK_RATE)
    return level * code * np.exp(2j * np.pi * phase)


def e1_signal(traj, chips, component, count, level, symbols=None, secondary=None):
    """Samples 0 to count-1 of one E1-B or E1-C signal (CBOC), each the mean over its interval, noise free.
    Code period p of the trajectory's code phase carries symbols[p] or secondary chip p."""
    m = np.arange(count + 1, dtype=np.float64)
    edges = traj.code(m / TRACK_RATE)
    code = sig.e1_interval_mean(chips, edges[:-1], edges[1:], component, symbols, secondary)
    phase = traj.carrier((m[:-1] + 0.5) / TRACK_RATE)
    return level * code * np.exp(2j * np.pi * phase)


def requantize(x, sigma):
    """3-bit sign and magnitude with the step at the nominal outer share."""
    step = sigma * NormalDist().inv_cdf(1.0 - OUTER_SHARE / 2) / 3.0
    sign = (x < 0).astype(np.uint8)
    mag = np.minimum(np.floor(np.abs(x) / step), 3).astype(np.uint8)
    return sign, mag, step


def pack(values, sigma):
    """One byte per sample holding smp3_t: I sign, I mag, Q sign, Q mag, blank."""
    i_sign, i_mag, step = requantize(values.real, sigma)
    q_sign, q_mag, _ = requantize(values.imag, sigma)
    packed = (i_sign << 6) | (i_mag << 4) | (q_sign << 3) | (q_mag << 1)
    return packed.astype(np.uint8), step
