#!/usr/bin/env python3
"""Compare the gnl_trk testbench output with the model's expected results."""

import json
import math
import sys

import numpy as np

import trk_model as tm


def parse(path):
    dumps, meas, events = {}, [], {"DONE": [], "DONE_GEN": {}, "LATE": 0, "DROP": 0, "OVERRUN": 0,
                                   "MEASDONE": 0, "ABANDONED": []}
    with open(path) as f:
        for line in f:
            w = line.split()
            if not w:
                continue
            if w[0] == "DUMP":
                v = [int(x) for x in w[1:]]
                d = dict(ch=v[0], gen=v[1], band=v[2], partial=v[3], sc=v[4], ms_count=v[5],
                         carr_phase=v[6], code_frac=v[7], tap_i=v[8::2], tap_q=v[9::2])
                dumps.setdefault(d["ch"], []).append(d)
            elif w[0] == "MEAS":
                v = [int(x) for x in w[1:]]
                keys = ["ch", "gen", "band", "code_chip", "code_frac", "carr_phase", "carr_cycles",
                        "carr_rate", "code_rate", "ms_count"]
                meas.append(dict(zip(keys, v)))
            elif w[0] == "DONE":
                events["DONE"].append(int(w[1]))
                events["DONE_GEN"].setdefault(int(w[1]), []).append(int(w[3]))
            elif w[0] in ("LATE", "DROP", "OVERRUN", "MEASDONE"):
                events[w[0]] += 1
                if w[0] == "MEASDONE":
                    events["ABANDONED"].append(int(w[2]))
    return dumps, meas, events


def main():
    exp = json.load(open("expected.json"))
    dumps, meas, events = parse("out.txt")
    errors = []
    total = 0
    skip = exp.get("skip_band")
    for ch, want in exp["dumps"].items():
        if skip is not None and want and want[0]["band"] == skip:
            continue
        got = dumps.get(int(ch), [])
        if len(got) != len(want):
            errors.append(f"ch {ch}: {len(got)} dumps, model has {len(want)}")
        for k, (g, w) in enumerate(zip(got, want)):
            if g != w:
                errors.append(f"ch {ch} dump {k}: got {g}, model {w}")
                break
        total += len(want)
    key = lambda m: (m["band"], m["ch"])
    if sorted(meas, key=key) != sorted(exp["meas"], key=key):
        errors.append(f"measurement records differ: got {meas}, model {exp['meas']}")
    e = exp["expect"]
    if events["LATE"] != e["late"]:
        errors.append(f"late updates {events['LATE']}, expected {e['late']}")
    if events["DROP"] != e["drop"]:
        errors.append(f"dump drops {events['DROP']}, expected {e['drop']}")
    if e.get("overrun_min"):
        if events["OVERRUN"] < e["overrun_min"]:
            errors.append(f"overruns {events['OVERRUN']}, expected at least {e['overrun_min']}")
    elif events["OVERRUN"] != e["overrun"]:
        errors.append(f"overruns {events['OVERRUN']}, expected {e['overrun']}")
    if events["MEASDONE"] != e["measdone"]:
        errors.append(f"measurement done pulses {events['MEASDONE']}, expected {e['measdone']}")
    elif events["ABANDONED"] != e["abandoned"]:
        errors.append(f"abandon flags of the epochs {events['ABANDONED']}, expected {e['abandoned']}")
    for ch, n in ([] if skip is not None else exp["done"].items()):
        got = events["DONE"].count(int(ch))
        if got != n:
            errors.append(f"ch {ch}: {got} commit completions, expected {n}")
        gens = events["DONE_GEN"].get(int(ch), [])
        if got == n and gens != exp["done_gen"][ch]:
            errors.append(f"ch {ch}: completions carry generations {gens}, expected {exp['done_gen'][ch]}")

    for chk in e["checks"]:
        errors += CHECKS[chk["kind"]](chk, exp, dumps, meas)

    scen = exp["args"]["scenario"]
    if scen in EXTRA:
        errors += EXTRA[scen](exp, dumps, meas)

    print(f"{total} dumps and {len(meas)} measurement records compared")
    for line in errors[:20]:
        print("MISMATCH", line)
    if errors:
        print("CHECK FAILED")
        return 1
    print("CHECK PASSED")
    return 0


def check_continuity(chk, exp, dumps, meas):
    """The measurement matches a plain sum of per-sample rates across the commit."""
    ch = chk["ch"]
    m = [x for x in meas if x["ch"] == ch]
    if not m:
        return [f"ch {ch}: no measurement record"]
    if not chk["switched"]:
        return [f"ch {ch}: the commit never reached an epoch before the measurement"]
    errs = []
    for key in ("code_chip", "code_frac", "ms_count", "carr_phase", "carr_cycles"):
        if m[0][key] != chk[key]:
            errs.append(f"ch {ch}: {key} {m[0][key]} after the commit, per-sample sum gives {chk[key]}")
    return errs


def check_rates_kept(chk, exp, dumps, meas):
    ch = chk["ch"]
    m = [x for x in meas if x["ch"] == ch]
    if not m:
        return [f"ch {ch}: no measurement record"]
    info = exp["channels"][str(ch)]
    want = int(round(info["rate"] * 2 ** 32)) & 0xFFFFFFFF
    if m[0]["code_rate"] != want:
        return [f"ch {ch}: configuration commit changed the code rate to {m[0]['code_rate']:#x}"]
    return []


CHECKS = {"continuity": check_continuity, "rates_kept": check_rates_kept}


def extra_split(exp, dumps, meas):
    errs = []
    for ch, ep in exp["epochs"].items():
        if ep["split"] == 0 or ep["boundary"] == 0:
            errs.append(f"ch {ch}: epochs {ep}, need both a split and a boundary epoch")
    return errs


def extra_el(exp, dumps, meas):
    """Early minus late against code phase error across a quarter-chip sample step."""
    errs = []
    el, ref = [], []
    for ch in range(16):
        ds = [d for d in dumps.get(ch, []) if not d["partial"]]
        if not ds or str(ch) not in exp["el_float"]:
            return [f"ch {ch}: no full dump"]
        d = ds[0]
        el.append((d["tap_i"][2] - d["tap_i"][4]) / d["tap_i"][3])
        ref.append(exp["el_float"][str(ch)])
    el, ref = np.array(el), np.array(ref)
    print("code phase error / chip:", " ".join(f"{(ch - 8) / 64:+.4f}" for ch in range(16)))
    print("early-minus-late / prompt:", " ".join(f"{v:+.4f}" for v in el))
    print("floating-point reference: ", " ".join(f"{v:+.4f}" for v in ref))
    steps = np.diff(el)
    if not np.all(steps > 0):
        errs.append("early-minus-late is not strictly increasing with code phase error")
    # a step of 1/64 chip must move the discriminator by at least a quarter of the mean step
    if steps.min() < 0.25 * steps.mean():
        errs.append(f"early-minus-late has a flat stretch, smallest step {steps.min():.4f}")
    worst = np.max(np.abs(el - ref))
    print(f"largest difference from the floating-point reference {worst:.4f}")
    if worst > 0.01:
        errs.append(f"early-minus-late differs from the floating-point reference by {worst:.4f}")
    return errs


def extra_stale(exp, dumps, meas):
    errs = []
    if exp["expect"]["late"] < 1:
        errs.append("the scenario produced no late update")
    gens = sorted({d["gen"] for d in dumps.get(0, [])})
    if gens != [1, 2, 3] and gens != [1, 2]:
        errs.append(f"dump generations {gens}")
    return errs


def extra_cancel(exp, dumps, meas):
    """Rules of the spec that hold whatever the model says."""
    errs = []
    if dumps.get(1):
        errs.append(f"ch 1: the cancelled start still ran, {len(dumps[1])} dumps")
    if exp["done_gen"].get("1") != [2]:
        errs.append(f"ch 1: the model expects completions {exp['done_gen'].get('1')}, the rule is one, gen 2")
    if exp["done_gen"].get("0") != [1, 3]:
        errs.append(f"ch 0: the model expects completions {exp['done_gen'].get('0')}, the rule is gens 1 and 3")
    if len(dumps.get(0, [])) != 1:
        errs.append(f"ch 0: {len(dumps.get(0, []))} dumps, the disable should stop it after one")
    return errs


def extra_meas_refused(exp, dumps, meas):
    """Rules of the spec that hold whatever the model says."""
    errs = []
    if exp["expect"]["abandoned"] != [1, 0]:
        errs.append(f"the model expects abandon flags {exp['expect']['abandoned']}, the rule is 1 then 0")
    for ch, want in exp["dumps"].items():
        band = want[0]["band"] if want else None
        count = sum(1 for m in exp["meas"] if m["ch"] == int(ch))
        # L1 writes at both epochs, L5 only at the second
        if count != (2 if band == 0 else 1):
            errs.append(f"ch {ch}: the model expects {count} measurement records")
    return errs


EXTRA = {"split": extra_split, "meas_refused": extra_meas_refused, "el_smooth": extra_el, "stale_upd": extra_stale, "cancel": extra_cancel}

if __name__ == "__main__":
    sys.exit(main())
