"""GPS L1 C/A signals, 3-bit snapshots and ADC streams for the statistical trials."""

import numpy as np
from scipy.stats import norm

CHIP_RATE = 1.023e6
L1_HZ = 1575.42e6
ACQ_RATE = 2.046e6
ADC_RATE = 40.92e6
CODE_CHIPS = 1023
MS_SAMPLES = 2046
SNAP_SAMPLES = 40920
SNAP_WORDS = 1279
DOPP_BIN_HZ = 484.375
OUTER_SHARE = 5160 / 65536

# G2 delay and G2 tap pair of PRN 1 to 32
G2_DELAY = [5, 6, 7, 8, 17, 18, 139, 140, 141, 251, 252, 254, 255, 256, 257, 258,
            469, 470, 471, 472, 473, 474, 509, 512, 513, 514, 515, 516, 859, 860, 861, 862]
G2_TAPS = [(2, 6), (3, 7), (4, 8), (5, 9), (1, 9), (2, 10), (1, 8), (2, 9), (3, 10), (2, 3),
           (3, 4), (5, 6), (6, 7), (7, 8), (8, 9), (9, 10), (1, 4), (2, 5), (3, 6), (4, 7),
           (5, 8), (6, 9), (1, 3), (4, 6), (5, 7), (6, 8), (7, 9), (8, 10), (1, 6), (2, 7),
           (3, 8), (4, 9)]


def _shift_register(taps, length=CODE_CHIPS, outputs=(10,)):
    state = [1] * 10
    out = np.zeros((length, len(outputs)), dtype=np.uint8)
    for t in range(length):
        out[t] = [state[k - 1] for k in outputs]
        fb = 0
        for k in taps:
            fb ^= state[k - 1]
        state = [fb] + state[:-1]
    return out


def ca_code(prn):
    """Chips (0 or 1) of C/A PRN 1 to 32, built from G1 and the G2 tap pair."""
    g1 = _shift_register((3, 10))[:, 0]
    g2 = _shift_register((2, 3, 6, 8, 9, 10), outputs=G2_TAPS[prn - 1])
    return g1 ^ g2[:, 0] ^ g2[:, 1]


def ca_code_cfg(prn):
    """gnl_code configuration of a C/A PRN, following the LFSR convention of the code spec."""
    m2 = _shift_register((2, 3, 6, 8, 9, 10))[:, 0]
    delay = G2_DELAY[prn - 1]
    init_b = 0
    for k in range(1, 11):
        init_b |= int(m2[(10 - k - delay) % CODE_CHIPS]) << (k - 1)
    return dict(poly_a=0x204, poly_b=0x3A6, init_a=0x3FF, init_b=init_b, stages_a=10,
                stages_b=10, len_a=1023, code_len=1023, out_inv=0, use_mem=0, mem_base=0)


def lfsr_chips(cfg, count=CODE_CHIPS):
    """Chips of a code_cfg_t as the code spec defines them (Fibonacci, stage n out)."""
    def step(state, poly, n):
        fb = bin(state & poly).count("1") & 1
        return ((state << 1) | fb) & ((1 << n) - 1)

    a, b = cfg["init_a"], cfg["init_b"]
    na, nb = cfg["stages_a"], cfg["stages_b"]
    out = np.zeros(count, dtype=np.uint8)
    for t in range(count):
        oa = (a >> (na - 1)) & 1 if na else 0
        ob = (b >> (nb - 1)) & 1 if nb else 0
        out[t] = oa ^ ob ^ cfg["out_inv"]
        if (t + 1) % cfg["code_len"] == 0:
            a, b = cfg["init_a"], cfg["init_b"]
        elif (t + 1) % cfg["len_a"] == 0:
            a, b = cfg["init_a"], step(b, cfg["poly_b"], nb)
        else:
            a, b = step(a, cfg["poly_a"], na), step(b, cfg["poly_b"], nb)
    return out


def check_code_tables():
    """Fails loudly if the tap-pair generator and the delayed-G2 configuration disagree."""
    assert int("".join(str(c) for c in ca_code(1)[:10]), 2) == 0o1440
    for prn in range(1, 33):
        if not np.array_equal(ca_code(prn), lfsr_chips(ca_code_cfg(prn))):
            raise AssertionError(f"C/A PRN {prn}: LFSR configuration does not match")


def draw_truth(rng, prn=None, doppler_span=10e3):
    """Random PRN, code phase, Doppler, carrier phase and data bits for one trial."""
    return dict(prn=int(rng.integers(1, 33)) if prn is None else prn,
                chip0=float(rng.uniform(0, CODE_CHIPS * 20)),
                doppler=float(rng.uniform(-doppler_span, doppler_span)),
                phase=float(rng.uniform(0, 2 * np.pi)),
                bits=rng.integers(0, 2, 64).astype(np.int8))


def code_phase(truth, t):
    """Code phase in chips at time t (seconds from the first sample), with code Doppler."""
    rate = CHIP_RATE * (1 + truth["doppler"] / L1_HZ)
    return truth["chip0"] + rate * t


def signal_samples(truth, count, fs, amplitude, start=0):
    """Complex baseband C/A signal, each sample the average over its own interval."""
    chips = 1.0 - 2.0 * ca_code(truth["prn"]).astype(np.float64)
    n = np.arange(start, start + count, dtype=np.float64)
    a = code_phase(truth, n / fs)
    b = code_phase(truth, (n + 1) / fs)
    edge = np.floor(a) + 1
    first = np.minimum(b, edge) - a
    code = (first * chips[np.floor(a).astype(np.int64) % CODE_CHIPS]
            + (b - np.minimum(b, edge)) * chips[np.floor(b).astype(np.int64) % CODE_CHIPS]) / (b - a)
    mid = code_phase(truth, (n + 0.5) / fs)
    bits = 1.0 - 2.0 * truth["bits"][(np.floor(mid / (CODE_CHIPS * 20)).astype(np.int64))
                                     % len(truth["bits"])]
    carrier = np.exp(1j * (2 * np.pi * truth["doppler"] * (n + 0.5) / fs + truth["phase"]))
    return amplitude * bits * code * carrier


def truth_bins(truth, t_start=0.0, t_mid=5e-3):
    """Code bin (lane convention of gnl_acq) and Doppler bin t_mid into a snapshot taken at t_start."""
    code_bin = 2 * code_phase(truth, t_start + t_mid) - ACQ_RATE * t_mid
    return code_bin % (2 * CODE_CHIPS), truth["doppler"] / DOPP_BIN_HZ


def quantize3(x, sigma):
    """Sign and magnitude of each component, step set for the requantizer's target share."""
    step = sigma * norm.isf(OUTER_SHARE / 2) / 3

    def part(v):
        return (v < 0).astype(np.uint8), np.minimum(np.floor(np.abs(v) / step), 3).astype(np.uint8)

    return part(x.real), part(x.imag)


def levels3(quant):
    (si, mi), (sq, mq) = quant
    return (1 - 2.0 * si) * (2.0 * mi + 1) + 1j * (1 - 2.0 * sq) * (2.0 * mq + 1)


def snapshot_3bit(truth, cn0_dbhz, rng, signal=True):
    """40,920 samples at 2.046 Msps, complex noise of unit power plus the signal."""
    amplitude = np.sqrt(10 ** (cn0_dbhz / 10) / ACQ_RATE) if signal else 0.0
    noise = (rng.standard_normal(SNAP_SAMPLES) + 1j * rng.standard_normal(SNAP_SAMPLES)) / np.sqrt(2)
    x = noise + (signal_samples(truth, SNAP_SAMPLES, ACQ_RATE, amplitude) if signal else 0)
    return quantize3(x, np.sqrt((1 + amplitude ** 2) / 2))


def snapshot_bytes(quant, blank=None):
    (si, mi), (sq, mq) = quant
    byte = (si.astype(np.uint16) << 2) | mi | (sq.astype(np.uint16) << 5) | (mq.astype(np.uint16) << 3)
    if blank is not None:
        byte |= blank.astype(np.uint16) << 6
    parity = np.zeros_like(byte)
    for k in range(7):
        parity ^= (byte >> k) & 1
    return (byte | (parity << 7)).astype(np.uint8)


def write_snapshot(path, data):
    """One 256-bit word per line in hex, byte 0 of the word in the lowest bits."""
    padded = np.zeros(SNAP_WORDS * 32, dtype=np.uint8)
    padded[:len(data)] = data
    words = padded.reshape(SNAP_WORDS, 32)[:, ::-1]
    with open(path, "w") as out:
        for word in words:
            out.write(word.tobytes().hex() + "\n")


def read_snapshot(path):
    rows = [bytes.fromhex(line.strip())[::-1] for line in open(path) if line.strip()]
    return np.frombuffer(b"".join(rows), dtype=np.uint8)[:SNAP_SAMPLES]


def snapshot_levels(data):
    """Sample levels of snapshot bytes as gnl_acq reads them, blanked samples at zero."""
    def comp(bits):
        return (1 - 2.0 * ((bits >> 2) & 1)) * (2.0 * (bits & 3) + 1)
    x = comp(data & 7) + 1j * comp((data >> 3) & 7)
    return np.where(data & 0x40, 0, x)
