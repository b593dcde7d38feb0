#!/usr/bin/env python3
"""Check the tracking nets of a top-level run against the chained sample path, tracking and loop models."""

import json
import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[1] / "model"))
import gnl_model as model  # noqa: E402
import gnl_track as track  # noqa: E402

SHOWN = 6
DUMP_FIELDS = ("ch", "gen", "band", "partial", "sc", "ms_count", "carr_phase", "tap_i", "tap_q")
UPDATE_FIELDS = ("ch", "gen", "carr_rate", "code_rate")


def signed(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


def read_trace(name):
    """Dumps and updates per channel, the order dumps were taken, and the
    commits, hand-offs and starts in trace order."""
    dumps = {}
    updates = {}
    order = []
    commits = []
    handoffs = []
    starts = []
    for line in pathlib.Path(name).read_text().splitlines():
        word = line.split()
        if word[0] == "C":
            v = [int(w) for w in word[1:]]
            commits.append(dict(kind=v[0], ch=v[1], gen=v[2], start_sc=v[3], carr_rate=v[4], code_rate=v[5],
                                carr_phase=v[6], code_frac=v[7], code_len=v[8], taps=v[9:16], sc=v[16]))
        elif word[0] == "H":
            v = [int(w) for w in word[1:]]
            handoffs.append(dict(job=v[0], ch=v[1], bin=v[2], dopp=signed(v[3], 6), centre=signed(v[4], 32),
                                 snap_sc=v[5], sc=v[6]))
        elif word[0] == "S":
            v = [int(w) for w in word[1:]]
            starts.append(dict(job=v[0], ch=v[1], gen=v[2], carr=v[3], code=v[4], phase=v[5], frac=v[6],
                               start_sc=v[7], refused=v[8], sc=v[9]))
        elif word[0] == "D":
            v = [int(w) for w in word[1:]]
            d = dict(ch=v[0], gen=v[1], band=v[2], partial=v[3], sc=v[4], ms_count=v[5], carr_phase=v[6],
                     tap_i=v[7:14], tap_q=v[14:21], cycle=v[21])
            dumps.setdefault(d["ch"], []).append(d)
            order.append((d["ch"], len(dumps[d["ch"]]) - 1))
        elif word[0] == "U":
            v = [int(w) for w in word[1:]]
            u = dict(ch=v[0], gen=v[1], carr_rate=v[2], code_rate=v[3], cycle=v[4])
            updates.setdefault(u["ch"], []).append(u)
    return dict(dumps=dumps, updates=updates, order=order, commits=commits, handoffs=handoffs, starts=starts)


def handoff_rule(trace, ch, start):
    """The start gnl_loop asked for must be the loop model's for the traced
    hand-off at an SC between the hand-off and the request, and the commit
    must carry it."""
    problems = []
    handoffs = [h for h in trace["handoffs"] if h["ch"] == ch]
    requests = [r for r in trace["starts"] if r["ch"] == ch]
    if not handoffs or not requests:
        return [f"channel {ch}: hand-off or start request not traced ({len(handoffs)}, {len(requests)})"]
    ho, request = handoffs[0], requests[0]
    found = None
    for sc in range(ho["sc"], request["sc"] + 1):
        loop = track.lm.LoopModel()
        want = loop.handoff(ho, sc)
        if all(want[k] == request[k] for k in ("job", "carr", "code", "phase", "frac", "start_sc", "refused")):
            found = sc
            break
    if found is None:
        loop = track.lm.LoopModel()
        want = loop.handoff(ho, request["sc"])
        problems.append(f"channel {ch}: start request {request} matches the model's hand-off at no SC from "
                        f"{ho['sc']} to {request['sc']} (at the last, {want})")
    else:
        start["handoff"] = (ho, found)
    seen = (start["carr_rate"], start["code_rate"], start["carr_phase"], start["code_frac"], start["start_sc"])
    if seen != (request["carr"], request["code"], request["phase"], request["frac"], request["start_sc"]):
        problems.append(f"channel {ch}: start commit {seen} is not the start request {request}")
    return problems


def compare_list(label, seen, want, fields, problems):
    """Common prefix compared field by field. Returns the number that agree."""
    same = 0
    for k, (a, b) in enumerate(zip(seen, want)):
        diff = [f for f in fields if a[f] != b[f]]
        if diff:
            shown = {f: (a[f], b[f]) for f in diff}
            problems.append(f"{label} {k}: fields differ (seen, expected) {shown}")
            return same
        same += 1
    return same


def compare_pairs(label, seen, want, step, problems):
    """Check one band's traced pairs against the model's, and return the last pair the model must run to."""
    problems.extend(model.check_pair_stream(seen, step, f"{label} pairs"))
    inside = [(sc // step, value) for sc, value in seen if sc // step < len(want)]
    bad = [(n, value) for n, value in inside if int(want[n]) != value]
    for n, value in bad[:SHOWN]:
        problems.append(f"{label} pair {n} (SC {n * step}): seen {value:04x}, expected {int(want[n]):04x}")
    if len(bad) > SHOWN:
        problems.append(f"{len(bad)} {label} pairs differ in all")
    return min(seen[-1][0] // step, len(want) - 1)


def main():
    problems = []
    config = json.loads(pathlib.Path("track_config.json").read_text())
    params = config["params"]
    channels = config["channels"]
    en_l5 = bool(params["EN_L5"])

    if not pathlib.Path("file_sc.txt").exists() or not pathlib.Path("trace_track.txt").exists():
        print("MISMATCH the run left no file start or no tracking trace")
        return 1
    file_sc = int(pathlib.Path("file_sc.txt").read_text().split()[0])
    # The front-end model starts the file over at its end, and logs every sample it drives
    table = np.loadtxt("samples.txt", dtype=np.int64, ndmin=2)
    driven = len(table)
    if pathlib.Path("adc_log.txt").exists():
        with open("adc_log.txt") as log:
            driven = max(driven, sum(1 for _ in log))
    codes = np.zeros((file_sc + driven, 4), dtype=np.int64)
    codes[file_sc:] = table[np.arange(driven) % len(table), 0:4]
    if not en_l5:
        codes[:, 2:4] = 0

    # Sample path, pair for pair
    pairs = track.sample_path_pairs(codes, en_l5, config.get("dc_shift", track.DC_SHIFT))
    last_pair = {}
    for band, name in ((0, "l1"), (1, "l5")):
        seen = model.read_pairs(f"trace_{name}_pairs.txt")
        step = track.BANDS[band]["pair_samples"]
        if band == 1 and not en_l5:
            if seen:
                problems.append(f"{len(seen)} L5 pairs in the L1-only build")
            continue
        if not seen:
            problems.append(f"no {name.upper()} pairs traced")
            last_pair[band] = -1
            continue
        last_pair[band] = compare_pairs(name.upper(), seen, pairs[band], step, problems)

    # Starts: from the table the host used, or as the commit carried them
    trace = read_trace("trace_track.txt")
    dumps, updates = trace["dumps"], trace["updates"]
    starts = {}
    for channel in channels:
        ch = channel["ch"]
        carr, code = track.rate_words(channel)
        commits = [c for c in trace["commits"] if c["ch"] == ch and c["kind"] == 2]
        if channel.get("start") in ("traced", "handoff"):
            if not commits:
                problems.append(f"channel {ch}: no start commit traced")
                continue
            c = commits[0]
            starts[ch] = dict(start_sc=c["start_sc"], code_frac=c["code_frac"], carr_phase=c["carr_phase"],
                              carr_rate=c["carr_rate"], code_rate=c["code_rate"], gen=c["gen"])
            if channel["start"] == "handoff":
                problems += handoff_rule(trace, ch, starts[ch])
                carr, code = c["carr_rate"], c["code_rate"]
        else:
            starts[ch] = track.start_values(channel, file_sc)
            starts[ch].update(carr_rate=carr, code_rate=code, gen=channel["gen"])
        if commits:
            c = commits[0]
            want = dict(carr_rate=carr, code_rate=code, code_len=channel["code"]["code_len"], gen=starts[ch]["gen"],
                        taps=track.tap_words(channel["taps"]), start_sc=starts[ch]["start_sc"],
                        carr_phase=starts[ch]["carr_phase"], code_frac=starts[ch]["code_frac"])
            if not params["EN_MPMON"]:
                # Only early, prompt and late exist without the multipath monitor
                want["taps"] = want["taps"][2:5]
                c = dict(c, taps=c["taps"][2:5])
            diff = {k: (c[k], v) for k, v in want.items() if c[k] != v}
            if diff:
                problems.append(f"channel {ch}: start commit differs from what the host wrote (seen, written) {diff}")
    channels = [c for c in channels if c["ch"] in starts]
    expected = track.run_channels(channels, starts, pairs, last_pair, params)
    summary = []
    for channel in channels:
        ch = channel["ch"]
        want_dumps = expected[ch]["dumps"]
        want_updates = expected[ch]["updates"]
        seen_dumps = dumps.get(ch, [])
        seen_updates = updates.get(ch, [])
        same_dumps = compare_list(f"channel {ch} dump", seen_dumps, want_dumps, DUMP_FIELDS, problems)
        same_updates = compare_list(f"channel {ch} update", seen_updates, want_updates, UPDATE_FIELDS, problems)
        full = sum(1 for d in seen_dumps[:same_dumps] if not d["partial"])

        # The last epoch of the traced pairs may be taken after the trace ends
        for label, seen, want in (("dumps", seen_dumps, want_dumps), ("updates", seen_updates, want_updates)):
            if not 0 <= len(want) - len(seen) <= 1:
                problems.append(f"channel {ch}: {len(seen)} {label} traced, the model makes {len(want)}")
        if full < config["min_dumps"]:
            problems.append(f"channel {ch}: {full} full dumps agree, at least {config['min_dumps']} are needed")

        # Tracking, not just agreement: prompt power above early and late
        tail = want_dumps[-10:]
        power = [sum(d["tap_i"][t] ** 2 + d["tap_q"][t] ** 2 for d in tail) for t in (2, 3, 4)]
        if channel["cn0"] > 0 and len(want_dumps) >= 10 and not power[1] > max(power[0], power[2]):
            problems.append(f"channel {ch}: the model does not track (early, prompt, late power {power})")
        summary.append(f"ch {ch}: {same_dumps}/{len(want_dumps)} dumps, {same_updates}/{len(want_updates)} updates, "
                       f"start SC {starts[ch]['start_sc']}")

    # Correlation records, in the order gnl_loop took the dumps
    records = 0
    if config.get("corr_ring"):
        logged = []
        if pathlib.Path("records.txt").exists():
            for line in pathlib.Path("records.txt").read_text().splitlines():
                ring, addr, resp, data = line.split()
                if ring == config["corr_ring"]:
                    logged.append((int(addr, 16), int(resp), int(data, 16).to_bytes(64, "little")))
        if len(logged) < len(trace["order"]):
            problems.append(f"{len(logged)} correlation records for {len(trace['order'])} dumps taken")
        bad = 0
        for k, ((ch, index), (addr, resp, data)) in enumerate(zip(trace["order"], logged)):
            model_dumps = expected.get(ch, {}).get("dumps", [])
            if index >= len(model_dumps):
                continue
            locked, cn0 = expected[ch]["corr"][index]
            want = track.corr_record(model_dumps[index], locked, cn0)
            if data != want or resp != 0:
                bad += 1
                if bad <= SHOWN:
                    diff = [n for n in range(64) if data[n] != want[n]]
                    problems.append(f"correlation record {k} (channel {ch}, dump {index}) differs in bytes {diff}: "
                                    f"seen {data.hex()}, expected {want.hex()}")
            records += 1
        if bad > SHOWN:
            problems.append(f"{bad} correlation records differ in all")
        summary.append(f"{records} correlation records")

    for line in problems:
        print("MISMATCH", line)
    print(f"tracking: file from SC {file_sc}, pairs to {last_pair}, {'; '.join(summary)}, {len(problems)} problems")
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())
