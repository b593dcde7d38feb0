#!/usr/bin/env python3
"""Print the sign-off figures of every laid-out block from its summary.txt."""

import pathlib
import re
import sys

PATTERNS = {
    "corner": re.compile(r"^corner (\w+) setup (-?[\d.]+) hold (-?[\d.]+)$"),
    "crossing": re.compile(r"^crossing (\w+) setup (-?[\d.]+) from "),
    "unrouted": re.compile(r"^unrouted nets (\d+)$"),
    "violations": re.compile(r"^router violations (\d+)$"),
    "cells": re.compile(r'^"finish__design__instance__count__stdcell": (\d+)$'),
    "core": re.compile(r'^"finish__design__core__area": ([\d.]+)$'),
    "eq": re.compile(r"^eqcheck exit (\d+)$"),
    "verdict": re.compile(r"^Verdict: ([A-Z-]+)$"),
}


def read_block(path):
    figures = {"corner": {}, "crossing": {}}
    for line in path.read_text().splitlines():
        for key, pattern in PATTERNS.items():
            match = pattern.match(line.strip())
            if not match:
                continue
            if key == "corner":
                figures["corner"][match[1]] = (float(match[2]), float(match[3]))
            elif key == "crossing":
                figures["crossing"][match[1]] = float(match[2])
            else:
                figures[key] = match[1]
    return figures


def main():
    root = pathlib.Path(sys.argv[1])
    units = sys.argv[2:]
    header = f"{'block':10s} {'cells':>7s} {'core um2':>9s} {'WC setup/hold':>15s} {'BC setup/hold':>15s} " \
             f"{'crossing WC/BC':>15s} {'unrouted':>8s} {'DRC':>5s}  equivalence"
    print(header)
    failed = []
    for unit in units:
        path = root / unit / "summary.txt"
        if not path.exists():
            print(f"{unit:10s} no summary")
            failed.append(unit)
            continue
        f = read_block(path)
        missing = [k for k in ("unrouted", "violations", "cells", "core", "eq") if k not in f]
        corners = [f["corner"].get(c) for c in ("WC", "BC")]
        if missing or None in corners:
            print(f"{unit:10s} summary lacks {' '.join(missing) or 'a corner'}")
            failed.append(unit)
            continue
        wc, bc = corners
        crossings = [f["crossing"].get(c) for c in ("WC", "BC")]
        if f["crossing"]:
            crossing = "/".join("none" if c is None else f"{c:.1f}" for c in crossings)
        else:
            crossing = "-"
        print(f"{unit:10s} {int(f['cells']):7d} {float(f['core']):9.0f} {wc[0]:7.1f}/{wc[1]:<7.1f} "
              f"{bc[0]:7.1f}/{bc[1]:<7.1f} {crossing:>15s} {f['unrouted']:>8s} {f['violations']:>5s}  "
              f"{f.get('verdict', 'exit ' + f['eq'])}")
        bad_crossing = f["crossing"] and (None in crossings or min(crossings) < 0)
        if min(wc + bc) < 0 or bad_crossing or f["unrouted"] != "0" or f["violations"] != "0" or f["eq"] != "0":
            failed.append(unit)
    if failed:
        print(f"missing a sign-off target: {' '.join(failed)}")
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
