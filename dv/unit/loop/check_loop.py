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
    programmed = scn["cfg"]["dll_k1"] * 64 * FS_L1 / 2 ** 32 / 4 * scn.get("disc_scale", 1.0)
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
    for ch, gen, ms, locked, cn0 in (rec[:5] for rec in records("K")):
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
    for ch, gen, carr, code in (rec[:4] for rec in records("U")):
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
        # L5 chips run ten times as fast as L1 chips, and bias is the L5 phase at the L1 epoch. The channel
        # starts on the first L5 pair at or after start_sc.
        if start_sc % 4:
            fail("seed_l5: start SC %d is not on an L5 pair" % start_sc)
        pair_sc = -(-start_sc // 4) * 4
        truth = lm.s32(seed["req"]["bias"]) / 2 ** 16 + 10 * (pair_sc / 10 - epoch) * k_rate
        err = (frac / 2 ** 32 - truth + L5_CHIPS / 2) % L5_CHIPS - L5_CHIPS / 2
        print("seed bias %.4f L5 chips, %d SC after the last dump: start %d SC ahead, code %.5f chip, "
              "truth %.5f, error %+.5f L5 chip" % (lm.s32(seed["req"]["bias"]) / 2 ** 16, seed["sc"] - scn["last_sc"],
                                                   start_sc - seed["sc"], frac / 2 ** 32, truth % L5_CHIPS, err))
        if abs(err) > SEED_TOL_CHIPS:
            fail("seed_l5: start %.4f L5 chip off the true phase" % err)


F_L5 = 1176.45e6
FS_L5 = 20.46e6
L5_PAIR_SC = 4


def check_seed_split(scn, fail):
    """Each start against the signal at the pair on which gnl_trk starts the channel, the first pair at or
    after start_sc, in double precision from the stimulus."""
    starts = records("P")
    if len(starts) != len(scn["seeds"]):
        fail("seed_split: %d starts for %d seeds" % (len(starts), len(scn["seeds"])))
        return
    chip_rate = scn["chip_rate"]
    carr_f = scn["doppler"] * 115 / 154 / FS_L5 * 2 ** 32
    worst = {0: 0.0, 2: 0.0}
    for seed, p in zip(scn["seeds"], starts):
        job, ch, gen, carr, code, phase, frac, start_sc, refused = p
        bias = lm.s32(seed["req"]["bias"]) / 2 ** 16
        dump_phase = seed["dump_sc"] % 4
        tag = "seed after the dump at SC %d (%d mod 4), bias %.4f L5 chips, %d SC later" % (
            seed["dump_sc"], dump_phase, bias, seed["sc"] - seed["dump_sc"])
        if refused:
            fail("%s: refused" % tag)
            continue
        if start_sc % L5_PAIR_SC:
            fail("%s: start SC %d is not on an L5 pair" % (tag, start_sc))
        lead = start_sc - seed["sc"]
        if not (2 * MS_SC <= lead <= 5 * MS_SC):
            fail("%s: start %d SC ahead, wanted 2 to 5 ms" % (tag, lead))
        if abs(signed(carr) - carr_f) > 1.0:
            fail("%s: carrier rate %d, float %.2f" % (tag, signed(carr), carr_f))

        # The carrier phase counts from zero at the L5 pair boundary at or before the dump
        samples = (start_sc - (seed["dump_sc"] - dump_phase)) // 2
        carr_err = (phase - carr_f * samples + 2 ** 31) % 2 ** 32 - 2 ** 31
        if abs(carr_err) > samples + 1:
            fail("%s: carrier phase %d, float %.0f over %d L5 samples" % (tag, phase, carr_f * samples % 2 ** 32,
                                                                         samples))
        code_f = 2 ** 31 * (1 + scn["doppler"] * 115 / 154 / F_L5)
        if abs(code - code_f) > 2.0:
            fail("%s: code rate %d, float %.2f" % (tag, code, code_f))

        # The L5 code runs ten chips to an L1 chip and stands at bias at the L1 epoch
        pair_sc = -(-start_sc // L5_PAIR_SC) * L5_PAIR_SC
        truth = bias + 10 * (pair_sc / 10 - seed["epoch"]) * chip_rate
        chip = math.floor(truth % L5_CHIPS)
        err = (frac / 2 ** 32 - truth + L5_CHIPS / 2) % L5_CHIPS - L5_CHIPS / 2
        worst[dump_phase] = max(worst[dump_phase], abs(err))
        print("%s: start SC %d (%d mod 4), code %.5f chip, signal at chip %d + %.5f there, error %+.5f L5 chip"
              % (tag, start_sc, start_sc % 4, frac / 2 ** 32, chip, truth % 1, err))
        if abs(err) > SEED_TOL_CHIPS:
            fail("%s: the channel starts %+.4f L5 chip off the signal" % (tag, err))
    for dump_phase in (0, 2):
        seen = sum(1 for s in scn["seeds"] if s["dump_sc"] % 4 == dump_phase)
        print("%d seeds from dumps at SC %d mod 4, largest start error %.5f L5 chip (limit %.2f)"
              % (seen, dump_phase, worst[dump_phase], SEED_TOL_CHIPS))
        if seen < scn["per_phase"]:
            fail("seed_split: %d seeds from dumps at SC %d mod 4, wanted %d" % (seen, dump_phase, scn["per_phase"]))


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


# Galileo E1
E1_TAPS = [0.75, 0.5, 26 / 256, 0.0, -26 / 256, -0.5, -0.75]
E1_SYNC_DUMPS = 144
E1_CN0_TOL = 1.0
E1_CN0_BLOCKS = 10
E1_MAIN_PEAK = 0.05
E1_STAT = dict(jumps=-5, jump_dir=-4, bump=-3, sec_known=-2, sec_chip=-1)


def e1_loss_db(sig):
    """Correlation loss of the E1 prompt against the signal's C/N0, from the test signal's own shape."""
    import gen_loop
    shape = gen_loop.e1_shape("e1b" if sig == lm.SIG_E1B else "e1c")
    replica = gen_loop.e1_shape("boc")
    return 10 * math.log10(float(shape(0.0)) ** 2 / float(replica(0.0)))


def e1_field(q, name):
    return q[E1_STAT[name]]


def updates_of(ch, gen):
    return [rec for rec in records("U") if rec[0] == ch and rec[1] == gen]


def dumps_with_updates(run, gen):
    """Log entries of the run's dumps of generation gen that produced an update, in order."""
    return [e for e in run["log"] if e["gen"] == gen and e["upd"] is not None]


def check_sec_run(run, sec_len, fail, tag, need_sync=True, timed=True):
    """Every update that carries sec_known has the true offset, and on a clean start the first one comes within
    the sync time of the first full dump of its generation."""
    first_sync = {}
    for gen in sorted({e["gen"] for e in run["log"]}):
        got = updates_of(run["ch"], gen)
        dumps = dumps_with_updates(run, gen)
        if len(got) != len(dumps):
            fail("%s: %d updates of generation %d for %d dumps" % (tag, len(got), gen, len(dumps)))
            continue
        known = [(e, u) for e, u in zip(dumps, got) if u[6]]
        wrong = [(e["n"], u[7]) for e, u in known if u[7] != run["sec_phase"]]
        if wrong:
            fail("%s: secondary offset %d at dump %d, true %d" % (tag, wrong[0][1], wrong[0][0], run["sec_phase"]))
        if sec_len < 2 and known:
            fail("%s: secondary phase known with a length of %d" % (tag, sec_len))
        if known:
            first_sync[gen] = known[0][0]["n"] - dumps[0]["n"]
            gaps = [e["n"] for (e, u), (e2, u2) in zip(known, known[1:]) if e2["n"] != e["n"] + 1]
            if gaps:
                fail("%s: sec_known dropped after dump %d" % (tag, gaps[0]))
        elif need_sync and sec_len >= 2:
            fail("%s: generation %d never found the secondary phase in %d dumps" % (tag, gen, len(dumps)))
    for gen, delay in first_sync.items():
        print("%s, generation %d: secondary offset %d found %d dumps after the first full dump" % (
            tag, gen, run["sec_phase"], delay))
        if timed and need_sync and delay > E1_SYNC_DUMPS:
            fail("%s: secondary sync after %d dumps, the specification's clean-signal figure is %d"
                 % (tag, delay, E1_SYNC_DUMPS))
    return first_sync


def mean_cn0(ch, gen, blocks=E1_CN0_BLOCKS):
    """Mean C/N0 in dB-Hz over the correlation records of the last blocks of a channel's generation."""
    recs = [rec[4] / 256 for rec in records("K") if rec[0] == ch and rec[1] == gen]
    return float(np.mean(recs[-20 * blocks:]))


def check_e1_status(q, run, sec_len, fail, tag):
    """Lock, symbol timing and the secondary chip of the last dump from a status read after the run, and C/N0
    from the correlation records of its last blocks."""
    last = run["log"][-1]
    cn0 = mean_cn0(run["ch"], last["gen"])
    want = run["cn0"] + e1_loss_db(run["sig"])
    print("%s: locked %d, bit sync %d, C/N0 %.2f dB-Hz over the last blocks (prompt %.2f), sec_known %d, "
          "sec_chip %d, jumps %d, bump %d"
          % (tag, q[0], q[1], cn0, want, e1_field(q, "sec_known"), e1_field(q, "sec_chip"), e1_field(q, "jumps"),
             e1_field(q, "bump")))
    if q[0] != 1 or q[1] != 1:
        fail("%s: locked %d, bit sync %d" % (tag, q[0], q[1]))
    if abs(cn0 - want) > E1_CN0_TOL:
        fail("%s: C/N0 %.2f dB-Hz against %.2f" % (tag, cn0, want))
    if run["sig"] == lm.SIG_E1C and sec_len >= 2:
        chip = (run["sec_phase"] + last["n"] // 4) % sec_len
        if e1_field(q, "sec_known") != 1 or e1_field(q, "sec_chip") != chip:
            fail("%s: sec_known %d sec_chip %d, true chip %d" % (tag, e1_field(q, "sec_known"),
                                                                 e1_field(q, "sec_chip"), chip))
    elif e1_field(q, "sec_known") or e1_field(q, "sec_chip"):
        fail("%s: secondary fields %d %d without a secondary code" % (tag, e1_field(q, "sec_known"),
                                                                     e1_field(q, "sec_chip")))


def moves_of(ch, gen=None, base=None):
    """Dumps of a channel that reported a move, as (ms, direction)."""
    return [(rec[2], rec[8]) for rec in records("K") if rec[0] == ch and rec[7] and (gen is None or rec[1] == gen)
            and (base is None or rec[2] // 10000 == base)]


def check_e1_track(scn, fail):
    stats = records("Q")
    runs = {r["ch"]: r for r in scn["runs"]}
    by_ch = {q_ch: q for q_ch, q in zip(range(len(stats)), stats)}
    if len(stats) < 4:
        fail("e1_track: %d status reads" % len(stats))
        return
    if stats[0][0] != 1:
        fail("C/A channel 0 not locked at the end")
    for setup in scn["setups"]:
        run = runs[setup["ch"]]
        tag = "%s channel %d" % ("E1-B" if run["sig"] == lm.SIG_E1B else "E1-C", run["ch"])
        check_e1_status(by_ch[run["ch"]], run, scn["sec_len"], fail, tag)
        if run["sig"] == lm.SIG_E1C:
            check_sec_run(run, scn["sec_len"], fail, tag, timed=run["clean"])
        moves = moves_of(run["ch"])
        side = abs(setup["start_err"]) > 0.25
        want_dir = lm.JUMP_EARLY if setup["start_err"] > 0 else lm.JUMP_LATE
        print("%s started %+.3f chip off: moves at %s, code error at the end %+.4f chip" % (
            tag, setup["start_err"], moves, run["log"][-1]["err"]))
        if side:
            q = by_ch[run["ch"]]
            if len(moves) != 1 or moves[0][1] != want_dir or e1_field(q, "jumps") != 1 or \
                    e1_field(q, "jump_dir") != want_dir:
                fail("%s: moves %s, status jumps %d dir %d, wanted one towards %d" % (
                    tag, moves, e1_field(q, "jumps"), e1_field(q, "jump_dir"), want_dir))
        elif moves:
            fail("%s: moved on the main peak %s" % (tag, moves))
        if abs(run["log"][-1]["err"]) > E1_MAIN_PEAK:
            fail("%s: code error %.4f chip at the end" % (tag, run["log"][-1]["err"]))
    for ch, q in by_ch.items():
        if ch not in runs and any(q[-5:]):
            fail("channel %d: E1 status fields %s on a C/A or L5 channel" % (ch, q[-5:]))


def check_keep(scn, fail):
    """Each keep reinit leaves the status as it was, the old generation's dumps after it still update the loop,
    and the new generation's updates follow. A full reinit beside a keep ends in the keep's generation, and a
    keep replaced by a full reinit leaves the old dumps stale."""
    stats = records("Q")
    updates = records("U")
    pairs = sum(1 for m in scn["marks"] if m["kind"] == "cfg")
    if len(stats) != 2 * pairs + 4 - (scn["l5"] is None):
        fail("keep: %d status reads" % len(stats))
        return
    for k, mark in enumerate(m for m in scn["marks"] if m["kind"] == "cfg"):
        before, after = stats[2 * k], stats[2 * k + 1]
        tag = "channel %d keep %d to %d" % (mark["ch"], mark["old"], mark["gen"])
        if before != after:
            fail("%s: status changed from %s to %s" % (tag, before, after))
        if before[0] != 1 or before[1] != 1:
            fail("%s: channel not locked and in sync before the commit (%d, %d)" % (tag, before[0], before[1]))
        if mark["ch"] == 2 and (e1_field(before, "sec_known") != 1):
            fail("%s: E1-C secondary phase not known before the commit" % tag)
    for mark in scn["marks"]:
        ch, gen = mark["ch"], mark["gen"]
        own = [u for u in updates if u[0] == ch and u[1] == gen]
        print("channel %d %s to generation %d: %d updates in it" % (ch, mark["kind"], gen, len(own)))
        if len(own) < (1 if mark.get("passing") else 100):
            fail("channel %d: only %d updates of generation %d after the %s" % (ch, len(own), gen, mark["kind"]))
    runs = {r["ch"]: r for r in scn["runs"]}
    final = stats[2 * pairs:]
    if final[0][0] != 1:
        fail("C/A channel 0 not locked after its NCO commit")
    check_e1_status(final[2], runs[2], scn["sec_len"], fail, "E1-C channel 2")
    if final[1][0] != 1:
        fail("E1-B channel 1 not locked after its NCO commit")
    if scn["l5"] is not None and (final[3][0] != 1 or final[3][1] != 1):
        fail("L5 channel %d: locked %d, bit sync %d at the end" % (scn["l5"], final[3][0], final[3][1]))
    for mark in scn["marks"]:
        between = [u for u in updates if u[0] == mark["ch"] and u[1] == (mark["old"] + 1) % 16]
        if mark["kind"] == "full_then_keep" and len(between) != 1:
            fail("channel %d: %d updates from the full reinit's generation, wanted the one dump before the keep's"
                 % (mark["ch"], len(between)))
        if mark["kind"] == "keep_then_full" and between:
            fail("channel %d: %d updates of the keep's generation after a full reinit replaced it"
                 % (mark["ch"], len(between)))


def check_e1_mix(scn, fail):
    moves = sum(1 for rec in records("K") if rec[7])
    synced = {rec[0] for rec in records("U") if rec[6]}
    print("%d channels back to back: %d reported moves, %d E1-C channels with the secondary phase (model %d, %d)"
          % (scn["channels"], moves, len(synced), scn["moves"], scn["sec_synced"]))
    if moves == 0 or len(synced) < scn["third"] - 4:
        fail("the mix did not reach the E1 move and secondary sync paths")


def check_e1_sec(scn, fail):
    stats = records("Q")
    if len(stats) != 4 * len(scn["phases"]):
        fail("e1_sec: %d status reads" % len(stats))
        return
    for k, phase in enumerate(scn["phases"]):
        for i, run in enumerate(phase["runs"]):
            tag = "secondary length %d, channel %d at %.0f dB-Hz" % (phase["sec_len"], run["ch"], run["cn0"])
            first = check_sec_run(run, phase["sec_len"], fail, tag, timed=run["clean"])
            q = stats[4 * k + i]
            check_e1_status(q, run, phase["sec_len"], fail, tag)
            if phase["flipped"] is not None and i == 2 and first:
                delay = min(first.values())
                print("%s: one period turned over during the search, offset found %d dumps after the first full "
                      "dump" % (tag, delay))
                if delay <= E1_SYNC_DUMPS:
                    fail("%s: the turned-over period did not restart the search" % tag)
        if phase["sec_len"] >= 2 and len(phase["restarts"]) != 2:
            fail("secondary length %d: %d restarts" % (phase["sec_len"], len(phase["restarts"])))


def check_e1_symbols(scn, fail):
    stats = records("Q")
    quarters = sorted(r["restart_quarter"] for r in scn["runs"])
    if quarters != [0, 1, 2, 3]:
        fail("e1_symbols: first full dumps in quarters %s" % quarters)
    for run, q in zip(scn["runs"], stats[-len(scn["runs"]):]):
        tag = "E1-B channel %d, first full dump in quarter %d" % (run["ch"], run["restart_quarter"])
        check_e1_status(q, run, 0, fail, tag)


def check_e1_drop(scn, fail):
    """Against the signal's own timing: blocks end on the dumps at block position 19, which are quarter 3, and the
    offset is taken at the first block end after 32 code period ends were taken, and then kept."""
    stats = records("Q")
    if len(stats) != len(scn["runs"]):
        fail("e1_drop: %d status reads" % len(stats))
        return
    corr = records("K")
    for run, q in zip(scn["runs"], stats):
        e1c = run["sig"] == lm.SIG_E1C
        tag = "%s channel %d" % ("E1-C" if e1c else "E1-B", run["ch"])
        taken = [e for e in run["log"] if not e.get("dropped")]
        dropped = [e["n"] for e in run["log"] if e.get("dropped")]
        first, q1 = taken[1]["n"], taken[1]["quarter"]
        position = {e["n"]: (e["n"] - first + q1) % 20 for e in taken}
        ends = {e["n"] for e in taken if position[e["n"]] == 19}
        if any(e["quarter"] != 3 for e in taken if e["n"] in ends):
            fail("%s: the signal's block ends are not all in quarter 3" % tag)

        # Block ends seen as C/N0 steps in the correlation records
        cn0 = [(rec[2], rec[4]) for rec in corr if rec[0] == run["ch"]]
        if [n for n, _ in cn0] != [e["n"] for e in taken]:
            fail("%s: correlation records for other dumps than those taken" % tag)
            continue
        steps = [n for (n, v), (_, u) in zip(cn0[1:], cn0) if v != u]
        stray = [n for n in steps if n not in ends]
        print("%s: dumps %s dropped, %d block ends taken, C/N0 stepped at %d of them and at %d other dumps"
              % (tag, dropped, len(ends), len(steps) - len(stray), len(stray)))
        if stray:
            fail("%s: C/N0 stepped at dump %d, block position %d, quarter %d"
                 % (tag, stray[0], position[stray[0]], taken[[e["n"] for e in taken].index(stray[0])]["quarter"]))
        if len(steps) - len(stray) < 0.9 * len(ends):
            fail("%s: C/N0 stepped at only %d of %d block ends" % (tag, len(steps) - len(stray), len(ends)))

        # Secondary offset from the code period ends taken
        if e1c:
            periods, want = 0, None
            for e in taken[1:]:
                periods += e["quarter"] == 3
                if periods >= 32 and e["n"] in ends:
                    want = e["n"]
                    break
            got = updates_of(run["ch"], run["gen"])
            dumps = dumps_with_updates(run, run["gen"])
            if len(got) != len(dumps):
                fail("%s: %d updates for %d dumps" % (tag, len(got), len(dumps)))
                continue
            known = [(e["n"], u[7]) for e, u in zip(dumps, got) if u[6]]
            print("%s: secondary offset %s at dump %s, true offset %d expected at dump %s"
                  % (tag, known[0][1] if known else None, known[0][0] if known else None, run["sec_phase"], want))
            if not known or known[0][0] != want:
                fail("%s: secondary offset taken at dump %s, expected at dump %s"
                     % (tag, known[0][0] if known else None, want))
            elif any(o != run["sec_phase"] for _, o in known):
                fail("%s: secondary offset other than the true %d" % (tag, run["sec_phase"]))
            elif len(known) != sum(1 for e in dumps if e["n"] >= want):
                fail("%s: sec_known cleared after dump %d" % (tag, want))
            elif not any(n > want for n in dropped):
                fail("%s: no dump dropped after the secondary sync" % tag)
        check_e1_status(q, run, scn["sec_len"] if e1c else 0, fail, tag)


def no_dll_term(code, carr, start, tag, fail):
    cbase = lm.s48(start[1] - lm.mul(lm.s32(start[0]), lm.AID_L1, 37))
    want = lm.satu(lm.s48(lm.mul(lm.s32(carr), lm.AID_L1, 37) + cbase), 32)
    if code != want:
        fail("%s: code rate %d has a DLL term of %d" % (tag, code, code - want))


def check_e1_jump(scn, fail):
    stats = records("Q")
    starts = {int(k): v for k, v in scn["starts"].items()}
    if len(stats) != len(scn["reads"]):
        fail("e1_jump: %d status reads, %d expected" % (len(stats), len(scn["reads"])))
        return
    reads = list(zip(scn["reads"], stats))
    injected = scn["injected"]
    for run in scn["runs"]:
        ch = run["ch"]
        tag = "channel %d started %+.3f chip off" % (ch, run["log"][0]["err"])
        moves = [m for m in moves_of(ch, gen=1) if m[0] != scn["stale_n"]]
        requests = [e["n"] for e in run["log"] if e["upd"] and e["upd"][4] and e["gen"] == 1]
        reported = [m["n"] for m in injected if m["ch"] == ch]
        want = sorted([r + 2 for r in requests] + reported)
        print("%s: move requested by dumps %s, reported without a request at %s, moves in dumps %s, code error at "
              "the end %+.4f chip" % (tag, requests, reported, moves, run["log"][-1]["err"]))
        if [m for m, _ in moves] != want:
            fail("%s: moves in dumps %s, wanted %s" % (tag, [m for m, _ in moves], want))
        if ch < 2:
            want_dir = lm.JUMP_EARLY if run["log"][0]["err"] > 0 else lm.JUMP_LATE
            if len(requests) != 1 or dict(moves).get(requests[0] + 2) != want_dir:
                fail("%s: requests %s, moves %s, wanted one towards %d" % (tag, requests, moves, want_dir))
        if abs(run["log"][-1]["err"]) > E1_MAIN_PEAK:
            fail("%s: code error %.4f at the end" % (tag, run["log"][-1]["err"]))
        for e, u in zip(dumps_with_updates(run, 1), updates_of(ch, 1)):
            if e["jump"]:
                no_dll_term(u[3], u[2], starts[ch], "%s, moved dump %d" % (tag, e["n"]), fail)

    # Each unrequested move counted at once, and none of them in the block sums
    count = {}
    after = [(r, q) for r, q in reads if r["what"] == "after_move"]
    for m, (r, q) in zip(injected, after):
        count[m["ch"]] = count.get(m["ch"], 1 if m["ch"] < 2 else 0) + 1
        if e1_field(q, "jumps") != count[m["ch"]] or e1_field(q, "jump_dir") != m["dir"]:
            fail("channel %d: status after the move reported at dump %d %s" % (m["ch"], m["n"], q[-5:]))
        if m["ch"] != 2:
            continue
        blocks = [(r2["n"], q2) for r2, q2 in reads if r2["what"] == "block" and r2["ch"] == 2]
        k = next(i for i, (n, _) in enumerate(blocks) if n >= m["n"])
        around = [(n, q2[3] / 256, e1_field(q2, "bump")) for n, q2 in blocks[k - 2:k + 2]]
        print("channel 2: reported move at dump %d (quarter %d); block ends (dump, C/N0, counter) %s"
              % (m["n"], m["quarter"], ["%d %.2f %d" % a for a in around]))
        cn0 = [a[1] for a in around]
        if max(cn0) - min(cn0) > E1_CN0_TOL or any(a[2] for a in around):
            fail("channel 2: the reported move at dump %d reached the block sums %s" % (m["n"], around))
    for r, q in reads:
        if r["ch"] == 3 and any(q[-5:]):
            fail("C/A channel 3: E1 status fields %s" % q[-5:])

    stale = [q for r, q in reads if r["what"] == "after_stale"][0]
    held = [q for r, q in reads if r["what"] == "held"][0]
    cleared = [q for r, q in reads if r["what"] == "cleared"]
    held_upd = [u for u in updates_of(1, 5) if u[4]]
    print("after a stale dump reporting a move: jumps %d; side peak with the limit 0: %d move requests, counter %d, "
          "locked %d; after reinits (E1 fields, bit sync): %s" % (
              e1_field(stale, "jumps"), len(held_upd), e1_field(held, "bump"), held[0],
              [q[-5:] + [q[1]] for q in cleared]))
    if e1_field(stale, "jumps") != 0:
        fail("a stale dump's move was counted")
    if held_upd or e1_field(held, "bump") != 15 or held[0] != 1:
        fail("limit 0: %d move requests, counter %d, locked %d" % (len(held_upd), e1_field(held, "bump"), held[0]))
    for q in cleared:
        if any(q[-5:]) or q[1]:
            fail("reinit left E1 status %s, bit sync %d" % (q[-5:], q[1]))


def check_e1_escape(scn, fail):
    """The move request within the stated number of locked block ends from the first one, and the move two
    dumps after it."""
    flags = {}
    for rec in records("K"):
        flags.setdefault(rec[2] // 10000, []).append(rec)
    counts, delays = [], []
    for run in scn["runs"]:
        recs = flags.get(run["index"], [])
        tag = "run %d (%s, %s side peak)" % (run["index"], "E1-B" if run["sig"] == lm.SIG_E1B else "E1-C",
                                             "late" if run["side"] > 0 else "early")
        ends = [(r[2] % 10000, r[3]) for r in recs if r[2] % 10000 % scn["block_ms"] == scn["block_ms"] - 1]
        locked = [n for n, lk in ends if lk]
        moves = [(r[2] % 10000, r[8]) for r in recs if r[7]]
        requests = [e["n"] for e in run["log"] if e["upd"] and e["upd"][4]]
        if not locked or not moves or not requests:
            fail("%s: first locked block end %s, requests %s, moves %s" % (tag, locked[:1], requests, moves))
            continue
        want_dir = lm.JUMP_EARLY if run["side"] > 0 else lm.JUMP_LATE
        blocks = sum(1 for n in locked if n <= requests[0])
        counts.append(blocks)
        delays.append(moves[0][0] - locked[0])
        drops = sum(1 for (n, a), (m, b) in zip(ends, ends[1:]) if a and not b and n < requests[0])
        err = run["log"][-1]["err"]
        print("%s: first locked block end at dump %d, request at the %d. locked block end (dump %d), move at dump "
              "%d, %d lock losses before it, code error at the end %+.4f"
              % (tag, locked[0], blocks, requests[0], moves[0][0], drops, err))
        if blocks > scn["limit_blocks"] or moves != [(requests[0] + scn["latency"], want_dir)]:
            fail("%s: request at the %d. locked block end (limit %d), moves %s" % (tag, blocks, scn["limit_blocks"],
                                                                                   moves))
        if abs(err) > E1_MAIN_PEAK:
            fail("%s: code error %.4f chip at the end" % (tag, err))
    if len(counts) == len(scn["runs"]):
        print("%d runs at %.0f dB-Hz: request at the %.2f. locked block end on average, %d at most (limit %d); move "
              "%.1f dumps after the first locked block end on average, %d at most"
              % (len(counts), scn["cn0"], float(np.mean(counts)), max(counts), scn["limit_blocks"],
                 float(np.mean(delays)), max(delays)))
    if len(scn["runs"]) < 20 or {r["side"] for r in scn["runs"]} != {1, -1}:
        fail("e1_escape: %d runs" % len(scn["runs"]))


def check_e1_bump(scn, fail):
    from scipy.stats import binom
    stats = records("Q")
    chans = scn["channels"]
    prev = [0] * chans
    ups = blocks = 0
    for i, q in enumerate(stats):
        ch = i % chans
        bump = e1_field(q, "bump")
        if q[0]:
            blocks += 1
            if bump == min(prev[ch] + 1, 15):
                ups += 1
            elif bump != max(prev[ch] - 1, 0):
                fail("channel %d: counter went from %d to %d in one block" % (ch, prev[ch], bump))
        elif bump != prev[ch]:
            fail("channel %d: counter moved from %d to %d while unlocked" % (ch, prev[ch], bump))
        prev[ch] = bump
    if blocks == 0:
        fail("no locked block")
        return
    lo, hi = binom.interval(0.999, blocks, scn["want"])
    print("replicas %.3f chip off at %.0f dB-Hz: %d of %d locked blocks stepped up, %.4f; the specification's %.3f "
          "gives %d to %d (binomial, 99.9%%); side-peak lock point of the test signal %.4f chip"
          % (scn["tau"], scn["cn0"], ups, blocks, ups / blocks, scn["want"], lo, hi, scn["shape_lock"]))
    if not lo <= ups <= hi:
        fail("up-probability %.4f outside %.4f to %.4f" % (ups / blocks, lo / blocks, hi / blocks))


def check_e1_bandwidth(scn, fail):
    print("moves during the runs: %s" % [t["moves"] for t in scn["channels"]])
    check_bandwidth(scn, fail)


def check_e1_slip(scn, fail):
    from scipy.stats import binom
    runs = scn["played"] + scn["model"]
    slipped = [r for r in runs if r["slip"] >= 0]
    err = np.concatenate([r["err"] for r in runs])
    moves = sum(r["moves"] for r in runs)
    lo, hi = binom.interval(0.999, len(runs), scn["want"])
    print("E1 at %.0f dB-Hz, %g Hz/s, +-%d/256, loop %s: %d of %d runs of %d ms slip (%d played through the "
          "engine, %d on the model), %d of them unlocked after a lock and %d never locked; the specification's "
          "%.4f gives %d to %d (binomial, 99.9%%); RMS code error after %d ms %.4f chip; %d moves"
          % (scn["cn0"], scn["ramp"], scn["spacing"], scn["cfg"], len(slipped), len(runs), scn["ms"],
             sum(1 for r in scn["played"] if r["slip"] >= 0), sum(1 for r in scn["model"] if r["slip"] >= 0),
             sum(1 for r in slipped if not r["locked_at_slip"] and r["ever_locked"]),
             sum(1 for r in slipped if not r["ever_locked"]), scn["want"], lo, hi, scn["settle"],
             float(np.sqrt(np.mean(err ** 2))), moves))
    print("slips at dump %s" % sorted(r["slip"] for r in slipped))
    if not lo <= len(slipped) <= hi:
        fail("%d slips in %d runs is outside the interval of the stated rate %.4f" % (len(slipped), len(runs),
                                                                                     scn["want"]))
    if moves:
        fail("%d half-chip moves on the main peak" % moves)


def check_e1_falselock(scn, fail):
    """Lock reported on noise alone: the fraction of blocks in lock and the lock entries of the engine's runs and
    the model's, against the stated figures. The fraction's interval is the normal one widened by the stated
    variance factor, because a lock holds for several blocks, and the entries' is the Poisson one."""
    import gen_loop
    from scipy.stats import norm, poisson
    flags = {}
    for rec in records("K"):
        flags.setdefault(rec[0], []).append(rec[3])
    played = [flags.get(ch, []) for ch in range(scn["played"])]
    if any(len(run) != scn["ms"] for run in played):
        fail("expected %d correlation records per channel, got %s" % (scn["ms"], [len(run) for run in played]))
        return
    settle = scn["settle"]
    locked, entries = gen_loop.lock_counts(played, settle)
    dumps = len(played) * (scn["ms"] - settle)
    model_dumps = scn["model_runs"] * (scn["model_ms"] - settle)
    total_locked = locked + scn["model_locked"]
    total_entries = entries + scn["model_entries"]
    blocks = (dumps + model_dumps) / 20
    fraction = total_locked / (dumps + model_dumps)
    z = norm.ppf(0.9995)
    half = z * math.sqrt(scn["spread"] * scn["want"] * (1 - scn["want"]) / blocks)
    lo, hi = poisson.interval(0.999, scn["want_entry"] * blocks)
    print("noise alone at lock threshold %d: %.0f blocks after %d ms of each run, %d of %d channels through the "
          "engine; in lock %.5f (engine %d of %d dumps, model %d of %d), lock entries %d (engine %d), %.5f per "
          "block, mean lock %.2f blocks" % (
              scn["cfg"]["lock_thresh"], blocks, settle, len(played), len(played) + scn["model_runs"], fraction,
              locked, dumps, scn["model_locked"], model_dumps, total_entries, entries, total_entries / blocks,
              total_locked / 20 / max(total_entries, 1)))
    print("model: filtered metric above the threshold in %.5f of blocks, longest locks %s dumps, carrier offset "
          "and Doppler rate held at the end %s" % (
              scn["model_above"] / max(model_dumps, 1), scn["model_stretches"][:5],
              ["%+.1f Hz %+.2f Hz/s" % (e["carrier_hz"], e["rate_hz_s"]) for e in scn["model_ends"]]))
    cn0 = [rec[4] / 256 for rec in records("K") if rec[3]]
    if cn0:
        print("engine: C/N0 of the dumps in lock %.1f dB-Hz on average, %.1f at most; model runs (mean, max) %s" % (
            float(np.mean(cn0)), max(cn0), ["%.1f %.1f" % tuple(e["lock_cn0"]) for e in scn["model_ends"]
                                           if e["lock_cn0"]]))
    print("stated: in lock %.4f, %.4f to %.4f at 99.9%% (variance %.1f times the binomial); entries %.5f per block, "
          "%d to %d" % (scn["want"], scn["want"] - half, scn["want"] + half, scn["spread"], scn["want_entry"], lo, hi))
    if abs(fraction - scn["want"]) > half:
        fail("fraction in lock %.5f outside %.5f +- %.5f" % (fraction, scn["want"], half))
    if not lo <= total_entries <= hi:
        fail("%d lock entries outside %d to %d" % (total_entries, lo, hi))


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
