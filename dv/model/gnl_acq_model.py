"""Bit-exact code generation and acquisition correlator: LFSR codes, rotation, lanes and partials."""

import numpy as np

import gnl_signal as sig

PARTIALS = 31
FFT_N = 64
ROTATE_TABLE = [int(np.floor(24 * np.cos(2 * np.pi * (p + 0.5) / 32) + 0.5)) for p in range(32)]

CA_POLY_A = 0x204
CA_POLY_B = 0x3A6
CA_INIT_A = 0x3FF
LFSR_STAGES = 14


# Codes

def lfsr_code(cfg, count):
    """Chips 0 to count-1 of a code_cfg_t given as a dict of its fields."""
    chips = np.zeros(count, dtype=np.int64)
    stages_a, stages_b = cfg["stages_a"], cfg["stages_b"]
    state_a, state_b = cfg["init_a"], cfg["init_b"]
    a_count = 0
    t = 0
    for k in range(count):
        out_a = lfsr_output(state_a, stages_a)
        out_b = lfsr_output(state_b, stages_b)
        chips[k] = out_a ^ out_b ^ cfg["out_inv"]

        # Step, with the A early reset and the code wrap
        t += 1
        a_count += 1
        if t == cfg["code_len"]:
            t = 0
            a_count = 0
            state_a, state_b = cfg["init_a"], cfg["init_b"]
            continue
        if a_count == cfg["len_a"]:
            a_count = 0
            state_a = cfg["init_a"]
        else:
            state_a = step_lfsr(state_a, cfg["poly_a"], stages_a)
        state_b = step_lfsr(state_b, cfg["poly_b"], stages_b)
    return chips


def lfsr_output(state, stages):
    """Stage n of a register, 0 for a length of 0 or 15 because neither has that stage."""
    return (state >> (stages - 1)) & 1 if 0 < stages <= LFSR_STAGES else 0


def step_lfsr(state, poly, stages):
    if not stages:
        return state
    feedback = bin(state & poly).count("1") & 1
    return ((state << 1) | feedback) & ((1 << stages) - 1)


def ca_g2_delay(prn):
    """G2 delay of a PRN, found by matching the tap-pair generator against the all-ones G2 sequence."""
    g2 = lfsr_code(dict(stages_a=0, stages_b=10, init_a=0, init_b=0x3FF, poly_a=0, poly_b=CA_POLY_B, len_a=1023,
                        code_len=1023, out_inv=0), 1023)
    g1 = lfsr_code(dict(stages_a=10, stages_b=0, init_a=CA_INIT_A, init_b=0, poly_a=CA_POLY_A, poly_b=0, len_a=1023,
                        code_len=1023, out_inv=0), 1023)
    g2_prn = sig.ca_code(prn) ^ g1
    for d in range(1023):
        if np.array_equal(np.roll(g2, d), g2_prn):
            return d
    raise ValueError(f"no G2 delay reproduces PRN {prn}")


def ca_code_cfg(prn):
    """code_cfg_t of a GPS C/A PRN, initial G2 state written from its delay."""
    d = ca_g2_delay(prn)
    g2 = lfsr_code(dict(stages_a=0, stages_b=10, init_a=0, init_b=0x3FF, poly_a=0, poly_b=CA_POLY_B, len_a=1023,
                        code_len=1023, out_inv=0), 1023)
    y = np.roll(g2, d)
    init_b = sum(int(y[10 - k]) << (k - 1) for k in range(1, 11))
    return dict(poly_a=CA_POLY_A, poly_b=CA_POLY_B, init_a=CA_INIT_A, init_b=init_b, stages_a=10, stages_b=10,
                len_a=1023, code_len=1023, out_inv=0, use_mem=0, mem_base=0)


def code_buffer(cfg, code_chips):
    """Chips written by an acquisition load, wrapping at code_len."""
    chips = lfsr_code(cfg, cfg["code_len"])
    return chips[np.arange(code_chips) % cfg["code_len"]]


# Snapshot

def snapshot_levels(words):
    """I, Q levels and blank flags of every sample in a list of 256-bit words."""
    data = b"".join(int(w).to_bytes(32, "little") for w in words)
    raw = np.frombuffer(data, dtype=np.uint8).astype(np.int64)
    i_code = raw & 7
    q_code = (raw >> 3) & 7
    level_i = (1 - 2 * (i_code >> 2)) * (2 * (i_code & 3) + 1)
    level_q = (1 - 2 * (q_code >> 2)) * (2 * (q_code & 3) + 1)
    return level_i, level_q, (raw >> 6) & 1


# Correlator

def rotate(level_i, level_q, blank, centre_rate):
    n = np.arange(len(level_i), dtype=np.int64)
    phase = (n * (centre_rate & 0xFFFFFFFF)) & 0xFFFFFFFF
    p = phase >> 27
    table = np.array(ROTATE_TABLE, dtype=np.int64)
    c = table[p]
    s = table[(p - 8) % 32]
    r_i = (level_i * c + level_q * s + 16) >> 5
    r_q = (level_q * c - level_i * s + 16) >> 5
    keep = 1 - blank
    return r_i * keep, r_q * keep


def pass_partials(levels, chips, start_bin, nc_ms, snap_ms, centre_rate, lanes, code_chips):
    """Partials [ms, lane, j] (I and Q) of one pass, as gnl_acq streams them."""
    m_len = 2 * code_chips
    p_len = m_len // PARTIALS
    first = snap_ms * m_len
    level_i, level_q, blank = (x[first:first + nc_ms * m_len] for x in levels)
    r_i, r_q = rotate(level_i, level_q, blank, centre_rate)
    m = np.arange(m_len)
    out_i = np.zeros((nc_ms, lanes, PARTIALS), dtype=np.int64)
    out_q = np.zeros_like(out_i)
    for k in range(lanes):
        b = (start_bin + k) % m_len
        sign = 1 - 2 * chips[((m + b) % m_len) // 2]
        for ms in range(nc_ms):
            seg = slice(ms * m_len, (ms + 1) * m_len)
            out_i[ms, k] = (sign * r_i[seg]).reshape(PARTIALS, p_len).sum(axis=1)
            out_q[ms, k] = (sign * r_q[seg]).reshape(PARTIALS, p_len).sum(axis=1)
    return out_i, out_q


def lane_masked(pass_number, k, last_pass, lanes, code_chips):
    """Lane k of the job's last pass repeats a bin of its first pass."""
    return bool(last_pass) and pass_number * lanes + k >= 2 * code_chips


# Doppler FFT

FFT_COS = [int(round(2 ** 14 * np.cos(2 * np.pi * m / 64))) for m in range(64)]
FFT_SIN = [int(round(2 ** 14 * np.sin(2 * np.pi * m / 64))) for m in range(64)]
FFT_LIMIT = 2 ** 15


def rev(value, bits):
    return int(format(value, f"0{bits}b")[::-1], 2)


def _rotate(re, im, m):
    m = np.asarray(m) % 64
    c = np.asarray(FFT_COS, dtype=np.int64)[m]
    s = np.asarray(FFT_SIN, dtype=np.int64)[m]
    return (re * c + im * s + 2 ** 13) >> 14, (im * c - re * s + 2 ** 13) >> 14


def _times_minus_i(re, im):
    return im, -re


def _check(values):
    for v in values:
        if np.any(np.abs(v) >= FFT_LIMIT):
            raise OverflowError("an FFT value left 16 bits")


def fft64(x_re, x_im):
    """Bit-exact 64-point transform of arrays (..., 64), points 31 to 63 forced to zero."""
    x_re = np.array(x_re, dtype=np.int64)
    x_im = np.array(x_im, dtype=np.int64)
    x_re[..., PARTIALS:] = 0
    x_im[..., PARTIALS:] = 0
    out_re = np.zeros_like(x_re)
    out_im = np.zeros_like(x_im)
    z = []
    for j in range(4):
        re = x_re[..., j::4].copy()
        im = x_im[..., j::4].copy()

        # Span 8
        u_re, u_im = re.copy(), im.copy()
        u_re[..., :8], u_re[..., 8:] = re[..., :8] + re[..., 8:], re[..., :8] - re[..., 8:]
        u_im[..., :8], u_im[..., 8:] = im[..., :8] + im[..., 8:], im[..., :8] - im[..., 8:]

        # Span 4, -i on the upper half
        v_re, v_im = u_re.copy(), u_im.copy()
        for base in (0, 8):
            a_re, a_im = u_re[..., base:base + 4], u_im[..., base:base + 4]
            b_re, b_im = u_re[..., base + 4:base + 8], u_im[..., base + 4:base + 8]
            if base == 8:
                b_re, b_im = _times_minus_i(b_re, b_im)
            v_re[..., base:base + 4], v_re[..., base + 4:base + 8] = a_re + b_re, a_re - b_re
            v_im[..., base:base + 4], v_im[..., base + 4:base + 8] = a_im + b_im, a_im - b_im

        # Twiddle
        e = np.array([(i % 4) * rev(i // 4, 2) for i in range(16)])
        v_re, v_im = _rotate(v_re, v_im, 4 * e)

        # Span 2
        w_re, w_im = v_re.copy(), v_im.copy()
        for base in range(0, 16, 4):
            for t in (0, 1):
                p, q = base + t, base + t + 2
                d_re, d_im = v_re[..., p] - v_re[..., q], v_im[..., p] - v_im[..., q]
                if t == 1:
                    d_re, d_im = _times_minus_i(d_re, d_im)
                w_re[..., p], w_im[..., p] = v_re[..., p] + v_re[..., q], v_im[..., p] + v_im[..., q]
                w_re[..., q], w_im[..., q] = d_re, d_im

        # Span 1
        y_re, y_im = w_re.copy(), w_im.copy()
        y_re[..., 0::2], y_re[..., 1::2] = w_re[..., 0::2] + w_re[..., 1::2], w_re[..., 0::2] - w_re[..., 1::2]
        y_im[..., 0::2], y_im[..., 1::2] = w_im[..., 0::2] + w_im[..., 1::2], w_im[..., 0::2] - w_im[..., 1::2]

        # Path rotation by bin
        k1 = np.array([rev(i, 4) for i in range(16)])
        z.append(_rotate(y_re, y_im, j * k1))
        _check([u_re, u_im, v_re, v_im, w_re, w_im, y_re, y_im, z[-1][0], z[-1][1]])

    t0 = (z[0][0] + z[2][0], z[0][1] + z[2][1])
    t2 = (z[0][0] - z[2][0], z[0][1] - z[2][1])
    t1 = (z[1][0] + z[3][0], z[1][1] + z[3][1])
    t3 = _times_minus_i(z[1][0] - z[3][0], z[1][1] - z[3][1])
    k1 = np.array([rev(i, 4) for i in range(16)])
    for offset, (a, b, sign) in ((0, (t0, t1, 1)), (16, (t2, t3, 1)), (32, (t0, t1, -1)), (48, (t2, t3, -1))):
        out_re[..., k1 + offset] = a[0] + sign * b[0]
        out_im[..., k1 + offset] = a[1] + sign * b[1]
    _check([out_re, out_im])
    return out_re, out_im


def pass_cells(part_i, part_q):
    """Final NC cells [lane, bin] of a pass from its partials [ms, lane, j]."""
    nc_ms, lanes, _ = part_i.shape
    x_re = np.zeros((nc_ms, lanes, FFT_N), dtype=np.int64)
    x_im = np.zeros_like(x_re)
    x_re[..., :PARTIALS] = part_i
    x_im[..., :PARTIALS] = part_q
    re, im = fft64(x_re, x_im)
    power = re * re + im * im
    cells = power[0]
    for ms in range(1, nc_ms):
        cells = np.minimum(cells + power[ms], 2 ** 32 - 1)
    return cells


# Detection

CELL_MAX = 2 ** 32 - 1


def recip(n):
    return (2 ** 24 + n // 2) // n if n else 0


def floor_and_threshold(cells, unmasked, alpha):
    s = int(cells[unmasked].sum())
    n = int(np.count_nonzero(unmasked))
    floor = min(((s >> 6) * recip(n)) >> 24, CELL_MAX)
    return floor, min((alpha * floor) >> 12, CELL_MAX)


def drift_bin(b, dopp, centre_rate, sc_now, sc_dwell, ms, code_chips):
    f = centre_rate + dopp * 1016800
    g = (f * 43535) >> 16
    d = min(max(sc_now - sc_dwell, 0), 2 ** 40 - 1)
    e = min(((d * 1679380) >> 36) + ms, 2 ** 24 - 1)
    delta = (e * g + 2 ** 29) >> 30
    return (b + delta) % (2 * code_chips)


def near(a, b, bins):
    return min((a - b) % bins, (b - a) % bins) <= 1


def offer(peaks, candidate, bins):
    """Peak list update: slots are dicts or None."""
    for k, peak in enumerate(peaks):
        if peak is not None and near(peak["bin"], candidate["bin"], bins):
            if candidate["value"] > peak["value"]:
                peaks[k] = candidate
            return
    for k, peak in enumerate(peaks):
        if peak is None:
            peaks[k] = candidate
            return
    smallest = min(range(len(peaks)), key=lambda k: (peaks[k]["value"], k))
    if candidate["value"] > peaks[smallest]["value"]:
        peaks[smallest] = candidate


def search_pass_count(bin_count, lanes, bins):
    """Passes of a search window, which covers every bin at most once."""
    return -(-min(bin_count, bins) // lanes)


class SearchModel:
    """One dwell of a search job on one snapshot, as gnl_det runs it."""

    def __init__(self, job, lanes, code_chips, levels, chips, capture_sc):
        self.job = job
        self.lanes = lanes
        self.code_chips = code_chips
        self.bins = 2 * code_chips
        self.levels = levels
        self.chips = chips
        self.capture_sc = capture_sc
        self.passes = []

    def run_pass(self, start_bin, nc_ms, snap_ms, last_pass, pass_number=0):
        self.passes.append(dict(start_bin=start_bin, nc_ms=nc_ms, snap_ms=snap_ms,
                                centre_rate=self.job["centre_rate"], last_pass=int(last_pass)))
        part_i, part_q = pass_partials(self.levels, self.chips, start_bin, nc_ms, snap_ms, self.job["centre_rate"],
                                       self.lanes, self.code_chips)
        cells = pass_cells(part_i, part_q)
        acq_mask = np.array([lane_masked(pass_number, k, last_pass, self.lanes, self.code_chips)
                             for k in range(self.lanes)])
        floor, threshold = floor_and_threshold(cells, ~acq_mask, self.job["alpha"])
        return cells, acq_mask, floor, threshold

    def run(self):
        job = self.job
        lanes = self.lanes
        result = dict(crossings=0, saturated=0, tests_run=0, tests_passed=0, peaks_verified=0, floor=0,
                      threshold=0, status="NOT_FOUND")
        peaks = [None] * 4

        # Any start bin is reduced, and a window of more than every bin searches each bin once
        start_bin = job["start_bin"] % self.bins
        count = search_pass_count(job["bin_count"], lanes, self.bins)
        for p in range(count):
            start = (start_bin + p * lanes) % self.bins
            cells, acq_mask, floor, threshold = self.run_pass(start, job["nc_ms"], 0, p == count - 1, p)
            self.passes[-1]["pass"] = p
            for lane in range(lanes):
                if acq_mask[lane] or p * lanes + lane >= job["bin_count"]:
                    continue
                row = cells[lane]
                result["crossings"] += int(np.count_nonzero(row > threshold))
                result["saturated"] |= int(np.any(row == CELL_MAX))
                k = int(np.argmax(row))
                candidate = dict(bin=(start + lane) % self.bins, dopp=k - 64 if k >= 32 else k, value=int(row[k]),
                                 floor=floor, threshold=threshold)
                if job["search_thresh_en"] and not candidate["value"] > threshold:
                    continue
                offer(peaks, candidate, self.bins)

        # Verification, strongest first
        tried = set()
        a_tests, b_needed, v_ms = job["a_tests"], job["b_needed"], job["v_ms"]
        if job["nc_ms"] + a_tests * v_ms > 20:
            raise NotImplementedError("verification with captures of its own is not modelled")
        while len(tried) < job["verify_peaks"]:
            live = [k for k in range(4) if peaks[k] is not None and k not in tried]
            if not live:
                break
            pick = max(live, key=lambda k: (peaks[k]["value"], -k))
            tried.add(pick)
            peak = peaks[pick]
            if len(tried) == 1:
                result["floor"], result["threshold"] = peak["floor"], peak["threshold"]
            passed = 0
            for t in range(a_tests):
                ms = job["nc_ms"] + t * v_ms
                corrected = drift_bin(peak["bin"], peak["dopp"], job["centre_rate"], self.capture_sc,
                                      self.capture_sc, ms, self.code_chips)
                start = (corrected - lanes // 2) % self.bins
                cells, _, floor, threshold = self.run_pass(start, v_ms, ms, False)
                result["saturated"] |= int(np.any(cells == CELL_MAX))
                passed += int(cells[lanes // 2, peak["dopp"] % 64] > threshold)
            result["tests_run"] += a_tests
            result["tests_passed"] += passed
            result["peaks_verified"] += 1
            if passed >= b_needed:
                result["status"] = "VERIFIED"
                break
        # The record lists the peaks strongest first, ties in slot order, empty slots last
        result["slots"] = [p if p is not None else dict(bin=0, dopp=0, value=0) for p in peaks]
        order = sorted(range(4), key=lambda k: (peaks[k] is None, -(peaks[k] or {"value": 0})["value"], k))
        result["peaks"] = [result["slots"][k] for k in order]
        return result

    def run_job(self, attempt=1, redwells=()):
        """Every dwell of the job, from the attempt it was issued with. A dwell that verifies no peak is
        followed by a re-dwell while attempt + 1 < attempts, each on the next (levels, capture SC) of
        redwells. The result is that of the last dwell, with its attempt and capture SC."""
        redwells = list(redwells)
        while True:
            result = self.run()
            result.update(attempt=attempt, capture_sc=self.capture_sc)
            if result["status"] == "VERIFIED" or attempt + 1 >= self.job.get("attempts", 1):
                return result
            if not redwells:
                raise ValueError(f"re-dwell {attempt + 1} of the job has no snapshot to search")
            self.levels, self.capture_sc = redwells.pop(0)
            attempt += 1
