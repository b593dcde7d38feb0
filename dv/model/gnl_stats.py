"""Floating-point acquisition correlator and detection theory.

The correlator follows the architecture's geometry (2,046 samples per ms, 31
partials of 66 samples, a 64-point FFT over the zero-padded partials,
magnitude squared and non-coherent sums) in double precision, so it shows what
the fixed-point datapath should approach. The theory side is the parallel
search of "Low complexity code acquisition" (Yu and Collings, section 3 for the
conventional correlator): per-cell crossing probability, maximum selection,
A-of-B verification and mean acquisition time.
"""

import math

import numpy as np
from scipy import integrate, stats
from scipy.stats import ncx2

import gnl_signal as sig

ACQ_RATE = 2.046e6
MS_SAMPLES = 2046
PARTIAL_SAMPLES = 66
PARTIALS = 31
FFT_N = 64
CODE_BINS = 2046
BIN_HZ = ACQ_RATE / PARTIAL_SAMPLES / FFT_N


def replica_matrix(chips):
    """Replica of every half-chip code bin over one ms, rows are bins."""
    n = np.arange(MS_SAMPLES)
    bins = np.arange(CODE_BINS)[:, None]
    index = ((n[None, :] - bins) // 2) % len(chips)
    return 1.0 - 2.0 * chips[index]


def quantize3(x, step):
    """3-bit sign and magnitude with odd levels, magnitude = floor(|x| / step)."""
    def part(v):
        mag = np.minimum(np.floor(np.abs(v) / step), 3)
        return np.where(v < 0, -1.0, 1.0) * (2 * mag + 1)
    return part(x.real) + 1j * part(x.imag)


def ms_cells(x, replica):
    """|FFT|^2 cells of one ms, shape (code bins, 64), Doppler bin d at column d % 64."""
    partial = (replica.reshape(replica.shape[0], PARTIALS, PARTIAL_SAMPLES)
               * x.reshape(PARTIALS, PARTIAL_SAMPLES)).sum(axis=2)
    spectrum = np.fft.fft(partial, FFT_N, axis=1)
    return spectrum.real ** 2 + spectrum.imag ** 2


def search(x, replica, nc_ms):
    """Non-coherent sum of nc_ms consecutive ms of samples x."""
    cells = np.zeros((replica.shape[0], FFT_N))
    for ms in range(nc_ms):
        cells += ms_cells(x[ms * MS_SAMPLES:(ms + 1) * MS_SAMPLES], replica)
    return cells


def acq_signal(count, prn, cn0_dbhz, doppler_hz, code_bin, phase, sigma, fs=ACQ_RATE):
    """C/A signal at the acquisition rate, delayed by code_bin half chips."""
    return sig.gps_signal(count, prn, cn0_dbhz, doppler_hz, -code_bin / 2.0, phase, sigma=sigma, fs=fs)


# Theory

def crossing_probability(threshold_over_2sigma2, nc_ms=1):
    """Per-cell H0 crossing probability. NC = 1 gives exp(-R / 2 sigma^2), above it the Erlang tail."""
    return stats.gamma.sf(threshold_over_2sigma2, nc_ms)


def h1_cell(mean_amplitude2_over_2sigma2, nc_ms):
    """H1 cell in units of 2 sigma^2, as a scaled noncentral chi-square (2 NC degrees of freedom)."""
    return ncx2(2 * nc_ms, 2 * nc_ms * mean_amplitude2_over_2sigma2, scale=0.5)


def max_selection_probability(h1, nc_ms, other_cells):
    """PD1: the H1 cell beats every one of the other H0 cells (equation 19 form)."""
    h0 = stats.gamma(nc_ms)
    upper = h1.ppf(1 - 1e-12)

    def integrand(y):
        return h1.pdf(y) * math.exp(other_cells * h0.logcdf(y)) if y > 0 else 0.0

    value, _ = integrate.quad(integrand, 0, upper, limit=400, points=[h1.mean()])
    return value


def verify_probability(p_cross, a_tests, b_needed):
    """PD2 or PF2 of A-of-B verification (equations 22 and 23)."""
    return sum(math.comb(a_tests, i) * p_cross ** i * (1 - p_cross) ** (a_tests - i)
               for i in range(b_needed, a_tests + 1))


def mean_acquisition_time(pd1, pd2, pf2, a_tests, penalty, dwell=1.0):
    """Mean acquisition time of the parallel search with false-alarm penalty J (equation 9)."""
    pd = pd1 * pd2
    pf = (1 - pd1) * pf2
    return (1 + a_tests + penalty * pf) * dwell / pd


def simulate_acquisition_time(pd1, pd2, pf2, a_tests, penalty, rng, runs, dwell=1.0):
    """Monte Carlo of the search, verify and penalty loop, one verification length A per dwell."""
    times = np.zeros(runs)
    for run in range(runs):
        t = 0.0
        while True:
            t += dwell
            correct = rng.random() < pd1
            t += a_tests * dwell
            if correct:
                if rng.random() < pd2:
                    break
            elif rng.random() < pf2:
                t += penalty * dwell
        times[run] = t
    return times
