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
import gnl_signal as gnl

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[1] / "unit" / "loop"))
sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[1] / "bin"))
import check_loop  # noqa: E402
import e1_loop_figures  # noqa: E402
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

# The loop_bn_30 and loop_e1_bn_30 runs, repeated on the bit-exact model to give the DLL bandwidth at 30 dB-Hz
BANDWIDTH_RUN = dict(cn0=30.0, ms=25000, seed=30)
E1_BANDWIDTH_RUN = dict(cn0=30.0, ms=25000, seed=130)

# An E1 replica more than a third of a chip off has left the BOC main peak
E1_CODE_SLIP = 1 / 3
E1_MODEL_RUNS = 480
E1_SPACINGS = (13, 26, 38, 51, 64, 85)
GRID_PHASES = 8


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
    """The DLL bandwidth that dll_k1 programs. The E1 discriminator is scaled for the filtered BOC peak at
    +-26/256 chip, so at another spacing the loop gain moves with the peak's slope there."""
    bandwidth = truth["loop"]["dll_k1"] * SAMPLES_PER_MS / (2**28 * T_COHERENT)
    if is_e1(truth):
        slope, _ = e1_loop_figures.scale("boc", truth["taps"][2] / 256)
        bandwidth *= slope * loop_model.DISC_E1 / 2**17
    return bandwidth


def is_e1(truth):
    return truth.get("sig", gnl.SIG_CA) != gnl.SIG_CA


def textbook_jitter(truth, bandwidth=None):
    """Noncoherent early-minus-late power DLL jitter in chips, wide front end. On E1 the BOC(1,1) peak
    1 - 3|x| has three times the slope of the C/A triangle, at spacings below half a chip."""
    cn0 = 10 ** (truth["cn0"] / 10)
    spacing = (truth["taps"][2] - truth["taps"][4]) / 256
    if bandwidth is None:
        bandwidth = programmed_bandwidth(truth)
    slope = 3 if is_e1(truth) else 1
    squaring = 1 + 2 / (T_COHERENT * cn0 * (2 - slope * spacing))
    return math.sqrt(bandwidth / (2 * cn0) * spacing / slope * squaring), spacing, bandwidth


def measured_bandwidth(truth):
    """DLL noise bandwidth at 30 dB-Hz on the model that the loop engine matches bit for bit. C/A repeats the
    loop_bn_30 run. E1 repeats the loop_e1_bn_30 run at the test's own taps and loop configuration."""
    if is_e1(truth):
        return e1_bandwidth(truth)
    writer = gen_loop.Writer(loop_model.LoopModel(4, 2))
    rng = np.random.default_rng(BANDWIDTH_RUN["seed"])
    scn = gen_loop.scenario_bandwidth(argparse.Namespace(**BANDWIDTH_RUN), writer, rng)
    channels = scn["channels"]
    bandwidth, _, _ = check_loop.noise_bandwidth(channels, [c["model_upd"] for c in channels])
    return bandwidth


def use_e1_taps(truth):
    # The loop model's E1 channel reads its tap offsets from this module list when it is built and on every dump
    gen_loop.E1_TAP_OFFSETS = [tap / 256 for tap in truth["taps"]]


def e1_bandwidth(truth, run=E1_BANDWIDTH_RUN):
    """Two E1-B and two E1-C channels without a ramp, drawn as loop_e1_bn_30 draws them."""
    use_e1_taps(truth)
    rng = np.random.default_rng(run["seed"])
    sec_code = gen_loop.e1_sec_code(rng)
    writer = gen_loop.Writer(loop_model.LoopModel(4, 2))
    writer.globals(sec_code, gen_loop.E1_SEC_LEN, truth.get("jump_limit", loop_model.JUMP_LIMIT_RESET))
    play = gen_loop.Lockstep(writer)
    channels = []
    for ch in range(4):
        doppler = float(rng.uniform(-4000.0, 4000.0))
        carr, code = gen_loop.e1_start(doppler)
        kind = gnl.SIG_E1B if ch < 2 else gnl.SIG_E1C
        sim = gen_loop.SimE1Channel(rng, ch, kind, run["cn0"], doppler, 0.0, phase=0.0, sec_code=sec_code,
                                    sec_len=gen_loop.E1_SEC_LEN if kind == gnl.SIG_E1C else 0,
                                    sec_phase=int(rng.integers(0, gen_loop.E1_SEC_LEN)))
        channels.append((play.add(sim, 1, carr, code, truth["loop"]), dict(ch=ch, carr=carr, code=code, x=[])))
    for _ in range(run["ms"]):
        for entry, record in channels:
            record["x"].append(entry["sim"].code_err)
            play.step(entry)

    # A channel that loses lock holds its DLL on weak blocks and no longer shows the closed loop, so each
    # channel is measured up to its first unlocked dump or move after the settling second
    records, updates, kept = [], [], []
    for entry, record in channels:
        end = next((n for n, step in enumerate(entry["log"])
                    if n >= check_loop.SETTLE_MS and (not step["locked"] or step["jump"])), run["ms"])
        kept.append(end)
        records.append(dict(record, x=record["x"][:end]))
        updates.append([[carr, code] for carr, code, _, _ in entry["rates"][3:end + 2]])
    bandwidth, _, _ = check_loop.noise_bandwidth(records, updates)
    print(f"E1 DLL bandwidth at 30 dB-Hz on the model {bandwidth:.3f} Hz, channels measured over "
          + ", ".join(str(end) for end in kept) + f" of their {run['ms']} dumps", flush=True)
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


def e1_grid_bias(offset, component, phases=GRID_PHASES, seed=5):
    """Zero of |E|^2 - |L|^2 for noise-free CBOC samples against a replica that is the exact mean of the BOC(1,1)
    waveform over each sample, early and late at +-offset chips, at zero code Doppler, for each grid phase
    (code phase of a sample edge, in quarter chips). A flat stretch gives the middle of its zeros."""
    chips = gnl.e1_code(np.random.default_rng(seed))
    count = 4 * gnl.E1_CHIPS
    taus = np.linspace(-0.1, 0.1, 81)
    zeros = []
    for phase in np.arange(phases) / phases:
        edges = 0.25 * (phase + np.arange(count + 1))
        signal = gnl.e1_interval_mean(chips, edges[:-1], edges[1:], component)

        def power(shift):
            replica = gnl.e1_interval_mean(chips, edges[:-1] + shift, edges[1:] + shift, gnl.SIG_CA)
            return (signal @ replica / count) ** 2

        disc = np.array([power(tau + offset) - power(tau - offset) for tau in taus])
        cross = np.nonzero(np.diff(np.sign(disc)))[0]
        found = [taus[k] - disc[k] * (taus[k + 1] - taus[k]) / (disc[k + 1] - disc[k]) for k in cross]
        zeros.append(float(np.mean(found)) if found else math.nan)
    return np.array(zeros)


def e1_model_runs(truth, runs=E1_MODEL_RUNS, seed=1):
    """The same runs on the bit-exact loop model, with dumps made from the CBOC signal against the BOC(1,1)
    replica (gen_loop's E1 channel). Returns each run's carrier and code slip flags, its move count, the
    code errors of the measured window and, for a run that slips, whether it was locked at the slip and
    whether it had ever been."""
    total = truth["settle_ms"] + truth["ms"]
    use_e1_taps(truth)
    rng = np.random.default_rng(seed)
    slips, code_slips, moves, errors, slip_modes = [], [], [], [], []
    batch = 8
    for first in range(0, runs, batch):
        writer = gen_loop.Writer(loop_model.LoopModel(batch, 1))
        writer.globals(gnl.E1C_SECONDARY, gnl.E1_SEC_CHIPS, truth.get("jump_limit", loop_model.JUMP_LIMIT_RESET))
        play = gen_loop.Lockstep(writer)
        entries = []
        for ch in range(min(batch, runs - first)):
            kind = gnl.SIG_E1B if ch % 2 == 0 else gnl.SIG_E1C
            doppler = float(rng.uniform(-4000.0, 4000.0))
            ramp = truth["ramp"] if rng.integers(0, 2) else -truth["ramp"]
            sim = gen_loop.SimE1Channel(rng, ch, kind, truth["cn0"], doppler, ramp, phase=0.0,
                                        sec_code=gnl.E1C_SECONDARY, sec_len=gnl.E1_SEC_CHIPS,
                                        sec_phase=int(rng.integers(0, gnl.E1_SEC_CHIPS)))
            carr, code = gen_loop.e1_start(doppler)
            entries.append((sim, play.add(sim, 1, carr, code, truth["loop"]), []))
        for _ in range(total):
            for sim, entry, phase in entries:
                play.step(entry)
                phase.append(sim.theta)
        for sim, entry, phase in entries:
            err = np.array([step["err"] for step in entry["log"]])
            dev = np.abs(np.array(phase) - phase[0]) >= SLIP_CYCLES
            slips.append(bool(dev.any()))
            if dev.any():
                locked = [step["locked"] for step in entry["log"]][:int(np.argmax(dev)) + 1]
                slip_modes.append((bool(locked[-1]), any(locked)))
            code_slips.append(bool(np.max(np.abs(err)) >= E1_CODE_SLIP))
            moves.append(sum(step["jump"] for step in entry["log"]))
            errors.append(err[truth["settle_ms"]:])
    return np.array(slips), np.array(code_slips), np.array(moves), np.concatenate(errors), slip_modes


def e1_model_figures(truth, sigma, runs=E1_MODEL_RUNS):
    model_slips, model_code_slips, model_moves, model_errors, slip_modes = e1_model_runs(truth, runs)
    model_rms = float(np.sqrt(np.mean(model_errors**2)))
    print(f"bit-exact loop model on model-made CBOC dumps, {len(model_slips)} runs of "
          f"{truth['settle_ms'] + truth['ms']} ms: {int(np.sum(model_slips))} carrier slips "
          f"({sum(1 for now, ever in slip_modes if not now and ever)} unlocked after a lock, "
          f"{sum(1 for now, ever in slip_modes if not ever)} never locked, "
          f"{sum(1 for now, ever in slip_modes if now)} locked), "
          f"{int(np.sum(model_code_slips))} code slips, {int(np.sum(model_moves))} moves, RMS code error in the "
          f"window {model_rms:.4f} chip, {model_rms / sigma:.2f} x textbook", flush=True)
    return model_slips, model_rms


def e1_model_only(truth, runs):
    """The model's side of the E1 target at the configuration in truth.json, with no simulation, to try
    taps and loop gains before an RTL run."""
    begin = time.process_time()
    bandwidth = measured_bandwidth(truth)
    sigma, spacing, _ = textbook_jitter(truth, bandwidth)
    worst = float(np.max(np.abs(e1_grid_bias(truth["taps"][2] / 256, gnl.SIG_E1C))))
    print(f"taps {','.join(str(tap) for tap in truth['taps'])}, loop "
          + " ".join(f"{key} {value}" for key, value in truth["loop"].items())
          + f", move limit {truth.get('jump_limit', loop_model.JUMP_LIMIT_RESET)}")
    print(f"E1 DLL bandwidth at 30 dB-Hz on the model {bandwidth:.3f} Hz (programmed "
          f"{programmed_bandwidth(truth):.3f} Hz), textbook BOC(1,1) jitter at E-L spacing {spacing:.3f} chip "
          f"{sigma:.4f} chip, limit {JITTER_FACTOR * sigma:.4f} chip, worst E-L grid bias (E1-C) {worst:.4f} chip",
          flush=True)
    slips, rms = e1_model_figures(truth, sigma, runs)
    print(f"model only: {int(np.sum(slips))} of {len(slips)} runs slip, {rms / sigma:.2f} x textbook, "
          f"{time.process_time() - begin:.0f} CPU seconds")
    return 0


def analyse(truth, rows, status, corrs):
    traj = sig.Trajectory(truth["start_sc"], truth["doppler"], truth["ramp"], truth["carrier0"], truth["code0"])
    length = truth.get("code_len", sig.CA_CHIPS)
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
    code_err = np.mod(code - np.mod(traj.code(t), length) + length / 2, length) - length / 2
    carrier = rows[:, 7] + rows[:, 6] / 2**32
    carr_err = carrier - traj.carrier(t + 0.5 / sig.TRACK_RATE)
    offset = round(carr_err[0])
    carr_dev = np.abs(carr_err - offset)
    dopp_err = rows[:, 8] / 2**32 * sig.TRACK_RATE - traj.doppler_at(t)
    window = rows[:, 0] > window_sc
    locked = [c[4] for c in corrs if window_sc < c[1] <= end_sc and not c[3]]
    e1 = {}
    if is_e1(truth):
        # Corr columns 13 to 17: sig quarter jump jump_dir sec_count; meas columns 11 to 13: sig sec_known sec_chip
        own = [c for c in corrs if truth["start_sc"] < c[1] <= end_sc]
        true_code = traj.code(t)
        sec_true = (np.floor(true_code / length).astype(int) + truth["sec_phase"]) % gnl.E1_SEC_CHIPS
        inside = np.abs(np.mod(true_code + 0.5, length) - 0.5) > 0.5
        known = (rows[:, 12] == 1) & inside
        e1 = dict(moves=sum(c[15] for c in own), code_slip=bool(np.max(np.abs(code_err)) >= E1_CODE_SLIP),
                  grid=np.mod(true_code, 0.25) / 0.25, all_err=code_err, window=window,
                  sig_ok=bool(np.all(rows[:, 11] == truth["sig"]) and all(c[13] == truth["sig"] for c in own)),
                  sec_known=float(np.mean(known)) if truth["sig"] == gnl.SIG_E1C else None,
                  sec_wrong=int(np.sum(known & (rows[:, 13] != sec_true))))
    return dict(e1, code_err=code_err[window], carr_dev=carr_dev[window], offset=offset,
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


def e1_diagnostic_figures(truths, results, bandwidth, sigma):
    """The bit-exact loop model's runs and the sample-grid bias, printed beside the target. Neither is part of
    the verdict, and together they take several hundred CPU seconds."""
    truth = truths[0]
    kinds = {t["sig"] for t in truths}
    e1_model_figures(truth, sigma)

    # Early-minus-late bias with the sample grid, passed through a first-order loop of the measured bandwidth
    offset = truth["taps"][2] / 256
    curves = {kind: e1_grid_bias(offset, kind) for kind in kinds}
    phases = np.arange(GRID_PHASES + 1) / GRID_PHASES
    alpha = 4 * bandwidth * T_COHERENT
    residual = []
    for t, r in zip(truths, results):
        curve = np.append(curves[t["sig"]], curves[t["sig"]][0])
        bias = np.interp(r["grid"], phases, curve)
        follow = np.zeros_like(bias)
        for k in range(1, len(bias)):
            follow[k] = follow[k - 1] + alpha * (bias[k] - follow[k - 1])
        residual.append(r["all_err"][r["window"]] - follow[r["window"]])
    residual = np.concatenate(residual)
    worst = [float(np.max(np.abs(e1_grid_bias(step / 256, gnl.SIG_E1C)))) for step in E1_SPACINGS]
    print(f"E-L zero against the grid phase 0 to 7/8 at +-{truth['taps'][2]}/256 (E1-C): "
          + " ".join(f"{v:+.3f}" for v in curves.get(gnl.SIG_E1C, curves[truth["sig"]]))
          + f" chip; RMS code error about that bias {np.sqrt(np.mean(residual**2)):.4f} chip, "
          f"{np.sqrt(np.mean(residual**2)) / sigma:.2f} x textbook")
    print("worst E-L bias over the grid phase (E1-C): "
          + ", ".join(f"+-{step}/256 {value:.4f}" for step, value in zip(E1_SPACINGS, worst)) + " chip")


def e1_target_figures(truths, results, bandwidth, model_figures=False):
    """The tracking target on E1-B and E1-C channels. A slip is a carrier slip, a code error beyond the BOC
    main peak or any half-chip move, in the settling time as well as in the window."""
    print("stream ch sig  doppler  ramp  epochs  code_rms  code_mean  code_max  carr_max  slip  moves  "
          "dopp_rms  locked  cn0  jumps  sec_known")
    names = {gnl.SIG_E1B: "E1-B", gnl.SIG_E1C: "E1-C"}
    for truth, r in zip(truths, results):
        s = r["status"] or [0] * 12
        known = "-" if r["sec_known"] is None else f"{r['sec_known']:.2f}"
        print(f"{truth['stream']:6d} {truth['ch']:2d} {names[truth['sig']]} {truth['doppler']:8.1f} "
              f"{truth['ramp']:5.0f} {len(r['code_err']):7d} {np.sqrt(np.mean(r['code_err']**2)):9.4f} "
              f"{np.mean(r['code_err']):10.4f} {np.max(np.abs(r['code_err'])):9.4f} "
              f"{np.max(r['carr_dev']):9.3f} {'yes' if r['slip'] or r['code_slip'] else 'no':>5s} "
              f"{r['moves']:6d} {r['dopp_rms']:9.2f} {r['locked']:7.2f} {s[3] / 256:4.1f} {s[7]:6d} "
              f"{known:>10s}")

    truth = truths[0]
    errors = np.concatenate([r["code_err"] for r in results])
    settle_errors = np.concatenate([r["settle_code_err"] for r in results])
    rms = float(np.sqrt(np.mean(errors**2)))
    sigma, spacing, _ = textbook_jitter(truth, bandwidth)
    sigma_prog, _, programmed = textbook_jitter(truth)
    slips = sum(r["slip"] for r in results)
    settle_slips = sum(r["settle_slip"] for r in results)
    code_slips = sum(r["code_slip"] for r in results)
    moves = sum(r["moves"] for r in results)
    status_moves = sum((r["status"] or [0] * 12)[7] for r in results)
    sec_wrong = sum(r["sec_wrong"] for r in results)
    kinds = {t["sig"] for t in truths}
    ok_runs = kinds == {gnl.SIG_E1B, gnl.SIG_E1C} and all(r["sig_ok"] for r in results)
    ok_slip = slips == 0 and code_slips == 0 and moves == 0 and status_moves == 0
    ok_rms = rms <= RMS_LIMIT
    ok_jitter = RATIO_FLOOR <= rms / sigma <= JITTER_FACTOR
    ok_sec = sec_wrong == 0
    if model_figures:
        e1_diagnostic_figures(truths, results, bandwidth, sigma)
    print(f"textbook BOC(1,1) DLL jitter, E-L spacing {spacing:.3f} chip, T 1 ms, C/N0 {truth['cn0']:.0f} dB-Hz: "
          f"{sigma:.4f} chip at the measured Bn {bandwidth:.3f} Hz, {sigma_prog:.4f} chip at the programmed "
          f"Bn {programmed:.3f} Hz (dll_k1 {truth['loop']['dll_k1']})")
    print(f"RMS code error over the {truth['settle_ms']} ms of settling: "
          f"{np.sqrt(np.mean(settle_errors**2)):.4f} chip, runs slipping there {settle_slips}")
    e1c = [r["sec_known"] for r in results if r["sec_known"] is not None]
    print(f"E1-C secondary phase known on {100 * np.mean(e1c):.0f}% of the epochs, {sec_wrong} epochs with a "
          f"wrong secondary chip: {'pass' if ok_sec else 'MISS'}; signal types in records: "
          f"{'pass' if ok_runs else 'MISS'}")
    print(f"{len(results)} runs ({sum(t['sig'] == gnl.SIG_E1B for t in truths)} E1-B, "
          f"{sum(t['sig'] == gnl.SIG_E1C for t in truths)} E1-C), {truth['settle_ms']} ms settling then "
          f"{truth['ms']} ms measured, {len(errors)} epochs: carrier slips {slips}, code slips {code_slips}, "
          f"moves {moves} in dumps and {status_moves} in status (target 0): {'pass' if ok_slip else 'MISS'}; "
          f"RMS code error {rms:.4f} chip (target <= {RMS_LIMIT}): {'pass' if ok_rms else 'MISS'}; "
          f"{rms / sigma:.2f} x textbook at the measured Bn (target {RATIO_FLOOR:.2f} to {JITTER_FACTOR}): "
          f"{'pass' if ok_jitter else 'MISS'}; {rms / sigma_prog:.2f} x textbook at the programmed Bn")
    return ok_runs and ok_slip and ok_rms and ok_jitter and ok_sec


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
    parser.add_argument("--model-figures", action="store_true",
                        help="E1 only: also print the bit-exact loop model's runs and the sample-grid bias")
    parser.add_argument("--model-only", type=int, metavar="RUNS",
                        help="E1 only: run the bit-exact loop model this many times and no simulation")
    args = parser.parse_args()
    truths = json.load(open("truth.json"))
    streams = sorted({t["stream"] for t in truths})
    e1 = is_e1(truths[0])
    if args.model_only:
        if not e1:
            raise SystemExit("--model-only takes an E1 truth.json")
        return e1_model_only(truths[0], args.model_only)

    bandwidth = None
    if not args.reuse:
        begin = time.time()
        with concurrent.futures.ThreadPoolExecutor(max_workers=workers()) as pool:
            running = pool.map(run_stream, streams)
            if not args.pullin:
                bandwidth = measured_bandwidth(truths[0])
            times = list(running)
        print(f"{len(streams)} streams ran in {time.time() - begin:.0f} s wall, the longest "
              f"{max(times):.0f} s, {workers()} at a time")
    if bandwidth is None and not args.pullin:
        bandwidth = measured_bandwidth(truths[0])

    outputs = {s: read_output(s) for s in streams}
    results = []
    for truth in truths:
        meas, stat, corr = outputs[truth["stream"]]
        results.append(analyse(truth, meas.get(truth["ch"], []), stat.get(truth["ch"]), corr.get(truth["ch"], [])))
        if results[-1]["offset"] != 0:
            print(f"stream {truth['stream']} ch {truth['ch']}: carr_cycles is {results[-1]['offset']} cycles "
                  f"off the committed phase at the first epoch")
    if args.pullin:
        ok = pullin_figures(truths, results)
    elif e1:
        ok = e1_target_figures(truths, results, bandwidth, args.model_figures)
    else:
        ok = target_figures(truths, results, bandwidth)
    return 0 if ok else 1


if __name__ == "__main__":
    sys.exit(main())
