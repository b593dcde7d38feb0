#!/usr/bin/env python3
"""Check the harness record against the signal's true cell, and against the model where it exists."""

import os
import subprocess
import sys

HERE = os.path.dirname(os.path.abspath(__file__))


def main():
    case, true_bin, true_k, lanes = open("truth.txt").read().split()
    true_bin, true_k, lanes = int(true_bin), int(true_k), int(lanes)
    res = [l.split() for l in open("det_out.txt") if l.startswith("res")][0]
    status = int(res[3])
    ok = True
    if case == "parity":
        ok = status == 0x11
    else:
        peak_bin, peak_k = int(res[8]), int(res[9])
        best = max(range(4), key=lambda i: int(res[10 + 3 * i]))
        peak_bin, peak_k = int(res[8 + 3 * best]), int(res[9 + 3 * best])
        gap = min((peak_bin - true_bin) % 2046, (true_bin - peak_bin) % 2046)
        kgap = min((peak_k - true_k) % 64, (true_k - peak_k) % 64)
        print(f"{case}: status {status}, best peak bin {peak_bin} Doppler {peak_k}, truth {true_bin} {true_k}")
        ok = status == 0x01 and gap <= 1 and kgap <= 1
    if lanes <= 8:
        ok = subprocess.call([sys.executable, os.path.join(HERE, "..", "det", "check_det.py")]) == 0 and ok
    print("harness check " + ("passed" if ok else "failed"))
    return 0 if ok else 1


if __name__ == "__main__":
    sys.exit(main())
