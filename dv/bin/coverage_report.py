#!/usr/bin/env python3
"""Line, branch and cover-point coverage of the RTL from the tests' coverage databases."""

import argparse
import collections
import pathlib
import re
import shlex
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT / "dv" / "bin"))
import run_tests  # noqa: E402

# Parameters whose non-default values remove or add RTL
BUILD_PARAMS = ("-GEN_L5=0", "-GEN_MPMON=0")
COVER_SCOPE = "u_cover"


def parse_exclusions(path):
    """Each line is a pattern (file, file:line or file:first-last) and its reason."""
    rules = []
    for number, raw in enumerate(path.read_text().splitlines(), 1):
        line = raw.strip()
        if not line or line.startswith("#"):
            continue
        words = line.split(None, 1)
        if len(words) < 2:
            sys.exit(f"{path}:{number}: exclusion without a reason")
        match = re.fullmatch(r"(rtl/[^:]+)(?::(\d+)(?:-(\d+))?)?", words[0])
        if not match:
            sys.exit(f"{path}:{number}: cannot read {words[0]!r}")
        name, first, last = match.group(1), match.group(2), match.group(3)
        first = int(first) if first else None
        last = int(last) if last else first
        rules.append(dict(text=words[0], name=name, first=first, last=last, reason=words[1],
                          lines=0, branches=0))
    return rules


def read_info(path):
    lines = collections.defaultdict(dict)
    branches = collections.defaultdict(dict)
    current = None
    for raw in path.read_text().splitlines():
        if raw.startswith("SF:"):
            # Builds name their sources from the repository root
            name = ROOT / raw[3:]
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
    return lines, branches


def write_info(dat_files, out):
    cmd = ["verilator_coverage", "--write-info", str(out)] + [str(f) for f in dat_files]
    try:
        result = subprocess.run(cmd, capture_output=True, text=True)
    except FileNotFoundError:
        sys.exit("coverage: verilator_coverage not found")
    if result.returncode != 0 or not out.exists():
        sys.exit(f"coverage: verilator_coverage failed\n{result.stdout}{result.stderr}")


def cover_points(dat_files):
    """Hit counts of the testbench cover properties, summed over every test."""
    points = collections.Counter()
    for path in dat_files:
        for raw in path.read_text(errors="replace").splitlines():
            if not raw.startswith("C '"):
                continue
            key, _, count = raw[3:].rpartition("' ")
            fields = dict(item.split("\x02", 1) for item in key.split("\x01")[1:] if "\x02" in item)
            if not fields.get("page", "").startswith("v_user") or COVER_SCOPE not in fields.get("h", ""):
                continue
            points[fields.get("o", fields["h"])] += int(count)
    return points


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", required=True, help="folder of the coverage run")
    parser.add_argument("--target", type=float, default=90.0)
    parser.add_argument("--exclude", default=str(ROOT / "dv" / "coverage_exclusions.txt"))
    parser.add_argument("--plain-dir", action="append", default=[],
                        help="tests of DIR/tests.txt ran without counters and are left out, "
                             "as are those of any line with counters=no")
    args = parser.parse_args()
    build = pathlib.Path(args.build).resolve()

    # Every test that ran must have left its database
    plain = {d.rstrip("/") for d in args.plain_dir}
    manifest = {t["name"]: t for t in run_tests.find_tests([], skip=plain) if t.get("counters", "yes") == "yes"}
    known = run_tests.known_failures()
    default_dats, other_dats, missing = [], [], []
    for run_log in sorted(build.glob("*/run.log")):
        name = run_log.parent.name
        if name not in manifest:
            continue
        dat = run_log.parent / "coverage.dat"
        if not dat.exists():
            if name in known:
                print(f"coverage: {name} left out, a known failure that left no database")
            else:
                missing.append(name)
            continue
        flags = shlex.split(manifest[name].get("vflags", ""))
        (other_dats if any(f in flags for f in BUILD_PARAMS) else default_dats).append(dat)
    if missing:
        sys.exit(f"coverage: no coverage database from {', '.join(missing)}")
    if not default_dats:
        sys.exit("coverage: no coverage database found")

    write_info(default_dats, build / "default.info")
    lines, branches = read_info(build / "default.info")
    other_lines, other_branches = {}, {}
    if other_dats:
        write_info(other_dats, build / "other.info")
        other_lines, other_branches = read_info(build / "other.info")

    # Hits from the L1-only and no-monitor builds count on the lines they share
    only_other_lines = only_other_branches = 0
    for name, table in other_lines.items():
        for key, hits in table.items():
            if key in lines.get(name, {}):
                lines[name][key] = max(lines[name][key], hits)
            else:
                only_other_lines += 1
    for name, table in other_branches.items():
        for key, hits in table.items():
            if key in branches.get(name, {}):
                branches[name][key] = max(branches[name][key], hits)
            else:
                only_other_branches += 1

    rules = parse_exclusions(pathlib.Path(args.exclude))

    def excluded(name, number, is_branch):
        for rule in rules:
            if rule["name"] == name and (rule["first"] is None or rule["first"] <= number <= rule["last"]):
                rule["branches" if is_branch else "lines"] += 1
                return True
        return False

    total_l = hit_l = total_b = hit_b = 0
    misses = []
    print(f"{'file':40s} {'lines':>13s} {'branches':>13s}")
    for name in sorted(set(lines) | set(branches)):
        kept_l = {n: h for n, h in lines[name].items() if not excluded(name, n, False)}
        kept_b = {k: h for k, h in branches[name].items() if not excluded(name, k[0], True)}
        tl, hl = len(kept_l), sum(1 for h in kept_l.values() if h)
        tb, hb = len(kept_b), sum(1 for h in kept_b.values() if h)
        total_l, hit_l, total_b, hit_b = total_l + tl, hit_l + hl, total_b + tb, hit_b + hb
        print(f"{name:40s} {hl:6d}/{tl:<6d} {hb:6d}/{tb:<6d}")
        missed = sorted({n for n, h in kept_l.items() if not h} | {k[0] for k, h in kept_b.items() if not h})
        if missed:
            misses.append(f"{name}: " + " ".join(str(n) for n in missed))
    (build / "missed_lines.txt").write_text("\n".join(misses) + "\n")

    print()
    print("Exclusions")
    for rule in rules:
        print(f"  {rule['text']:32s} {rule['lines']:4d} lines {rule['branches']:4d} branches  {rule['reason']}")
    stale = [r["text"] for r in rules if r["lines"] == 0 and r["branches"] == 0]
    print(f"  {only_other_lines} lines and {only_other_branches} branches exist only in the L1-only or "
          f"no-monitor builds, which the default build removes")

    points = cover_points(default_dats + other_dats)
    print()
    print("Cover points")
    for name in sorted(points):
        print(f"  {points[name]:10d}  {name}")
    missed_points = [n for n, h in points.items() if h == 0]

    line_pct = 100.0 * hit_l / total_l if total_l else 0.0
    branch_pct = 100.0 * hit_b / total_b if total_b else 0.0
    print()
    print(f"line coverage {line_pct:.1f}% ({hit_l}/{total_l}), "
          f"branch coverage {branch_pct:.1f}% ({hit_b}/{total_b}), "
          f"cover points {len(points) - len(missed_points)}/{len(points)}, from {len(default_dats)} default-build "
          f"and {len(other_dats)} other-build tests")
    problems = []
    if line_pct < args.target:
        problems.append(f"line coverage below {args.target:.0f}%")
    if branch_pct < args.target:
        problems.append(f"branch coverage below {args.target:.0f}%")
    if not points:
        problems.append("no cover points found")
    if missed_points:
        problems.append(f"cover points never reached: {', '.join(sorted(missed_points))}")
    if stale:
        problems.append(f"exclusions that match nothing: {', '.join(stale)}")
    if problems:
        print("coverage target NOT met: " + "; ".join(problems))
        return 1
    print(f"coverage target met ({args.target:.0f}% of lines and branches, every cover point)")
    return 0


if __name__ == "__main__":
    sys.exit(main())
