#!/usr/bin/env python3
"""Check the sample path traces bit for bit against the model."""

import json
import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[1] / "model"))
import gnl_model as model  # noqa: E402
import gnl_path as path  # noqa: E402

SHOWN = 6


def read_table(name, columns):
    file = pathlib.Path(name)
    if not file.exists():
        return None
    table = np.loadtxt(file, dtype=np.int64, ndmin=2)
    return table.reshape(-1, columns)


def compare(label, seen_sc, seen, expected, problems):
    """Rows of seen against expected rows indexed by SC, within the modelled span."""
    inside = seen_sc < len(expected)
    if not inside.any():
        problems.append(f"{label}: no traced value lies inside the modelled span")
        return 0
    sc = seen_sc[inside]
    got = seen[inside]
    want = expected[sc]
    bad = np.nonzero(np.any(got != want, axis=1))[0]
    for k in bad[:SHOWN]:
        problems.append(f"{label} at SC {sc[k]}: seen {got[k].tolist()}, expected {want[k].tolist()}")
    if len(bad) > SHOWN:
        problems.append(f"{label}: {len(bad)} of {len(sc)} values differ in all")
    return len(sc)


def check_recovery(config, start, codes, fe, imit_trace, expected):
    """DC escape: recovery after each listed event, and no escape where the pulses run alone."""
    problems = []
    recovery = config["recovery"]
    last = min(start + recovery["file_samples"], int(fe[-1, 0]) + 1)
    bands = ("l1", "l5") if config["en_l5"] else ("l1",)
    for index, band in enumerate(bands):
        imit = config["imit"][index]
        rows = imit_trace.get(band)
        if rows is None:
            problems.append(f"{band.upper()}: no blank decisions traced for the recovery check")
            continue
        last_band = min(last, int(rows[-1, 0]) + 1)
        out = np.zeros((last_band, 2), dtype=np.int64)
        inside = fe[:, 0] < last_band
        out[fe[inside, 0]] = fe[inside, 1 + 2 * index:3 + 2 * index]
        blank = np.zeros(last_band, dtype=np.int64)
        inside = rows[:, 0] < last_band
        blank[rows[inside, 0]] = rows[inside, 3]
        escape = expected[f"{band}_escape"]
        schedule = recovery["pulses"][index]
        n = np.arange(last_band) - start
        pulse = ((n >= schedule["first"]) & (n % schedule["period"] < schedule["length"]))
        if not escape[start:last_band].any():
            problems.append(f"{band.upper()}: the escape never started")
        for first, stop in recovery["no_escape"][index]:
            flags = escape[start + first:start + stop]
            if flags.any():
                problems.append(f"{band.upper()}: escape at SC {start + first + int(np.argmax(flags))} "
                                f"under pulses alone")
        events = recovery["events"][index]
        for number, at in enumerate(events):
            begin = start + at
            stop = start + events[number + 1] if number + 1 < len(events) else last_band
            error, noise, recovered, settled, distance = path.dc_recovery(
                codes[:, 2 * index:2 * index + 2], out, blank, escape, pulse, begin, stop,
                imit["blank_thresh"], imit["blank_holdoff"])
            where = f"{band.upper()} from SC {begin}"
            try:
                bound = path.event_bound(pulse, begin, (schedule["length"], schedule["period"], distance),
                                         config["dc_shift"][index], config["win_log2"][index],
                                         config["blank_limit"][index], imit["blank_thresh"],
                                         imit["blank_holdoff"], error, noise)
            except ValueError as reason:
                bound = None
                problems.append(f"{where}: {reason}")
            print(f"{where}: error {error:.0f} LSB, noise {noise:.0f} LSB, pulses {distance:.0f} LSB from the mean, "
                  f"recovered after {recovered} samples against a bound of {bound}, settled to half a step after "
                  f"{settled}")
            if recovered is None or settled is None:
                problems.append(f"{where}: no recovery before SC {stop} (recovered {recovered}, settled {settled})")
            elif bound is not None and recovered > bound:
                problems.append(f"{where}: recovered after {recovered} samples, bound {bound}")
            if bound is not None and stop - begin < 2 * bound:
                problems.append(f"{where}: the stretch of {stop - begin} samples is too short for a bound of {bound}")
    return problems


def main():
    problems = []
    config = json.loads(pathlib.Path("path_config.json").read_text())
    en_l5 = bool(config["en_l5"])

    # Where the sample file starts in SC
    fe = read_table("trace_fe.txt", 6)
    log = read_table("adc_log.txt", 6)
    if fe is None or len(fe) == 0 or log is None or len(log) == 0:
        print("MISMATCH no front-end trace or ADC log")
        return 1
    if fe[-1, 0] - fe[0, 0] + 1 != len(fe) or np.any(np.diff(fe[:, 0]) != 1):
        problems.append(f"{len(fe)} front-end samples traced do not cover their SC span without gaps")
    live = np.nonzero(np.any(fe[:, 1:3] != 0, axis=1))[0]
    if len(live) == 0:
        print("MISMATCH no sample of the file reached the core")
        return 1
    start = int(fe[live[0], 0])
    trace_start = int(fe[0, 0])
    if live[0] == 0:
        problems.append("the trace starts after the first file sample, so the model cannot see SC 0 onwards")
    if np.any(fe[:live[0], 1:5] != 0):
        problems.append("non-zero front-end samples before the first file sample")
    file = np.loadtxt("samples.txt", dtype=np.int64, ndmin=2)
    driven = file[np.arange(len(log)) % len(file)]
    if not np.array_equal(log[:, 0], np.arange(len(log))):
        problems.append("the ADC log skips samples")
    elif not np.array_equal(log[:, 1:], driven):
        bad = np.nonzero(np.any(log[:, 1:] != driven, axis=1))[0]
        problems.append(f"the ADC log differs from the sample file at {len(bad)} samples, first {bad[0]}")

    # Model from SC 0, zeros until the file starts
    codes = np.zeros((start + len(log), 4), dtype=np.int64)
    codes[start:] = driven[:, 0:4]
    if not en_l5:
        codes[:, 2:4] = 0
    rq = {name: dict(freeze=v["freeze"], manual=v["manual"]) for name, v in config["rq"].items()}
    imit = [cfg if cfg else path.IMIT_OFF for cfg in config["imit"]]
    expected = path.SamplePath(dc_shift=config["dc_shift"], imit=imit, rq=rq, en_l5=en_l5,
                               win_log2=config.get("win_log2", [0, 0]),
                               blank_limit=config.get("blank_limit", [0, 0])).run(codes)
    span = len(codes)

    # Front end
    counted = compare("gnl_fe L1 output", fe[:, 0], fe[:, 1:3], expected["l1_fe"], problems)
    if en_l5:
        compare("gnl_fe L5 output", fe[:, 0], fe[:, 3:5], expected["l5_fe"], problems)
    elif np.any(fe[:, 3:5] != 0):
        problems.append("gnl_fe L5 output is not zero in the L1-only build")
    marks = [start + k for k in path.time_marks(driven[:, 4]) if start + k <= fe[-1, 0]]
    seen_marks = fe[fe[:, 5] != 0, 0].tolist()
    if seen_marks != marks:
        problems.append(f"time marks at SC {seen_marks}, expected {marks}")

    # Interference mitigation
    imit_rows = {}
    imit_trace = {}
    for band in ("l1", "l5") if en_l5 else ("l1",):
        rows = read_table(f"trace_imit_{band}.txt", 4)
        imit_rows[band] = 0 if rows is None else len(rows)
        if rows is None or len(rows) == 0:
            problems.append(f"no gnl_imit {band.upper()} output traced")
            continue
        compare(f"gnl_imit {band.upper()} output", rows[:, 0], rows[:, 1:4], expected[f"{band}_imit"], problems)
        imit_trace[band] = rows

    # Decimator pairs
    pair_counts = {}
    for band, samples in (("l1", model.L1_PAIR_SAMPLES), ("l5", model.L5_PAIR_SAMPLES)):
        pairs = model.read_pairs(f"trace_{band}_pairs.txt")
        pair_counts[band] = len(pairs)
        if band == "l5" and not en_l5:
            if pairs:
                problems.append(f"{len(pairs)} L5 pairs in the L1-only build")
            continue
        problems += model.check_pair_stream(pairs, samples, f"{band.upper()} pairs")
        if any(sc % samples for sc, _ in pairs):
            problems.append(f"{band.upper()} pair SCs are not multiples of {samples}")
        table = np.array(pairs, dtype=np.int64).reshape(-1, 2)
        want = expected[f"{band}_pairs"]
        index = table[:, 0] // samples
        inside = (table[:, 0] + samples) <= span
        compare(f"{band.upper()} pair", index[inside], table[inside, 1:2], want.reshape(-1, 1), problems)

    # Snapshot
    words = 0
    if config["kind"] == "snapshot":
        events = pathlib.Path("trace_capture.txt").read_text().split() if pathlib.Path(
            "trace_capture.txt").exists() else []
        writes = model.read_pairs("trace_snap.txt")
        words = len(writes)
        if events[:1] != ["done"] or len(events) != 2:
            problems.append(f"capture events {events}, expected one done")
        else:
            cap_sc = int(events[1])
            want_sc = path.first_capture_sc(trace_start + 1)
            if cap_sc != want_sc:
                problems.append(f"capture SC {cap_sc}, expected {want_sc}")
            first = cap_sc // 20
            acq = expected["l1_acq"]
            if first + path.SNAP_SAMPLES > len(acq):
                problems.append("the capture runs past the modelled span")
            else:
                want = path.snapshot_words(acq[first:first + path.SNAP_SAMPLES])
                addrs = [a for a, _ in writes]
                if addrs != list(range(path.SNAP_WORDS)):
                    problems.append(f"snapshot written at {len(addrs)} addresses, not 0 to 1278 once each in order")
                bad = [(a, w) for a, w in writes if a < len(want) and w != want[a]]
                for a, w in bad[:SHOWN]:
                    problems.append(f"snapshot word {a}: seen {w:064x}, expected {want[a]:064x}")
                if len(bad) > SHOWN:
                    problems.append(f"{len(bad)} snapshot words differ in all")
        problems += model.check_snapshot(writes)

    if "recovery" in config:
        problems += check_recovery(config, start, codes, fe, imit_trace, expected)

    for line in problems:
        print("MISMATCH", line)
    print(f"sample path: file from SC {start}, {counted} front-end samples, imit {imit_rows}, pairs {pair_counts}, "
          f"{words} snapshot words, {len(problems)} problems")
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())
