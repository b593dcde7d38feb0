"""Transaction model of the Gunnel-GNSS baseband, sample path first.

Every value that reaches a record or register is computed here from the
specification alone. Rules that the architecture fixes (stream phase against
SC, the 3-bit code, the snapshot byte and its parity, capture alignment) are
checked on the traces the testbench writes. Where timing decides a value, we
take it from the trace and check its rule.
"""

import pathlib

import numpy as np

ROOT = pathlib.Path(__file__).resolve().parents[2]
SPEC = ROOT / "doc" / "spec"

L1_PAIR_SAMPLES = 20
L5_PAIR_SAMPLES = 4
ACQ_SAMPLE_SAMPLES = 20
SNAP_SAMPLES = 40920
SNAP_BYTES_PER_WORD = 32
CAPTURE_ALIGN = 40920


class SpecMissing(Exception):
    """The specification section a check needs has not been written."""


def require_spec(unit):
    path = SPEC / f"{unit}.rst"
    if not path.exists():
        raise SpecMissing(f"{path.relative_to(ROOT)} does not exist, so {unit} cannot be modelled bit for bit")
    return path.read_text()


# 3-bit samples and snapshot bytes

def q3_level(code):
    """Level of a 3-bit sign and magnitude code {sign, mag[1:0]}."""
    sign = (code >> 2) & 1
    mag = code & 3
    return (-1 if sign else 1) * (2 * mag + 1)


def smp3_fields(value):
    """smp3_t {i[2:0], q[2:0], blank} as levels and the blank flag."""
    blank = value & 1
    q = (value >> 1) & 7
    i = (value >> 4) & 7
    return q3_level(i), q3_level(q), blank


def pair_fields(value):
    """pair_t {s1, s0}, s0 the earlier sample."""
    return smp3_fields(value & 0x7F), smp3_fields((value >> 7) & 0x7F)


def snap_byte(i_code, q_code, blank):
    """snap_byte_t {parity, blank, q, i} with even parity over the byte."""
    low = (i_code & 7) | ((q_code & 7) << 3) | ((blank & 1) << 6)
    parity = bin(low).count("1") & 1
    return low | (parity << 7)


def snap_byte_ok(byte):
    return bin(byte & 0xFF).count("1") % 2 == 0


def snap_word_bytes(word):
    """Bytes of one 256-bit snapshot word, byte k at bits 8k+7 to 8k."""
    return [(word >> (8 * k)) & 0xFF for k in range(SNAP_BYTES_PER_WORD)]


# Stream phase rules

def check_pair_stream(pairs, samples_per_pair, label):
    """Pairs come one per samples_per_pair input samples, SC rising by exactly that step."""
    problems = []
    sc = np.array([p[0] for p in pairs], dtype=np.int64)
    if len(sc) < 2:
        return [f"{label}: only {len(sc)} pairs seen"]
    steps = np.diff(sc)
    bad = np.nonzero(steps != samples_per_pair)[0]
    for k in bad[:5]:
        problems.append(f"{label}: pair SC {sc[k + 1]} follows {sc[k]}, step should be {samples_per_pair}")
    if len(bad) > 5:
        problems.append(f"{label}: {len(bad)} pair SC steps wrong in all")
    phase = set((sc % samples_per_pair).tolist())
    if len(phase) != 1:
        problems.append(f"{label}: pair SC phase against SC changes ({sorted(phase)[:4]})")
    return problems


def check_blank_levels(pairs, label):
    """A blanked sample carries no level of its own, so we only check the code is legal."""
    problems = []
    for sc, value in pairs:
        for fields in pair_fields(value):
            if fields[0] not in (-7, -5, -3, -1, 1, 3, 5, 7):
                problems.append(f"{label}: pair at SC {sc} has an illegal level")
    return problems


def check_snapshot(writes):
    """A capture fills 40,920 bytes in 1,279 whole words and one partial, every byte of even parity."""
    problems = []
    for addr, word in writes:
        for k, byte in enumerate(snap_word_bytes(word)):
            if addr * SNAP_BYTES_PER_WORD + k < SNAP_SAMPLES and not snap_byte_ok(byte):
                problems.append(f"snapshot word {addr} byte {k} ({byte:02x}) has odd parity")
                break
    return problems


def check_capture_sc(capture_sc):
    if capture_sc % CAPTURE_ALIGN:
        return [f"capture SC {capture_sc} is not a multiple of {CAPTURE_ALIGN}"]
    return []


# Traces written by the testbench

def read_pairs(path):
    pairs = []
    for line in pathlib.Path(path).read_text().split("\n"):
        if line.strip():
            sc, value = line.split()
            pairs.append((int(sc), int(value, 16)))
    return pairs


def read_fe(path):
    table = np.loadtxt(path, dtype=np.int64, ndmin=2)
    return table


def read_adc_log(path):
    return np.loadtxt(path, dtype=np.int64, ndmin=2)
