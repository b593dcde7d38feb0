#!/usr/bin/env python3
"""Check the E1 directed top-level tests: tracking against the models with the traced host commits."""

import json
import pathlib
import sys

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[1] / "model"))
sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))
import check_track as ct  # noqa: E402
import gnl_track as track  # noqa: E402

tm = track.tm

# Pairs the scheduler may still hold when a commit arrives, in SC. A disable
# arriving this close to a dump boundary cannot be placed from its SC alone.
ARRIVAL_SLACK = 100
INTERVAL_SC = 40920

# Half a chip of replica movement, within the drift of the code loop and the code Doppler
MOVE_CHIPS = 0.5
MOVE_TOLERANCE = 0.01
STEP_TOLERANCE = 0.01

SHOWN = ct.SHOWN


def commit_cfg(commit, channel):
    """The cfg a traced configuration commit carries, as the tracking model takes it."""
    return dict(tap_off=list(commit["taps"]), code_len=commit["code_len"], rec_corr=channel.get("rec_corr", 0),
                rec_meas=channel.get("rec_meas", 0), sig=commit["sig"])


def run_channels(channels, starts, pairs, last_pair, params, e1, meas_sc, commits, traced=None):
    """track.run_channels with the host's commits after each channel's start.
    A configuration or NCO commit is placed at the dump boundary where the
    traced dumps take its generation, and a disable after the last traced dump
    before it, no earlier than its arrival SC. The checker tests the arrivals
    against those places. Returns the same per-channel results, plus the
    commits each channel took and where."""
    e1, loop = track.loop_engine(params, e1)
    epochs = set(meas_sc)
    out = {}
    for channel in channels:
        ch = channel["ch"]
        band = channel["band"]
        start = starts[ch]
        trk = track.start_channel(loop, channel, start, params, e1)
        waiting = after_start(commits, ch)
        for commit in waiting:
            commit["boundary"] = None
            if commit["kind"] in (tm.CMT_CFG, tm.CMT_NCO) and traced:
                taking = [k for k, d in enumerate(traced.get(ch, [])) if d["gen"] == commit["gen"]]
                if taking:
                    commit["boundary"] = taking[0] - 1
            elif commit["kind"] == tm.CMT_DISABLE and traced and not any(
                    c["kind"] == tm.CMT_DISABLE and c.get("boundary") is not None for c in waiting):
                # A disable lands in the channel's next service, so the traced dumps
                # before it say which pair that was when it arrives near a boundary
                before = [d for d in traced.get(ch, []) if (commit["gen"] - d["gen"]) % 16 < 8]
                if before:
                    commit["boundary"] = len(before)
        step = track.BANDS[band]["pair_samples"]
        updates, corr, meas, taken, applied = [], [], [], 0, []
        for n in range(start["start_sc"] // step, last_pair[band] + 1):
            sc = n * step
            while waiting and due(waiting[0], sc, len(trk.dumps)):
                commit = waiting.pop(0)
                if commit["kind"] == tm.CMT_CFG:
                    trk.commit(tm.CMT_CFG, commit["gen"], cfg=commit_cfg(commit, channel))
                    loop.lcfg(ch, channel.get("loop_after", channel["loop"]))
                    track.loop_commit(loop, ch, tm.CMT_CFG, commit["gen"])
                elif commit["kind"] == tm.CMT_DISABLE:
                    trk.commit(tm.CMT_DISABLE, commit["gen"])
                    loop.reinit(ch, commit["gen"], 0, 0)
                else:
                    trk.commit(commit["kind"], commit["gen"],
                               nco=dict(carr_rate=commit["carr_rate"], code_rate=commit["code_rate"]))
                    loop.reinit(ch, commit["gen"], commit["carr_rate"], commit["code_rate"])
                applied.append(dict(commit, dumps_before=len(trk.dumps)))
            before = len(trk.meas)
            trk.service(track.pair_fields(int(pairs[band][n])), sc, sc if sc in epochs else None)
            if len(trk.meas) > before:
                meas.append(dict(trk.meas[-1], epoch_sc=sc))
            while taken < len(trk.dumps):
                dump = trk.dumps[taken]
                taken += 1
                result = loop.dump(dump)
                corr.append(result["corr"])
                if result["upd"] is not None:
                    update = track.loop_update(ch, result["upd"])
                    update["state"] = trk.update(update["gen"], update["carr_rate"], update["code_rate"],
                                                 update["jump"], update["jump_dir"], update["sec_known"],
                                                 update["sec_offset"])
                    update["dump"] = taken - 1
                    updates.append(update)
        out[ch] = dict(dumps=trk.dumps, updates=updates, corr=corr, meas=meas, status=loop.status(ch),
                       commits=applied, enabled=trk.enabled)
    return out


def due(commit, sc, dumps):
    """Whether a commit goes to the models before the pair at sc, with dumps made so far."""
    if commit["boundary"] is None:
        return commit["sc"] <= sc
    if commit["kind"] == tm.CMT_DISABLE:
        return dumps >= commit["boundary"] and sc >= commit["sc"] - ARRIVAL_SLACK
    return dumps >= commit["boundary"]


def after_start(commits, ch):
    """A channel's commits after its first start, in trace order."""
    mine = [c for c in commits if c["ch"] == ch]
    first = next((k for k, c in enumerate(mine) if c["kind"] == tm.CMT_START), len(mine))
    return [dict(c) for c in mine[first + 1:] if c["kind"] != tm.CMT_START]


def signal_error(channel, meas, file_sc):
    """Replica minus signal code phase in chips at each measurement epoch."""
    length = channel["code"]["code_len"]
    truth = dict(channel, code_phase=channel["code_phase"] + channel.get("signal_offset", 0.0))
    errors = []
    for m in meas:
        true = float(track.code_position(truth, m["epoch_sc"] - file_sc))
        chip = m["code_chip"] + m["code_frac"] / 2 ** 32
        errors.append((m["epoch_sc"], (chip - true + length / 2) % length - length / 2))
    return errors


def is_split(dump):
    return dump["sc"] % track.BANDS[dump["band"]]["pair_samples"] != 0


def move_checks(channel, result, file_sc, summary):
    """Moves the model makes on this channel against what the test asked for."""
    problems = []
    ch = channel["ch"]
    dumps, updates, meas = result["dumps"], result["updates"], result["meas"]
    want = channel.get("moves")
    if want is None:
        return problems
    moved = [k for k, d in enumerate(dumps) if d.get("jump")]
    asked = [u for u in updates if u["jump"]]
    if len(moved) != want["reported"]:
        problems.append(f"channel {ch}: {len(moved)} dumps report a move, the test needs {want['reported']}")
    if len(asked) < want.get("asked", 1):
        problems.append(f"channel {ch}: the loop model asked for {len(asked)} moves, the test needs "
                        f"{want.get('asked', 1)}")
    if not moved and not asked:
        return problems
    errors = signal_error(channel, meas, file_sc)
    direction = want.get("dir")
    for k in moved:
        dump = dumps[k]
        if direction is not None and dump["jump_dir"] != direction:
            problems.append(f"channel {ch}: move in dump {k} has direction {dump['jump_dir']}, not {direction}")
        opening, closing = dumps[k - 1], dump
        splits = (is_split(opening), is_split(closing))
        if want.get("split") is not None and all(splits) != want["split"]:
            problems.append(f"channel {ch}: move in dump {k} opened and closed at splits {splits}")
        summary.append(f"ch {ch} moved over dump {k} (SC {opening['sc']} to {closing['sc']}, splits {splits})")

        # Replica against the signal just before and just after the moved interval
        before = [e for sc, e in errors if sc <= opening["sc"]]
        after = [e for sc, e in errors if sc >= closing["sc"]]
        if not before or not after:
            problems.append(f"channel {ch}: no measurement epoch on both sides of the move in dump {k}")
            continue
        sign = 1 if dump["jump_dir"] == tm.JUMP_EARLY else -1
        step = after[0] - before[-1]
        if abs(step - sign * MOVE_CHIPS) > MOVE_TOLERANCE:
            problems.append(f"channel {ch}: the replica moved {step:.4f} chip over the move in dump {k}")
        summary.append(f"ch {ch} replica {before[-1]:+.3f} to {after[0]:+.3f} chip from the signal")

    # Away from the move the replica only drifts
    steps = [b - a for (_, a), (_, b) in zip(errors, errors[1:])]
    spans = [(errors[j][0], errors[j + 1][0]) for j in range(len(steps))]
    for (s0, s1), d in zip(spans, steps):
        inside = any(dumps[k - 1]["sc"] < s1 and dumps[k]["sc"] > s0 for k in moved)
        if not inside and abs(d) > STEP_TOLERANCE:
            problems.append(f"channel {ch}: the replica jumped {d:.4f} chip between epochs {s0} and {s1} with no move")
    if moved and want.get("main_peak"):
        tail = dumps[moved[-1] + 2:]
        power = [sum(d["tap_i"][t] ** 2 + d["tap_q"][t] ** 2 for d in tail) for t in (1, 3, 5)]
        if len(tail) < 3 or not power[1] > max(power[0], power[2]):
            problems.append(f"channel {ch}: not on the main peak after the move ({len(tail)} dumps, very early, "
                            f"prompt, very late power {power})")
    return problems


def commit_checks(channel, result, summary):
    """Where each host commit landed against the channel's moves."""
    problems = []
    ch = channel["ch"]
    dumps = result["dumps"]
    for n, commit in enumerate(result["commits"]):
        k = commit["dumps_before"]
        if any(c["kind"] == tm.CMT_DISABLE for c in result["commits"][:n]):
            continue
        if commit["boundary"] is None:
            near = [d["sc"] for d in dumps if abs(d["sc"] - commit["sc"]) < ARRIVAL_SLACK]
            if near:
                problems.append(f"channel {ch}: commit at SC {commit['sc']} within {ARRIVAL_SLACK} of a dump "
                                f"boundary {near}, so the model cannot place it")
        elif commit["kind"] == tm.CMT_DISABLE:
            last = dumps[k - 1]["sc"] if k > 0 else 0
            if not last - ARRIVAL_SLACK < commit["sc"] < last + INTERVAL_SC + ARRIVAL_SLACK:
                problems.append(f"channel {ch}: disable arriving at SC {commit['sc']} placed after dump {k - 1} "
                                f"(SC {last})")
        elif k >= len(dumps):
            problems.append(f"channel {ch}: commit at SC {commit['sc']} placed at dump {k}, past the model's "
                            f"{len(dumps)} dumps")
        else:
            opened = dumps[k - 1]["sc"] if k > 0 else 0
            if not opened - ARRIVAL_SLACK < commit["sc"] <= dumps[k]["sc"] + ARRIVAL_SLACK:
                problems.append(f"channel {ch}: commit arriving at SC {commit['sc']} applied at the boundary of "
                                f"dump {k} (SC {dumps[k]['sc']}), not the next one")
        where = channel.get("commit_in")
        if where is None or commit["kind"] != tm.CMT_CFG:
            continue

        # The dump closing the interval the commit arrived in, and the move around it
        closing = dumps[k] if k < len(dumps) else None
        if where == "moved" and not (closing and closing.get("jump")):
            problems.append(f"channel {ch}: configuration commit at SC {commit['sc']} did not land in a moved "
                            f"interval")
        if where == "moved":
            stale = [u for u in result["updates"] if u["dump"] == k - 1 and u["gen"] != commit["gen"]]
            if not stale:
                problems.append(f"channel {ch}: no stale update from dump {k - 1} meets the commit at SC "
                                f"{commit['sc']}")
        if where == "opening":
            asked = [u for u in result["updates"] if u["jump"] and u["dump"] == k - 1]
            if not asked:
                problems.append(f"channel {ch}: configuration commit at SC {commit['sc']} is not pending with an "
                                f"update that asks for a move")
        summary.append(f"ch {ch} commit at SC {commit['sc']} before dump {k}")
    return problems


def main():
    problems = []
    config = json.loads(pathlib.Path("track_config.json").read_text())
    params = config["params"]
    channels = config["channels"]

    if not pathlib.Path("file_sc.txt").exists() or not pathlib.Path("trace_track.txt").exists():
        print("MISMATCH the run left no file start or no tracking trace")
        return 1
    file_sc, pairs, last_pair = ct.model_pairs(bool(params["EN_L5"]), config.get("dc_shift", track.DC_SHIFT),
                                               problems)

    # Starts as the commits carried them, checked against the shadow
    trace = ct.read_trace("trace_track.txt")
    dumps = trace["dumps"]
    starts = {}
    for channel in channels:
        ch = channel["ch"]
        carr, code = track.rate_words(channel)
        taken = [c for c in trace["commits"] if c["ch"] == ch and c["kind"] == tm.CMT_START]
        if len(taken) != channel.get("starts", 1):
            problems.append(f"channel {ch}: {len(taken)} start commits traced, {channel.get('starts', 1)} expected")
        if not taken:
            continue
        c = taken[0]
        if channel.get("start") == "traced":
            starts[ch] = dict(start_sc=c["start_sc"], code_frac=c["code_frac"], carr_phase=c["carr_phase"],
                              carr_rate=c["carr_rate"], code_rate=c["code_rate"], gen=channel["gen"])
        else:
            starts[ch] = track.start_values(channel, file_sc)
            starts[ch].update(carr_rate=carr, code_rate=code, gen=channel["gen"])
        starts[ch]["sig"] = channel.get("sig", 0)
        ct.start_commit(channel, c, starts[ch], (carr, code), params["EN_MPMON"], problems)

    # The commits after the start: what the host wrote, in order
    for channel in channels:
        ch = channel["ch"]
        later = after_start(trace["commits"], ch)
        wanted = channel.get("commits", [])
        if len(later) != len(wanted):
            problems.append(f"channel {ch}: {len(later)} commits after the start traced, {len(wanted)} written")
        for seen, want in zip(later, wanted):
            diff = {k: (seen[k], v) for k, v in want.items() if seen[k] != v}
            if diff:
                problems.append(f"channel {ch}: commit differs from what the host wrote (seen, written) {diff}")
    ct.idle_channels(config, trace, problems)

    channels = [c for c in channels if c["ch"] in starts]
    expected = run_channels(channels, starts, pairs, last_pair, params, config.get("e1"), config.get("meas_sc", []),
                            trace["commits"], dumps)
    summary = []
    for channel in channels:
        ch = channel["ch"]
        result = expected[ch]
        same_dumps, same_updates = ct.compare_channel(ch, trace, result, config["min_dumps"], problems)
        problems += move_checks(channel, result, file_sc, summary)
        problems += commit_checks(channel, result, summary)
        summary.append(f"ch {ch}: {same_dumps}/{len(result['dumps'])} dumps, {same_updates}/"
                       f"{len(result['updates'])} updates")

    # Moves at split pairs: one of each direction must open and close at a split
    if config.get("split_moves"):
        for direction in (tm.JUMP_EARLY, tm.JUMP_LATE):
            found = [c["ch"] for c in channels
                     for k, d in enumerate(expected[c["ch"]]["dumps"])
                     if d.get("jump") and d["jump_dir"] == direction and k > 0
                     and is_split(d) and is_split(expected[c["ch"]]["dumps"][k - 1])]
            if not found:
                problems.append(f"no move in direction {direction} opened and closed at a split pair")
            summary.append(f"direction {direction} split moves on channels {found}")

    # Correlation records in the order gnl_loop took the dumps, measurement records by epoch
    ct.corr_records(config["corr_ring"], trace, expected, summary, problems)
    if config.get("meas_ring"):
        problems += ct.meas_records(config, channels, expected, summary)

    for line in problems:
        print("MISMATCH", line)
    print(f"E1 directed: file from SC {file_sc}, pairs to {last_pair}; {'; '.join(summary)}; {len(problems)} problems")
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())
