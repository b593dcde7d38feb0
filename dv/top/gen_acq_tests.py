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

OKAY = 0
SLVERR = 2
AGC_MANUAL = 0x80
RQ_ACQ = 85
RING_BASE = 0x10000
RING_LOG2 = 4
CAPTURE_SAMPLES = 40920 + 20 * 40920 + 3000
BIN_HZ = 40.92e6 / 20 / 66 / 64
ALPHA = 0x4800

# STATUS and REFUSE bits of doc/interface.rst
ST_SAMPLE_RESTART = 1 << 0
ST_REFUSED = 1 << 6
RF_QUEUE_FULL = 1 << 2

# Signal and job of each case: C/N0, Doppler in Hz, code phase in chips at
# file sample 0, the file sample of a data edge, centre frequency in Hz.
# The file reaches the core about 100 samples after SC 0 and the capture
# starts at SC 40,920, so the code phase seen by the capture is about 2.5
# chips less than the one given here. The checker recomputes where the signal
# landed and says if a case missed its corner.
CASES = {
    "search": dict(cn0=50.0, doppler=1250.0, code=300.3, bits=None, centre=0.0),
    "straddle": dict(cn0=50.0, doppler=-600.0, code=2.3, bits=None, centre=0.0),
    "midbin": dict(cn0=50.0, doppler=3.5 * BIN_HZ, code=512.2, bits=None, centre=0.0),
    "edge": dict(cn0=52.0, doppler=-32 * BIN_HZ + 40.0, code=700.6, bits=None, centre=0.0),
    "bitflip": dict(cn0=56.0, doppler=900.0, code=150.1, bits=53100, centre=0.0),
    "queue": dict(cn0=50.0, doppler=1250.0, code=300.3, bits=None, centre=0.0),
    "restart": dict(cn0=50.0, doppler=1250.0, code=300.3, bits=None, centre=0.0),
}


def rate_word(hz):
    return int(round(hz / (40.92e6 / 20) * 2 ** 32)) & 0xFFFFFFFF


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("kind", choices=tuple(CASES))
    parser.add_argument("--seed", type=int, default=31)
    parser.add_argument("--prn", type=int, default=3)
    parser.add_argument("--lanes", type=int, default=8)
    parser.add_argument("--div", type=int, default=3)
    args = parser.parse_args()
    case = CASES[args.kind]
    params = dict(NUM_LANES=args.lanes, NUM_L1_CH=2, NUM_L5_CH=1, EN_L5=1, EN_MPMON=1, CODE_CHIPS=1023, JOB_DEPTH=8)
    r = gnl_regs.by_label(gnl_regs.register_map(params))
    ops = []

    def write(name, value, resp=OKAY):
        ops.append(f"W {r[name].addr:04x} {value:08x} {resp}  # {name}")

    def read(name, value, mask=0xFFFFFFFF):
        ops.append(f"R {r[name].addr:04x} {value:08x} {mask:08x} {OKAY}  # {name}")

    # Signal: one PRN in 2 ADC steps of noise, with optional data bit flips
    rng = np.random.default_rng(args.seed)
    count = CAPTURE_SAMPLES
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
        write(f"FE_CFG0_{band}", (AGC_MANUAL << 24) | (4 << 8) | 4)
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
    nc, a_tests, b_needed, v_ms, peaks = 1, 3, 2, 1, 2
    write("JOB_DWELL", nc | (a_tests << 8) | (b_needed << 12) | (v_ms << 16) | (peaks << 24))
    write("JOB_ALPHA", ALPHA)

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
    search = dict(start_bin=0, bin_count=bin_count, nc_ms=nc, a_tests=a_tests, b_needed=b_needed, v_ms=v_ms,
                  verify_peaks=peaks, alpha=ALPHA, search_thresh_en=0, centre_rate=rate_word(case["centre"]),
                  tag=0x100 + args.prn, attempts=1)
    config = dict(kind=args.kind, prn=args.prn, lanes=args.lanes, code_chips=1023, code=code, jobs=jobs,
                  signal=case, search=search)
    pathlib.Path("acq_config.json").write_text(json.dumps(config, indent=1) + "\n")
    pathlib.Path("host.txt").write_text("\n".join(ops) + "\n")
    return 0


if __name__ == "__main__":
    sys.exit(main())
