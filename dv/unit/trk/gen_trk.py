#!/usr/bin/env python3
"""Stimulus and expected results for the gnl_trk unit tests."""

import argparse
import json
import math
import pathlib
import random
import sys

import numpy as np

import trk_model as tm

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[2] / "model"))
import gnl_signal as sig  # noqa: E402

M32 = (1 << 32) - 1
L1_FS = 4.092e6
L5_FS = 20.46e6

# C/A code phase selector taps (G2 outputs), PRN 1 to 10
CA_TAPS = [(2, 6), (3, 7), (4, 8), (5, 9), (1, 9), (2, 10), (1, 8), (2, 9), (3, 10), (2, 3)]


def ca_code(prn):
    g1 = [1] * 10
    g2 = [1] * 10
    t1, t2 = CA_TAPS[prn - 1]
    out = []
    for _ in range(1023):
        out.append(g1[9] ^ g2[t1 - 1] ^ g2[t2 - 1])
        f1 = g1[2] ^ g1[9]
        f2 = g2[1] ^ g2[2] ^ g2[5] ^ g2[7] ^ g2[8] ^ g2[9]
        g1 = [f1] + g1[:9]
        g2 = [f2] + g2[:9]
    return out


def quantize(x):
    """3-bit sign and magnitude, odd levels, one level step is 2 units."""
    q = np.clip(np.floor(x / 2.0), -4, 3).astype(int)
    lvl = 2 * q + 1
    sign = (lvl < 0).astype(int)
    mag = (np.abs(lvl) - 1) // 2
    return sign, mag


class Band:
    def __init__(self, band, samples_per_pair, fs):
        self.band = band
        self.sp = samples_per_pair
        self.fs = fs
        self.samples_i = None
        self.samples_q = None

    def make_signal(self, n_samples, sources, noise, seed):
        """sources: list of (code bits, code phase chips at sample 0, chips per sample,
        carrier cycles per sample, amplitude, E1 settings or None)."""
        rng = np.random.default_rng(seed)
        sub = 10 if self.band == 0 else 2
        k = np.arange(n_samples * sub) / sub
        x = np.zeros(n_samples * sub, dtype=complex)
        for code, tau0, rate, fd, amp, e1 in sources:
            code = np.asarray(code)
            if e1:
                # CBOC averaged over each input interval, as the front end and decimator see it
                start = tau0 + k * rate
                val = sig.e1_interval_mean(code, start, start + rate / sub, e1["sig"], e1.get("symbols"),
                                           e1.get("secondary"))
            else:
                chip = np.floor(tau0 + k * rate).astype(np.int64) % len(code)
                val = 1 - 2 * code[chip]
            x += amp * val * np.exp(2j * np.pi * fd * k)
        x = x.reshape(n_samples, sub).mean(axis=1)
        if noise > 0:
            x = x + noise * (rng.standard_normal(n_samples) + 1j * rng.standard_normal(n_samples))
        self.samples_i = quantize(x.real)
        self.samples_q = quantize(x.imag)

    def pair(self, n):
        out = []
        bits = 0
        for s in range(2):
            k = 2 * n + s
            i_s, i_m = int(self.samples_i[0][k]), int(self.samples_i[1][k])
            q_s, q_m = int(self.samples_q[0][k]), int(self.samples_q[1][k])
            out.append((i_s, i_m, q_s, q_m, 0))
            word = (i_s << 6) | (i_m << 4) | (q_s << 3) | (q_m << 1)
            bits |= word << (7 * s)
        return tuple(out), bits


def rate_word(chips_per_sample):
    return int(round(chips_per_sample * 2 ** 32)) & M32


def carr_word(cycles_per_sample):
    return int(round(cycles_per_sample * 2 ** 32)) & M32


def tap_word(offsets):
    return [o & 0x3FF for o in offsets]


class Scenario:
    def __init__(self, args):
        self.args = args
        self.events = []
        self.codes = {}
        self.channels = {}
        self.expect = {"late": 0, "drop": 0, "overrun": 0, "measdone": 0, "checks": []}

    def add(self, cycle, kind, fields):
        self.events.append((cycle, len(self.events), kind, fields))

    def write(self, end_cycle):
        self.add(end_cycle, "END", [])
        self.events.sort()
        with open("stim.txt", "w") as f:
            for cycle, _, kind, fields in self.events:
                f.write(f"{cycle} {kind} {len(fields)} " + " ".join(f"{v & ((1 << 64) - 1):x}" for v in fields) + "\n")
        with open("codes.txt", "w") as f:
            for ch, code in sorted(self.codes.items()):
                f.write(f"{ch} {len(code)} " + " ".join(str(b) for b in code) + "\n")


def cmt_fields(kind, ch, gen, offsets, code_len, carr_rate=0, code_rate=0, carr_phase=0,
               code_frac=0, start_sc=0, sig_type=0):
    return [kind, ch, gen] + tap_word(offsets) + [code_len, 0, 0, carr_rate, code_rate,
                                                  carr_phase, code_frac, start_sc, sig_type]


def cfg_dict(offsets, code_len, sig_type=0):
    return {"tap_off": tap_word(offsets), "code_len": code_len, "sig": sig_type}


def nco_dict(carr_rate, code_rate, carr_phase, code_frac):
    return {"carr_rate": carr_rate, "code_rate": code_rate, "carr_phase": carr_phase,
            "code_frac": code_frac}


DEFAULT_TAPS = [-128, -64, -26, 0, 26, 64, 128]

# E1 taps: monitor, very early, early, prompt, late, very late, monitor
E1_TAPS = [192, 128, 26, 0, -26, -128, -192]


def run(args):
    sc = Scenario(args)
    rng = random.Random(args.seed)
    name = args.scenario
    n_l1 = args.l1
    n_l5 = args.l5
    gap = args.gap            # core cycles per input sample
    l1_period = 20 * gap
    l5_period = 4 * gap
    ms = args.ms
    n_l1_pairs = int(ms * 2046)
    n_l5_pairs = int(ms * 10230) if n_l5 else 0

    bands = {0: Band(0, 20, L1_FS), 1: Band(1, 4, L5_FS)}
    chan_list = []   # (ch, band, code, start params)

    code_len_l1 = args.code_len
    l1_rate = 1.023e6 / L1_FS
    l5_rate = 10.23e6 / L5_FS

    # Channel setup
    sources = {0: [], 1: []}
    sig_rng = np.random.default_rng(args.seed + 100)
    for c in range(n_l1):
        prn = 1 + c % 10
        kind = args.e1.get(c, tm.SIG_CA)
        code = ca_code(prn)[:code_len_l1]
        dopp = args.doppler if c == 0 else rng.uniform(-3000, 3000)
        fd = dopp / L1_FS
        r = l1_rate * (1 + dopp / 1575.42e6)
        tau0 = rng.uniform(0, code_len_l1) if args.random_phase else 0.3
        e1 = None
        if kind != tm.SIG_CA:
            # A random 4,092-chip code whose chip 0 comes within a few pairs of the start
            code = [int(b) for b in sig.e1_code(sig_rng)]
            dopp = args.e1_doppler(c)
            fd = dopp / L1_FS
            r = args.e1_rate(c) or l1_rate * (1 + dopp / 1575.42e6)
            tau0 = sig.E1_CHIPS - args.e1_lead(c)
            e1 = dict(sig=kind, symbols=sig_rng.choice([-1.0, 1.0], 8), secondary=sig.secondary_chips())
        if c in args.align_pair:
            tau0 = (0.37 - 2 * args.align_pair[c] * r) % len(code)
        amp = args.amp
        if getattr(args, "same_signal", False) and c > 0:
            first = chan_list[0]
            code, tau0, r, fd = first["code"], first["tau0"], first["rate"], first["fd"]
        sources[0].append((code, tau0, r, fd, amp if c < args.signals else 0.0, e1))
        chan_list.append(dict(ch=c, band=0, code=code, tau0=tau0, rate=r, fd=fd, signal=c < args.signals,
                              sig=kind))
    for c in range(n_l5):
        code = [rng.randint(0, 1) for _ in range(args.l5_code_len)]
        dopp = rng.uniform(-3000, 3000)
        fd = dopp / L5_FS
        r = l5_rate * (1 + dopp / 1176.45e6)
        tau0 = rng.uniform(0, args.l5_code_len)
        if n_l1 + c in args.align_pair:
            tau0 = (0.37 - 2 * args.align_pair[n_l1 + c] * r) % len(code)
        sources[1].append((code, tau0, r, fd, args.amp if c < args.signals else 0.0, None))
        chan_list.append(dict(ch=n_l1 + c, band=1, code=code, tau0=tau0, rate=r, fd=fd, signal=c < args.signals,
                              sig=tm.SIG_CA))

    bands[0].make_signal(2 * n_l1_pairs, sources[0], args.noise, args.seed)
    if n_l5:
        bands[1].make_signal(2 * n_l5_pairs, sources[1], args.noise, args.seed + 1)

    models = {}
    for info in chan_list:
        ch = info["ch"]
        sc.codes[ch] = info["code"]
        models[ch] = tm.Channel(ch, info["band"], info["code"], en_mpmon=not args.no_mpmon, sec_len=args.sec_len)
    if args.sec_len:
        sc.add(5, "SECLEN", [args.sec_len])

    # Pair arrival times, with jitter that keeps each band in order
    base = 200
    arrivals = []
    last = {0: 0, 1: 0}
    for n in range(n_l1_pairs):
        cyc = base + (n + 1) * l1_period + (rng.randint(0, args.jitter) if args.jitter else 0)
        cyc = max(cyc, last[0] + 1)
        last[0] = cyc
        arrivals.append((cyc, 0, n))
    burst = getattr(args, "burst", None)
    refused = getattr(args, "refuse", set())
    if refused:
        sc.expect["overrun"] = len(refused)
    elif burst:
        sc.expect["overrun_min"] = 1
    for m in range(n_l5_pairs):
        cyc = base + (m + 1) * l5_period + (rng.randint(0, args.jitter) if args.jitter else 0)
        if burst and burst[0] <= m < burst[0] + burst[1]:
            cyc = base + (burst[0] + 1) * l5_period + (m - burst[0])
        cyc = max(cyc, last[1] + 1)
        last[1] = cyc
        arrivals.append((cyc, 1, m))

    # Host and loop traffic, (cycle, callable on the models, stimulus)
    traffic = []

    def start(info, start_pair, gen=1, offsets=None, code_phase_err=0.0, rate_err=0.0):
        kind = info["sig"]
        if offsets is None:
            offsets = E1_TAPS if kind != tm.SIG_CA else DEFAULT_TAPS
        band = info["band"]
        sp = 20 if band == 0 else 4
        start_sc = start_pair * sp
        # replica at chip 0 at the start pair: pick the start pair after the signal's epoch
        tau = info["tau0"] + 2 * start_pair * info["rate"] + code_phase_err
        frac = tau - math.floor(tau)
        chip = int(math.floor(tau)) % len(info["code"])
        # the channel starts at chip 0, so start where the signal sits at chip 0
        carr_phase = int(((info["fd"] * 2 * start_pair) % 1.0) * 2 ** 32) & M32
        code_rate = rate_word(info["rate"] * (1 + rate_err))
        carr_rate = carr_word(info["fd"])
        fields = cmt_fields(tm.CMT_START, info["ch"], gen, offsets, len(info["code"]),
                            carr_rate, code_rate, carr_phase, rate_word(frac) if chip == 0 else 0,
                            start_sc, kind)
        return fields, dict(cfg=cfg_dict(offsets, len(info["code"]), kind),
                            nco=nco_dict(carr_rate, code_rate, carr_phase,
                                         rate_word(frac) if chip == 0 else 0), start_sc=start_sc)

    def first_epoch_pair(info, after_pair):
        """First pair at or after after_pair whose first sample is in chip 0 of the signal."""
        L = len(info["code"])
        n = after_pair
        while True:
            tau = info["tau0"] + 2 * n * info["rate"]
            frac = tau - math.floor(tau)
            if math.floor(tau) % L == 0 and (info["band"] == 1 or 0.2 <= frac < 0.8):
                return n
            n += 1

    period = {0: l1_period, 1: l5_period}

    def pair_cycle(band, n):
        return base + (n + 1) * period[band]

    def host(cycle, kind, fields, apply):
        traffic.append((cycle, kind, fields, apply))

    started = []
    for info in chan_list:
        if info["band"] == 0 and info["ch"] >= args.active_l1:
            continue
        if info["band"] == 1 and info["ch"] - n_l1 >= args.active_l5:
            continue
        ch = info["ch"]
        # commits are taken one at a time, so stagger the start pairs behind them
        earliest = 300 + 30 * (ch + 1)
        sp0 = first_epoch_pair(info, max(4, -(-(earliest - base) // period[info["band"]])))
        fields, params = start(info, sp0, offsets=args.taps_for(info["ch"], info["sig"]),
                               code_phase_err=args.phase_offset(info["ch"]))
        host(20 + 30 * ch, "CMT", fields,
             lambda m=models[ch], p=params: m.commit(tm.CMT_START, 1, p["cfg"], p["nco"], p["start_sc"]))
        started.append((info, sp0, params))

    args.extra_traffic(sc, models, chan_list, started, host, pair_cycle, period, n_l1_pairs)

    # Reset in mid-traffic, then start again from the first cycle after it
    reset = getattr(args, "reset", None)
    reset_window = None
    if reset:
        rc = pair_cycle(0, started[0][1] + reset[0]) + 30
        reset_window = (rc, rc + reset[1])
        sc.add(rc, "RESET", [reset[1]])
        for info, _, _ in (started if getattr(args, "reset_restarts", True) else []):
            ch = info["ch"]
            sp1 = first_epoch_pair(info, (rc - base) // period[info["band"]] + 8)
            fields, params = start(info, sp1, gen=5, offsets=args.taps_for(ch, info["sig"]))
            host(rc + reset[1], "CMT", fields,
                 lambda m=models[ch], p=params: m.commit(tm.CMT_START, 5, p["cfg"], p["nco"], p["start_sc"]))

    # Interleave traffic and pairs in time for the model
    events = []
    for cyc, band, n in arrivals:
        events.append((cyc, 1, ("PAIR", band, n)))
    for cyc, kind, fields, apply in traffic:
        events.append((cyc, 0, ("HOST", kind, fields, apply)))
    events.sort(key=lambda e: (e[0], e[1]))
    # Measurement epochs, each armed once the one before has ended. An epoch
    # whose pair a band refuses ends abandoned.
    if args.meas_sc is None:
        epochs = []
    elif isinstance(args.meas_sc, list):
        epochs = args.meas_sc
    else:
        epochs = [args.meas_sc]
    for k, epoch in enumerate(epochs):
        arm_cycle = 10 if k == 0 else pair_cycle(0, epochs[k - 1] // 20) + 600
        sc.add(arm_cycle, "MEAS", [1, epoch])
    sc.expect["measdone"] = len(epochs)
    sc.expect["abandoned"] = [int((0, e // 20) in refused or (1, e // 4) in refused) for e in epochs]
    # Dump port held off for a stretch. The FIFO keeps one dump per channel of the build, and a dropped
    # full dump is no longer owed an update, so the drop is taken into the model as it happens.
    stall = getattr(args, "stall", None)
    dropped = set()
    held = 0
    if stall:
        sc.add(stall[0], "READY", [1])
        sc.add(stall[1], "READY", [0])
    reset_done = False
    for cyc, _, ev in events:
        if reset_window and not reset_done and cyc >= reset_window[0]:
            for m in models.values():
                m.reset()
            reset_done = True
        if reset_window and reset_window[0] <= cyc < reset_window[1]:
            if ev[0] == "PAIR":
                band, n = ev[1], ev[2]
                _, bits = bands[band].pair(n)
                sc.add(cyc, "L1" if band == 0 else "L5", [bits, n * (20 if band == 0 else 4)])
            continue
        if ev[0] == "PAIR":
            band, n = ev[1], ev[2]
            pair, bits = bands[band].pair(n)
            psc = n * (20 if band == 0 else 4)
            sc.add(cyc, "L1" if band == 0 else "L5", [bits, psc])
            if (band, n) in refused:
                continue
            for m in models.values():
                if m.band == band:
                    count = len(m.dumps)
                    m.service(pair, psc, psc if psc in epochs else None)
                    if stall and len(m.dumps) > count and stall[0] + 2 <= cyc and cyc + 20 < stall[1]:
                        held += 1
                        if held > args.dump_depth:
                            dropped.add((m.ch, count))
                            if not m.dumps[-1]["partial"]:
                                m.owed = max(0, m.owed - 1)
        else:
            _, kind, fields, apply = ev
            sc.add(cyc, kind, fields)
            result = apply()
            if kind == "UPD" and result == "late":
                sc.expect["late"] += 1
            if kind == "UPD":
                sc.expect.setdefault("upd_results", []).append([fields[0], result])

    if stall:
        sc.expect["drop"] = len(dropped)
        sc.expect["dropped"] = sorted(dropped)

    end = max(a[0] for a in arrivals) + 400
    sc.write(end)
    expected = {"dumps": {}, "meas": [], "done": {}, "done_gen": {}}
    for ch, m in models.items():
        expected["dumps"][ch] = [d for k, d in enumerate(m.dumps) if (ch, k) not in dropped]
        expected["meas"].extend(m.meas)
        expected["done"][ch] = len(m.done)
        expected["done_gen"][ch] = list(m.done)
    expected["epochs"] = {ch: m.epochs for ch, m in models.items()}
    expected["quarters"] = {ch: {f"{q} {kind}": n for (q, kind), n in m.quarters.items()} for ch, m in models.items()}
    expected["replica"] = {ch: {f"{t} {off}": {label: sorted(w) for label, w in seen.items()}
                                for (t, off), seen in m.replica.items()} for ch, m in models.items()}
    if getattr(args, "same_signal", False):
        expected["el_float"] = float_discriminator(bands[0], started, models)
    expected["expect"] = sc.expect
    expected["skip_band"] = getattr(args, "skip_band", None)
    expected["channels"] = {info["ch"]: {"rate": info["rate"], "tau0": info["tau0"], "sig": info["sig"]}
                            for info in chan_list}
    expected["args"] = {k: v for k, v in vars(args).items() if isinstance(v, (int, float, str, type(None)))}
    with open("expected.json", "w") as f:
        json.dump(expected, f)


def float_discriminator(band, started, models):
    """Early, prompt and late of the first full dump in floating point, each chip
    weighted by its exact share of the sample interval."""
    lv = lambda sm: np.where(sm[0] == 1, -1.0, 1.0) * (2 * sm[1] + 1)
    i_lvl = lv(band.samples_i)
    out = {}
    for info, sp0, params in started:
        ch = info["ch"]
        dumps = models[ch].dumps
        if len(dumps) < 2:
            continue
        k0, k1 = dumps[0]["sc"] // 10, dumps[1]["sc"] // 10
        code = np.array(info["code"])
        L = len(code)
        r = params["nco"]["code_rate"] / 2 ** 32
        taps = {}
        for t, off in ((2, -51), (3, 0), (4, 51)):
            k = np.arange(k0, k1)
            p = params["nco"]["code_frac"] / 2 ** 32 + (k - 2 * sp0) * r + off / 256
            edge = np.floor(p) + 1
            share = np.clip((p + r - edge) / r, 0, 1)
            a = 1 - 2 * code[np.floor(p).astype(int) % L]
            b = 1 - 2 * code[edge.astype(int) % L]
            # zero Doppler and zero carrier phase, so the carrier table is 7 + 0j
            taps[t] = float(np.sum(7.0 * i_lvl[k] * ((1 - share) * a + share * b)))
        out[ch] = (taps[2] - taps[4]) / taps[3]
    return out


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("scenario")
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    import trk_scenarios
    trk_scenarios.configure(args)
    run(args)


if __name__ == "__main__":
    main()
