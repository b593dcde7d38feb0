#!/usr/bin/env python3
"""Host scripts and sample files for the top-level acquisition tests."""

import argparse
import json
import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[1] / "model"))
import gnl_acq_model as acq  # noqa: E402
import gnl_regs  # noqa: E402
import gnl_signal as sig  # noqa: E402
import gnl_track as track  # noqa: E402

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))
import gen_track_tests as gen_track  # noqa: E402

OKAY = 0
SLVERR = 2
AGC_MANUAL = 0x80
RQ_ACQ = 85
RING_BASE = 0x10000
RING_LOG2 = 4
CAPTURE_SAMPLES = 40920 + 20 * 40920 + 3000
BIN_HZ = 40.92e6 / 20 / 66 / 64
ALPHA = 0x4800

# Product DC loop setting. A faster loop (dc_shift 4) takes about 5.4 dB off the
# 1 ms C/A cell, which turns the weaker cases into misses.
DC_SHIFT = 10

# STATUS and REFUSE bits of doc/interface.rst
ST_SAMPLE_RESTART = 1 << 0
ST_REFUSED = 1 << 6
RF_QUEUE_FULL = 1 << 2
RF = dict(SPACING=1 << 5, CODE_LEN=1 << 6, SEED_CH=1 << 10, SIG_FIXED=1 << 15, SEC_CFG=1 << 16)
REFUSE_ALL = (1 << 17) - 1

# Signal and job of each case: C/N0, Doppler in Hz, code phase in chips at
# file sample 0, the file sample of a data edge, centre frequency in Hz.
# The file reaches the core about 106 samples after SC 0 and the capture
# starts at SC 40,920, so the code phase seen by the capture is about 2.5
# chips less than the one given here. The checker recomputes where the signal
# landed and says if a case missed its corner.
CASES = {
    "search": dict(cn0=50.0, doppler=1250.0, code=300.3, bits=None, centre=0.0),
    "straddle": dict(cn0=50.0, doppler=-600.0, code=2.6, bits=None, centre=0.0),
    "midbin": dict(cn0=50.0, doppler=3.5 * BIN_HZ, code=512.2, bits=None, centre=0.0),
    "edge": dict(cn0=52.0, doppler=-32 * BIN_HZ + 40.0, code=700.6, bits=None, centre=0.0),
    "bitflip": dict(cn0=56.0, doppler=900.0, code=150.1, bits=53100, centre=0.0),
    "queue": dict(cn0=50.0, doppler=1250.0, code=300.3, bits=None, centre=0.0),
    "restart": dict(cn0=50.0, doppler=1250.0, code=300.3, bits=None, centre=0.0),
    "order": dict(cn0=48.0, doppler=-1700.0, code=1009.9, bits=None, centre=0.0),
    "timeout": dict(cn0=50.0, doppler=1250.0, code=300.3, bits=None, centre=0.0),
    "captimeout": dict(cn0=50.0, doppler=1250.0, code=300.3, bits=None, centre=0.0),
    "handoff": dict(cn0=50.0, doppler=1250.0, code=300.3, bits=None, centre=0.0),
    "handoff_e1": dict(cn0=50.0, doppler=1250.0, code=300.3, bits=None, centre=0.0),
    "wrap": dict(cn0=50.0, doppler=1250.0, code=4.5, bits=None, centre=0.0),
    "wrap_wide": dict(cn0=48.0, doppler=1250.0, code=25.0, bits=None, centre=1250.0),
    "start_reduce": dict(cn0=50.0, doppler=1250.0, code=4.5, bits=None, centre=0.0),
    "start_reduce_wide": dict(cn0=48.0, doppler=1250.0, code=502.5, bits=None, centre=1250.0),
    "no_bins": dict(cn0=50.0, doppler=1250.0, code=300.3, bits=None, centre=0.0),
    "bins_over": dict(cn0=50.0, doppler=1250.0, code=300.3, bits=None, centre=0.0),
}

# The E1 hand-off test: the hand-off channel's shadow holds E1-C, a second
# L1 channel runs E1-C on noise, and the L5 channel is the refused seed's
E1_HANDOFF_CH = 0
E1_CH = 1
E1_MEM_BASE = 128

# Windows whose last pass crosses bin 2,045, as start_bin and bin_count. In
# "wrap" the first window takes two passes and the second starts at 2,044, so
# its lanes 2 and up hold bins 0 to 5 and the signal near bin 3. The second
# window is one pass from 2,040 that holds bins 0 and 1 in its last two lanes,
# clear of the signal. "wrap_wide" is one 128-lane pass from bin 2,000 over
# 100 bins with the signal at bin 45.
def wrap_windows(kind, lanes):
    if kind == "wrap":
        return [(2046 - lanes - 2, 2 * lanes), (2046 - lanes + 2, lanes)]
    return [(2000, 100)]


# Search jobs run one after another on the first job's capture, each submitted
# once the record before it is in the ring. Each is (start_bin, bin_count,
# attempts, reference), where reference is the earlier job whose record it
# must repeat apart from tag, entry and cycles.
#
# start_reduce: a window around the signal near bin 4, then the same window
# from start bins 2,046 k higher, and the first window of "wrap", whose last
# pass holds the signal on wrapped lanes, again from 2,046 k higher. Every k
# whose start still fits the 15 bits of JOB_BINS is taken from 1, 14, 15 and 16.
# start_reduce_wide: one 128-lane pass from 50 bins below the signal, then k = 1 and 14.
# no_bins: a window around the signal, then three jobs over no bins with one,
# two and three attempts.
# bins_over: full range as 2,046 bins, then as 2,100 and 32,767.
START_BIN_MAX = (1 << 15) - 1
SEQUENCES = ("start_reduce", "start_reduce_wide", "no_bins", "bins_over")


def sequence_jobs(kind, lanes, signal_bin):
    def raised(start, bin_count, reference, ks):
        return [(start + 2046 * k, bin_count, 1, reference) for k in ks if start + 2046 * k <= START_BIN_MAX]

    if kind == "start_reduce":
        start, wrapped = (signal_bin - 3) % 2046, wrap_windows("wrap", lanes)[0][0]
        jobs = [(start, 2 * lanes, 1, None)] + raised(start, 2 * lanes, 0, (1, 14, 15, 16))
        reference = len(jobs)
        return jobs + [(wrapped, 2 * lanes, 1, None)] + raised(wrapped, 2 * lanes, reference, (1, 14, 15, 16))
    if kind == "start_reduce_wide":
        start = (signal_bin - 50) % 2046
        return [(start, 100, 1, None)] + raised(start, 100, 0, (1, 14))
    if kind == "no_bins":
        start = (signal_bin - lanes) % 2046
        return [(start, 2 * lanes, 1, None), (start, 0, 1, None), (start, 0, 2, None), (start, 0, 3, None)]
    return [(0, 2046, 1, None), (0, 2100, 1, 0), (0, START_BIN_MAX, 1, 0)]


# Hand-off channel of the full-range search and how long it is traced tracking
HANDOFF_CH = 5
TRACK_MS = 5

# Wait bound of a job entry, doc/interface.rst (Wait bound)
CORE_MS_CYCLES = 491040
CONFIRM_MS = 2
RECORD_SLACK = 400

# Capture wait bound of gnl_det, doc/spec/det.rst (Capture wait bound). The test build
# takes one core millisecond per sample millisecond at SAMPLE_DIV = 3, as in the product.
CAP_WAIT_MS = 64
CAP_CORE_MS = 122760


def track_shadow(ch):
    """Taps and loop configuration of a hand-off channel, which the start takes from its shadow."""
    taps = track.tap_words(track.TAPS)
    loop = track.loop_cfg(0)
    return ((f"CH_TAP01_{ch}", taps[0] | (taps[1] << 16)), (f"CH_TAP23_{ch}", taps[2] | (taps[3] << 16)),
            (f"CH_TAP45_{ch}", taps[4] | (taps[5] << 16)), (f"CH_TAP6_{ch}", taps[6]),
            (f"CH_LOOP_PLL_{ch}", loop["pll_k1"] | (loop["pll_k2"] << 16)),
            (f"CH_LOOP_FD_{ch}", loop["fll_k1"] | (loop["dll_k1"] << 16)),
            (f"CH_LOOP_CTRL_{ch}", loop["lock_thresh"] | (loop["alpha_log2"] << 16) | (loop["fll_en"] << 20)))


def sequence_tag(index, prn):
    return ((index + 1) << 8) | prn


def rate_word(hz):
    return int(round(hz / (40.92e6 / 20) * 2 ** 32)) & 0xFFFFFFFF


def e1_handoff(ops, r, rng, args, params, capture_cycles, submit, write, read):
    """A search that hands off to a channel whose shadow holds E1-C, beside a
    host-started E1-C channel on which the E1 refusals are tried. Returns the
    E1 channel for the tracking check."""
    def refused(name, value, causes):
        write(name, value, SLVERR)
        read("REFUSE", causes, REFUSE_ALL)
        read("STATUS", ST_REFUSED, ST_REFUSED)
        write("REFUSE", REFUSE_ALL)
        write("STATUS", ST_REFUSED)

    def cmd_addr(ch):
        return f"{r[f'CH_START_LO_{ch}'].addr:04x} {r[f'CH_START_HI_{ch}'].addr:04x}"

    # The capture, then a two-pass search around the signal handing off to
    # channel 0. Its shadow is written to E1-C only once the job holds the
    # channel, and the host's writes follow the file start so that the
    # capture sees the signal where the search window expects it
    signal_bin = int(round(2 * (CASES["handoff_e1"]["code"] - 2.5))) % 2046
    write("JOB_BINS", ((signal_bin - args.lanes) % 2046) | (2 * args.lanes << 16))
    submit("capture")
    write("JOB_CTRL", (1 << 8) | (1 << 4) | (E1_HANDOFF_CH << 16))
    write("JOB_SUBMIT", 0)
    ops[ops.index("TRACE 2")] = "TRACE 4"
    ops.append("SAMPLES samples.txt")

    # E1 globals, the E1 channel's stored code and both shadows
    write("E1_SEC_CODE", sig.E1C_SECONDARY)
    write("E1_SEC_LEN", sig.E1_SEC_CHIPS)
    channel = gen_track.host_e1_channel(E1_CH, sig.SIG_E1C, rng, sig.e1_code(rng), E1_MEM_BASE)
    channel["rec_corr"] = 1
    write("CMEM_ADDR", E1_MEM_BASE)
    for word in track.memory_words(channel["chips"]):
        write("CMEM_DATA", word)
    script = gen_track.Script(params)
    gen_track.shadow(script, channel)
    held = gen_track.e1_channel(E1_HANDOFF_CH, sig.SIG_E1C, 0.0, 0.0, rng, 0)
    held["rec_corr"] = 1
    gen_track.shadow(script, held)
    ops.extend(script.ops)
    write("RING_ADDR_CORR", 0x100000)
    write("RING_SIZE_CORR", 10)
    write("RING_CTRL_CORR", 1)
    ops.append(f"RING CORR {0x100000:08x} {64 << 10:x}")
    taps = track.tap_words(gen_track.E1_TAPS)
    tap23 = taps[2] | (taps[3] << 16)
    tap45 = taps[4] | (taps[5] << 16)
    ctrl = (1 << 9) | (sig.SIG_E1C << 10) | (E1_MEM_BASE << 16)
    length = sig.E1_CHIPS | (sig.E1_CHIPS << 16)

    # E1 starts with the early tap above +85 or the late tap below -85
    ops.append(f"WSC {cmd_addr(E1_CH)} 200000")
    write(f"CH_TAP23_{E1_CH}", 86 | (taps[3] << 16))
    refused(f"CH_CMD_{E1_CH}", 0x4, RF["SPACING"])
    write(f"CH_TAP23_{E1_CH}", tap23)
    write(f"CH_TAP45_{E1_CH}", (-86 & 0x3FF) | (taps[5] << 16))
    refused(f"CH_CMD_{E1_CH}", 0x4, RF["SPACING"])
    write(f"CH_TAP45_{E1_CH}", tap45)
    read(f"CH_STATE_{E1_CH}", 0, 0x300F7)

    # The E1 channel starts during the capture
    ops.append(f"WSC {cmd_addr(E1_CH)} 8000")
    write(f"CH_CMD_{E1_CH}", 0x4)
    state = r[f"CH_STATE_{E1_CH}"].addr
    ops.append(f"WAITREG {state:04x} 00000002 00000003 {args.div * 2 * 40920}")

    # On the enabled E1-C channel: a commit that changes the signal type or
    # the code length, a secondary code write and a seed, all refused
    write(f"CH_CODE_CTRL_{E1_CH}", ctrl & ~(3 << 10))
    refused(f"CH_CMD_{E1_CH}", 0x1, RF["SIG_FIXED"])
    write(f"CH_CODE_CTRL_{E1_CH}", ctrl)
    write(f"CH_CODE_LEN_{E1_CH}", 1023 | (1023 << 16))
    refused(f"CH_CMD_{E1_CH}", 0x1, RF["SIG_FIXED"] | RF["CODE_LEN"])
    write(f"CH_CODE_LEN_{E1_CH}", length)
    refused("E1_SEC_CODE", 0x1234567, RF["SEC_CFG"])
    refused("E1_SEC_LEN", 13, RF["SEC_CFG"])
    read("E1_SEC_CODE", sig.E1C_SECONDARY)
    read("E1_SEC_LEN", sig.E1_SEC_CHIPS)
    flags = r[f"CH_STAT_FLAGS_{E1_CH}"].addr
    ops.append(f"WAITREG {flags:04x} 00000002 00000002 {args.div * 6 * 40920}")
    l5 = params["NUM_L1_CH"]
    write("SEED_BIAS", 0)
    refused("SEED_REQ", E1_CH | (l5 << 8), RF["SEED_CH"])
    read(f"CH_STATE_{E1_CH}", 0x2 | (1 << 4) | (sig.SIG_E1C << 16), 0x300F7)
    read(f"CH_STATE_{l5}", 0, 0x300F7)

    # The hand-off starts the channel as C/A with the job's code
    state = r[f"CH_STATE_{E1_HANDOFF_CH}"].addr
    ops.append(f"WAITREG {state:04x} 00000006 00000007 {capture_cycles + 400000}")
    read(f"CH_STATE_{E1_HANDOFF_CH}", 0x6 | (1 << 4), 0x300F7)
    ops.append(f"WAIT {args.div * TRACK_MS * 40920}")
    ops.append("TRACE 0")
    read("JOBQ_STATUS", 1, 0xF)
    read(f"CH_STATE_{E1_CH}", 0x2 | (1 << 4) | (sig.SIG_E1C << 16), 0x300F7)
    read(f"CH_STATE_{l5}", 0, 0x300F7)
    read(f"CH_STAT_E1_{E1_HANDOFF_CH}", 0, 0x1FF3FFFF)
    read("STATUS", 0, 0x3C)
    read("RING_DROPS_CORR", 0)
    return channel


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("kind", choices=tuple(CASES))
    parser.add_argument("--seed", type=int, default=31)
    parser.add_argument("--prn", type=int, default=3)
    parser.add_argument("--lanes", type=int, default=8)
    parser.add_argument("--div", type=int, default=3)
    parser.add_argument("--nc", type=int, default=1)
    parser.add_argument("--l1", type=int, default=2)
    parser.add_argument("--l5", type=int, default=1)
    parser.add_argument("--EN_L5", type=int, default=1)
    parser.add_argument("--EN_MPMON", type=int, default=1)
    parser.add_argument("--code", type=float, help="code phase in chips at file sample 0, instead of the case's")
    parser.add_argument("--expect", choices=("VERIFIED", "NOT_FOUND"),
                        help="search outcome that the model predicts for this stimulus")
    args = parser.parse_args()
    case = dict(CASES[args.kind])
    if args.code is not None:
        case["code"] = args.code
    params = dict(NUM_LANES=args.lanes, NUM_L1_CH=args.l1, NUM_L5_CH=args.l5, EN_L5=args.EN_L5,
                  EN_MPMON=args.EN_MPMON, CODE_CHIPS=1023, JOB_DEPTH=8)
    r = gnl_regs.by_label(gnl_regs.register_map(params))
    ops = []

    def write(name, value, resp=OKAY):
        ops.append(f"W {r[name].addr:04x} {value:08x} {resp}  # {name}")

    def read(name, value, mask=0xFFFFFFFF):
        ops.append(f"R {r[name].addr:04x} {value:08x} {mask:08x} {OKAY}  # {name}")

    # Signal: one PRN in 2 ADC steps of noise, with optional data bit flips
    rng = np.random.default_rng(args.seed)
    count = CAPTURE_SAMPLES + (5 + TRACK_MS) * 40920 * (args.kind in ("handoff", "handoff_e1"))
    if args.kind in ("captimeout", "no_bins"):
        # room for a second capture, so the file does not wrap
        count += 22 * 40920
    bits = None
    if case["bits"]:
        # One data edge, about 0.3 ms into the first captured millisecond
        bits = [1] + [-1] * 40
    x = sig.noise(rng, count, 2.0)
    x += sig.gps_signal(count, args.prn, case["cn0"], case["doppler"], case["code"], sigma=2.0, bits=bits,
                        bit_ms=case["bits"] / 40920 if case["bits"] else 20)
    l1_i, l1_q = sig.adc_codes(x, 1.0)
    l5_i, l5_q = sig.adc_codes(sig.noise(rng, count, 2.0), 1.0)
    l1_i[0], l1_q[0] = 3, -2
    sig.write_sample_file("samples.txt", l1_i, l1_q, l5_i, l5_q)

    # Path and ring
    for band in ("L1", "L5"):
        write(f"FE_CFG0_{band}", (AGC_MANUAL << 24) | (4 << 8) | DC_SHIFT)
    for stream, step in (("DEC_L1_TRK", 60), ("DEC_L1_ACQ", RQ_ACQ), ("DEC_L5_TRK", 27)):
        write(stream, (step << 24) | (1 << 20))
    write("RING_ADDR_ACQ", RING_BASE)
    write("RING_SIZE_ACQ", RING_LOG2)
    write("RING_CTRL_ACQ", 1)
    ops.append(f"RING ACQ {RING_BASE:08x} {64 << RING_LOG2:x}")

    # Search descriptor, staged once
    code = acq.ca_code_cfg(args.prn)
    write("JOB_TAG", 0x100 + args.prn)
    write("JOB_CODE_POLY", code["poly_a"] | (code["poly_b"] << 16))
    write("JOB_CODE_INIT", code["init_a"] | (code["init_b"] << 16))
    write("JOB_CODE_LEN", code["len_a"] | (code["code_len"] << 16))
    write("JOB_CODE_CTRL", code["stages_a"] | (code["stages_b"] << 4))
    write("JOB_CENTRE_RATE", rate_word(case["centre"]))
    write("JOB_BINS", 0 | (2046 << 16))
    nc, a_tests, b_needed, v_ms, peaks, alpha = args.nc, 3, 2, 1, 2, ALPHA
    if args.kind in ("wrap_wide", "start_reduce_wide"):
        nc, v_ms, alpha = 4, 3, 0x2800
    write("JOB_DWELL", nc | (a_tests << 8) | (b_needed << 12) | (v_ms << 16) | (peaks << 24))
    write("JOB_ALPHA", alpha)

    capture_ctrl = (1 << 8) | 1
    search_ctrl = 1 << 8
    small_bins = 0 | (args.lanes << 16)
    jobs = []

    def submit(kind, resp=OKAY):
        write("JOB_CTRL", capture_ctrl if kind == "capture" else search_ctrl)
        write("JOB_SUBMIT", 0, resp)
        if resp == OKAY:
            jobs.append(kind)

    ops.append("WAIT 200")
    ops.append("TRACE 2")
    ops.append("WAIT 100")
    capture_cycles = (args.div + 1) * (40920 + 20 * 40920)
    if args.kind == "queue":
        # One pass of search, then a capture queued behind it, then the queue
        # filled until a submission is refused
        write("JOB_BINS", small_bins)
        submit("capture")
        submit("search")
        for _ in range(params["JOB_DEPTH"] - 2):
            submit("capture")
        write("STATUS", 0x1FFFF)
        write("REFUSE", 0x1FFF)
        write("JOB_SUBMIT", 0, SLVERR)
        read("REFUSE", RF_QUEUE_FULL, 0xFFFFFFFF)
        read("STATUS", ST_REFUSED, ST_REFUSED)
        read("JOBQ_STATUS", params["JOB_DEPTH"] | (1 << 17), 0x2000F)
        ops.append("SAMPLES samples.txt")
        ops.append(f"WAITRECS ACQ 2 {capture_cycles + 100000}")
        ops.append(f"WAIT {2 * (args.div + 1) * 40920}")
        expect_records = 2
    elif args.kind == "restart":
        # Sample reset about 10 ms into the capture, with a short search behind it
        write("JOB_BINS", small_bins)
        submit("capture")
        submit("search")
        ops.append("SAMPLES samples.txt")
        ops.append(f"WAIT {args.div * (40920 + 10 * 40920)}")
        ops.append("RS 20")
        ops.append("WAIT 500")
        read("STATUS", ST_SAMPLE_RESTART, ST_SAMPLE_RESTART)
        ops.append(f"WAITRECS ACQ 2 {capture_cycles + 200000}")
        expect_records = 2
    elif args.kind == "captimeout":
        # The samples stop 5 ms into a capture job's capture, so only the core-clock bound
        # can end it. A search waits behind it. Once the timeout record is out the samples
        # run again: the abandoned capture finishes unseen and the search captures after it.
        signal_bin = int(round(2 * (case["code"] - 2.5))) % 2046
        write("JOB_BINS", ((signal_bin - args.lanes) % 2046) | (2 * args.lanes << 16))
        submit("capture")
        submit("search")
        ops.append("SAMPLES samples.txt")
        ops.append(f"WAITF {6 * 40920 - 100} {capture_cycles}")
        ops.append("SCLK 0")
        ops.append(f"WAITRECS ACQ 1 {CAP_WAIT_MS * CAP_CORE_MS + RECORD_SLACK}")
        ops.append("SCLK 1")
        ops.append(f"WAITRECS ACQ 2 {2 * capture_cycles + 200000}")
        read("JOBQ_STATUS", 0, 0xF)
        expect_records = 2
    elif args.kind == "handoff":
        # Full range at the build's lanes, hand-off, and a few milliseconds of
        # the channel tracking, with the acquisition and tracking nets traced
        ch = HANDOFF_CH
        for name, value in track_shadow(ch):
            write(name, value)
        ops[ops.index("TRACE 2")] = "TRACE 4"
        submit("capture")
        write("JOB_CTRL", search_ctrl | (1 << 4) | (ch << 16))
        write("JOB_SUBMIT", 0)
        jobs.append("search")
        ops.append("SAMPLES samples.txt")
        state = r[f"CH_STATE_{ch}"].addr
        ops.append(f"WAITREG {state:04x} 00000006 00000007 {capture_cycles + 400000}")
        ops.append(f"WAIT {args.div * TRACK_MS * 40920}")
        ops.append("TRACE 0")
        read("JOBQ_STATUS", 1, 0xF)
        expect_records = 1
    elif args.kind == "handoff_e1":
        e1_channel = e1_handoff(ops, r, rng, args, params, capture_cycles, submit, write, read)
        jobs.append("search")
        expect_records = 1
    elif args.kind == "timeout":
        # A two-pass search around the signal hands off to channel 0. Once the
        # hand-off start is pending the samples stop, so the confirmation window
        # never ends and only the core-clock bound can end the job.
        signal_bin = int(round(2 * (case["code"] - 2.5))) % 2046
        write("JOB_BINS", ((signal_bin - args.lanes) % 2046) | (2 * args.lanes << 16))
        write("JOB_TIMING", 100 | (CONFIRM_MS << 16))
        submit("capture")
        write("JOB_CTRL", search_ctrl | (1 << 4) | (0 << 16))
        write("JOB_SUBMIT", 0)
        jobs.append("search")
        ops.append("SAMPLES samples.txt")
        state = r["CH_STATE_0"].addr
        ops.append(f"WAITREG {state:04x} 00000005 00000005 {capture_cycles + 200000}")
        ops.append("SCLK 0")
        ops.append(f"WAIT {(CONFIRM_MS + 1) * CORE_MS_CYCLES - 20000}")
        ops.append("RECS ACQ 1")
        ops.append(f"WAITRECS ACQ 2 {CORE_MS_CYCLES + 20000 + 2 + RECORD_SLACK}")
        read("JOBQ_STATUS", 0, 0xF)
        read("CH_STATE_0", 0, 0x7)
        ops.append("SCLK 1")
        expect_records = 2
    elif args.kind in ("wrap", "wrap_wide"):
        # One capture, then every window searched on its snapshot
        submit("capture")
        windows = wrap_windows(args.kind, args.lanes)
        for start_bin, bin_count in windows:
            write("JOB_BINS", start_bin | (bin_count << 16))
            submit("search")
        ops.append("SAMPLES samples.txt")
        passes = sum(-(-bin_count // args.lanes) for _, bin_count in windows)
        search_cycles = (passes * nc + len(windows) * peaks * a_tests * v_ms * 4) * 2100 + 20000
        ops.append(f"WAITRECS ACQ {1 + len(windows)} {capture_cycles + search_cycles}")
        expect_records = 1 + len(windows)
    elif args.kind in SEQUENCES:
        # The first search finds no snapshot and captures. Each later job is
        # submitted once the record before it has reached the ring, and each
        # may take half as long again as its passes, tests and captures need.
        signal_bin = int(round(2 * (case["code"] - 2.5))) % 2046
        sequence = sequence_jobs(args.kind, args.lanes, signal_bin)
        for index, (start_bin, bin_count, attempts, _) in enumerate(sequence):
            write("JOB_TAG", sequence_tag(index, args.prn))
            write("JOB_BINS", start_bin | (bin_count << 16))
            write("JOB_CTRL", attempts << 8)
            write("JOB_SUBMIT", 0)
            jobs.append("search")
            if index == 0:
                ops.append("SAMPLES samples.txt")
            passes = -(-min(bin_count, 2046) // args.lanes)
            captures = int(index == 0) + max(attempts, 1) - 1
            dwells = max(attempts, 1)
            search_cycles = (dwells * passes * nc + dwells * peaks * a_tests * v_ms * 4) * 2100 + 20000
            ops.append(f"WAITRECS ACQ {index + 1} {captures * capture_cycles + 3 * search_cycles // 2}")
            read("RING_WP_ACQ", index + 1, 0xFFFF)
        expect_records = len(sequence)
    else:
        submit("capture")
        submit("search")
        ops.append("SAMPLES samples.txt")
        passes = -(-2046 // args.lanes)
        search_cycles = (passes * nc + 2 * a_tests * v_ms * 4) * 2100 + 20000
        ops.append(f"WAITRECS ACQ 2 {capture_cycles + search_cycles}")
        expect_records = 2
    ops.append("TRACE 0")
    ops.append(f"RECS ACQ {expect_records}")
    read("RING_WP_ACQ", expect_records, 0xFFFF)

    bin_count = args.lanes if args.kind in ("queue", "restart") else 2046
    start_bin = 0
    if args.kind in ("timeout", "captimeout", "handoff_e1"):
        bin_count = 2 * args.lanes
        start_bin = (int(round(2 * (case["code"] - 2.5))) - args.lanes) % 2046
    search = dict(start_bin=start_bin, bin_count=bin_count, nc_ms=nc, a_tests=a_tests, b_needed=b_needed,
                  v_ms=v_ms, verify_peaks=peaks, alpha=alpha, search_thresh_en=0,
                  centre_rate=rate_word(case["centre"]), tag=0x100 + args.prn, attempts=1,
                  handoff_en=int(args.kind in ("timeout", "handoff_e1")), handoff_ch=0)
    searches = [search]
    if args.kind in ("wrap", "wrap_wide"):
        searches = [dict(search, start_bin=start_bin, bin_count=bin_count)
                    for start_bin, bin_count in wrap_windows(args.kind, args.lanes)]
        search = searches[0]
    if args.kind in SEQUENCES:
        searches = [dict(search, start_bin=start_bin, bin_count=bin_count, attempts=attempts, reference=reference,
                         tag=sequence_tag(index, args.prn))
                    for index, (start_bin, bin_count, attempts, reference) in enumerate(sequence)]
        search = searches[0]
    if args.kind == "handoff":
        search.update(handoff_en=1, handoff_ch=HANDOFF_CH)
        channel = dict(ch=HANDOFF_CH, band=0, cn0=case["cn0"], doppler=case["doppler"], code_phase=case["code"],
                       carrier_phase=0.0, bits=None, taps=track.TAPS, loop=track.loop_cfg(0), code=code,
                       start="handoff", gen=1)
        track_config = dict(kind=args.kind, params=params, channels=[channel], div=args.div, min_dumps=TRACK_MS - 2,
                            dc_shift=DC_SHIFT)
        pathlib.Path("track_config.json").write_text(json.dumps(track_config, indent=1) + "\n")
    if args.kind == "handoff_e1":
        channel = dict(ch=E1_HANDOFF_CH, band=0, cn0=case["cn0"], doppler=case["doppler"], code_phase=case["code"],
                       carrier_phase=0.0, bits=None, taps=gen_track.E1_TAPS, loop=track.loop_cfg(0), code=code,
                       start="handoff", gen=1)
        track_config = dict(kind=args.kind, params=params, channels=[channel, e1_channel], div=args.div,
                            min_dumps=TRACK_MS - 2, dc_shift=DC_SHIFT, corr_ring="CORR",
                            e1=dict(sec_code=sig.E1C_SECONDARY, sec_len=sig.E1_SEC_CHIPS, jump_limit=6),
                            idle=[params["NUM_L1_CH"]], one_commit=[E1_HANDOFF_CH, E1_CH])
        pathlib.Path("track_config.json").write_text(json.dumps(track_config, indent=1, default=int) + "\n")
    # The checker's hand-off rules hold for this test as for the plain hand-off
    config_kind = "handoff" if args.kind == "handoff_e1" else args.kind
    config = dict(kind=config_kind, prn=args.prn, lanes=args.lanes, code_chips=1023, code=code, jobs=jobs,
                  signal=case, search=search, searches=searches, cap_wait_ms=CAP_WAIT_MS, cap_core_ms=CAP_CORE_MS,
                  expect=args.expect)
    pathlib.Path("acq_config.json").write_text(json.dumps(config, indent=1) + "\n")
    pathlib.Path("host.txt").write_text("\n".join(ops) + "\n")
    return 0


if __name__ == "__main__":
    sys.exit(main())
