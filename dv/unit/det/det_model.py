"""Bit-exact NumPy model of gnl_det's evaluation, peak list, verification and drift."""

import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "dfft"))
import dfft_model as fft  # noqa: E402

NC_FULL = (1 << 32) - 1
SNAP_MS = 20
MAX_PEAKS = 4
COUNT_MAX = 7  # three-bit record fields saturate
ACQ_VERIFIED, ACQ_NOT_FOUND, ACQ_CAPTURED = 0x01, 0x02, 0x03
ACQ_ABORT_RESTART, ACQ_ABORT_PARITY, ACQ_ABORT_TIMEOUT = 0x10, 0x11, 0x15
CAP_WAIT_MS = 64  # capture step bound in core milliseconds
RECORD_CYCLES = 24  # from o_acq_abort to o_res_valid after a timeout
DOPP_BIN_RATE = 1016800
DRIFT_K = 43535
MS_RECIP = 1679380


def recip(n):
    return 0 if n == 0 else ((1 << 24) + n // 2) // n


def floor_and_threshold(cell_sum, lanes, alpha):
    floor = min(((cell_sum >> 6) * recip(lanes)) >> 24, NC_FULL)
    thresh = min((alpha * floor) >> 12, NC_FULL)
    return floor, thresh


def record_peaks(slots):
    """The record lists peaks by value, largest first, equal values in slot order, empty slots last."""
    order = sorted(range(MAX_PEAKS), key=lambda i: (slots[i] is None, -(slots[i][2] if slots[i] else 0), i))
    return [(slots[i][0], slots[i][1], slots[i][2]) if slots[i] else (0, 0, 0) for i in order]


class CaptureAbort(Exception):
    pass


class CaptureTimeout(Exception):
    pass


def timeout_window(core_ms, lead):
    """Cycles from a reference cycle to o_acq_abort of a capture step that is never answered,
    and the latest cycle of o_res_valid's rise. The abort comes (CAP_WAIT_MS - 1) x core_ms + 2
    to CAP_WAIT_MS x core_ms + 1 cycles after the step starts, which is lead cycles after the
    reference. With lead None the step starts at least a cycle before the reference."""
    if lead is None:
        low, high = 0, CAP_WAIT_MS * core_ms
    else:
        low = (CAP_WAIT_MS - 1) * core_ms + 2 + lead
        high = CAP_WAIT_MS * core_ms + 1 + lead
    return low, high, high + RECORD_CYCLES


def near(bin_a, bin_b, bins):
    gap = (bin_a - bin_b) % bins
    return gap in (0, 1, bins - 1)


class PeakList:
    def __init__(self):
        self.slots = [None] * MAX_PEAKS  # (bin, k, value, floor, thresh, pass capture SC)

    def offer(self, cand, bins):
        bin_, k, value = cand[0], cand[1], cand[2]
        for i, slot in enumerate(self.slots):
            if slot is not None and near(bin_, slot[0], bins):
                if value > slot[2]:
                    self.slots[i] = cand
                return
        empty = [i for i, s in enumerate(self.slots) if s is None]
        if empty:
            self.slots[empty[0]] = cand
            return
        low = min(range(MAX_PEAKS), key=lambda i: (self.slots[i][2], i))
        if value > self.slots[low][2]:
            self.slots[low] = cand


def drift_bin(bin_, k, centre_rate, sc_now, sc_ref, ms, bins):
    d = k - 64 if k >= 32 else k
    f32 = centre_rate + d * DOPP_BIN_RATE
    rate = (f32 * DRIFT_K) >> 16
    dsc = min(max(sc_now - sc_ref, 0), (1 << 40) - 1)
    elapsed = min(((dsc * MS_RECIP) >> 36) + ms, (1 << 24) - 1)
    delta = (elapsed * rate + (1 << 29)) >> 30
    return (bin_ + delta) % bins


class PassResult:
    def __init__(self, cells, masks, floor, thresh, sat_words):
        self.cells = cells
        self.masks = masks
        self.floor = floor
        self.thresh = thresh
        self.sat_words = sat_words


def lane_power(re, im):
    xr, xi = fft.fft64(list(re) + [0] * 33, list(im) + [0] * 33)
    return fft.magnitude(xr, xi)


# Jobs that search one snapshot again read the same milliseconds, so the powers of a
# stream that names its source are kept by bin and millisecond
POWER_CACHE = {}


def bin_power(partial_fn, bin_, m_abs):
    source = getattr(partial_fn, "source", None)
    if source is None:
        return lane_power(*partial_fn(bin_, m_abs))
    key = (source, bin_, m_abs)
    if key not in POWER_CACHE:
        POWER_CACHE[key] = lane_power(*partial_fn(bin_, m_abs))
    return POWER_CACHE[key]


def accumulate(partial_fn, lanes, bins, start, nc, snap_base, cells=None):
    """Add nc milliseconds from snap_base to the NC cells, or start them when cells is None.
    partial_fn(bin, m_abs) gives (re[31], im[31]), or partial_fn(None, (start, nc, snap_base))
    gives arrays [ms][lane][31] for the whole span."""
    whole = getattr(partial_fn, "whole_pass", False)
    if whole:
        all_re, all_im = partial_fn(None, (start, nc, snap_base))
    for ms in range(nc):
        new = cells is None
        if new:
            cells = np.zeros((lanes, 64), dtype=np.int64)
        for lane in range(lanes):
            b = (start + lane) % bins
            if whole:
                re, im = all_re[ms][lane], all_im[ms][lane]
                mag = lane_power(re, im)
            else:
                mag = bin_power(partial_fn, b, snap_base + ms)
            cells[lane] = mag if new else fft.nc_add(cells[lane], mag)
    return cells


def finish_pass(cells, lanes, bins, number, last_pass, alpha):
    # lanes of the last pass past the job's own bins repeat bins of pass 0
    masks = [bool(last_pass) and number * lanes + lane >= bins for lane in range(lanes)]
    cell_sum = int(sum(int(cells[l].sum()) for l in range(lanes) if not masks[l]))
    used = sum(1 for m in masks if not m)
    floor, thresh = floor_and_threshold(cell_sum, used, alpha)
    sat = any(not masks[l] and (cells[l] == NC_FULL).any() for l in range(lanes))
    return PassResult(cells, masks, floor, thresh, sat)


def run_pass(partial_fn, lanes, bins, start, nc, snap_base, last_pass, alpha):
    """Accumulate and evaluate one pass that fits the snapshot."""
    cells = accumulate(partial_fn, lanes, bins, start, nc, snap_base)
    return finish_pass(cells, lanes, bins, 0, last_pass, alpha)


def segments(nc):
    """Lengths of the segments of a search pass, one capture each."""
    if nc <= SNAP_MS:
        return [nc]
    return [SNAP_MS] * ((nc - 1) // SNAP_MS) + [nc - SNAP_MS * ((nc - 1) // SNAP_MS)]


def mix_hash(bin_, m_abs, n, seed):
    h = (bin_ * 2654435761 + m_abs * 40503 + n * 97 + seed) & 0xFFFFFFFF
    h ^= h >> 15
    h = (h * 2246822519) & 0xFFFFFFFF
    h ^= h >> 13
    return h


def tone_table(amp, k, phase):
    re = [int(np.round(amp * np.cos(2 * np.pi * k * n / 64 + phase))) for n in range(31)]
    im = [int(np.round(amp * np.sin(2 * np.pi * k * n / 64 + phase))) for n in range(31)]
    return re, im


def make_partials(sig_bin, sig_amp, sig_k, seed, bins):
    full = tone_table(sig_amp, sig_k, 0.3)
    half = tone_table(sig_amp / 2, sig_k, 0.3)

    def partial(bin_, m_abs):
        gap = (bin_ - sig_bin) % bins
        tone = full if gap == 0 else half if gap in (1, bins - 1) else ([0] * 31, [0] * 31)
        re, im = [], []
        for n in range(31):
            h = mix_hash(bin_, m_abs, n, seed)
            re.append(max(-512, min(511, (h & 63) - 32 + tone[0][n])))
            im.append(max(-512, min(511, ((h >> 6) & 63) - 32 + tone[1][n])))
        return re, im
    partial.source = (sig_bin, sig_amp, sig_k, seed, bins)
    return partial, full, half


def capture_sc(count):
    return 40920 * (count * 1000 + 3)


class DetModel:
    """Job sequencing as seen at gnl_det's ports; acq is the testbench stand-in."""

    def __init__(self, lanes, code_chips):
        self.lanes = lanes
        self.bins = 2 * code_chips
        self.snap_valid = False
        self.captures = 0
        self.cap_sc = 0
        self.dwell_sc = 0
        self.pass_log = []
        self.partial_source = None
        self.job_captures = 0
        self.cap_abort = 0
        self.cap_stall = 0

    def capture(self):
        """One capture of the current job; cap_abort = n cuts off the job's n-th capture and
        cap_stall = n leaves it unanswered until the core-clock bound ends the job."""
        self.snap_valid = False
        self.job_captures += 1
        if self.job_captures == self.cap_abort:
            raise CaptureAbort
        if self.job_captures == self.cap_stall:
            raise CaptureTimeout
        self.captures += 1
        self.cap_sc = capture_sc(self.captures)
        self.snap_valid = True
        return True

    def run_job(self, job):
        self.job_captures = 0
        self.cap_abort = job["cap_abort"]
        self.cap_stall = abs(job.get("cap_stall", 0))
        self.attempt_now = job["attempt"]
        try:
            return self.run_job_body(job)
        except (CaptureAbort, CaptureTimeout) as cut:
            # an aborted job's record carries no peaks and no counts
            status = ACQ_ABORT_TIMEOUT if isinstance(cut, CaptureTimeout) else ACQ_ABORT_RESTART
            rec = dict(job=job["index"], tag=job["tag"], status=status, attempt=self.attempt_now,
                       saturated=0, handoff=0, capture_sc=self.dwell_sc, peaks=[(0, 0, 0)] * 4,
                       floor=0, threshold=0, crossings=0, tests_run=0, tests_passed=0,
                       peaks_verified=0)
            return rec, None

    def run_job_body(self, job):
        rec = dict(job=job["index"], tag=job["tag"], status=ACQ_NOT_FOUND, attempt=job["attempt"],
                   saturated=0, handoff=0, capture_sc=self.dwell_sc, peaks=[(0, 0, 0)] * 4,
                   floor=0, threshold=0, crossings=0, tests_run=0, tests_passed=0,
                   peaks_verified=0)
        ho = None
        if job["kind"] == 1:
            self.capture()
            self.dwell_sc = self.cap_sc
            rec.update(status=ACQ_CAPTURED, capture_sc=self.dwell_sc)
            return rec, ho
        if not self.snap_valid or job["new_capture"] or job["force_capture"]:
            self.capture()
        self.dwell_sc = self.cap_sc
        if self.partial_source is not None:
            partial = self.partial_source(self, job)
        else:
            partial, _, _ = make_partials(job["sig_bin"], job["sig_amp"], job["sig_k"], job["seed"], self.bins)
        lanes, bins = self.lanes, self.bins
        attempt = job["attempt"]
        while True:
            rec.update(capture_sc=self.dwell_sc, attempt=attempt)
            plist = PeakList()
            crossings = 0
            saturated = False
            # a window past 2 CODE_CHIPS bins searches every bin once
            first_bin = job["start_bin"] % bins
            passes = (min(job["bin_count"], bins) + lanes - 1) // lanes
            seg_lengths = segments(job["nc_ms"])
            for p in range(passes):
                start = (first_bin + p * lanes) % bins
                if job["parity_at"] == p:
                    self.pass_log.append((start, job["nc_ms"], 0, 0, 0))
                    # the stand-in correlator has already taken the next pass into its queue
                    if p + 1 < passes:
                        self.pass_log.append(((first_bin + (p + 1) * lanes) % bins, job["nc_ms"], 0, 0, 0))
                    self.snap_valid = False
                    rec.update(status=ACQ_ABORT_PARITY, peaks=[(0, 0, 0)] * 4, floor=0, threshold=0,
                               crossings=0, tests_run=0, tests_passed=0, peaks_verified=0)
                    return rec, ho
                # every segment after the dwell's first one runs on its own capture
                cells = None
                for seg, seg_nc in enumerate(seg_lengths):
                    if len(seg_lengths) > 1 and (p > 0 or seg > 0):
                        self.capture()
                    if seg == 0:
                        pass_sc = self.cap_sc
                    self.pass_log.append((start, seg_nc, 0, int(seg > 0), int(seg + 1 < len(seg_lengths))))
                    cells = accumulate(partial, lanes, bins, start, seg_nc, self.captures * SNAP_MS, cells)
                res = finish_pass(cells, lanes, bins, p, p == passes - 1, job["alpha"])
                saturated |= res.sat_words
                for lane in range(lanes):
                    masked = res.masks[lane] or p * lanes + lane >= job["bin_count"]
                    if masked:
                        continue
                    cells = res.cells[lane]
                    crossings += int((cells > res.thresh).sum())
                    k = int(np.argmax(cells))
                    value = int(cells[k])
                    if job["search_thresh_en"] and not value > res.thresh:
                        continue
                    plist.offer(((start + lane) % bins, k, value, res.floor, res.thresh, pass_sc), bins)
            tried = set()
            peaks_done = 0
            tests_run = tests_passed = 0
            best = None
            verified = None
            fits = job["nc_ms"] + job["a_tests"] * job["v_ms"] <= SNAP_MS
            while True:
                order = [i for i in range(4) if plist.slots[i] is not None and i not in tried]
                if not order or peaks_done >= job["verify_peaks"]:
                    break
                pick = max(order, key=lambda i: (plist.slots[i][2], -i))
                peak = plist.slots[pick]
                if best is None:
                    best = peak
                tried.add(pick)
                ms = job["nc_ms"]
                crossed = 0
                for t in range(job["a_tests"]):
                    if not fits and (t == 0 or ms + job["v_ms"] > SNAP_MS):
                        self.capture()
                        ms = 0
                    tbin = drift_bin(peak[0], peak[1], job["centre_rate"], self.cap_sc, peak[5], ms, bins)
                    start = (tbin - lanes // 2) % bins
                    self.pass_log.append((start, job["v_ms"], ms, 0, 0))
                    res = run_pass(partial, lanes, bins, start, job["v_ms"], self.captures * SNAP_MS + ms,
                                   False, job["alpha"])
                    saturated |= res.sat_words
                    tests_run += 1
                    if res.cells[lanes // 2][peak[1]] > res.thresh:
                        crossed += 1
                        tests_passed += 1
                    ms += job["v_ms"]
                peaks_done += 1
                if crossed >= job["b_needed"]:
                    verified = peak
                    break
            rec.update(peaks=record_peaks(plist.slots),
                       floor=best[3] if best else 0, threshold=best[4] if best else 0,
                       crossings=crossings, tests_run=min(tests_run, COUNT_MAX),
                       tests_passed=min(tests_passed, COUNT_MAX),
                       peaks_verified=peaks_done, saturated=int(saturated))
            if verified is not None:
                rec["status"] = ACQ_VERIFIED
                if job["handoff_en"]:
                    rec["handoff"] = 1
                    ho = dict(job=job["index"], ch=job["handoff_ch"],
                              code_bin=drift_bin(verified[0], verified[1], job["centre_rate"], self.cap_sc,
                                                 verified[5], 0, bins),
                              dopp=verified[1], snap_sc=self.cap_sc)
                return rec, ho
            if attempt + 1 < job["attempts"]:
                attempt += 1
                self.attempt_now = attempt
                self.capture()
                self.dwell_sc = self.cap_sc
                continue
            rec["status"] = ACQ_NOT_FOUND
            return rec, ho
