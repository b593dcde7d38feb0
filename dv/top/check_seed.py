#!/usr/bin/env python3
"""Check a seeded L5 start: the seed against the loop model at the traced L1 state, both channels' dumps and
updates bit for bit, the start's code error and NH phase against the signal, and tracking at the end."""

import copy
import json
import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))
sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[1] / "model"))
import gnl_path as path  # noqa: E402
import gnl_track as track  # noqa: E402
from check_track import DUMP_FIELDS, UPDATE_FIELDS, compare_list, read_trace  # noqa: E402

lm = track.lm
tm = track.tm

# Seed arithmetic against the L1 replica's own error, the figure the loop
# specification holds a noise-free seed to, in L5 chips
SEED_TOLERANCE = 0.02

# A seeded start must land inside the DLL's pull-in, half the early-late spacing
START_LIMIT = 0.5

L5_PAIR_SC = 4

# Dumps this close to the end of the trace may not have been taken yet
END_MARGIN = 400

# Searched range of SC at which gnl_loop took the seed, before the start request
SEED_WINDOW = 4000

CHUNK = 20 * 40920
TAIL = 10


def trace_order(name):
    """The L1 dumps taken before the first accepted start request of each channel."""
    before = {}
    dumps = 0
    end = None
    for line in pathlib.Path(name).read_text().splitlines():
        word = line.split()
        if word[0] == "D" and int(word[1]) == 0:
            dumps += 1
        elif word[0] == "S" and int(word[9]) == 0:
            before.setdefault(int(word[2]), dumps)
        elif word[0] == "E":
            end = int(word[1])
    return before, end


def model_pairs(codes, end_sc):
    """L1 and L5 pairs of the frozen path up to end_sc, run in blocks of whole pairs."""
    rq = {name: dict(freeze=1, manual=value) for name, value in track.RQ_MANUAL.items()}
    model = path.SamplePath(dc_shift=(0, 0), rq=rq, en_l5=True)
    l1, l5 = [], []
    for first in range(0, end_sc, CHUNK):
        out = model.run(codes[first:min(end_sc, first + CHUNK)].astype(np.int64))
        l1.append(out["l1_pairs"])
        l5.append(out["l5_pairs"])
    return np.concatenate(l1), np.concatenate(l5)


def wrap(value, length):
    return (value + length / 2) % length - length / 2


def run_channel(loop, channel, start, pairs, last, after_dump=None):
    """One channel through the tracking and loop models, updates applied at once."""
    ch = channel["ch"]
    band = channel["band"]
    model = tm.Channel(ch, band, [int(c) for c in track.code_chips(channel)], en_mpmon=True)
    cfg = dict(tap_off=track.tap_words(channel["taps"]), code_len=channel["code"]["code_len"], rec_corr=0, rec_meas=0)
    nco = dict(carr_rate=start["carr_rate"], code_rate=start["code_rate"], carr_phase=start["carr_phase"],
               code_frac=start["code_frac"])
    model.commit(tm.CMT_START, start["gen"], cfg=cfg, nco=nco, start_sc=start["start_sc"])
    loop.lcfg(ch, channel["loop"])
    loop.reinit(ch, start["gen"], start["carr_rate"], start["code_rate"])
    step = track.BANDS[band]["pair_samples"]
    updates, corr = [], []
    taken = 0
    for n in range(start["start_sc"] // step, last + 1):
        model.service(track.pair_fields(int(pairs[n])), n * step)
        while taken < len(model.dumps):
            dump = model.dumps[taken]
            taken += 1
            result = loop.dump(dump)
            corr.append(result["corr"])
            if after_dump:
                after_dump(loop)
            if result["upd"] is not None:
                update = track.loop_update(ch, result["upd"])
                updates.append(update)
                model.update(update["gen"], update["carr_rate"], update["code_rate"])
    return dict(dumps=model.dumps, updates=updates, corr=corr)


def compare_channel(label, seen, want, cutoff, problems):
    seen_dumps = [d for d in seen["dumps"] if d["sc"] < cutoff]
    want_dumps = [d for d in want["dumps"] if d["sc"] < cutoff]
    same = compare_list(f"{label} dump", seen_dumps, want_dumps, DUMP_FIELDS, problems)
    if len(seen_dumps) != len(want_dumps):
        problems.append(f"{label}: {len(seen_dumps)} dumps traced before SC {cutoff}, the model makes "
                        f"{len(want_dumps)}")
    full = sum(1 for d in want_dumps if not d["partial"])
    count = min(len(seen["updates"]), len(want["updates"]), full)
    same_updates = compare_list(f"{label} update", seen["updates"][:count], want["updates"][:count], UPDATE_FIELDS,
                                problems)
    if count < full - 1:
        problems.append(f"{label}: {len(seen['updates'])} updates traced, {len(want['updates'])} modelled, for "
                        f"{full} full dumps")
    return same, len(want_dumps), same_updates


def tracks(label, want, problems):
    """The model's channel holds the signal: prompt above early and late, and locked at the end."""
    tail = want["dumps"][-TAIL:]
    power = [sum(d["tap_i"][t] ** 2 + d["tap_q"][t] ** 2 for d in tail) for t in (2, 3, 4)]
    if len(tail) < TAIL or not power[1] > max(power[0], power[2]):
        problems.append(f"{label}: the model does not track (early, prompt, late power {power})")
    if not want["corr"] or not want["corr"][-1][0]:
        problems.append(f"{label}: the model is not locked at its last dump")


def main():
    problems = []
    config = json.loads(pathlib.Path("seed_config.json").read_text())
    params = config["params"]
    l1, l5 = config["channels"]
    for name in ("file_sc.txt", "trace_track.txt", "codes.npy"):
        if not pathlib.Path(name).exists():
            print(f"MISMATCH the run left no {name}")
            return 1
    file_sc = int(pathlib.Path("file_sc.txt").read_text().split()[0])
    requests, end_sc = trace_order("trace_track.txt")
    if end_sc is None:
        print("MISMATCH the tracking trace has no end line")
        return 1
    file_codes = np.load("codes.npy")
    if end_sc > file_sc + len(file_codes):
        print(f"MISMATCH the run reached SC {end_sc}, past the sample file's end at {file_sc + len(file_codes)}")
        return 1
    codes = np.zeros((end_sc, 4), dtype=np.int8)
    codes[file_sc:] = file_codes[:end_sc - file_sc]
    pairs = dict(zip((0, 1), model_pairs(codes, end_sc)))
    cutoff = end_sc - END_MARGIN
    last = {band: cutoff // track.BANDS[band]["pair_samples"] - 1 for band in (0, 1)}
    trace = read_trace("trace_track.txt")

    # L1 start from the table the host used
    start1 = track.start_values(l1, file_sc)
    carr, code = track.rate_words(l1)
    commits = [c for c in trace["commits"] if c["ch"] == l1["ch"] and c["kind"] == 2]
    if len(commits) != 1:
        problems.append(f"L1 channel: {len(commits)} start commits traced, expected one")
    start1.update(carr_rate=carr, code_rate=code, gen=commits[0]["gen"] if commits else 1)
    if commits:
        c = commits[0]
        seen = (c["start_sc"], c["carr_phase"], c["code_frac"], c["carr_rate"], c["code_rate"])
        if seen != (start1["start_sc"], start1["carr_phase"], start1["code_frac"], carr, code):
            problems.append(f"L1 start commit {seen}, the table gives {start1}")

    # The L1 channel, keeping its loop state after every dump
    loop = lm.LoopModel(params["NUM_L1_CH"], params["NUM_L5_CH"], True, True)
    states = []
    want1 = run_channel(loop, l1, start1, pairs[0], last[0],
                        lambda model: states.append(copy.deepcopy(model.ch[l1["ch"]])))

    # The seed: an accepted start request for the L5 channel, matched by the
    # loop model at the L1 state of one of the last dumps taken before it and
    # at an SC before the request
    accepted = [s for s in trace["starts"] if s["ch"] == l5["ch"] and not s["refused"]]
    refused = [s for s in trace["starts"] if s["ch"] == l5["ch"] and s["refused"]]
    early = [c for c in trace["commits"] if c["ch"] == l5["ch"] and accepted and c["sc"] < accepted[0]["sc"]]
    if len(accepted) != 1 or early:
        problems.append(f"L5 channel: {len(accepted)} accepted start requests and {len(early)} commits before, "
                        f"expected one request and none")
    match = None
    if accepted:
        request = accepted[0]
        taken = requests.get(l5["ch"], 0)
        req = dict(l1_ch=l1["ch"], l5_ch=l5["ch"], l5_gen=request["gen"], bias=config["bias"])
        for index in range(taken - 1, max(-1, taken - 4), -1):
            if index >= len(states):
                continue
            for sc in range(request["sc"], request["sc"] - SEED_WINDOW, -1):
                probe = lm.LoopModel(params["NUM_L1_CH"], params["NUM_L5_CH"], True, True)
                probe.ch[l1["ch"]] = copy.deepcopy(states[index])
                want = probe.seed(req, sc)
                if all(want[k] == request[k] for k in ("carr", "code", "phase", "frac", "start_sc", "refused")):
                    match = dict(index=index, sc=sc, sync=probe.ch[l5["ch"]].sync, start=want)
                    break
            if match:
                break
        if match is None:
            problems.append(f"L5 start request {request} matches the loop model's seed at none of the last three "
                            f"L1 states before it and no SC within {SEED_WINDOW} of the request")
        elif not states[match["index"]].sync & 32:
            problems.append("the seed was accepted from an L1 state without bit sync")
        if len(refused):
            problems.append(f"{len(refused)} refused start requests for the L5 channel reached the trace")

    # The L5 channel from its traced start commit
    summary = []
    want5 = None
    commits5 = [c for c in trace["commits"] if c["ch"] == l5["ch"] and c["kind"] == 2]
    if match and len(commits5) == 1:
        c = commits5[0]
        start5 = dict(start_sc=c["start_sc"], code_frac=c["code_frac"], carr_phase=c["carr_phase"],
                      carr_rate=c["carr_rate"], code_rate=c["code_rate"], gen=c["gen"])
        request = accepted[0]
        if (c["start_sc"], c["code_frac"], c["carr_phase"], c["carr_rate"], c["code_rate"]) != (
                request["start_sc"], request["frac"], request["phase"], request["carr"], request["code"]):
            problems.append(f"L5 start commit {start5} is not the start request {request}")
        if c["taps"] != track.tap_words(l5["taps"]) or c["code_len"] != l5["code"]["code_len"]:
            problems.append(f"L5 start commit taps {c['taps']} and code length {c['code_len']} are not the shadow's")
        loop.ch[l5["ch"]].sync = match["sync"]
        want5 = run_channel(loop, l5, start5, pairs[1], last[1])

        # Code error of the start against the signal, and against ten times
        # the L1 replica's error at the dump the seed used. The channel starts
        # on the first L5 pair at or after start_sc, so the error is taken there.
        dump1 = want1["dumps"][match["index"]]
        replica1 = dump1["code_frac"] / 2 ** 32
        error1 = wrap(replica1 - float(track.code_position(l1, dump1["sc"] - file_sc)), 1023)
        pair_sc = -(-c["start_sc"] // L5_PAIR_SC) * L5_PAIR_SC
        error5 = wrap(c["code_frac"] / 2 ** 32 - float(track.code_position(l5, pair_sc - file_sc)), 10230)
        if c["start_sc"] % L5_PAIR_SC:
            problems.append(f"seeded start SC {c['start_sc']} is not on an L5 pair")
        if abs(error5 - 10 * error1) > SEED_TOLERANCE or abs(error5) > START_LIMIT:
            problems.append(f"seeded start {error5:+.4f} L5 chip off the signal, the L1 replica was {error1:+.5f} L1 "
                            f"chip off, limits {SEED_TOLERANCE} from ten times that and {START_LIMIT} in all")

        # NH phase: the first full dump must be the NH chip of its code period
        edge = match["sync"] & 31
        nh = (20 - edge) % 20
        full = [d for d in want5["dumps"] if not d["partial"]]
        if full:
            period = int(round(float(track.code_position(l5, full[0]["sc"] - file_sc)) / 10230)) - 1
            if period % 20 != nh:
                problems.append(f"the seed gives NH chip {nh} for the first full L5 dump, the signal's is "
                                f"{period % 20}")
        summary.append(f"seed at SC {match['sc']} from L1 dump {match['index']} at SC {dump1['sc']} "
                       f"({dump1['sc'] % 4} mod 4), start SC {c['start_sc']} "
                       f"{error5:+.4f} L5 chip off (L1 replica {error1:+.5f} chip), NH chip {nh}")
    elif match:
        problems.append(f"L5 channel: {len(commits5)} start commits traced, expected one")

    # Both channels bit for bit, and tracking at the end
    for label, channel, want in (("L1 channel", l1, want1), ("L5 channel", l5, want5)):
        if want is None:
            continue
        seen = dict(dumps=trace["dumps"].get(channel["ch"], []), updates=trace["updates"].get(channel["ch"], []))
        same, total, same_updates = compare_channel(label, seen, want, cutoff, problems)
        tracks(label, want, problems)
        summary.append(f"{label} {same}/{total} dumps and {same_updates} updates, locked {want['corr'][-1][0]}")

    for line in problems:
        print("MISMATCH", line)
    print(f"seeded L5 start ({config['kind']}): file from SC {file_sc}, trace to SC {end_sc}, {'; '.join(summary)}, "
          f"{len(problems)} problems")
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())
