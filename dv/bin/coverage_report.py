#!/usr/bin/env python3
"""Summarize merged line and branch coverage of the RTL from an lcov info file."""

import argparse
import collections
import fnmatch
import pathlib
import sys

ROOT = pathlib.Path(__file__).resolve().parents[2]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("info")
    parser.add_argument("--target", type=float, default=90.0)
    parser.add_argument("--exclude", default=str(ROOT / "dv" / "coverage_exclusions.txt"))
    args = parser.parse_args()

    excluded = []
    path = pathlib.Path(args.exclude)
    if path.exists():
        for line in path.read_text().splitlines():
            line = line.split("#", 1)[0].strip()
            if line:
                excluded.append(line)

    lines = collections.defaultdict(dict)
    branches = collections.defaultdict(dict)
    current = None
    for raw in pathlib.Path(args.info).read_text().splitlines():
        if raw.startswith("SF:"):
            name = pathlib.Path(raw[3:])
            try:
                name = name.resolve().relative_to(ROOT)
            except ValueError:
                pass
            current = str(name) if str(name).startswith("rtl/") else None
        elif current and raw.startswith("DA:"):
            number, hits = raw[3:].split(",")[:2]
            key = int(number)
            lines[current][key] = max(lines[current].get(key, 0), int(hits))
        elif current and raw.startswith("BRDA:"):
            number, block, branch, hits = raw[5:].split(",")
            key = (int(number), block, branch)
            value = 0 if hits == "-" else int(hits)
            branches[current][key] = max(branches[current].get(key, 0), value)

    def keep(name, number):
        return not any(fnmatch.fnmatch(f"{name}:{number}", pattern) or fnmatch.fnmatch(name, pattern)
                       for pattern in excluded)

    total_l = hit_l = total_b = hit_b = 0
    print(f"{'file':45s} {'lines':>12s} {'branches':>12s}")
    for name in sorted(set(lines) | set(branches)):
        fl = [(n, h) for n, h in lines[name].items() if keep(name, n)]
        fb = [(k, h) for k, h in branches[name].items() if keep(name, k[0])]
        tl, hl = len(fl), sum(1 for _, h in fl if h)
        tb, hb = len(fb), sum(1 for _, h in fb if h)
        total_l, hit_l, total_b, hit_b = total_l + tl, hit_l + hl, total_b + tb, hit_b + hb
        print(f"{name:45s} {hl:5d}/{tl:<6d} {hb:5d}/{tb:<6d}")
    line_pct = 100.0 * hit_l / total_l if total_l else 0.0
    branch_pct = 100.0 * hit_b / total_b if total_b else 0.0
    print(f"line coverage {line_pct:.1f}% ({hit_l}/{total_l}), "
          f"branch coverage {branch_pct:.1f}% ({hit_b}/{total_b}), target {args.target:.0f}%")
    ok = total_l > 0 and line_pct >= args.target and (total_b == 0 or branch_pct >= args.target)
    return 0 if ok else 1


if __name__ == "__main__":
    sys.exit(main())
