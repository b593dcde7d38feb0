"""Test signals for the front ends: GPS C/A and Galileo E1 codes, noise, tones and pulses."""

import math

import numpy as np

SAMPLE_RATE = 40.92e6
CHIP_RATE = 1.023e6
CA_CHIPS = 1023
L1_TRACK_BAND = 4.092e6

# G2 output taps of each C/A PRN (IS-GPS-200, table 3-Ia)
CA_G2_TAPS = {
    1: (2, 6), 2: (3, 7), 3: (4, 8), 4: (5, 9), 5: (1, 9), 6: (2, 10), 7: (1, 8), 8: (2, 9),
    9: (3, 10), 10: (2, 3), 11: (3, 4), 12: (5, 6), 13: (6, 7), 14: (7, 8), 15: (8, 9),
    16: (9, 10), 17: (1, 4), 18: (2, 5), 19: (3, 6), 20: (4, 7), 21: (5, 8), 22: (6, 9),
    23: (1, 3), 24: (4, 6), 25: (5, 7), 26: (6, 8), 27: (7, 9), 28: (8, 10), 29: (1, 6),
    30: (2, 7), 31: (3, 8), 32: (4, 9),
}


def ca_code(prn):
    """C/A code of one PRN as 0/1 chips."""
    g1 = [1] * 10
    g2 = [1] * 10
    tap_a, tap_b = CA_G2_TAPS[prn]
    chips = np.zeros(CA_CHIPS, dtype=np.uint8)
    for n in range(CA_CHIPS):
        chips[n] = g1[9] ^ g2[tap_a - 1] ^ g2[tap_b - 1]
        g1 = [g1[2] ^ g1[9]] + g1[:9]
        g2 = [g2[1] ^ g2[2] ^ g2[5] ^ g2[7] ^ g2[8] ^ g2[9]] + g2[:9]
    return chips


def code_samples(chips, count, code_phase_chips=0.0, doppler_hz=0.0, fs=SAMPLE_RATE):
    """Chip value (+1/-1) at each sample, with code Doppler from the carrier."""
    rate = CHIP_RATE * (1.0 + doppler_hz / 1575.42e6)
    position = code_phase_chips + np.arange(count) * rate / fs
    index = np.floor(position).astype(np.int64) % len(chips)
    return 1.0 - 2.0 * chips[index]


# Galileo E1 open service
SIG_CA, SIG_E1B, SIG_E1C = 0, 1, 2
E1_CHIPS = 4092
E1_SEC_CHIPS = 25

# CBOC(6,1,1/11) weights of the BOC(1,1) and BOC(6,1) subcarriers
CBOC_A = math.sqrt(10.0 / 11.0)
CBOC_B = math.sqrt(1.0 / 11.0)

# E1-C secondary code CS25 (Galileo OS SIS ICD, secondary codes), chip k in bit k, 1 for a chip of -1
E1C_SECONDARY = 0x09B501C


def e1_code(rng):
    """A random 4,092-chip primary code as 0/1 chips."""
    return rng.integers(0, 2, E1_CHIPS, dtype=np.uint8)


def secondary_chips(word=E1C_SECONDARY, length=E1_SEC_CHIPS):
    """Secondary code chips (0/1) from a register word, chip k in bit k."""
    return np.array([(word >> k) & 1 for k in range(length)], dtype=np.uint8)


def subcarrier_weights(component):
    """Weights of the BOC(1,1) and BOC(6,1) parts. SIG_CA stands for the plain BOC(1,1) replica."""
    if component == SIG_E1B:
        return CBOC_A, CBOC_B
    if component == SIG_E1C:
        return CBOC_A, -CBOC_B
    return 1.0, 0.0


def cboc_subcarrier(position, component):
    """Sine-phased subcarrier at code positions, +1 on the first half of each chip for BOC(1,1)
    and on the first twelfth for BOC(6,1)."""
    frac = np.asarray(position, dtype=np.float64) % 1.0
    slow = np.where(frac < 0.5, 1.0, -1.0)
    fast = np.where(np.floor(frac * 12.0) % 2 == 0, 1.0, -1.0)
    weight_slow, weight_fast = subcarrier_weights(component)
    return weight_slow * slow + weight_fast * fast


def cboc_integral(u, component):
    """Integral of the subcarrier from the start of a chip to u chips (0 to 1)."""
    u = np.asarray(u, dtype=np.float64)
    slow = np.where(u < 0.5, u, 1.0 - u)
    tooth = np.mod(u, 1.0 / 6.0)
    fast = np.where(tooth < 1.0 / 12.0, tooth, 1.0 / 6.0 - tooth)
    weight_slow, weight_fast = subcarrier_weights(component)
    return np.where(u >= 1.0, 0.0, weight_slow * slow + weight_fast * fast)


def e1_chip_values(chips, whole, component, symbols=None, secondary=None):
    """Chip values (+1/-1) at whole chip indices, times the code period's data
    symbol (+1/-1, E1-B) or secondary chip (0/1, E1-C).

    Code period p covers chips 4,092p to 4,092p + 4,091, so a symbol or a
    secondary chip starts with the code.
    """
    chips = np.asarray(chips)
    whole = np.asarray(whole, dtype=np.int64)
    value = 1.0 - 2.0 * chips[whole % len(chips)]
    period = np.floor_divide(whole, len(chips))
    if component == SIG_E1B and symbols is not None:
        symbols = np.asarray(symbols, dtype=np.float64)
        value = value * symbols[period % len(symbols)]
    if component == SIG_E1C and secondary is not None:
        secondary = np.asarray(secondary)
        value = value * (1.0 - 2.0 * secondary[period % len(secondary)])
    return value


def e1_values(chips, position, component, symbols=None, secondary=None):
    """E1-B or E1-C (or with SIG_CA the BOC(1,1) replica) at code positions in chips."""
    position = np.asarray(position, dtype=np.float64)
    whole = np.floor(position).astype(np.int64)
    return e1_chip_values(chips, whole, component, symbols, secondary) * cboc_subcarrier(position, component)


def e1_interval_mean(chips, start, end, component, symbols=None, secondary=None):
    """Mean of E1-B or E1-C (or the BOC(1,1) replica) over each interval [start, end)
    of code positions, for intervals shorter than a chip."""
    start = np.asarray(start, dtype=np.float64)
    end = np.asarray(end, dtype=np.float64)
    if np.any(end - start >= 1.0) or np.any(end <= start):
        raise ValueError("intervals must be shorter than a chip and not empty")
    first = np.floor(start)
    last = np.floor(end)
    head = e1_chip_values(chips, first.astype(np.int64), component, symbols, secondary)
    tail = e1_chip_values(chips, last.astype(np.int64), component, symbols, secondary)
    from_start = cboc_integral(start - first, component)
    to_end = cboc_integral(end - last, component)
    inside = np.where(last == first, head * (to_end - from_start), tail * to_end - head * from_start)
    return inside / (end - start)


def e1_signal(count, chips, component, cn0_dbhz, doppler_hz=0.0, code_phase_chips=0.0, phase=0.0,
              symbols=None, secondary=None, sigma=1.0, fs=SAMPLE_RATE):
    """Complex baseband of one E1 component.

    Each sample is the waveform's mean over its own interval, a plain stand-in
    for the RF filter ahead of the ADC.
    """
    rate = CHIP_RATE * (1.0 + doppler_hz / 1575.42e6)
    edges = code_phase_chips + np.arange(count + 1) * rate / fs
    value = e1_interval_mean(chips, edges[:-1], edges[1:], component, symbols, secondary)
    n = np.arange(count)
    carrier = np.exp(1j * (2 * np.pi * doppler_hz * n / fs + phase))
    return amplitude_for_cn0(cn0_dbhz, sigma, fs) * value * carrier


def noise(rng, count, sigma=1.0):
    return sigma * (rng.standard_normal(count) + 1j * rng.standard_normal(count))


def amplitude_for_cn0(cn0_dbhz, sigma=1.0, fs=SAMPLE_RATE):
    """Carrier amplitude giving C/N0 against complex noise of sigma per part."""
    return np.sqrt(10.0 ** (cn0_dbhz / 10.0) * 2.0 * sigma * sigma / fs)


def amplitude_for_tone(tone_db, sigma=1.0, band=L1_TRACK_BAND, fs=SAMPLE_RATE):
    """Tone amplitude for a power tone_db above the noise in the tracking band."""
    return np.sqrt(10.0 ** (tone_db / 10.0) * 2.0 * sigma * sigma * band / fs)


def gps_signal(count, prn, cn0_dbhz, doppler_hz=0.0, code_phase_chips=0.0, phase=0.0,
               bits=None, bit_ms=20, sigma=1.0, fs=SAMPLE_RATE):
    """Complex baseband C/A signal; bits (+1/-1) change every bit_ms."""
    n = np.arange(count)
    code = code_samples(ca_code(prn), count, code_phase_chips, doppler_hz, fs)
    if bits is not None:
        per_bit = int(round(bit_ms * 1e-3 * fs))
        code = code * np.asarray(bits)[(n // per_bit) % len(bits)]
    carrier = np.exp(1j * (2 * np.pi * doppler_hz * n / fs + phase))
    return amplitude_for_cn0(cn0_dbhz, sigma, fs) * code * carrier


def tone(count, freq_hz, amplitude, sweep_hz_per_s=0.0, start=0, fs=SAMPLE_RATE):
    """Complex tone, switched on at sample start, optionally swept."""
    t = np.arange(count) / fs
    phase = 2 * np.pi * (freq_hz * t + 0.5 * sweep_hz_per_s * t * t)
    out = amplitude * np.exp(1j * phase)
    out[:start] = 0
    return out


def pulses(count, period, duty, amplitude, rng):
    """Pulse train of random-phase bursts, duty fraction of each period on."""
    on = (np.arange(count) % period) < int(round(period * duty))
    return on * amplitude * np.exp(2j * np.pi * rng.random(count))


def adc_codes(x, step):
    """Ideal 4-bit mid-rise ADC: code = floor(x / step), clipped to -8..7."""
    i = np.clip(np.floor(x.real / step), -8, 7).astype(np.int64)
    q = np.clip(np.floor(x.imag / step), -8, 7).astype(np.int64)
    return i, q


def rf_units(x):
    """Analog samples in 1/256 of an ADC step at unity gain, for the RF model."""
    return np.round(x.real * 256).astype(np.int64), np.round(x.imag * 256).astype(np.int64)


def write_sample_file(path, l1_i, l1_q, l5_i=None, l5_q=None, marks=()):
    count = len(l1_i)
    if l5_i is None:
        l5_i = np.zeros(count, dtype=np.int64)
        l5_q = np.zeros(count, dtype=np.int64)
    mark = np.zeros(count, dtype=np.int64)
    for m in marks:
        mark[m] = 1
    table = np.stack([l1_i, l1_q, l5_i, l5_q, mark], axis=1)
    write_table(path, table)


def write_table(path, table):
    """The text np.savetxt(path, table, fmt="%d") writes, one line per row.

    Long files hold few distinct rows, so each distinct row is formatted once.
    savetxt formats every row on its own, which took most of a long generator's time.
    """
    if table.dtype.kind not in "iu" or not len(table):
        np.savetxt(path, table, fmt="%d")
        return
    low = table.min(axis=0)
    span = table.max(axis=0) - low + 1
    key = np.zeros(len(table), dtype=np.int64)
    scale = 1
    for column in range(table.shape[1]):
        key += (table[:, column] - low[column]) * scale
        scale *= int(span[column])
        if scale >= 2 ** 62:
            np.savetxt(path, table, fmt="%d")
            return
    _, first, index = np.unique(key, return_index=True, return_inverse=True)
    row_format = " ".join(["%d"] * table.shape[1]) + "\n"
    text = np.array([row_format % tuple(row) for row in table[first].tolist()], dtype=object)
    with open(path, "w") as out:
        out.write("".join(text[index].tolist()))


def read_sample_file(path):
    table = np.loadtxt(path, dtype=np.int64, ndmin=2)
    return table[:, 0], table[:, 1], table[:, 2], table[:, 3], table[:, 4]


def write_noise_file(path, count, seed, sigma=2.0):
    """Raw ADC noise on both bands, the default traffic of register tests."""
    rng = np.random.default_rng(seed)
    l1_i, l1_q = adc_codes(noise(rng, count, sigma), 1.0)
    l5_i, l5_q = adc_codes(noise(rng, count, sigma), 1.0)
    write_sample_file(path, l1_i, l1_q, l5_i, l5_q)
