#!/usr/bin/env python3
"""Compares the simulated gnl_dec outputs with the model."""

import argparse
import json
import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))
import dec_model as model  # noqa: E402


def load_table():
    rows = np.loadtxt("dec_tab.txt", dtype=np.int64, skiprows=1)
    return rows


def compare(name, got, want, errors):
    if len(got) != len(want):
        errors.append(f"{name}: {len(got)} outputs, model has {len(want)}")
    bad = [k for k in range(min(len(got), len(want))) if got[k] != want[k]]
    if bad:
        k = bad[0]
        errors.append(f"{name}: {len(bad)} mismatches, first at {k}: {got[k]} vs {want[k]}")
    print(f"{name}: {len(got)} compared, {len(bad)} mismatches")


def split(lines):
    """Output lines per reset segment, split at the testbench's reset markers."""
    segments = [[]]
    for line in lines:
        if line.strip() == "reset":
            segments.append([])
        else:
            segments[-1].append(tuple(int(v) for v in line.split()))
    return segments


def expected_captures(events, lengths, restarts):
    """Done SCs and abort count from the capture rules, segment by segment."""
    dones, aborts = [], 0
    segment = 0
    busy_end = None
    for e in events:
        if e[0] == "reset":
            segment += 1
            busy_end = None
        elif e[0] == "start":
            first_after = int(e[1])
            if busy_end is not None:
                continue
            first = model.capture_start(first_after)
            end = (first + model.SNAP_SAMPLES) * 20
            hit = [r for r in restarts[segment] if first_after <= r < end]
            if hit:
                aborts += 1
                restarts[segment] = [r for r in restarts[segment] if r > hit[0]]
            elif end <= lengths[segment]:
                dones.append((segment, first * 20))
            else:
                busy_end = end
    return dones, aborts


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--l1-only", action="store_true")
    args = parser.parse_args()
    sc = json.load(open("dec_scenario.json"))
    rows = load_table()
    data = model.as_arrays(rows, sc["samples"])
    errors = []

    # A core reset starts every stream again from SC 0, and the pair that the
    # last sample before the reset completes is lost in the pipeline
    reset = sc.get("reset", -1)
    bounds = [0, reset, sc["samples"]] if reset > 0 else [0, sc["samples"]]
    l1_segments = split(open("dec_l1.txt"))
    l5_segments = split(open("dec_l5.txt"))
    if len(l1_segments) != len(bounds) - 1 or len(l5_segments) != len(bounds) - 1:
        errors.append(f"{len(l1_segments)} output segments, expected {len(bounds) - 1}")
    levels_want = []
    acq_last = None
    for g in range(len(bounds) - 1):
        part = data[bounds[g]:bounds[g + 1]]
        final = g == len(bounds) - 2
        trk, acq, trk_level, acq_level = model.l1_streams(part[:, 1], part[:, 2], part[:, 3],
                                                          *sc["rq"][:2])
        l1_want = [(20 * n, word) for n, word in model.pairs(trk)]
        if not final and len(part) % 20 == 0:
            l1_want = l1_want[:-1]
        got = l1_segments[g] if g < len(l1_segments) else []
        compare(f"L1 pairs, segment {g}", got, l1_want, errors)

        if args.l1_only:
            l5_want, l5_level = [], 0
        else:
            l5, l5_level = model.l5_stream(part[:, 4], part[:, 5], part[:, 6], sc["rq"][2])
            l5_want = [(4 * n, word) for n, word in model.pairs(l5)]
            if not final and len(part) % 4 == 0:
                l5_want = l5_want[:-1]
        got = l5_segments[g] if g < len(l5_segments) else []
        compare(f"L5 pairs, segment {g}", got, l5_want, errors)
        levels_want = [trk_level, acq_level, l5_level]
        acq_last = acq

    events = [line.split() for line in open("dec_events.txt")]
    levels = [int(v) for e in events if e[0] == "levels" for v in e[1:]]
    if levels != levels_want:
        errors.append(f"levels {levels}, model {levels_want}")
    print(f"levels {levels}, model {levels_want}")

    # Captures: a restart while busy aborts, a core reset ends a capture silently
    lengths = [bounds[g + 1] - bounds[g] for g in range(len(bounds) - 1)]
    restarts = [[] for _ in lengths]
    segment = 0
    for e in events:
        if e[0] == "reset":
            segment += 1
        elif e[0] == "restart":
            restarts[segment].append(int(e[1]))
    want_dones, want_aborts = expected_captures(events, lengths, restarts)
    dones = [int(e[1]) for e in events if e[0] == "done"]
    aborts = [e for e in events if e[0] == "abort"]
    if dones != [d for _, d in want_dones] or len(aborts) != want_aborts:
        errors.append(f"captures done at {dones}, aborts {len(aborts)}; "
                      f"expected {[d for _, d in want_dones]}, {want_aborts}")
    print(f"captures done at SC {dones}, aborts {len(aborts)}")
    if dones:
        if want_dones and want_dones[-1][0] != len(lengths) - 1:
            errors.append("the last capture is not in the last reset segment")
        words = [int(line, 16) for line in open("dec_snap.txt")]
        want = model.snapshot_words(acq_last, dones[-1] // 20)
        compare("snapshot words", words[:len(want)], want, errors)
        parity_bad = sum(1 for w in words[:len(want)] for k in range(32)
                         if bin((w >> (8 * k)) & 0xFF).count("1") & 1)
        if parity_bad:
            errors.append(f"{parity_bad} snapshot bytes with odd parity")

    for e in errors:
        print("MISMATCH", e)
    print("model comparison passed" if not errors else "model comparison failed")
    return 1 if errors else 0


if __name__ == "__main__":
    sys.exit(main())
