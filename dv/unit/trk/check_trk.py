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
                         carr_phase=v[6], code_frac=v[7], tap_i=v[8:22:2], tap_q=v[9:22:2])
                d.update(zip(("sig", "quarter", "jump", "jump_dir", "sec_count"), v[22:27]))
                dumps.setdefault(d["ch"], []).append(d)
            elif w[0] == "MEAS":
                v = [int(x) for x in w[1:]]
                keys = ["ch", "gen", "band", "code_chip", "code_frac", "carr_phase", "carr_cycles",
                        "carr_rate", "code_rate", "ms_count", "sig", "sec_known", "sec_chip"]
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


def first_dump(start_pair_sc, half, code_frac, code_rate, code_len):
    """SC and code fraction of the first sample after the first epoch, from a plain per-sample sum
    with the channel at chip 0 and code_frac on the sample at start_pair_sc."""
    phase, k = code_frac, 0
    while phase < code_len << 32:
        phase += code_rate
        k += 1
    return start_pair_sc + k * half, phase & 0xFFFFFFFF


def check_mid_pair(chk, exp, dumps, meas):
    """A start SC inside a pair starts the channel on the next pair, with the commit's phase unchanged."""
    ch, step = chk["ch"], chk["step"]
    got = dumps.get(ch, [])
    if not got:
        return [f"ch {ch}: no dump after the start at SC {chk['start_sc']}"]
    pair_sc = -(-chk["start_sc"] // step) * step
    want_sc, want_frac = first_dump(pair_sc, step // 2, chk["code_frac"], chk["code_rate"], chk["code_len"])
    early_sc, early_frac = first_dump(chk["start_sc"], step // 2, chk["code_frac"], chk["code_rate"],
                                      chk["code_len"])
    d = got[0]
    print(f"ch {ch}: start SC {chk['start_sc']}, first pair SC {pair_sc}; first dump at SC {d['sc']} with code "
          f"fraction {d['code_frac']:#010x}, the rule gives SC {want_sc} and {want_frac:#010x} (a start on the "
          f"sample at the start SC would give SC {early_sc} and {early_frac:#010x})")
    errs = []
    if chk["start_sc"] % step != step // 2:
        errs.append(f"ch {ch}: the start SC {chk['start_sc']} is not inside a pair")
    if not d["partial"] or d["ms_count"] != 0 or (d["sc"], d["code_frac"]) != (want_sc, want_frac):
        errs.append(f"ch {ch}: first dump partial {d['partial']} ms_count {d['ms_count']} at SC {d['sc']} with "
                    f"{d['code_frac']:#x}, the start rule gives SC {want_sc} with {want_frac:#x}")
    return errs


def check_e1_phase(chk, exp, dumps, meas):
    """The measured E1 phase equals a plain per-sample sum over 1,023-chip intervals, each move adding
    N x JUMP_RATE over exactly one interval, and the dumps report the moved intervals."""
    ch = chk["ch"]
    name = f"ch {ch} ({chk['name']})"
    m = [x for x in meas if x["ch"] == ch and x["sig"] != 0][chk["epoch"]:chk["epoch"] + 1]
    if len(m) != 1:
        return [f"{name}: no E1 measurement record at epoch {chk['epoch']}"]
    errs = []
    if chk["pending"]:
        errs.append(f"{name}: {chk['pending']} changes never reached a boundary before the measurement")
    for key in ("code_chip", "code_frac", "ms_count", "code_rate", "carr_phase", "carr_cycles"):
        if m[0][key] != chk[key]:
            errs.append(f"{name}: measured {key} {m[0][key]}, the per-sample sum gives {chk[key]}")
    for interval, samples in chk["samples"].items():
        if int(interval) >= chk["ms_count"]:
            continue
        distance = samples * tm.JUMP_RATE / 2 ** 32
        print(f"{name}: interval {interval} moved over {samples} samples, {distance:.7f} chip")
        if abs(distance - 0.5) > 0.0004:
            errs.append(f"{name}: the move of interval {interval} is {distance:.7f} chip")
    if str(chk["ms_count"]) in chk["moved"]:
        print(f"{name}: measured inside the moved interval {chk['ms_count']}, code rate {m[0]['code_rate']:#x}")
    got = {d["ms_count"]: (d["jump"], d["jump_dir"]) for d in dumps.get(ch, [])}
    kept = {d["ms_count"] for d in exp["dumps"][str(ch)]}
    for interval in range(chk["ms_count"]):
        if interval not in kept:
            continue
        want = (1, chk["moved"][str(interval)]) if str(interval) in chk["moved"] else (0, 0)
        if got.get(interval) != want:
            errs.append(f"{name}: dump {interval} reports move {got.get(interval)}, expected {want}")
    for interval in chk["need_split"]:
        if not chk["splits"].get(str(interval)):
            errs.append(f"{name}: boundary {interval} does not split a pair, the scenario misses its case")
    return errs


def check_start_phase(chk, exp, dumps, meas):
    """The first dump after a start lies where a plain per-sample sum from the first pair at or after
    the start SC reaches the channel's first dump boundary."""
    ch, step = chk["ch"], chk["step"]
    got = dumps.get(ch, [])
    if not got:
        return [f"ch {ch}: no dump after the start at SC {chk['start_sc']}"]
    pair_sc = -(-chk["start_sc"] // step) * step
    want_sc, want_frac = first_dump(pair_sc, step // 2, chk["code_frac"], chk["code_rate"], chk["bound"])
    d = got[0]
    if (d["partial"], d["ms_count"], d["quarter"], d["sc"], d["code_frac"]) != (1, 0, 0, want_sc, want_frac):
        return [f"ch {ch}: first dump partial {d['partial']} ms_count {d['ms_count']} quarter {d['quarter']} at SC "
                f"{d['sc']} with {d['code_frac']:#x}, a start on the pair at SC {pair_sc} gives SC {want_sc} with "
                f"{want_frac:#x}"]
    return []


CHECKS = {"continuity": check_continuity, "rates_kept": check_rates_kept, "mid_pair": check_mid_pair,
          "e1_phase": check_e1_phase, "start_phase": check_start_phase}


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


def extra_e1_mix(exp, dumps, meas):
    """Dump and record fields that follow from the specification whatever the model says, and the
    BOC(1,1) shape on the E1 taps."""
    errs = []
    sec_len = exp["args"]["sec_len"]
    for ch, info in exp["channels"].items():
        kind = info["sig"]
        got = dumps.get(int(ch), [])
        if len(got) < 12:
            errs.append(f"ch {ch}: only {len(got)} dumps")
        for d in got:
            quarter = d["ms_count"] % 4 if kind else 0
            sec = (d["ms_count"] // 4) % sec_len if kind == 2 else 0
            if (d["sig"], d["quarter"], d["sec_count"], d["jump"]) != (kind, quarter, sec, 0):
                errs.append(f"ch {ch} dump {d['ms_count']}: sig {d['sig']} quarter {d['quarter']} sec_count "
                            f"{d['sec_count']} jump {d['jump']}, expected {kind} {quarter} {sec} 0")
                break
        if kind:
            full = [d for d in got if not d["partial"]]
            late = np.array([d["tap_i"][5] / d["tap_i"][3] for d in full])
            early = np.array([d["tap_i"][1] / d["tap_i"][3] for d in full])
            side = np.array([max(abs(d["tap_i"][2]), abs(d["tap_i"][4])) / abs(d["tap_i"][3]) for d in full])
            print(f"ch {ch}: very early / prompt {early.mean():+.3f}, very late / prompt {late.mean():+.3f}, "
                  f"largest of early and late / prompt {side.max():.3f}")
            if early.max() > -0.2 or late.max() > -0.2 or side.max() >= 1:
                errs.append(f"ch {ch}: the taps do not show the BOC(1,1) peak and its side peaks")
    for m in meas:
        kind = exp["channels"][str(m["ch"])]["sig"]
        if m["sig"] != kind or (m["sec_known"] and kind != 2):
            errs.append(f"ch {m['ch']}: measurement sig {m['sig']} sec_known {m['sec_known']}")
    return errs


def extra_e1_split(exp, dumps, meas):
    errs = []
    for ch, kinds in exp["quarters"].items():
        inner = {k: n for k, n in kinds.items() if k.split()[0] != "3"}
        print(f"ch {ch}: boundaries by closed quarter and case {kinds}")
        if not any(k.endswith("split") for k in inner) or not any(k.endswith("boundary") for k in inner):
            errs.append(f"ch {ch}: need both a split and a boundary case at chips 1,023, 2,046 or 3,069")
    return errs


def extra_e1_nompmon(exp, dumps, meas):
    """Rules of the specification that hold whatever the model says."""
    errs = []
    got = dumps.get(0, [])
    if len(got) < 2:
        errs.append(f"ch 0: {len(got)} dumps, a 4,092-chip code period must end within the run")
    for d in got:
        if (d["sig"], d["quarter"], d["sec_count"]) != (0, 0, 0) or any(d["tap_i"][t] for t in (0, 1, 5, 6)):
            errs.append(f"ch 0 dump {d['ms_count']}: an E1 start without the monitor taps gave {d}")
            break
    if [m["sig"] for m in meas] != [0]:
        errs.append(f"measurement signal types {[m['sig'] for m in meas]}, expected one SIG_CA record")
    return errs


def extra_e1_late_move(exp, dumps, meas):
    errs = []
    if exp["expect"]["late"] != 4:
        errs.append(f"the model counts {exp['expect']['late']} late updates, the scenario makes 4")
    return errs


def extra_e1_disable_move(exp, dumps, meas):
    """After the restart every dump has gen 3 and no move, and no record shows a secondary phase."""
    errs = []
    for ch, at in exp["expect"]["restarts"].items():
        after = [d for d in dumps.get(int(ch), []) if d["sc"] > at]
        if len(after) < 2 or not after[0]["partial"]:
            errs.append(f"ch {ch}: {len(after)} dumps after the restart at SC {at}, the first partial "
                        f"{after[0]['partial'] if after else None}")
        for d in after:
            if (d["gen"], d["jump"], d["ms_count"] % 4) != (3, 0, d["quarter"]):
                errs.append(f"ch {ch}: dump after the restart {d}")
                break
    for m in meas:
        if m["gen"] == 3 and m["sec_known"]:
            errs.append(f"ch {m['ch']}: record after the restart shows a secondary phase")
    return errs


def extra_e1_sec(exp, dumps, meas):
    """sec_count of every dump and the secondary chip of every record follow from the length alone."""
    errs = []
    length = exp["args"]["sec_len"]
    for d in dumps.get(0, []):
        want = (d["ms_count"] // 4) % length if length > 1 else 0
        if d["sec_count"] != want:
            errs.append(f"ch 0 dump {d['ms_count']} (gen {d['gen']}): sec_count {d['sec_count']}, expected {want}")
            break
    if any(d["sec_count"] for d in dumps.get(1, [])):
        errs.append("ch 1 (E1-B) reports a secondary count")
    got = [m["sec_chip"] for m in meas if m["ch"] == 0]
    known = [m["sec_known"] for m in meas if m["ch"] == 0]
    if got != exp["expect"]["sec_chips"] or not all(known):
        errs.append(f"ch 0 secondary chips {got} known {known}, expected {exp['expect']['sec_chips']}")
    if any(m["sec_known"] or m["sec_chip"] for m in meas if m["ch"] == 1):
        errs.append("ch 1 (E1-B) records a secondary phase")
    top = max((d["sec_count"] for d in dumps.get(0, [])), default=0)
    print(f"secondary length {length}: highest sec_count {top}, secondary chips {got}")
    if length == 25 and top != 24:
        errs.append(f"sec_count reached {top}, the run must pass 24 and wrap")
    return errs


def extra_e1_dump_drop(exp, dumps, meas):
    errs = []
    e = exp["expect"]
    if e["drop"] != 2 or e["late"] != 0:
        errs.append(f"the model expects {e['drop']} drops and {e['late']} late updates, the scenario makes 2 and 0")
    lost = sorted((ch, k) for ch, k in e["dropped"])
    if lost != [(0, 2), (1, 2)]:
        errs.append(f"the model drops dumps {lost}, the scenario drops dump 2 of both channels")
    for ch in (0, 1):
        counts = [d["ms_count"] for d in dumps.get(ch, [])]
        if 2 in counts:
            errs.append(f"ch {ch}: the dump of interval 2 came through")
    return errs


def extra_e1_start_phases(exp, dumps, meas):
    errs = []
    first = sorted(m["ch"] for m in meas if m["ms_count"] == 0 and m["code_chip"] == 0)
    if first != exp["expect"]["first_epoch"]:
        errs.append(f"the epoch at the first start pair has records from {first}, expected "
                    f"{exp['expect']['first_epoch']}")
    if len(meas) != len(first) + len(exp["dumps"]):
        errs.append(f"{len(meas)} records, expected {len(first)} and then one per channel")
    return errs


def extra_e1_move_repeat(exp, dumps, meas):
    """The records on the pairs that open and close channel 0's moves show the rate of the sample before
    the boundary, unmoved and then moved."""
    errs = []
    rates = [m["code_rate"] for m in meas if m["ch"] == 0]
    base = int(round(exp["channels"]["0"]["rate"] * 2 ** 32))
    want = [base, base + 300 + tm.JUMP_RATE, base + 100]
    if rates != want:
        errs.append(f"ch 0: record code rates {rates}, expected {want}")
    chips = [(m["sec_known"], m["sec_chip"]) for m in meas if m["ch"] == 0]
    if chips != [(0, 0), (1, 7), (1, 8)]:
        errs.append(f"ch 0: records give secondary phases {chips}, expected (0, 0), (1, 7) and (1, 8)")
    return errs


def extra_e1_tap_edges(exp, dumps, meas):
    """On channel 0 the BOC(1,1) correlation is near zero at a third of a chip and at a full chip, and
    near -0.5 at half a chip."""
    errs = []
    full = [d for d in dumps.get(0, []) if not d["partial"]]
    if not full:
        return ["ch 0: no full dump"]
    for d in full:
        ratio = [tap / d["tap_i"][3] for tap in d["tap_i"]]
        print("ch 0 taps / prompt:", " ".join(f"{r:+.3f}" for r in ratio))
        if max(abs(ratio[t]) for t in (0, 2, 4, 6)) > 0.2 or max(ratio[1], ratio[5]) > -0.3:
            errs.append(f"ch 0 dump {d['ms_count']}: taps / prompt {ratio} do not follow the BOC(1,1) shape")
    return errs


def extra_cfg_owed(exp, dumps, meas):
    """Updates that follow a configuration commit on time are not late, though the commit dropped one."""
    errs = []
    if exp["expect"]["late"] != 0:
        errs.append(f"the model counts {exp['expect']['late']} late updates, the scenario makes none")
    gens = [d["gen"] for d in dumps.get(0, [])]
    if gens.count(2) < 8 or gens.count(1) != 4:
        errs.append(f"dump generations {gens}, wanted 4 of gen 1 and then gen 2")
    return errs


def extra_e1_reset(exp, dumps, meas):
    """Every dump after the reset has gen 5 and starts from a partial dump in quarter 0."""
    errs = []
    for ch, at in exp["expect"]["restarts"].items():
        got = dumps.get(int(ch), [])
        after = [d for d in got if d["gen"] == 5]
        if len(after) < 3 or not after[0]["partial"] or after[0]["quarter"] != 0 or after[0]["sc"] < at:
            errs.append(f"ch {ch}: dumps after the reset {after[:1]}")
        if len(got) != len(after) + 2:
            errs.append(f"ch {ch}: {len(got) - len(after)} dumps before the reset, expected 2")
    return errs


def extra_e1_replica(exp, dumps, meas):
    """Each E1 channel dumps every quarter at both of its spacings with the BOC(1,1) shape, and the
    model's replica saw every kind of edge at every weight on every tap."""
    errs = []
    edges = ("mid-chip edge", "chip edge, equal chips")
    for ch, spacings in exp["expect"]["spacings"].items():
        kind = exp["channels"][ch]["sig"]
        got = dumps.get(int(ch), [])
        for d in got:
            if (d["sig"], d["quarter"]) != (kind, d["ms_count"] % 4):
                errs.append(f"ch {ch} dump {d['ms_count']}: sig {d['sig']} quarter {d['quarter']}, expected "
                            f"{kind} {d['ms_count'] % 4}")
                break
        full = [d for d in got if not d["partial"]]
        quarters = sorted({d["quarter"] for d in full})
        if quarters != [0, 1, 2, 3]:
            errs.append(f"ch {ch}: full dumps cover quarters {quarters}")
        for gen, taps in zip((1, 2), spacings):
            at = [d for d in full if d["gen"] == gen]
            if not at:
                errs.append(f"ch {ch}: no full dump at early and late {taps[2]:+d}/{taps[4]:+d}")
                continue
            for d in at:
                tap = [complex(i, q) for i, q in zip(d["tap_i"], d["tap_q"])]
                ratio = [(x * tap[3].conjugate()).real / abs(tap[3]) ** 2 for x in tap]
                print(f"ch {ch} quarter {d['quarter']} taps {taps}: taps / prompt "
                      + " ".join(f"{r:+.3f}" for r in ratio))
                if max(abs(ratio[2]), abs(ratio[4])) >= 1 or max(ratio[1], ratio[5]) > -0.2:
                    errs.append(f"ch {ch} dump {d['ms_count']}: taps / prompt {ratio} do not follow the "
                                "BOC(1,1) shape")
        seen = exp["replica"][ch]
        for taps in spacings:
            for t, off in enumerate(taps):
                cases = seen.get(f"{t} {off}", {})
                if not all(label in cases for label in ("no edge", "chip edge, differing chips") + edges):
                    errs.append(f"ch {ch} tap {t} at {off:+d}: replica cases {sorted(cases)}")
                    continue
                for label in edges:
                    missing = sorted(set(range(1, 32)) - set(cases[label]))
                    if missing:
                        errs.append(f"ch {ch} tap {t} at {off:+d}: no {label} with weight {missing}")
        start = set().union(*(cases for cases in seen.values()))
        print(f"ch {ch}: replica cases {sorted(start)}")
        for label in ("a invalid", "b invalid, no edge", "b invalid, edge"):
            if label not in start:
                errs.append(f"ch {ch}: the start never reached the case '{label}'")
    return errs


EXTRA = {"e1_mix": extra_e1_mix, "e1_nompmon": extra_e1_nompmon, "e1_split": extra_e1_split, "split": extra_split,
         "meas_refused": extra_meas_refused, "el_smooth": extra_el, "stale_upd": extra_stale, "cancel": extra_cancel,
         "e1_late_move": extra_e1_late_move, "e1_move_repeat": extra_e1_move_repeat,
         "e1_disable_move": extra_e1_disable_move, "e1_reset": extra_e1_reset, "e1_tap_edges": extra_e1_tap_edges,
         "e1_sec_short": extra_e1_sec, "e1_sec_wrap": extra_e1_sec, "e1_dump_drop": extra_e1_dump_drop,
         "e1_start_phases": extra_e1_start_phases, "cfg_owed": extra_cfg_owed, "e1_replica": extra_e1_replica}

if __name__ == "__main__":
    sys.exit(main())
