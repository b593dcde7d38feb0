#!/usr/bin/env python3
"""Host script for resets of one domain under traffic with the other clock stopped."""

import argparse
import json
import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))
sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[1] / "model"))
import gnl_acq_model as acq  # noqa: E402
import gnl_signal as sig  # noqa: E402
import gnl_track as track  # noqa: E402
from gen_track_tests import Script, l1_channel, shadow  # noqa: E402

AGC_MANUAL = 0x80
MS = 40920
START_CMD = 0x4
ALPHA = 0x4800
SIGNAL = dict(prn=3, cn0=50.0, doppler=1250.0, code=300.3)

# STATUS bits of doc/interface.rst
ST_SAMPLE_RESTART = 1 << 0
ST_SAMPLES_LOST = 1 << 1
ST_TRACKING = 0x3C
ID_VALUE = 0x474E4C53

# Rings: the final acquisition ring, the traffic ring of the core-reset test
# and the correlation ring of the traced channels
ACQ_BASE, ACQ_LOG2 = 0x10000, 4
PRE_BASE, PRE_LOG2 = 0x40000, 4
CORR_BASE, CORR_LOG2 = 0x100000, 10

TRAFFIC_TAG = 0x100
FINAL_TAG = 0x200
TRACK_MS = 4


def search_job(tag, start_bin, bin_count):
    return dict(start_bin=start_bin, bin_count=bin_count, nc_ms=1, a_tests=3, b_needed=2, v_ms=1, verify_peaks=2,
                alpha=ALPHA, search_thresh_en=0, centre_rate=0, tag=tag, attempts=1, handoff_en=0, handoff_ch=0)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("kind", choices=("sample", "core", "mixed"))
    parser.add_argument("--seed", type=int, default=71)
    parser.add_argument("--resets", type=int, default=5)
    parser.add_argument("--div", type=int, default=3)
    parser.add_argument("--lanes", type=int, default=8)
    args = parser.parse_args()
    params = dict(NUM_LANES=args.lanes, NUM_L1_CH=2, NUM_L5_CH=1, EN_L5=1, EN_MPMON=1, CODE_CHIPS=1023, JOB_DEPTH=8)
    rng = np.random.default_rng(args.seed)
    script = Script(params)
    ms_cycles = args.div * MS
    code = acq.ca_code_cfg(SIGNAL["prn"])

    # One PRN in noise, long enough for the traffic, the final capture and search
    count = 44 * MS
    x = sig.noise(rng, count, 2.0)
    x += sig.gps_signal(count, SIGNAL["prn"], SIGNAL["cn0"], SIGNAL["doppler"], SIGNAL["code"], sigma=2.0)
    l1_i, l1_q = sig.adc_codes(x, 1.0)
    l5_i, l5_q = sig.adc_codes(sig.noise(rng, count, 2.0), 1.0)
    l1_i[0], l1_q[0] = 3, -2
    sig.write_sample_file("samples.txt", l1_i, l1_q, l5_i, l5_q)

    # Channel 0 tracks through the traffic, channel 1 starts after the last reset
    channels = []
    for ch in (0, 1):
        channel = l1_channel(ch, SIGNAL["prn"], 0.0, SIGNAL["doppler"], 0.0, rng)
        channel.update(start="traced", carrier_phase=0.0, bits=None, rec_corr=1)
        channels.append(channel)

    # Samples run on through a core reset while FE_CFG0 is back at its reset
    # value, so the core and mixed tests keep that value's dc_shift of 0
    dc_shift = track.DC_SHIFT if args.kind == "sample" else 0

    def path_setup():
        for band in ("L1", "L5"):
            script.write(f"FE_CFG0_{band}", (AGC_MANUAL << 24) | (4 << 8) | dc_shift)
        for name, stream in (("l1_trk", "DEC_L1_TRK"), ("l1_acq", "DEC_L1_ACQ"), ("l5_trk", "DEC_L5_TRK")):
            script.write(stream, (track.RQ_MANUAL[name] << 24) | (1 << 20))

    def rings(acq_base, acq_log2, corr=True):
        script.write("RING_ADDR_ACQ", acq_base)
        script.write("RING_SIZE_ACQ", acq_log2)
        script.write("RING_CTRL_ACQ", 1)
        if not corr:
            return
        script.write("RING_ADDR_CORR", CORR_BASE)
        script.write("RING_SIZE_CORR", CORR_LOG2)
        script.write("RING_CTRL_CORR", 1)

    def stage_job(tag, start_bin, bin_count):
        script.write("JOB_TAG", tag)
        script.write("JOB_CODE_POLY", code["poly_a"] | (code["poly_b"] << 16))
        script.write("JOB_CODE_INIT", code["init_a"] | (code["init_b"] << 16))
        script.write("JOB_CODE_LEN", code["len_a"] | (code["code_len"] << 16))
        script.write("JOB_CODE_CTRL", code["stages_a"] | (code["stages_b"] << 4))
        script.write("JOB_CENTRE_RATE", 0)
        script.write("JOB_BINS", start_bin | (bin_count << 16))
        job = search_job(tag, start_bin, bin_count)
        script.write("JOB_DWELL", job["nc_ms"] | (job["a_tests"] << 8) | (job["b_needed"] << 12) | (job["v_ms"] << 16)
                     | (job["verify_peaks"] << 24))
        script.write("JOB_ALPHA", ALPHA)
        return job

    def submit(kind):
        script.write("JOB_CTRL", (1 << 8) | 1 if kind == "capture" else 1 << 8)
        script.write("JOB_SUBMIT", 0)

    def start_channel(channel, ahead):
        ch = channel["ch"]
        shadow(script, channel)
        script.op(f"WSC {script.r[f'CH_START_LO_{ch}'].addr:04x} {script.r[f'CH_START_HI_{ch}'].addr:04x} {ahead}")
        script.write(f"CH_CMD_{ch}", START_CMD)

    def traffic():
        """A capture and a one-pass search queued, channel 0 started, time base armed."""
        path_setup()
        script.write("IRQ_MASK", ST_SAMPLE_RESTART | ST_SAMPLES_LOST)
        script.write("TIMEBASE", 2)
        stage_job(TRAFFIC_TAG, 0, args.lanes)
        submit("capture")
        submit("search")
        start_channel(channels[0], 6000)

    def stalled_reset(domain, burst):
        pre, post = int(rng.integers(0, 4)), int(rng.integers(2, 7))
        if domain == "sample":
            hold = int(rng.integers(1, 4))
            script.op(f"STALLRS {pre} {hold} {post}")
        else:
            hold = int(rng.integers(2, 40))
            script.op(f"STALLRC {pre} {hold} {post}")
        burst.append(dict(domain=domain, pre=pre, hold=hold, post=post))

    def reset_burst():
        """Two or three resets a few core cycles apart, so a reset can land
        while the previous FIFO handshake is still closing. The mixed test puts
        a short core reset, with both clocks running, between two stalled
        sample resets."""
        burst = []
        if args.kind == "mixed":
            # The core reset lands while the read side acknowledges the first
            # handshake and the write side has not yet seen it, so the write
            # side sees the acknowledge high, low and high. The core clock then
            # stops before the read side sees the request drop, and the second
            # sample reset comes three or more edges into that stop.
            stalled_reset("sample", burst)
            gap = int(rng.integers(0, 9))
            hold = int(rng.integers(1, 4))
            script.op(f"WAIT {gap}")
            script.op(f"RC {hold}")
            burst.append(dict(domain="core", pre=0, hold=hold, post=0, gap=gap))
            gap = int(rng.integers(0, 3))
            pre, hold, post = int(rng.integers(3, 6)), int(rng.integers(1, 4)), int(rng.integers(2, 7))
            script.op(f"WAIT {gap}")
            script.op(f"STALLRS {pre} {hold} {post}")
            burst.append(dict(domain="sample", pre=pre, hold=hold, post=post, gap=gap))
            return burst
        for k in range(int(rng.integers(2, 4))):
            if k:
                gap = int(rng.integers(1, 16))
                script.op(f"WAIT {gap}")
            stalled_reset(args.kind, burst)
            burst[-1]["gap"] = gap if k else 0
        return burst

    def after_sample_reset(tag):
        script.op("WAIT 600")
        script.read("STATUS", ST_SAMPLE_RESTART, ST_SAMPLE_RESTART | ST_SAMPLES_LOST)
        script.op("IRQ 1")
        script.read("TIMEBASE", 0, 1)
        script.read("JOB_TAG", tag)
        script.write("STATUS", ST_SAMPLE_RESTART)
        script.op("IRQ 0")
        script.write("TIMEBASE", 2)
        script.read("TIMEBASE", 1, 1)

    script.op("POPS pops.txt")
    script.op(f"RING ACQ {ACQ_BASE:08x} {64 << ACQ_LOG2:x}")
    script.op(f"RING PRE {PRE_BASE:08x} {64 << PRE_LOG2:x}")
    script.op(f"RING CORR {CORR_BASE:08x} {64 << CORR_LOG2:x}")
    script.op("WAIT 200")
    if args.kind == "sample":
        script.op("TRACE 4")
    # The correlation ring is checked only after the last core reset
    rings(ACQ_BASE if args.kind == "sample" else PRE_BASE, ACQ_LOG2, args.kind == "sample")
    traffic()
    script.op("SAMPLES samples.txt")
    traffic_jobs = 2
    traffic_kinds = ["capture", "search"]
    resets = []
    for k in range(args.resets):
        low, high = (ms_cycles // 10, ms_cycles // 4) if args.kind == "mixed" else (3 * ms_cycles // 2, 3 * ms_cycles)
        if args.kind == "sample" and k == 2:
            # Soon after the previous restart, so the capture started after it
            # is most likely still waiting for its aligned start
            low, high = ms_cycles // 20, ms_cycles // 5
        wait = int(rng.integers(low, high))
        script.op(f"WAIT {wait}")
        if args.kind == "sample":
            script.read("STATUS", 0, ST_SAMPLE_RESTART | ST_SAMPLES_LOST)

        burst = reset_burst()
        resets.append(dict(wait=wait, burst=burst))
        if args.kind == "sample":
            after_sample_reset(TRAFFIC_TAG)
            if k < args.resets - 1:
                submit("capture")
                traffic_jobs += 1
                traffic_kinds.append("capture")
        elif args.kind == "mixed":
            # The second sample reset lands while the core reset's handshake
            # is open, so it is part of that core reset: no restart, and the
            # time base stays as the core reset left it
            script.op("WAIT 600")
            script.read("STATUS", 0, ST_SAMPLE_RESTART | ST_SAMPLES_LOST)
            script.read("TIMEBASE", 0, 1)
            script.op("IRQ 0")
            if k < args.resets - 1:
                rings(PRE_BASE, PRE_LOG2, False)
                traffic()
        else:
            # First cycle out of reset with the sample clock still stopped
            if k % 2:
                script.write("JOB_TAG", 0x77)
                script.read("JOB_TAG", 0x77)
            else:
                script.read("ID", ID_VALUE)
                script.read("JOB_TAG", 0)
            for name in ("STATUS", "IRQ_MASK", "JOBQ_STATUS", "RING_CTRL_ACQ", "RING_WP_ACQ"):
                script.read(name, 0)
            script.read("TIMEBASE", 0, 1)
            script.read("CH_STATE_0", 0, 0x3)
            script.op("IRQ 0")
            script.op(f"WAIT {(burst[-1]['post'] + 40) * args.div}")
            script.read("STATUS", 0, ST_SAMPLE_RESTART | ST_SAMPLES_LOST)
            if k < args.resets - 1:
                rings(PRE_BASE, PRE_LOG2, False)
                traffic()
    if args.kind != "sample":
        # Everything after the last core reset is modelled from SC 0, and traced
        # once the requantizers hold their manual levels
        path_setup()
        script.op("WAIT 600")
        script.op("TRACE 4")
        rings(ACQ_BASE, ACQ_LOG2)
        script.write("IRQ_MASK", ST_SAMPLE_RESTART | ST_SAMPLES_LOST)
        traffic_jobs = 0
    else:
        # Traffic jobs end in one record each, aborted or not
        script.op(f"WAITREG {script.r['JOBQ_STATUS'].addr:04x} 00000000 0000000f {30 * ms_cycles}")
        script.read("RING_WP_ACQ", traffic_jobs, 0xFFFF)

    # Normal acquisition and tracking after the resets
    final = stage_job(FINAL_TAG, 0, 2046)
    start_channel(channels[1], 6000)
    submit("capture")
    submit("search")
    passes = -(-2046 // args.lanes)
    capture_cycles = (args.div + 1) * 22 * MS
    search_cycles = (passes + 2 * 3 * 4) * 2100 + 20000
    if args.kind == "sample":
        # One more burst while the search reads the snapshot, which a sample
        # reset must leave alone
        script.op(f"WAITRECS ACQ {traffic_jobs + 1} {capture_cycles}")
        wait = int(rng.integers(1000, passes * 2100 // 2))
        script.read("STATUS", 0, ST_SAMPLE_RESTART | ST_SAMPLES_LOST)
        script.op(f"WAIT {wait}")
        resets.append(dict(wait=wait, burst=reset_burst(), during_search=1))
        after_sample_reset(FINAL_TAG)
    script.op(f"WAITRECS ACQ {traffic_jobs + 2} {capture_cycles + search_cycles}")
    script.op(f"WAIT {TRACK_MS * ms_cycles}")
    script.op("TRACE 0")
    script.op(f"RECS ACQ {traffic_jobs + 2}")
    script.read("RING_WP_ACQ", traffic_jobs + 2, 0xFFFF)
    script.read("STATUS", 0, ST_SAMPLES_LOST | ST_TRACKING)
    script.read("RING_DROPS_CORR", 0)
    for channel in channels if args.kind == "sample" else channels[1:]:
        script.read(f"CH_STATE_{channel['ch']}", 0x2, 0x3)

    config = dict(kind=args.kind, params=params, seed=args.seed, div=args.div, resets=resets,
                  traffic_jobs=traffic_jobs, traffic_kinds=traffic_kinds, traffic_tag=TRAFFIC_TAG, search=final, code=code, signal=SIGNAL,
                  channels=channels if args.kind == "sample" else channels[1:], dc_shift=dc_shift)
    pathlib.Path("stall_config.json").write_text(json.dumps(config, indent=1, default=int) + "\n")
    pathlib.Path("host.txt").write_text("\n".join(script.ops) + "\n")
    return 0


if __name__ == "__main__":
    sys.exit(main())
