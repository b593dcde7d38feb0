#!/usr/bin/env python3
"""Runs the tracking streams in parallel and holds the pooled figures to the target."""

import argparse
import concurrent.futures
import json
import math
import os
import pathlib
import subprocess
import sys
import time

import numpy as np

import track_float
import track_signal as sig

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[1] / "unit" / "loop"))
import check_loop  # noqa: E402
import gen_loop  # noqa: E402
import loop_model  # noqa: E402

RMS_LIMIT = 0.05
JITTER_FACTOR = 1.5
RATIO_FLOOR = 1 / 1.5
SLIP_CYCLES = 0.5
SIM_TIMEOUT = 3600
SAMPLES_PER_MS = 4092
T_COHERENT = 1e-3
PULLIN_TOLERANCE = 0.25

# The loop_bn_30 run, repeated on the bit-exact model to give the DLL bandwidth at 30 dB-Hz
BANDWIDTH_RUN = dict(cn0=30.0, ms=25000, seed=30)


def workers():
    return max(1, min(4, int(os.environ.get("TRACK_JOBS", "2"))))


def run_stream(stream):
    log = pathlib.Path(f"stream_{stream:02d}.log")
    begin = time.time()
    with open(log, "w") as out:
        rc = subprocess.run(["obj/sim", f"+STREAM={stream}",
                             f"+verilator+coverage+file+coverage_stream{stream}.dat"],
                            stdout=out, stderr=subprocess.STDOUT, timeout=SIM_TIMEOUT).returncode
    text = log.read_text()
    if rc != 0 or "TEST PASSED" not in text or "TEST FAILED" in text:
        raise RuntimeError(f"stream {stream} failed (exit {rc}), see {log}")
    return time.time() - begin


def programmed_bandwidth(truth):
    return truth["loop"]["dll_k1"] * SAMPLES_PER_MS / (2**28 * T_COHERENT)


def textbook_jitter(truth, bandwidth=None):
    """Noncoherent early-minus-late power DLL jitter in chips, wide front end."""
    cn0 = 10 ** (truth["cn0"] / 10)
    spacing = (truth["taps"][2] - truth["taps"][4]) / 256
    if bandwidth is None:
        bandwidth = programmed_bandwidth(truth)
    squaring = 1 + 2 / (T_COHERENT * cn0 * (2 - spacing))
    return math.sqrt(bandwidth / (2 * cn0) * spacing * squaring), spacing, bandwidth


def measured_bandwidth():
    """DLL noise bandwidth of the loop_bn_30 run, on the model that the loop engine matches bit for bit."""
    model = loop_model.LoopModel(4, 2)
    writer = gen_loop.Writer(model)
    rng = np.random.default_rng(BANDWIDTH_RUN["seed"])
    scn = gen_loop.scenario_bandwidth(argparse.Namespace(**BANDWIDTH_RUN), writer, rng)
    channels = scn["channels"]
    bandwidth, _, _ = check_loop.noise_bandwidth(channels, [c["model_upd"] for c in channels])
    return bandwidth


def read_output(stream):
    meas, stat, corr = {}, {}, {}
    for line in open(f"stream_{stream:02d}.out"):
        f = line.split()
        if f[0] == "M":
            meas.setdefault(int(f[2]), []).append([int(v) for v in f[1:]])
        elif f[0] == "S":
            stat[int(f[1])] = [int(v) for v in f[2:]]
        elif f[0] == "C":
            corr.setdefault(int(f[1]), []).append([int(v) for v in f[2:]])
    return meas, stat, corr


def analyse(truth, rows, status, corrs):
    traj = sig.Trajectory(truth["start_sc"], truth["doppler"], truth["ramp"], truth["carrier0"], truth["code0"])
    settle = truth.get("settle_ms", 0)
    ms_sc = sig.MS_PAIRS * sig.PAIR_SC
    end_sc = truth["start_sc"] + (settle + truth["ms"]) * ms_sc
    window_sc = truth["start_sc"] + settle * ms_sc
    rows = np.array([r for r in rows if truth["start_sc"] < r[0] <= end_sc], dtype=np.float64)
    if len(rows) < settle + truth["ms"]:
        raise SystemExit(f"stream {truth['stream']} channel {truth['ch']}: {len(rows)} epochs "
                         f"of {settle + truth['ms']}")

    # Columns: sc ch gen band code_chip code_frac carr_phase carr_cycles carr_rate code_rate ms_count
    t = rows[:, 0] / sig.SC_PER_SAMPLE / sig.TRACK_RATE
    code = rows[:, 4] + rows[:, 5] / 2**32
    code_err = np.mod(code - np.mod(traj.code(t), sig.CA_CHIPS) + sig.CA_CHIPS / 2, sig.CA_CHIPS) - sig.CA_CHIPS / 2
    carrier = rows[:, 7] + rows[:, 6] / 2**32
    carr_err = carrier - traj.carrier(t + 0.5 / sig.TRACK_RATE)
    offset = round(carr_err[0])
    carr_dev = np.abs(carr_err - offset)
    dopp_err = rows[:, 8] / 2**32 * sig.TRACK_RATE - traj.doppler_at(t)
    window = rows[:, 0] > window_sc
    locked = [c[4] for c in corrs if window_sc < c[1] <= end_sc and not c[3]]
    return dict(code_err=code_err[window], carr_dev=carr_dev[window], offset=offset,
                settle_code_err=code_err[~window], slip=bool(np.max(carr_dev) >= SLIP_CYCLES),
                settle_slip=bool(np.max(carr_dev[~window], initial=0.0) >= SLIP_CYCLES),
                dopp_rms=float(np.sqrt(np.mean(dopp_err[window] ** 2))), status=status,
                locked=float(np.mean(locked)) if locked else 0.0)


def target_figures(truths, results, bandwidth):
    """The tracking target over the window that follows each run's settling time."""
    print("stream ch prn  doppler  ramp  epochs  code_rms  code_mean  code_max  carr_max  slip  "
          "dopp_rms  locked  cn0  slips")
    for truth, r in zip(truths, results):
        s = r["status"] or [0] * 7
        print(f"{truth['stream']:6d} {truth['ch']:2d} {truth['prn']:3d} {truth['doppler']:8.1f} "
              f"{truth['ramp']:5.0f} {len(r['code_err']):7d} {np.sqrt(np.mean(r['code_err']**2)):9.4f} "
              f"{np.mean(r['code_err']):10.4f} {np.max(np.abs(r['code_err'])):9.4f} "
              f"{np.max(r['carr_dev']):9.3f} {'yes' if r['slip'] else 'no':>5s} {r['dopp_rms']:9.2f} "
              f"{r['locked']:7.2f} {s[3] / 256:4.1f} {s[4]:6d}")

    truth = truths[0]
    errors = np.concatenate([r["code_err"] for r in results])
    settle_errors = np.concatenate([r["settle_code_err"] for r in results])
    rms = float(np.sqrt(np.mean(errors**2)))
    sigma, spacing, _ = textbook_jitter(truth, bandwidth)
    sigma_prog, _, programmed = textbook_jitter(truth)
    slips = sum(r["slip"] for r in results)
    settle_slips = sum(r["settle_slip"] for r in results)
    ok_slip = slips == 0
    ok_rms = rms <= RMS_LIMIT
    ok_jitter = RATIO_FLOOR <= rms / sigma <= JITTER_FACTOR
    model_slips, model_errors = track_float.predict(truth["loop"], spacing, truth["cn0"], truth["ms"],
                                                    abs(truth["ramp"]), settle_ms=truth["settle_ms"])
    print(f"floating-point loop model, {len(model_slips)} runs of {truth['settle_ms'] + truth['ms']} ms: "
          f"{100 * np.mean(model_slips):.1f}% of runs slip, RMS code error in the window "
          f"{np.sqrt(np.mean(model_errors**2)):.4f} chip")
    print(f"textbook DLL jitter, E-L spacing {spacing:.2f} chip, T 1 ms, C/N0 {truth['cn0']:.0f} dB-Hz: "
          f"{sigma:.4f} chip at the measured Bn {bandwidth:.3f} Hz, {sigma_prog:.4f} chip at the programmed "
          f"Bn {programmed:.3f} Hz (dll_k1 {truth['loop']['dll_k1']})")
    print(f"RMS code error over the {truth['settle_ms']} ms of settling: "
          f"{np.sqrt(np.mean(settle_errors**2)):.4f} chip, runs slipping there {settle_slips}")
    print(f"{len(results)} runs, {truth['settle_ms']} ms settling then {truth['ms']} ms measured, "
          f"{len(errors)} epochs: cycle slips {slips} (target 0): {'pass' if ok_slip else 'MISS'}; "
          f"RMS code error {rms:.4f} chip (target <= {RMS_LIMIT}): {'pass' if ok_rms else 'MISS'}; "
          f"{rms / sigma:.2f} x textbook at the measured Bn (target {RATIO_FLOOR:.2f} to {JITTER_FACTOR}): "
          f"{'pass' if ok_jitter else 'MISS'}; {rms / sigma_prog:.2f} x textbook at the programmed Bn")
    return ok_slip and ok_rms and ok_jitter


def pullin_figures(truths, results):
    """A DLL started off the code phase must close the error as a first-order loop of its programmed bandwidth."""
    ok = True
    _, spacing, bandwidth = textbook_jitter(truths[0])
    for truth, r in zip(truths, results):
        first = r["code_err"][0]
        tail = r["code_err"][-5:]
        last = float(np.mean(tail))
        ages = truth["ms"] - np.arange(len(tail))[::-1]
        first_order = float(np.mean(truth["code_offset"] * np.exp(-4 * bandwidth * ages * T_COHERENT)))
        _, model = track_float.predict(truth["loop"], spacing, truth["cn0"], truth["ms"], abs(truth["ramp"]),
                                       runs=200, seed=truth["ch"], code_start=-truth["code_offset"])
        expected = -float(np.mean(model[-5:]))
        agrees = abs(last - first_order) <= PULLIN_TOLERANCE * abs(first_order)
        ok &= agrees
        print(f"stream {truth['stream']} ch {truth['ch']}: replica minus truth {first:+.3f} chip after 1 ms, "
              f"{last:+.3f} after {truth['ms']} ms; first-order loop at Bn {bandwidth:.3f} Hz {first_order:+.3f} "
              f"(tolerance {PULLIN_TOLERANCE:.0%}), floating-point model {expected:+.3f}: "
              f"{'pass' if agrees else 'MISS'}")
    return ok


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--pullin", action="store_true", help="check code pull-in instead of the target")
    parser.add_argument("--reuse", action="store_true", help="analyse the outputs already present")
    args = parser.parse_args()
    truths = json.load(open("truth.json"))
    streams = sorted({t["stream"] for t in truths})

    bandwidth = None
    if not args.reuse:
        begin = time.time()
        with concurrent.futures.ThreadPoolExecutor(max_workers=workers()) as pool:
            running = pool.map(run_stream, streams)
            if not args.pullin:
                bandwidth = measured_bandwidth()
            times = list(running)
        print(f"{len(streams)} streams ran in {time.time() - begin:.0f} s wall, the longest "
              f"{max(times):.0f} s, {workers()} at a time")
    if bandwidth is None and not args.pullin:
        bandwidth = measured_bandwidth()

    outputs = {s: read_output(s) for s in streams}
    results = []
    for truth in truths:
        meas, stat, corr = outputs[truth["stream"]]
        results.append(analyse(truth, meas.get(truth["ch"], []), stat.get(truth["ch"]), corr.get(truth["ch"], [])))
        if results[-1]["offset"] != 0:
            print(f"stream {truth['stream']} ch {truth['ch']}: carr_cycles is {results[-1]['offset']} cycles "
                  f"off the committed phase at the first epoch")
    ok = pullin_figures(truths, results) if args.pullin else target_figures(truths, results, bandwidth)
    return 0 if ok else 1


if __name__ == "__main__":
    sys.exit(main())
