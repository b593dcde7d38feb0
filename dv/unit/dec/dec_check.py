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


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--l1-only", action="store_true")
    args = parser.parse_args()
    sc = json.load(open("dec_scenario.json"))
    rows = load_table()
    data = model.as_arrays(rows, sc["samples"])
    errors = []

    trk, acq, trk_level, acq_level = model.l1_streams(data[:, 1], data[:, 2], data[:, 3], *sc["rq"][:2])
    l1_got = [tuple(int(v) for v in line.split()) for line in open("dec_l1.txt")]
    l1_want = [(20 * n, word) for n, word in model.pairs(trk)]
    compare("L1 pairs", l1_got, l1_want, errors)

    l5_got = [tuple(int(v) for v in line.split()) for line in open("dec_l5.txt")]
    if args.l1_only:
        l5_want, l5_level = [], 0
    else:
        l5, l5_level = model.l5_stream(data[:, 4], data[:, 5], data[:, 6], sc["rq"][2])
        l5_want = [(4 * n, word) for n, word in model.pairs(l5)]
    compare("L5 pairs", l5_got, l5_want, errors)

    events = [line.split() for line in open("dec_events.txt")]
    levels = [int(v) for e in events if e[0] == "levels" for v in e[1:]]
    if levels != [trk_level, acq_level, l5_level]:
        errors.append(f"levels {levels}, model {[trk_level, acq_level, l5_level]}")
    print(f"levels {levels}, model {[trk_level, acq_level, l5_level]}")

    # Capture sequence: the first start is aborted by the restart if it falls inside it
    starts = [int(e[1]) for e in events if e[0] == "start"]
    dones = [int(e[1]) for e in events if e[0] == "done"]
    aborts = [e for e in events if e[0] == "abort"]
    want_dones = []
    want_aborts = 0
    for c, start in enumerate(starts):
        first = model.capture_start(start)
        end_sc = (first + model.SNAP_SAMPLES) * 20
        if c == 0 and 0 <= sc["restart"] < end_sc and sc["restart"] >= start:
            want_aborts += 1
        elif end_sc <= sc["samples"]:
            want_dones.append(first * 20)
    if dones != want_dones or len(aborts) != want_aborts:
        errors.append(f"captures done at {dones}, aborts {len(aborts)}; expected {want_dones}, {want_aborts}")
    print(f"captures done at SC {dones}, aborts {len(aborts)}")
    if dones:
        words = [int(line, 16) for line in open("dec_snap.txt")]
        want = model.snapshot_words(acq, dones[-1] // 20)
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
