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
