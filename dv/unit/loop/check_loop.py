#!/usr/bin/env python3
"""Checks the simulated results against floating-point expectations."""

import json
import math
import sys

F_L1 = 1575.42e6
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
