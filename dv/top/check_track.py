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
DUMP_FIELDS = ("ch", "gen", "band", "partial", "sc", "ms_count", "carr_phase", "tap_i", "tap_q", "sig", "quarter",
               "jump", "jump_dir", "sec_count")
UPDATE_FIELDS = ("ch", "gen", "carr_rate", "code_rate", "jump", "jump_dir", "sec_known", "sec_offset")
E1_CHIP_ERROR = 0.1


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
                                carr_phase=v[6], code_frac=v[7], code_len=v[8], taps=v[9:16], sc=v[16],
                                sig=v[18]))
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
                     tap_i=v[7:14], tap_q=v[14:21], cycle=v[21], sig=v[22], quarter=v[23], jump=v[24],
                     jump_dir=v[25], sec_count=v[26])
            dumps.setdefault(d["ch"], []).append(d)
            order.append((d["ch"], len(dumps[d["ch"]]) - 1))
        elif word[0] == "U":
            v = [int(w) for w in word[1:]]
            u = dict(ch=v[0], gen=v[1], carr_rate=v[2], code_rate=v[3], cycle=v[4], jump=v[5], jump_dir=v[6],
                     sec_known=v[7], sec_offset=v[8])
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


def read_records(ring):
    logged = []
    if pathlib.Path("records.txt").exists():
        for line in pathlib.Path("records.txt").read_text().splitlines():
            name, addr, resp, data = line.split()
            if name == ring:
                logged.append((int(addr, 16), int(resp), int(data, 16).to_bytes(64, "little")))
    return logged


def e1_tracking(channel, dumps, updates, meas, file_sc, sec_sync):
    """The model's E1 channel on the signal: prompt above the very early and
    very late taps, no move, each epoch's chip within the 4,092-chip code near
    the true phase, and the secondary chip of the signal once the loop knows it."""
    problems = []
    ch = channel["ch"]
    tail = dumps[-20:]
    power = [sum(d["tap_i"][t] ** 2 + d["tap_q"][t] ** 2 for d in tail) for t in (1, 3, 5)]
    if len(tail) == 20 and not power[1] > max(power[0], power[2]):
        problems.append(f"channel {ch}: the model sits off the main peak (very early, prompt, very late {power})")
    moves = [k for k, u in enumerate(updates) if u["jump"]]
    if moves:
        problems.append(f"channel {ch}: the model asks for moves on the main peak in updates {moves[:SHOWN]}")
    length = channel["code"]["code_len"]
    for m in meas:
        true = float(track.code_position(channel, m["epoch_sc"] - file_sc))
        chip = m["code_chip"] + m["code_frac"] / 2 ** 32
        error = (chip - true + length / 2) % length - length / 2
        if m["code_chip"] >= length or abs(error) > E1_CHIP_ERROR:
            problems.append(f"channel {ch}: epoch {m['epoch_sc']} at chip {chip:.3f}, the signal at {true % length:.3f}")
        if channel.get("sig") == 2 and m["sec_known"]:
            want = int(np.floor((true + error) / length)) % len(channel["secondary"])
            if m["sec_chip"] != want:
                problems.append(f"channel {ch}: epoch {m['epoch_sc']} secondary chip {m['sec_chip']}, the signal's {want}")
    if sec_sync and channel.get("sig") == 2 and not any(m["sec_known"] for m in meas):
        problems.append(f"channel {ch}: no measurement epoch with the secondary chip known")
    return problems


def meas_records(config, channels, expected, summary):
    """Every epoch's record of every enabled channel, bit for bit, in any order within the epoch."""
    problems = []
    want = {}
    for channel in channels:
        for m in expected[channel["ch"]]["meas"]:
            want[(m["epoch_sc"], m["ch"])] = track.meas_record(m)
    seen = {}
    for addr, resp, data in read_records(config["meas_ring"]):
        key = (int.from_bytes(data[8:16], "little"), data[2])
        if resp != 0 or key in seen:
            problems.append(f"measurement record at {addr:x}: response {resp}, or a second record of {key}")
        seen[key] = data
    last = max((k[0] for k in want), default=-1)
    extra = [k for k in seen if k not in want and k[0] <= last]
    missing = [k for k in want if k not in seen]
    if extra or missing:
        problems.append(f"measurement records missing {missing[:SHOWN]} or not expected {extra[:SHOWN]}")
    bad = [k for k in want if k in seen and seen[k] != want[k]]
    for key in bad[:SHOWN]:
        diff = [n for n in range(64) if seen[key][n] != want[key][n]]
        problems.append(f"measurement record {key} differs in bytes {diff}: seen {seen[key].hex()}, "
                        f"expected {want[key].hex()}")
    if not want:
        problems.append("no measurement epoch inside the traced span")
    summary.append(f"{len(want) - len(bad) - len(missing)}/{len(want)} measurement records")
    return problems


def model_pairs(en_l5, dc_shift, problems):
    """The file's first SC, the sample path model's pairs of both bands, and the
    last pair of each band, with the traced pairs checked against the model's."""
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
    pairs = track.sample_path_pairs(codes, en_l5, dc_shift)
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
    return file_sc, pairs, last_pair


def start_commit(channel, commit, start, rates, en_mpmon, problems):
    """The traced start commit against what the host wrote from the channel's table and start."""
    carr, code = rates
    want = dict(carr_rate=carr, code_rate=code, code_len=channel["code"]["code_len"], gen=start["gen"],
                sig=start["sig"], taps=track.tap_words(channel["taps"]), start_sc=start["start_sc"],
                carr_phase=start["carr_phase"], code_frac=start["code_frac"])
    if not en_mpmon:
        # Only early, prompt and late exist without the multipath monitor
        want["taps"] = want["taps"][2:5]
        commit = dict(commit, taps=commit["taps"][2:5])
    diff = {k: (commit[k], v) for k, v in want.items() if commit[k] != v}
    if diff:
        problems.append(f"channel {channel['ch']}: start commit differs from what the host wrote (seen, written) "
                        f"{diff}")


def idle_channels(config, trace, problems):
    """Channels whose every command was refused take no commit and no start."""
    for ch in config.get("idle", []):
        taken = [c for c in trace["commits"] if c["ch"] == ch] + [r for r in trace["starts"] if r["ch"] == ch]
        if taken or trace["dumps"].get(ch):
            problems.append(f"channel {ch}: refused, yet {len(taken)} commits or starts and "
                            f"{len(trace['dumps'].get(ch, []))} dumps traced")


def compare_channel(ch, trace, result, min_dumps, problems):
    """One channel's traced dumps and updates against the model's. Returns how many of each agree."""
    want_dumps, want_updates = result["dumps"], result["updates"]
    seen_dumps, seen_updates = trace["dumps"].get(ch, []), trace["updates"].get(ch, [])
    same_dumps = compare_list(f"channel {ch} dump", seen_dumps, want_dumps, DUMP_FIELDS, problems)
    same_updates = compare_list(f"channel {ch} update", seen_updates, want_updates, UPDATE_FIELDS, problems)
    full = sum(1 for d in seen_dumps[:same_dumps] if not d["partial"])

    # The last epoch of the traced pairs may be taken after the trace ends.
    # Updates dropped by gnl_loop are none of the model's either.
    for label, seen, want in (("dumps", seen_dumps, want_dumps), ("updates", seen_updates, want_updates)):
        if not 0 <= len(want) - len(seen) <= 1:
            problems.append(f"channel {ch}: {len(seen)} {label} traced, the model makes {len(want)}")
    if full < min_dumps:
        problems.append(f"channel {ch}: {full} full dumps agree, at least {min_dumps} are needed")
    return same_dumps, same_updates


def corr_records(ring, trace, expected, summary, problems):
    """Correlation records, in the order gnl_loop took the dumps."""
    logged = read_records(ring)
    if len(logged) < len(trace["order"]):
        problems.append(f"{len(logged)} correlation records for {len(trace['order'])} dumps taken")
    bad = records = 0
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


def main():
    problems = []
    config = json.loads(pathlib.Path("track_config.json").read_text())
    params = config["params"]
    channels = config["channels"]

    if not pathlib.Path("file_sc.txt").exists() or not pathlib.Path("trace_track.txt").exists():
        print("MISMATCH the run left no file start or no tracking trace")
        return 1
    file_sc, pairs, last_pair = model_pairs(bool(params["EN_L5"]), config.get("dc_shift", track.DC_SHIFT), problems)

    # Starts: from the table the host used, or as the commit carried them
    trace = read_trace("trace_track.txt")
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
            # A hand-off start is C/A whatever the shadow holds
            starts[ch]["sig"] = 0 if channel.get("start") == "handoff" else channel.get("sig", 0)
            start_commit(channel, commits[0], starts[ch], (carr, code), params["EN_MPMON"], problems)
    idle_channels(config, trace, problems)
    for ch in config.get("one_commit", []):
        taken = [c for c in trace["commits"] if c["ch"] == ch]
        if len(taken) != 1:
            problems.append(f"channel {ch}: {len(taken)} commits traced, only its start was accepted")
    channels = [c for c in channels if c["ch"] in starts]
    expected = track.run_channels(channels, starts, pairs, last_pair, params, config.get("e1"),
                                  config.get("meas_sc", []))
    summary = []
    for channel in channels:
        ch = channel["ch"]
        want_dumps, want_updates = expected[ch]["dumps"], expected[ch]["updates"]
        same_dumps, same_updates = compare_channel(ch, trace, expected[ch], config["min_dumps"], problems)

        # Tracking, not just agreement: prompt power above early and late
        tail = want_dumps[-10:]
        power = [sum(d["tap_i"][t] ** 2 + d["tap_q"][t] ** 2 for d in tail) for t in (2, 3, 4)]
        # E1 taps 2 and 4 sit inside the flattened BOC peak, so E1 is checked on taps 1 and 5 below
        if channel["cn0"] > 0 and not channel.get("sig") and len(want_dumps) >= 10 \
                and not power[1] > max(power[0], power[2]):
            problems.append(f"channel {ch}: the model does not track (early, prompt, late power {power})")
        if channel.get("sig", 0) and channel["cn0"] > 0:
            problems += e1_tracking(channel, want_dumps, want_updates, expected[ch]["meas"], file_sc,
                                    config.get("sec_sync", False))
        summary.append(f"ch {ch}: {same_dumps}/{len(want_dumps)} dumps, {same_updates}/{len(want_updates)} updates, "
                       f"start SC {starts[ch]['start_sc']}")

    if config.get("corr_ring"):
        corr_records(config["corr_ring"], trace, expected, summary, problems)

    if config.get("meas_ring"):
        problems += meas_records(config, channels, expected, summary)

    for line in problems:
        print("MISMATCH", line)
    print(f"tracking: file from SC {file_sc}, pairs to {last_pair}, {'; '.join(summary)}, {len(problems)} problems")
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())
