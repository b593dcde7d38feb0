#!/usr/bin/env python3
"""Compare the records, hand-offs and passes of the simulation with the model."""

import sys


def strip_cycles(line):
    return line.split(" cycles ")[0].split()


def main():
    expected = [l.split() for l in open("det_expect.txt").read().splitlines() if l.strip()]
    got = [strip_cycles(l) for l in open("det_out.txt").read().splitlines() if l.strip()]
    # passes are logged as they are issued, records when they leave, so compare per kind
    bad = 0
    # a timed-out capture gives cycles from its reference to the abort and to the record,
    # checked against the window the model gives
    e = [l for l in expected if l[0] == "timeout"]
    g = [l for l in got if l[0] == "timeout"]
    if len(e) != len(g):
        print(f"timeout: expected {len(e)} lines, got {len(g)}")
        bad += 1
    for n, (a, b) in enumerate(zip(e, g)):
        low, high, rec_high = (int(v) for v in a[1:4])
        abort, rec = (int(v) for v in b[1:3])
        if not (low <= abort <= high and abort < rec <= rec_high):
            print(f"timeout {n}: abort after {abort} cycles and record after {rec}, expected abort in "
                  f"[{low}, {high}] and record by {rec_high}")
            bad += 1
    for kind in ("res", "ho", "pass"):
        e = [l for l in expected if l[0] == kind]
        g = [l for l in got if l[0] == kind]
        if len(e) != len(g):
            print(f"{kind}: expected {len(e)} lines, got {len(g)}")
            bad += 1
        for n, (a, b) in enumerate(zip(e, g)):
            if a != b:
                print(f"{kind} {n}: expected {' '.join(a)}\n{' ' * len(kind)}    got      {' '.join(b)}")
                bad += 1
    print(f"{len(expected)} model lines, {bad} mismatches")
    return 1 if bad else 0


if __name__ == "__main__":
    sys.exit(main())
