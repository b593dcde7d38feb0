#!/usr/bin/env python3
"""Runs the remaining trials of a statistics test in parallel and checks its figure."""

import argparse
import concurrent.futures
import fcntl
import hashlib
import json
import math
import os
import pathlib
import shlex
import subprocess
import sys

import numpy as np

HERE = pathlib.Path(__file__).resolve().parent
ROOT = HERE.parents[1]
sys.path.insert(0, str(ROOT / "dv" / "bin"))
sys.path.insert(0, str(HERE))

import run_tests  # noqa: E402
import stats_signal as sig  # noqa: E402

ACQ_VERIFIED = 0x01
DETECTION_TARGET = 0.90
CYCLE_TARGET = 390_000
CROSSING_TOLERANCE = 0.25
CROSSING_MIN_CELLS = 100_000
CELLS_PER_SEARCH = 2 * sig.CODE_CHIPS * 64
SIM_TIMEOUT = 3600


def workers():
    return max(1, int(os.environ.get("STATS_JOBS", "3")))


def filelist_sources(path):
    files = [path]
    lines = [line.strip() for line in path.read_text().splitlines() if line.strip()]
    index = 0
    while index < len(lines):
        line = lines[index]
        if line.startswith("-F"):
            target = line[2:].strip() or lines[index + 1]
            files += filelist_sources((path.parent / target).resolve())
        elif not line.startswith(("-", "+")):
            files.append((path.parent / line).resolve())
        index += 1
    return files


def cached_harness(top, filelist):
    """Builds a harness once per source state, shared by the tests that need it."""
    filelist = (ROOT / filelist).resolve()
    build = run_tests.verilator_cmd("lto")
    digest = hashlib.sha1(" ".join(build + [top]).encode())
    for source in filelist_sources(filelist):
        digest.update(str(source).encode())
        digest.update(source.read_bytes())
    cache = ROOT / "build" / "stats_cache"
    cache.mkdir(parents=True, exist_ok=True)
    work = cache / f"{top}-{digest.hexdigest()[:16]}"
    sim = work / "obj" / "sim"
    with open(cache / f"{top}.lock", "w") as lock:
        fcntl.flock(lock, fcntl.LOCK_EX)
        if not sim.exists():
            work.mkdir(exist_ok=True)
            cmd = build + ["--top-module", top, "-Mdir", str(work / "obj"), "-o", "sim", "-F", str(filelist)]
            with open(work / "build.log", "w") as log:
                if subprocess.run(cmd, cwd=work, stdout=log, stderr=subprocess.STDOUT).returncode != 0:
                    sys.exit(f"harness build failed, see {work / 'build.log'}")
    return sim


def acq_harness():
    """The acquisition harness that the test runner built for this test, else one built here."""
    if os.environ.get("HARNESS_SIM"):
        return pathlib.Path(os.environ["HARNESS_SIM"])
    return cached_harness("tb_stats_acq", "dv/stats/tb_stats_acq.f")


def run_sim(sim, args, log):
    with open(log, "w") as out:
        rc = subprocess.run([str(sim)] + args, stdout=out, stderr=subprocess.STDOUT,
                            timeout=SIM_TIMEOUT).returncode
    text = pathlib.Path(log).read_text()
    if rc != 0 or "TEST PASSED" not in text or "TEST FAILED" in text:
        raise RuntimeError(f"simulation failed (exit {rc}), see {log}")


def acq_shards(sim, first, count):
    """Runs job lines first to first+count-1 in up to workers() harness processes."""
    if count <= 0:
        return []
    shards = min(workers(), count)
    bounds = np.linspace(first, first + count, shards + 1).astype(int)
    outs = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=shards) as pool:
        futures = []
        for k in range(shards):
            out = f"results_shard{k}.txt"
            outs.append(out)
            futures.append(pool.submit(run_sim, sim, [f"+FIRST={bounds[k]}",
                                                      f"+COUNT={bounds[k + 1] - bounds[k]}",
                                                      f"+OUT={out}",
                                                      f"+verilator+coverage+file+coverage_shard{k}.dat"],
                                    f"shard{k}.log"))
        for fut in futures:
            fut.result()
    return outs


def fe_trials(sim, truths, plusargs):
    """One run of the sample path harness over consecutive trials, one per path."""
    import gen_fe_trials
    for t in truths:
        gen_fe_trials.write_adc(t["case"], t["seed"], t["trial"], t["cn0"], t["present"])
    first = truths[0]["trial"]
    try:
        run_sim(sim, [f"+TRIAL={first}", f"+COUNT={len(truths)}"] + plusargs, f"fe_{first:04d}.log")
    finally:
        for t in truths:
            os.remove(gen_fe_trials.adc_name(t["trial"]))


def fe_groups(truths):
    """Trials in runs of the harness's paths, the first run being the test's own simulation."""
    import gen_fe_trials
    size = gen_fe_trials.HARNESS_PATHS
    return [truths[k:k + size] for k in range(0, len(truths), size)]


def read_results(paths):
    rows = {}
    for path in paths:
        for line in open(path):
            f = [int(v) for v in line.split()]
            if not f:
                continue
            peaks = [tuple(f[12 + 3 * k:15 + 3 * k]) for k in range(4)]
            rows[f[0]] = dict(status=f[1], saturated=f[3], floor=f[5], threshold=f[6], crossings=f[7],
                              tests_run=f[8], tests_passed=f[9], peaks_verified=f[10], cycles=f[11],
                              peaks=peaks)
    return rows


def verified_peak(row):
    """Peaks are verified largest first, so the verified one is found by value order."""
    if row["status"] != ACQ_VERIFIED or row["peaks_verified"] < 1:
        return None
    listed = [(p[2], -k, p) for k, p in enumerate(row["peaks"]) if p[2] > 0]
    listed.sort(reverse=True)
    if row["peaks_verified"] > len(listed):
        return None
    return listed[row["peaks_verified"] - 1][2]


def circular_gap(a, b, size):
    gap = (a - b) % size
    return min(gap, size - gap)


def detection(truths, rows, label):
    bins = 2 * sig.CODE_CHIPS
    hits = 0
    false_verified = 0
    lines = []
    for truth in truths:
        row = rows.get(truth["trial"])
        if row is None:
            sys.exit(f"trial {truth['trial']} has no result")
        peak = verified_peak(row)
        code_true = round(truth["code_bin"]) % bins
        dopp_true = round(truth["dopp_bin"])
        hit = (peak is not None and circular_gap(peak[0], code_true, bins) <= 1
               and abs(peak[1] - dopp_true) <= 1)
        hits += hit
        false_verified += peak is not None and not hit
        outcome = "hit" if hit else "MISS" if peak is None else "MISS false verified"
        lines.append(f"{truth['trial']:4d} prn {truth['prn']:2d} bin {truth['code_bin']:7.1f} "
                     f"dopp {truth['dopp_bin']:6.1f} -> status {row['status']} peak {peak} "
                     f"peaks_verified {row['peaks_verified']} cycles {row['cycles']} {outcome}")
    pathlib.Path("trials.txt").write_text("\n".join(lines) + "\n")
    for line in lines:
        if "MISS" in line:
            print(line)
    rate = hits / len(truths)
    cycles = [rows[t["trial"]]["cycles"] for t in truths]
    ok = rate >= DETECTION_TARGET
    print(f"{label}: detection {hits}/{len(truths)} = {100 * rate:.1f}% (target >= 90%), "
          f"false peaks verified {false_verified}/{len(truths)}, "
          f"cycles per PRN mean {np.mean(cycles):.0f} max {max(cycles)} (target <= {CYCLE_TARGET}): "
          f"{'pass' if ok else 'MISS'}")
    return ok, rate


def false_verification(truths, rows, label):
    """Noise-only trials: peaks verified against the closed form of the detection specification."""
    from scipy.stats import binom
    import false_verify
    tested = 0
    verified = 0
    lines = []
    for truth in truths:
        row = rows.get(truth["trial"])
        if row is None:
            sys.exit(f"trial {truth['trial']} has no result")
        tested += row["peaks_verified"]
        peak = verified_peak(row)
        verified += peak is not None
        lines.append(f"{truth['trial']:4d} prn {truth['prn']:2d} absent -> status {row['status']} "
                     f"peaks {[p[:2] for p in row['peaks']]} tested {row['peaks_verified']} "
                     f"tests passed {row['tests_passed']}{' FALSE VERIFIED ' + str(peak) if peak else ''}")
    pathlib.Path("trials.txt").write_text("\n".join(lines) + "\n")
    for line in lines:
        if "FALSE" in line:
            print(line)
    a_tests, b_needed, v_ms = truths[0].get("tests", (3, 2, 3))
    p_false = false_verify.false_verification(truths[0]["alpha"], a_tests, b_needed, v_ms)
    limit = int(binom.ppf(0.999, tested, p_false))
    ok = verified <= limit
    print(f"{label}: {verified} of {tested} noise-only peaks verified, closed form {p_false:.3e} per peak, "
          f"at most {limit} expected at 99.9%: {'pass' if ok else 'MISS'}")

    # Noise that repeats every millisecond breaks the closed form
    steady = [false_verify.steady_cells(sig.snapshot_levels(sig.read_snapshot(f"snap_{t['trial']:04d}.hex")),
                                        t["prn"]) for t in truths]
    steady_limit = false_verify.STEADY_MARGIN * false_verify.steady_expected()
    steady_ok = max(steady) <= steady_limit
    print(f"cells above {false_verify.STEADY_LEVEL:g} floors over {false_verify.STEADY_MS} ms per snapshot: "
          f"{steady}, closed form {false_verify.steady_expected():.1f}, limit {steady_limit:.0f}: "
          f"{'pass' if steady_ok else 'MISS'}")
    return ok and steady_ok


def snapshot_offset(trial):
    """Power of a snapshot's mean against its variance in dB. An offset repeats in every millisecond
    and correlates with the code like a weak signal, so verification cannot reject it."""
    levels = sig.snapshot_levels(sig.read_snapshot(f"snap_{trial:04d}.hex"))
    mean = levels.mean()
    return 10 * math.log10(max(abs(mean) ** 2, 1e-12) / np.var(levels))


def snapshot_truth(truths):
    """Adds the code and Doppler bins of a sample path snapshot from its time mark and capture SC."""
    for truth in truths:
        log = dict(line.split(None, 1) for line in open(f"fe_{truth['trial']:04d}.txt"))
        start_index = int(log["cap_sc"]) - int(log["mark_sc"]) + int(log["mark_index"])
        truth["code_bin"], truth["dopp_bin"] = sig.truth_bins(truth, start_index / sig.ADC_RATE)
        truth["fe"] = {k: v.strip() for k, v in log.items()}


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("kind", choices=("detect", "crossing", "cycles", "tone", "pulse"))
    parser.add_argument("--fe-plusargs", default="")
    parser.add_argument("--model", action="store_true", help="print the float model prediction too")
    parser.add_argument("--standalone", action="store_true",
                        help="sample path trials outside the test runner: build the harness and run the first "
                        "trials too")
    args = parser.parse_args()

    truths = json.load(open("truth.json"))
    count = len(truths)

    if args.kind == "detect":
        outs = acq_shards(pathlib.Path("obj/sim").resolve(), 1, count - 1)
        rows = read_results(["results.txt"] + outs)
        ok, rate = detection(truths, rows, f"40 dB-Hz, NC 10, {count} trials")
        if args.model:
            import model_detect
            model_detect.report(truths, rate)
        return 0 if ok else 1

    if args.kind == "crossing":
        rows = read_results(["results.txt"])
        if not rows:
            sys.exit("crossing rate: no search record")
        cells = CELLS_PER_SEARCH * len(rows)
        crossings = sum(r["crossings"] for r in rows.values())
        expected = np.mean([math.exp(-r["threshold"] / r["floor"]) for r in rows.values()])
        rate = crossings / cells
        ratio = rate / expected
        ok = abs(ratio - 1) <= CROSSING_TOLERANCE and cells >= CROSSING_MIN_CELLS
        for trial, r in sorted(rows.items()):
            print(f"trial {trial}: floor {r['floor']} threshold {r['threshold']} "
                  f"R/floor {r['threshold'] / r['floor']:.4f} crossings {r['crossings']}")
        print(f"crossing rate NC 1: {crossings}/{cells} = {rate:.5f}, exp(-R/2sigma^2) = {expected:.5f}, "
              f"ratio {ratio:.3f} (target within 25% over >= 100,000 cells): {'pass' if ok else 'MISS'}")
        return 0 if ok else 1

    if args.kind == "cycles":
        rows = read_results(["results.txt"])
        if len(rows) != count:
            sys.exit("throughput: a search record is missing")
        worst = 0
        for truth in truths:
            r = rows[truth["trial"]]
            worst = max(worst, r["cycles"])
            print(f"trial {truth['trial']} ({'signal' if truth['present'] else 'absent PRN'}): "
                  f"status {r['status']}, {r['peaks_verified']} peaks verified, {r['cycles']} cycles")
        ok = worst <= CYCLE_TARGET
        print(f"acquisition cycles per PRN, NC 10 full range: worst {worst} (target <= {CYCLE_TARGET}): "
              f"{'pass' if ok else 'MISS'}")
        return 0 if ok else 1

    # Sample path trials, then the acquisition harness on their snapshots
    fe_sim = pathlib.Path("obj/sim").resolve()
    groups = fe_groups(truths)[1:]
    if args.standalone:
        fe_sim = cached_harness("tb_stats_fe", "dv/stats/tb_stats_fe.f")
        groups = fe_groups(truths)
    plusargs = shlex.split(args.fe_plusargs)
    acq_sim = acq_harness()
    with concurrent.futures.ProcessPoolExecutor(max_workers=workers()) as pool:
        futures = [pool.submit(fe_trials, fe_sim, group, plusargs) for group in groups]
        for fut in futures:
            fut.result()
    outs = acq_shards(acq_sim, 0, count)
    rows = read_results(outs)
    if not any(t["present"] for t in truths):
        return 0 if false_verification(truths, rows, f"{args.kind}, noise only, {count} trials") else 1
    snapshot_truth(truths)
    ok, _ = detection(truths, rows, f"42 dB-Hz with {args.kind}, NC 10, {count} trials")
    depth = [int(t["fe"]["notch_depth"].split()[0]) for t in truths]
    blanked = [int(t["fe"]["blank_count"]) for t in truths]
    print(f"notch 0 depth mean {np.mean(depth) * 0.01176:.1f} dB, blanked samples mean {np.mean(blanked):.0f}")
    offset = [snapshot_offset(t["trial"]) for t in truths]
    print(f"snapshot DC power against the rest, mean {np.mean(offset):.1f} dB, worst {max(offset):.1f} dB")
    return 0 if ok else 1


if __name__ == "__main__":
    sys.exit(main())
