#!/usr/bin/env python3
"""Checks the simulated results against floating-point expectations."""

import json
import math
import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "track"))
import loop_model as lm  # noqa: E402
import track_float  # noqa: E402

F_L1 = 1575.42e6
FS_L1 = 4.092e6
SC_RATE = 40.92e6
MS_SC = 40920


def records(kind):
    with open("actual.txt") as f:
        return [[int(v) for v in line.split()[1:]] for line in f if line.startswith(kind + " ")]


def signed(v, bits=32):
    v &= (1 << bits) - 1
    return v - (1 << bits) if v >> (bits - 1) else v


def check_handoff(scn, fail):
    starts = records("P")
    if len(starts) != len(scn["cases"]):
        fail("expected %d starts, got %d" % (len(scn["cases"]), len(starts)))
        return
    for case, p in zip(scn["cases"], starts):
        ho, sc = case["ho"], case["sc"]
        job, ch, gen, carr, code, phase, frac, start_sc, refused = p
        f = signed(ho["centre"]) * 2.046e6 / 2 ** 32 + ho["dopp"] * 484.375
        carr_f = f / 4.092e6 * 2 ** 32
        code_f = 2 ** 30 * (1 + f / F_L1)
        tag = "hand-off bin %d dopp %d" % (ho["bin"], ho["dopp"])
        if abs(signed(carr) - carr_f) > 1.0:
            fail("%s: carrier rate %d, float %.2f" % (tag, signed(carr), carr_f))
        if abs(code - code_f) > 2.0:
            fail("%s: code rate %d, float %.2f" % (tag, code, code_f))
        if start_sc % 20 != 0 or refused != 0 or job != ho["job"] or ch != ho["ch"]:
            fail("%s: start SC %d not a pair boundary or wrong job" % (tag, start_sc))
        elapsed = sc - ho["snap_sc"]
        lead = start_sc - sc
        if 0 <= elapsed < (1 << 28):
            if not (2 * MS_SC <= lead <= 4 * MS_SC + 20):
                fail("%s: start %d SC ahead, wanted 2 to 4 ms" % (tag, lead))
        elif elapsed >= (1 << 28) and lead >= 0:
            fail("%s: stale hand-off should start in the past" % tag)
        # Code phase and carrier phase predicted at the start pair
        t = start_sc - ho["snap_sc"]
        chips = ho["bin"] / 2 + t * 1.023e6 * (1 + f / F_L1) / SC_RATE
        phase_chip = (chips + 0.5) % 1023 - 0.5
        # The code rate is rounded to 2^-32 chip per sample, which adds up over long spans
        tol = 1e-3 + 2.0 * (t / 10) * 2.0 ** -32
        if abs(phase_chip - frac / 2 ** 32) > tol:
            fail("%s: code phase %.5f chip, float %.5f" % (tag, frac / 2 ** 32, phase_chip))
        cyc = (carr_f / 2 ** 32) * (t / 10)
        err = (phase / 2 ** 32 - cyc) % 1.0
        err = min(err, 1 - err)
        if err > 0.5 * (t / 10) / 2 ** 32 + 1e-6:
            fail("%s: carrier phase off by %.6f cycle" % (tag, err))
    print("hand-off: %d starts checked against floating point" % len(starts))


def check_cn0(scn, fail):
    stats = records("Q")
    for res, q in zip(scn["results"], stats[-len(scn["results"]):]):
        locked, bsync, cn0 = q[0], q[1], q[3] / 256
        want = res["cn0"]
        if want > 0:
            tol = 1.0 if want < 35 else 0.75
            ok = locked == 1 and bsync == 1 and abs(cn0 - want) <= tol
        else:
            ok = locked == 0 and cn0 < 20.0
        print("C/N0 %5.1f dB-Hz: estimate %6.2f, locked %d, bit sync %d" % (want, cn0, locked, bsync))
        if not ok:
            fail("C/N0 %.1f: estimate %.2f locked %d bit sync %d" % (want, cn0, locked, bsync))


def check_alpha(scn, fail):
    stats = records("Q")
    per = len(scn["results"][0]["trace"])
    for i, res in enumerate(scn["results"]):
        q = stats[(i + 1) * per - 1]
        amps = [signed(v, 16) * 16 for v in q[9:16]]
        true = res["true"]
        taps = range(7) if scn["en_mpmon"] else (2, 3, 4)
        worst = max(abs(amps[t] - true[t]) / true[3] for t in taps)
        # 3.5 standard deviations of the filtered noise, plus a small decision bias
        alpha = 2.0 ** -res["k"]
        sigma = res["sigma"] / true[3] * math.sqrt(alpha / (2 - alpha))
        limit = 3.5 * sigma + 0.005
        print("alpha k=%d: worst tap error %.3f of the prompt (limit %.2f)" % (res["k"], worst, limit))
        if worst > limit:
            fail("alpha k=%d: error %.3f" % (res["k"], worst))


def check_seed(scn, fail):
    starts = records("P")
    if len(starts) != 3 or starts[0][8] != 1 or starts[1][8] != 0 or starts[2][8] != 0:
        fail("seed: expected one refusal then two starts")
        return
    r1 = signed(scn["l1_rate"])
    f1 = r1 * 4.092e6 / 2 ** 32
    for s, p in zip(scn["seeds"], starts[1:]):
        f5 = signed(p[3]) * 20.46e6 / 2 ** 32
        if abs(f5 - f1 * 115 / 154) > 0.01:
            fail("seed: L5 Doppler %.3f Hz, float %.3f" % (f5, f1 * 115 / 154))
        lead = p[7] - s["sc"]
        if p[7] % 4 != 0 or not (2 * MS_SC <= lead <= 5 * MS_SC):
            fail("seed: start %d SC ahead" % lead)
        if not (0 <= p[6] < 2 ** 32):
            fail("seed: bad code fraction")
    print("seed: refusal before bit sync and two starts checked")


T_DUMP = 1e-3
SETTLE_MS = 1000


def dll_rates(updates, carr0, code0):
    """DLL share of each update's code rate, in chips per second."""
    cbase = lm.s48(code0 - lm.mul(carr0, lm.AID_L1, 37))
    out = []
    for carr, code in updates:
        aid = lm.mul(lm.s32(carr), lm.AID_L1, 37)
        out.append(code - lm.s48(aid + cbase))
    return np.array(out, dtype=np.float64) * FS_L1 / 2 ** 32


def noise_bandwidth(truths, updates):
    """Noise bandwidth from the code error and the loop's response to it.
    u = K (x + v): K from the regression of u on x, then Bn = var(x) / (2 T var(v))."""
    xs, us = [], []
    for truth, upd in zip(truths, updates):
        u = dll_rates(upd, truth["carr"], truth["code"])
        x = np.array(truth["x"][1:1 + len(u)])
        xs.append(x[SETTLE_MS:])
        us.append(u[SETTLE_MS:])
    x = np.concatenate(xs)
    u = np.concatenate(us)
    gain = float(np.polyfit(x, u, 1)[0])
    v = u / gain - x
    return float(np.var(x) / (2 * T_DUMP * np.var(v))), gain / 4, float(np.sqrt(np.mean(x ** 2)))


def check_bandwidth(scn, fail):
    per_ch = {}
    for rec in records("U"):
        per_ch.setdefault(rec[0], []).append((rec[2], rec[3]))
    truths = scn["channels"]
    want = len(truths[0]["x"]) - 1
    for truth in truths:
        if len(per_ch.get(truth["ch"], [])) != want:
            fail("channel %d: %d updates, expected %d" % (truth["ch"], len(per_ch.get(truth["ch"], [])), want))
            return
    bn, bn_gain, rms = noise_bandwidth(truths, [per_ch[t["ch"]] for t in truths])
    model_bn, model_gain, _ = noise_bandwidth(truths, [t["model_upd"] for t in truths])
    programmed = scn["cfg"]["dll_k1"] * 64 * FS_L1 / 2 ** 32 / 4
    print("DLL at %.0f dB-Hz, %d channels of %d ms: noise bandwidth %.3f Hz (gain %.3f Hz), "
          "RMS code error %.4f chip, programmed %.3f Hz, model %.3f Hz (gain %.3f Hz)"
          % (scn["cn0"], len(truths), want + 1, bn, bn_gain, rms, programmed, model_bn, model_gain))
    if abs(bn - programmed) > 0.25 * programmed:
        fail("noise bandwidth %.3f Hz is more than 25%% off the programmed %.3f Hz" % (bn, programmed))


LOCK_BY_MS = 1000
FREQ_TOL_HZ = 5.0


def check_fll_pullin(scn, fail):
    stats = records("Q")
    starts = records("P")
    confirms = records("F")
    per = len(scn["channels"][0]["trace"])
    if len(stats) != per * len(scn["channels"]) or len(starts) != len(scn["channels"]):
        fail("fll_pullin: %d status reads and %d starts" % (len(stats), len(starts)))
        return
    for i, chan in enumerate(scn["channels"]):
        trace = chan["trace"]
        locked = [stats[k * len(scn["channels"]) + i][0] for k in range(per)]
        first = next((k for k, v in enumerate(locked) if v), None)
        tag = "channel %d started %+.0f Hz off" % (chan["ch"], chan["offset_hz"])
        if first is None:
            fail("%s: never locked" % tag)
            continue
        lock_ms = trace[first]["ms"]
        drops = [trace[k]["ms"] for k in range(first, per) if not locked[k]]
        drift = max(abs(t["phase"] - trace[first]["phase"]) for t in trace[first:])
        end_err = sum(t["freq_err"] for t in trace[-5:]) / 5
        print("%s at %.0f dB-Hz: locked at %d ms, unlocked again at %s, carrier phase moved %.2f cycle "
              "after lock, mean frequency error %.1f Hz over the last 5 reads to %d ms, FLL assist acting at %d of %d "
              "reads" % (tag, scn["cn0"], lock_ms, drops or "no read", drift, end_err, trace[-1]["ms"],
                         sum(t["assist"] for t in trace), len(trace)))
        if lock_ms > LOCK_BY_MS:
            fail("%s: locked only at %d ms" % (tag, lock_ms))
        if drops:
            fail("%s: lost lock at %s ms after locking at %d ms" % (tag, drops, lock_ms))
        if drift >= 0.5:
            fail("%s: carrier slipped %.2f cycle after lock" % (tag, drift))
        if abs(end_err) > FREQ_TOL_HZ:
            fail("%s: frequency error %.1f Hz at the end" % (tag, end_err))
    if len(confirms) != len(scn["channels"]):
        fail("fll_pullin: %d confirmations for %d hand-offs" % (len(confirms), len(scn["channels"])))


FREQ_AVG_MS = 100


def run_locks(scn):
    """Lock flag of every dump of every run, from the correlation records, in dump order."""
    by_run = {r["index"]: {} for r in scn["runs"]}
    for ch, gen, ms, locked, cn0 in records("K"):
        index, n = divmod(ms, 100000)
        if index in by_run:
            by_run[index][n] = (locked, cn0)
    out = {}
    for run in scn["runs"]:
        got = by_run[run["index"]]
        out[run["index"]] = [got.get(n, (None, 0)) for n in range(run["dumps"])]
    return out


def lock_figures(run, flags, start):
    """First lock at or after dump start, and whether lock then holds for the run's hold time."""
    first = next((n for n in range(start, len(flags)) if flags[n][0] == 1), None)
    if first is None:
        return None, False
    held = all(f[0] == 1 for f in flags[first:first + run["hold_ms"]]) and len(flags) >= first + run["hold_ms"]
    return first - start, held


def pullin_summary(scn, fail, start_of, tag_of, need_hold=True):
    locks = run_locks(scn)
    times, worst_dev, held_runs = [], 0.0, 0
    for run in scn["runs"]:
        flags = locks[run["index"]]
        tag = tag_of(run)
        if any(f[0] is None for f in flags):
            fail("%s: %d of %d correlation records missing" % (tag, sum(f[0] is None for f in flags), len(flags)))
            continue
        lock_ms, held = lock_figures(run, flags, start_of(run))
        if lock_ms is None:
            fail("%s: no lock in %d ms" % (tag, len(flags) - start_of(run)))
            continue
        times.append(lock_ms)
        held_runs += held and lock_ms <= scn["lock_limit_ms"]
        worst_dev = max(worst_dev, run["phase_dev"])
        tail = [t["freq_err"] for t in run["trace"] if t["n"] >= run["dumps"] - FREQ_AVG_MS]
        end_err = float(np.mean(tail))
        if lock_ms > scn["lock_limit_ms"]:
            fail("%s: lock after %d ms, limit %d" % (tag, lock_ms, scn["lock_limit_ms"]))
        if not held and need_hold:
            fail("%s: locked at %d ms but lost lock within %d ms" % (tag, lock_ms, run["hold_ms"]))
        if run["phase_dev"] >= 0.5:
            fail("%s: carrier phase moved %.2f cycle after the first lock" % (tag, run["phase_dev"]))
        if abs(end_err) > FREQ_TOL_HZ:
            fail("%s: mean frequency error %.1f Hz over the last %d ms" % (tag, end_err, FREQ_AVG_MS))
    if times:
        times = np.array(times)
        print("%d runs at %.0f dB-Hz: %d locked, after %d ms median, %d ms at the 90th percentile, %d ms worst; "
              "%d locked within %d ms and held lock for %d ms; largest carrier phase movement after the first lock %.2f cycle"
              % (len(scn["runs"]), scn["cn0"], len(times), np.median(times), np.percentile(times, 90), times.max(),
                 held_runs, scn["lock_limit_ms"], scn["runs"][0]["hold_ms"], worst_dev))
    return locks


FLOAT_RUNS = 1000


def check_pullin(scn, fail):
    locks = pullin_summary(scn, fail, lambda run: 0,
                           lambda run: "run %d (channel %d, %+.0f Hz off, %.1f Hz/s)" % (
                               run["index"], run["ch"], run["offset"], run["ramp"]))
    run = scn["runs"][0]
    first, held = track_float.pullin(scn["cfg"], scn["cn0"], scn["offset"], abs(run["ramp"]), scn["lock_limit_ms"],
                                     scn["hold_ms"], runs=FLOAT_RUNS, seed=1)
    print("floating-point model of the same loop, %d runs: %d locked within %d ms and held lock for %d ms, "
          "median first lock %d ms" % (FLOAT_RUNS, held.sum(), scn["lock_limit_ms"], scn["hold_ms"],
                                        np.median(first[first >= 0]) if (first >= 0).any() else -1))
    confirms = records("F")
    locked_runs = sum(1 for r in scn["runs"] if any(f[0] == 1 for f in locks[r["index"]]))
    if len(confirms) != locked_runs:
        fail("pullin: %d confirmations for %d hand-offs that locked" % (len(confirms), locked_runs))
    for run in scn["runs"]:
        print("run %2d channel %d %+6.0f Hz %+5.1f Hz/s: lock at %s ms, %d dumps" % (
            run["index"], run["ch"], run["offset"], run["ramp"], run["lock_ms"], run["dumps"]))


def run_updates(scn):
    """Carrier and code rates of every run's updates, from the update records. A run's first dump
    is partial, so update k belongs to dump k + 1."""
    by_key = {}
    for ch, gen, carr, code in records("U"):
        by_key.setdefault((ch, gen), []).append((signed(carr), code))
    return {run["index"]: by_key.get((run["ch"], run["gen"]), []) for run in scn["runs"]}


def check_outage(scn, fail):
    pullin_summary(scn, fail, lambda run: run["events"][-1][0],
                   lambda run: "run %d (channel %d) after a %d ms gap" % (run["index"], run["ch"], scn["gap_ms"]))
    updates = run_updates(scn)
    worst_acc = 0.0
    for run in scn["runs"]:
        tag = "run %d (channel %d)" % (run["index"], run["ch"])
        gone, back = run["events"][0][0], run["events"][-1][0]
        trace = {t["n"]: t for t in run["trace"]}
        upd = updates[run["index"]]
        if len(upd) != run["dumps"] - 1:
            fail("%s: %d updates for %d dumps" % (tag, len(upd), run["dumps"]))
            continue
        if not trace[gone - 1]["locked"]:
            fail("%s: not locked when the signal went" % tag)

        # The state table of the loop specification, dump by dump through the gap
        broken, weak, coast, open_lock = 0, [], [], 0
        for n in range(gone, back + 1):
            before, after = trace[n - 1], trace[n]
            mode, held, stopped = before["fll"] & 3, (before["fll"] >> 2) & 1, (before["fll"] >> 3) & 1
            if held:
                weak.append(n)
            if stopped:
                coast.append(n)
                broken += after["freq"] - before["freq"] != after["acc"] >> 6
            if held or mode != lm.MODE_LOCK:
                broken += after["acc"] != before["acc"]
            else:
                open_lock += 1

        # The same seen in the engine's own updates: no DLL term and a straight carrier coast
        held_set = set(coast)
        rate = {n: upd[n - 1][0] for n in range(1, run["dumps"])}
        cbase = lm.s48(run["start_code"] - lm.mul(run["start_carr"], lm.AID_L1, 37))
        code_moved = sum(1 for n in coast if upd[n - 1][1] != lm.s48(lm.mul(upd[n - 1][0], lm.AID_L1, 37) + cbase))
        bent = sum(1 for n in coast if n - 2 in held_set and n - 1 in held_set
                   and abs((rate[n] - rate[n - 1]) - (rate[n - 1] - rate[n - 2])) > 1)
        acc_hz_s = abs(trace[back]["acc"] - trace[gone - 1]["acc"]) / 2 ** 14 * 1e3 * FS_L1 / 2 ** 32
        worst_acc = max(worst_acc, acc_hz_s)
        pulled = [n for n in range(gone, run["dumps"]) if trace[n]["fll"] & 3 == lm.MODE_PULL]
        ramp_hz = (trace[back]["acc"] / 2 ** 14) * 1e3 * FS_L1 / 2 ** 32
        print("%s: of %d gap dumps %d after a weak block, %d coasting after two, %d integrating in lock mode; "
              "acc moved %.2f Hz/s over the gap; "
              "%d state-table breaks, %d code rates off the carrier aiding, %d carrier steps off a straight coast; "
              "at the return frequency error %+.2f Hz, acc %+.2f Hz/s against the true %+.1f Hz/s; lock again %s ms "
              "after the return" % (tag, back - gone, len(weak), len(coast), open_lock, acc_hz_s, broken, code_moved, bent,
                                    trace[back]["freq_err"], ramp_hz, run["ramp"], run["lock_ms"]))
        if broken or code_moved or bent:
            fail("%s: a loop moved where the state table holds it (%d state, %d code, %d carrier)"
                 % (tag, broken, code_moved, bent))
        if pulled:
            fail("%s: pull-in started at dump %d after the gap" % (tag, pulled[0]))
    print("largest acc movement over a gap %.2f Hz/s, all of it from 20 ms noise blocks taken in lock mode "
          "before the lock metric fell below half the threshold" % worst_acc)


# Reset loop configuration of each band, as the loop specification's table gives it
SPEC_RESET = {
    0: dict(pll_k1=3612, pll_k2=9725, fll_k1=1312, fll_en=1, dll_k1=66, alpha_log2=5, lock_thresh=32768),
    1: dict(pll_k1=722, pll_k2=1945, fll_k1=262, fll_en=1, dll_k1=13, alpha_log2=5, lock_thresh=32768),
}


RESET_RMS_CHIPS = 0.05


def check_reset_gains(scn, fail):
    for band, want in SPEC_RESET.items():
        got = scn["reset"][str(band)]
        wrong = {k: (got.get(k), v) for k, v in want.items() if got.get(k) != v}
        print("%s reset configuration in the register package: %s" % ("L5" if band else "L1", got))
        if wrong:
            fail("%s reset configuration differs from the specification (package, specification): %s"
                 % ("L5" if band else "L1", wrong))
    # Tracking here is lock in time, no slip, the code held and the frequency found; the lock flag's
    # hold is the pull-in tests' target and is only reported
    pullin_summary(scn, fail, lambda run: 0, lambda run: "run %d (%s channel %d, %+.1f Hz off)" % (
        run["index"], "L5" if run["band"] else "L1", run["ch"], run["offset"]), need_hold=False)
    locks = run_locks(scn)
    for band in (0, 1):
        runs = [r for r in scn["runs"] if r["band"] == band]
        errs = np.array([t["code_err"] for r in runs for t in r["trace"] if r["lock_ms"] is not None
                         and t["n"] >= r["lock_ms"]])
        rms = float(np.sqrt(np.mean(errs ** 2))) if len(errs) else float("inf")
        held = sum(1 for r in runs if lock_figures(r, locks[r["index"]], 0)[1])
        print("%s with its reset loop configuration: %d runs, lock after %s ms, lock flag held for %d ms in %d, "
              "RMS code error from the first lock %.4f chip (limit %.2f)"
              % ("L5" if band else "L1", len(runs), [r["lock_ms"] for r in runs], scn["hold_ms"], held, rms,
                 RESET_RMS_CHIPS))
        if rms > RESET_RMS_CHIPS:
            fail("%s: RMS code error %.4f chip" % ("L5" if band else "L1", rms))


def check_halfslip(scn, fail):
    stats = records("Q")
    if scn["slipped_at"] is None or len(stats) != 2:
        fail("halfslip: no slip injected (no bit sync) or %d status reads" % len(stats))
        return
    before, after = stats[0][4], stats[1][4]
    print("half-cycle slip at dump %d in mid-bit: slip count %d before, %d after (model %d, %d), bit sync %d" % (
        scn["slipped_at"], before, after, scn["before"]["slips"], scn["after"]["slips"], stats[1][1]))
    if before != 0 or after != 1:
        fail("halfslip: slip count %d before and %d after, expected 0 and 1" % (before, after))


def check_sidelobe(scn, fail):
    stats = records("Q")[-len(scn["offsets"]):]
    for off, q in zip(scn["offsets"], stats):
        want = 1 if abs(off) >= 0.5 else 0
        print("replica %+.2f chip off the peak: locked %d, sidelobe flag %d (expected %d)" % (off, q[0], q[2], want))
        if q[0] != 1 or q[2] != want:
            fail("sidelobe: %+.2f chip, locked %d, flag %d" % (off, q[0], q[2]))


SEED_TOL_CHIPS = 0.02
L5_CHIPS = 10230


def check_seed_l5(scn, fail):
    starts = records("P")
    if len(starts) != len(scn["seeds"]):
        fail("seed_l5: %d starts for %d seeds" % (len(starts), len(scn["seeds"])))
        return
    k_rate = scn["k_rate"] / 2 ** 32
    epoch = scn["last_sc"] / 10 - scn["last_frac"] / scn["k_rate"]
    for seed, p in zip(scn["seeds"], starts):
        job, ch, gen, carr, code, phase, frac, start_sc, refused = p
        if refused:
            fail("seed_l5: seed with bias %d refused" % seed["req"]["bias"])
            continue
        # L5 chips run ten times as fast as L1 chips, and bias is the L5 phase at the L1 epoch
        truth = lm.s32(seed["req"]["bias"]) / 2 ** 16 + 10 * (start_sc / 10 - epoch) * k_rate
        err = (frac / 2 ** 32 - truth + L5_CHIPS / 2) % L5_CHIPS - L5_CHIPS / 2
        print("seed bias %.4f L5 chips, %d SC after the last dump: start %d SC ahead, code %.5f chip, "
              "truth %.5f, error %+.5f L5 chip" % (lm.s32(seed["req"]["bias"]) / 2 ** 16, seed["sc"] - scn["last_sc"],
                                                   start_sc - seed["sc"], frac / 2 ** 32, truth % L5_CHIPS, err))
        if abs(err) > SEED_TOL_CHIPS:
            fail("seed_l5: start %.4f L5 chip off the true phase" % err)


def check_l5_nh(scn, fail):
    stats = records("Q")
    for res, q in zip(scn["results"], stats[-len(scn["results"]):]):
        locked, bsync, cn0 = q[0], q[1], q[3] / 256
        edge = (-1 - res["offset"]) % 20
        print("L5 channel %d, NH offset %d: locked %d, bit sync %d, C/N0 %.2f dB-Hz (signal %.1f), model edge %d "
              "(true %d)" % (res["ch"], res["offset"], locked, bsync, cn0, res["cn0"], res["sync"] & 31, edge))
        if locked != 1 or bsync != 1 or abs(cn0 - res["cn0"]) > 1.0:
            fail("l5_nh: channel %d locked %d bit sync %d C/N0 %.2f" % (res["ch"], locked, bsync, cn0))


def check_bitsync(scn, fail):
    stats = records("Q")[-len(scn["edges"]):]
    for edge, sync, q in zip(scn["edges"], scn["sync"], stats):
        print("data edge on bin %2d: bit sync %d, model edge %d" % (edge, q[1], sync & 31))
        if q[1] != 1 or (sync & 31) != edge:
            fail("bit sync with the edge on bin %d: bit sync %d, model edge %d" % (edge, q[1], sync & 31))


def main():
    scn = json.load(open("scenario.json"))
    errors = []
    fn = globals().get("check_" + scn["scenario"])
    if fn is None:
        print("no floating-point check for %s" % scn["scenario"])
        return 1
    fn(scn, errors.append)
    for e in errors:
        print("FAIL: " + e)
    return 1 if errors else 0


if __name__ == "__main__":
    sys.exit(main())
