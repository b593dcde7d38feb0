#!/usr/bin/env python3
"""Jobs for the detection testbench and the records the model expects."""

import argparse
import os
import random
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import det_model as model  # noqa: E402

LANES = 8
CODE_CHIPS = 1023
FIELDS = ["index", "kind", "tag", "centre_rate", "start_bin", "bin_count", "nc_ms", "a_tests", "b_needed",
          "v_ms", "verify_peaks", "alpha", "search_thresh_en", "new_capture", "handoff_en", "handoff_ch",
          "attempts", "attempt", "force_capture", "cap_abort", "parity_at", "sig_bin", "sig_amp", "sig_k",
          "seed", "cap_stall", "stall_end", "stall_release"]


def job(**kw):
    base = dict(index=0, kind=0, tag=0x100, centre_rate=0, start_bin=2030, bin_count=40, nc_ms=3, a_tests=3,
                b_needed=2, v_ms=2, verify_peaks=2, alpha=3 * 4096, search_thresh_en=0, new_capture=0,
                handoff_en=0, handoff_ch=0, attempts=1, attempt=0, force_capture=0, cap_abort=0, parity_at=-1,
                sig_bin=5, sig_amp=40, sig_k=61, seed=1, cap_stall=0, stall_end=0, stall_release=0)
    base.update(kw)
    return base


JOBS = [
    # strong signal across the wrap, verified and handed off
    job(index=0, tag=0x101, handoff_en=1, handoff_ch=9, centre_rate=9000000),
    # no signal, two attempts, so a re-dwell on a new capture
    job(index=1, tag=0x102, sig_amp=0, attempts=2, seed=7),
    # verification longer than the snapshot: captures during verification and a drifted bin
    job(index=2, tag=0x103, nc_ms=8, v_ms=5, centre_rate=1700000, handoff_en=1, handoff_ch=3, seed=3,
        sig_bin=2040, sig_k=0),
    # plain capture job
    job(index=3, kind=1, tag=0x104),
    # parity error in the third pass
    job(index=4, tag=0x105, parity_at=2, seed=5),
    # capture that aborts, then a search that must capture again
    job(index=5, kind=1, tag=0x106, cap_abort=1),
    job(index=6, tag=0x107, search_thresh_en=1, alpha=60000, sig_amp=0, seed=9),
    # weak signal, verify two peaks, four listed
    job(index=7, tag=0x108, sig_amp=9, seed=11, new_capture=1, sig_bin=20, sig_k=30, verify_peaks=2),
    # the last pass crosses bin 2,045 and the signal sits on its wrapped lanes
    job(index=6, tag=0x10a, start_bin=2016, bin_count=32, sig_bin=0, sig_amp=40, seed=17),
    # large negative drift that wraps the bin
    job(index=0, tag=0x109, nc_ms=8, v_ms=5, centre_rate=-150000000, seed=13, sig_bin=2040, sig_k=2,
        force_capture=1, attempt=2, attempts=3),
]

# Short dwells, run with the two-pass stand-in so the FFT sets the pace as at 128 lanes
JOBS_NC1 = [
    # 96 bins across the wrap at NC = 1, three 1 ms tests back to back, hand-off
    job(index=0, tag=0x201, nc_ms=1, v_ms=1, start_bin=2000, bin_count=96, sig_bin=30, sig_amp=60, sig_k=12,
        handoff_en=1, handoff_ch=4, centre_rate=4000000, seed=21),
    # weak signal at NC = 1, five 1 ms tests per peak, two peaks tried
    job(index=1, tag=0x202, nc_ms=1, v_ms=1, a_tests=5, b_needed=4, start_bin=100, bin_count=64, sig_bin=140,
        sig_amp=12, sig_k=40, seed=23),
    # NC = 1 with the last pass across bin 2,045, then a re-dwell
    job(index=2, tag=0x203, nc_ms=1, v_ms=1, start_bin=2016, bin_count=32, sig_bin=0, sig_amp=0, attempts=2,
        seed=25),
    # NC = 2 with the search threshold
    job(index=3, tag=0x204, nc_ms=2, v_ms=1, start_bin=500, bin_count=48, sig_bin=520, sig_amp=40, sig_k=5,
        search_thresh_en=1, alpha=4 * 4096, seed=27),
    # NC = 64, so every peak's verification takes its own capture
    job(index=4, tag=0x205, nc_ms=64, v_ms=1, start_bin=7, bin_count=16, sig_bin=12, sig_amp=20, sig_k=0,
        seed=29),
    # full search from bin 2,016, whose last pass masks lanes 6 and 7 (bins 2,016 and 2,017 again)
    job(index=5, tag=0x206, nc_ms=1, v_ms=1, start_bin=2016, bin_count=2046, sig_bin=2017, sig_amp=60,
        sig_k=12, seed=31),
]

# Search passes longer than the snapshot, split into segments on captures of their own
JOBS_SEG = [
    # NC = 24 over three passes across the wrap, the signal in the last one, verified and handed off
    job(index=0, tag=0x301, nc_ms=24, start_bin=2030, bin_count=24, sig_bin=3, sig_k=0, sig_amp=20,
        handoff_en=1, handoff_ch=6, seed=31),
    # NC = 40 with a fast drift, so each peak's own capture sets its test windows, then a re-dwell
    job(index=1, tag=0x302, nc_ms=40, start_bin=100, bin_count=20, sig_bin=117, sig_k=2, sig_amp=20,
        centre_rate=-150000000, attempts=2, seed=33),
    # NC = 21 with the last pass across bin 2,045 and the search threshold
    job(index=2, tag=0x303, nc_ms=21, start_bin=2032, bin_count=16, sig_bin=2042, sig_k=40, sig_amp=20,
        centre_rate=3000000, search_thresh_en=1, alpha=2 * 4096, seed=35),
]


# Capture aborts in mid-job: each aborted job is followed by a plain search that would
# evaluate whatever the abort left in the NC cells
JOBS_ABORT = [
    # NC = 24 over three passes, the capture before pass 1's second segment aborts
    job(index=0, tag=0x401, nc_ms=24, start_bin=2030, bin_count=24, sig_bin=3, sig_k=0, sig_amp=20, cap_abort=4,
        seed=41),
    job(index=1, tag=0x402, nc_ms=3, start_bin=0, bin_count=24, sig_bin=14, sig_k=7, sig_amp=40, seed=43),
    # verification past the snapshot, the first test's capture aborts after the search
    job(index=2, tag=0x403, nc_ms=8, v_ms=5, start_bin=300, bin_count=16, sig_bin=306, sig_k=50, sig_amp=40,
        new_capture=1, cap_abort=2, seed=45),
    job(index=3, tag=0x404, nc_ms=2, start_bin=40, bin_count=16, sig_bin=47, sig_k=33, sig_amp=40, seed=47),
    # the re-dwell's capture aborts
    job(index=1, tag=0x405, nc_ms=3, sig_amp=0, attempts=2, new_capture=1, cap_abort=2, alpha=60000, seed=49),
    # the first segment's capture of pass 0 aborts, before any pass
    job(index=2, tag=0x406, nc_ms=21, bin_count=8, new_capture=1, cap_abort=1, seed=51),
    job(index=3, tag=0x407, nc_ms=1, v_ms=1, start_bin=1000, bin_count=16, sig_bin=1009, sig_k=20, sig_amp=60,
        seed=53),
]

# Dwells whose NC cells saturate at 2^32 - 1
JOBS_SAT = [
    # one saturated lane at NC = 20, verified on 2 ms tests that do not saturate
    job(index=0, tag=0x501, nc_ms=20, start_bin=0, bin_count=24, sig_bin=9, sig_k=0, sig_amp=520, seed=61),
    # NC = 40 in segments with the signal and both neighbours saturated, so equal peaks meet
    job(index=1, tag=0x502, nc_ms=40, start_bin=2040, bin_count=24, sig_bin=2045, sig_k=0, sig_amp=600,
        seed=63),
    # saturated 20 ms tests on their own captures
    job(index=2, tag=0x503, nc_ms=10, v_ms=20, a_tests=2, b_needed=2, start_bin=600, bin_count=16, sig_bin=611,
        sig_k=0, sig_amp=600, seed=65),
    # eight 1 ms tests per peak on two weak peaks, so the test counts stop at 7
    job(index=3, tag=0x504, nc_ms=2, v_ms=1, a_tests=7, b_needed=7, start_bin=200, bin_count=32, sig_bin=210,
        sig_k=3, sig_amp=6, seed=67),
]


# Captures that the testbench never answers, so the core-clock bound ends the job. cap_stall = n
# holds the job's n-th capture busy with no done, and -1 holds the writer busy before the job
# starts. The abandoned capture ends stall_release cycles after the record, with a done
# (stall_end 1) or an abort (2), while the engine is idle or the next job waits for it.
JOBS_TIMEOUT = [
    # capture job, its late done comes while the engine is idle
    job(index=0, kind=1, tag=0x601, cap_stall=1, stall_end=1, stall_release=5),
    job(index=1, tag=0x602, nc_ms=3, start_bin=0, bin_count=24, sig_bin=14, sig_k=7, sig_amp=40, seed=71),
    # NC = 24 on the held snapshot, the capture after pass 0's first segment is never answered
    job(index=2, tag=0x603, nc_ms=24, start_bin=2030, bin_count=24, sig_bin=3, sig_k=0, sig_amp=20, cap_stall=1,
        stall_end=2, stall_release=3000, seed=73),
    # waits for the abandoned capture's late abort, then captures
    job(index=3, tag=0x604, nc_ms=2, start_bin=40, bin_count=16, sig_bin=47, sig_k=33, sig_amp=40, seed=75),
    # the writer is busy before the job, so no capture starts, and its late done comes while
    # the next job waits
    job(index=4, tag=0x605, new_capture=1, cap_stall=-1, stall_end=1, stall_release=3000, seed=77),
    # verification past the snapshot, the first test's capture is never answered, no hand-off
    job(index=5, tag=0x606, nc_ms=8, v_ms=5, start_bin=300, bin_count=16, sig_bin=306, sig_k=50, sig_amp=40,
        new_capture=1, cap_stall=2, stall_end=1, stall_release=5, handoff_en=1, handoff_ch=2, seed=79),
    # a re-dwell on two captures of its own
    job(index=6, tag=0x607, nc_ms=3, sig_amp=0, attempts=2, alpha=60000, seed=81),
    # NC = 64 over three passes, whose capture steps add up to more than the bound, so each
    # step must count from zero
    job(index=7, tag=0x608, nc_ms=64, v_ms=1, start_bin=7, bin_count=24, sig_bin=12, sig_amp=20, sig_k=0,
        seed=83),
]


BINS = 2 * CODE_CHIPS
START_TOP = (1 << 15) - 1


def without_entry(rec):
    return {f: v for f, v in rec.items() if f not in ("job", "tag")}


def jobs_start(lanes):
    """Pairs of searches on one snapshot, the second from a start bin 2,046 k higher. The first job of
    each pair finds its peak, and the second must give the same record and hand-off."""
    rng = random.Random(2046)
    firsts = [
        # five passes inside the code, drifted tests and a hand-off
        job(start_bin=700, bin_count=4 * lanes + 8, sig_bin=702 + 3 * lanes, sig_k=12, centre_rate=2000000,
            handoff_en=1, handoff_ch=11, seed=91),
        # a window that wraps at bin 0, the signal on its wrapped lanes
        job(start_bin=2043, bin_count=2 * lanes, sig_bin=5, sig_k=50, seed=93),
        # the largest start JOB_BINS holds, which reduces to bin 31
        job(start_bin=START_TOP % BINS, bin_count=2 * lanes, sig_bin=START_TOP % BINS + lanes + 2, sig_k=7,
            seed=95),
        # every bin from 1,990 at NC = 1, so the last pass masks its lanes past 2,045
        job(start_bin=1990, bin_count=BINS, nc_ms=1, v_ms=1, sig_bin=2017, sig_amp=60, sig_k=20,
            handoff_en=1, handoff_ch=1, seed=97),
    ]
    jobs = []
    for n, first in enumerate(firsts):
        start = first["start_bin"]
        wide = START_TOP if start == START_TOP % BINS else start + BINS * rng.randint(1, 15)
        jobs.append(dict(first, index=2 * n % 8, tag=0x701 + 2 * n, new_capture=1))
        jobs.append(dict(first, index=(2 * n + 1) % 8, tag=0x702 + 2 * n, start_bin=wide))
    return jobs


def jobs_zero():
    """Searches over no bins, each after a verified search, so the last pick scan ended on a peak."""
    found = dict(start_bin=300, bin_count=24, sig_bin=310, sig_k=9, handoff_en=1, handoff_ch=2, seed=101)
    return [
        job(index=0, tag=0x801, new_capture=1, **found),
        # one attempt, on the same snapshot, hand-off enabled
        job(index=1, tag=0x802, start_bin=300, bin_count=0, handoff_en=1, handoff_ch=2, seed=101),
        job(index=2, tag=0x803, **found),
        # three attempts, so two re-dwells on captures of their own
        job(index=3, tag=0x804, start_bin=300, bin_count=0, attempts=3, seed=101),
        job(index=4, tag=0x805, new_capture=1, start_bin=1200, bin_count=16, sig_bin=1207, sig_k=40, seed=103),
        # two attempts from a start bin past the code, capturing first
        job(index=5, tag=0x806, new_capture=1, start_bin=1200 + 4 * BINS, bin_count=0, attempts=2, seed=103),
        job(index=6, tag=0x807, start_bin=1200, bin_count=16, sig_bin=1207, sig_k=40, seed=103),
    ]


def jobs_full_count():
    """Searches of every bin with bin_count from 2 CODE_CHIPS up to the largest JOB_BINS holds, each
    the same as bin_count 2 CODE_CHIPS from its start, all on one snapshot."""
    counts = [BINS, BINS + 1, 2100] + list(range(32641, START_TOP + 1))
    starts = [1000, 2045, 0, 1990]
    jobs = []
    for n, count in enumerate(counts):
        start = starts[n % len(starts)]
        jobs.append(job(index=n % 8, tag=0x900 + n, start_bin=start, bin_count=count, nc_ms=1, v_ms=1,
                        sig_bin=1500, sig_amp=60, sig_k=33, handoff_en=int(start in (1000, 0)), handoff_ch=5,
                        new_capture=int(n == 0), seed=107))
    return jobs


def self_check(name, jobs, results):
    """Stop on a set whose jobs miss what they are meant to show in the model."""
    if name == "start":
        for n in range(0, len(jobs), 2):
            (rec_a, ho_a), (rec_b, ho_b) = results[n], results[n + 1]
            assert rec_a["status"] == model.ACQ_VERIFIED, f"start pair {n // 2}: no peak verified"
            assert without_entry(rec_a) == without_entry(rec_b), f"start pair {n // 2}: records differ"
            assert (ho_a is None) == (ho_b is None)
            if ho_a:
                assert dict(ho_a, job=0) == dict(ho_b, job=0), f"start pair {n // 2}: hand-offs differ"
    if name == "zero":
        for n, j in enumerate(jobs):
            rec = results[n][0]
            if j["bin_count"] == 0:
                assert results[n - 1][0]["status"] == model.ACQ_VERIFIED, f"zero job {n}: no verified job before"
                assert rec["status"] == model.ACQ_NOT_FOUND and results[n][1] is None
                assert rec["peaks"] == [(0, 0, 0)] * 4 and rec["crossings"] == rec["tests_run"] == 0
                assert rec["attempt"] == j["attempts"] - 1
    if name == "full":
        first = {}
        for n, j in enumerate(jobs):
            key = j["start_bin"]
            rec = without_entry(results[n][0])
            first.setdefault(key, rec)
            assert rec == first[key], f"full job {n}: record differs from bin_count {BINS}"
            assert rec["status"] == model.ACQ_VERIFIED, f"full job {n}: no peak verified"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--set", choices=("base", "nc1", "segments", "abort", "sat", "timeout", "start", "zero",
                                          "full"), default="base")
    parser.add_argument("--core-ms", type=int, default=491040, help="CORE_MS_CYCLES of the build")
    parser.add_argument("--lanes", type=int, default=LANES, help="NUM_LANES of the build")
    args = parser.parse_args()
    jobs = {"base": JOBS, "nc1": JOBS_NC1, "segments": JOBS_SEG, "abort": JOBS_ABORT, "sat": JOBS_SAT,
            "timeout": JOBS_TIMEOUT, "start": jobs_start(args.lanes), "zero": jobs_zero(),
            "full": jobs_full_count()}[args.set]
    det = model.DetModel(args.lanes, CODE_CHIPS)
    results = []
    with open("det_jobs.txt", "w") as fj, open("det_expect.txt", "w") as fe:
        fj.write(f"{len(jobs)}\n")
        for j in jobs:
            _, full, half = model.make_partials(j["sig_bin"], j["sig_amp"], j["sig_k"], j["seed"], 2 * CODE_CHIPS)
            values = [j[f] for f in FIELDS] + full[0] + full[1] + half[0] + half[1]
            fj.write(" ".join(str(v) for v in values) + "\n")
            starts_with_capture = j["kind"] == 1 or not det.snap_valid or j["new_capture"] or j["force_capture"]
            rec, ho = det.run_job(j)
            results.append((rec, ho))
            # the testbench counts from acceptance for a held writer, else from the stalled o_cap_start
            if j["cap_stall"] < 0:
                fe.write("timeout %d %d %d\n" % model.timeout_window(args.core_ms, 1))
            elif j["cap_stall"] > 0:
                lead = -1 if j["cap_stall"] == 1 and starts_with_capture else None
                fe.write("timeout %d %d %d\n" % model.timeout_window(args.core_ms, lead))
            peaks = " ".join(f"{b} {k} {v}" for b, k, v in rec["peaks"])
            fe.write(f"res {rec['job']} {rec['tag']} {rec['status']} {rec['attempt']} {rec['saturated']} "
                     f"{rec['handoff']} {rec['capture_sc']} {peaks} {rec['floor']} {rec['threshold']} "
                     f"{rec['crossings']} {rec['tests_run']} {rec['tests_passed']} {rec['peaks_verified']}\n")
            if ho:
                fe.write(f"ho {ho['job']} {ho['ch']} {ho['code_bin']} {ho['dopp']} {ho['snap_sc']}\n")
            for start, nc, snap_ms, resume, more in det.pass_log:
                fe.write(f"pass {start} {nc} {snap_ms} {resume} {more}\n")
            det.pass_log = []
    self_check(args.set, jobs, results)
    return 0


if __name__ == "__main__":
    sys.exit(main())
