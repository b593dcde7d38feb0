#!/usr/bin/env python3
"""Writes cmds.txt and expect.txt for one loop engine scenario."""

import argparse
import json
import math
import os
import re
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import loop_model as lm  # noqa: E402

FS_L1 = 4.092e6
FS_L5 = 20.46e6
F_L1 = 1575.42e6
F_L5 = 1176.45e6
MS_SC = 40920
TAP_OFFSETS = [1.0, 0.75, 0.5, 0.0, -0.5, -0.75, -1.0]


def rate_per_hz(fs):
    return 2 ** 32 / fs


# Tap noise of one component whose power matches the loop engine's NZ
NOISE_SIGMA = [math.sqrt(nz * 256 / 2) for nz in lm.NZ]


def gains(fs, pll_bn, fll_bn, dll_bn):
    """Loop gains from noise bandwidths, as the specification derives them."""
    w0 = pll_bn / 0.7845
    per_hz = rate_per_hz(fs)
    k1 = round(2.4 * w0 * per_hz / 16)
    k2 = round(17.6 * w0 * w0 * 1e-3 * per_hz)
    kf = round(fll_bn * per_hz / 4)
    kd = round(2 ** 28 * dll_bn * 1e-3 / (fs * 1e-3))
    return dict(pll_k1=min(k1, 65535), pll_k2=min(k2, 65535), fll_k1=min(kf, 65535),
                dll_k1=min(kd, 65535))


REG_PKG = os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "..", "rtl", "pkg", "gnl_reg_pkg.sv")
CFG_KEYS = ("pll_k1", "pll_k2", "fll_k1", "dll_k1", "alpha_log2", "lock_thresh", "fll_en")


def reset_loop_cfg(band):
    """Loop configuration a channel of the band holds after reset, decoded from the register
    package's reset words with the field positions the package gives."""
    text = open(REG_PKG).read()
    words = {name: int(value.replace("_", ""), 16) for name, value in re.findall(
        r"localparam logic \[31:0\] CH_LOOP_(\w+?_RESET(?:_L5)?) = 32'h([0-9A-Fa-f_]+);", text)}
    layout = {}
    for reg, field, kind, pos in re.findall(r"localparam int unsigned CH_LOOP_([A-Z]+)_(\w+?)_(LSB|BIT) = (\d+);",
                                            text):
        key = field.lower() if field.lower() in CFG_KEYS else "%s_%s" % (reg.lower(), field.lower())
        layout.setdefault(reg, []).append((int(pos), kind, key))
    cfg = {}
    for reg, fields in layout.items():
        word = words["%s_RESET%s" % (reg, "_L5" if band else "")]
        fields.sort()
        for i, (pos, kind, key) in enumerate(fields):
            top = 1 if kind == "BIT" else (fields[i + 1][0] if i + 1 < len(fields) else 32) - pos
            cfg[key] = (word >> pos) & ((1 << top) - 1)
    missing = set(CFG_KEYS) - set(cfg)
    if missing:
        raise SystemExit("reset loop configuration lacks %s" % sorted(missing))
    return cfg


def start_line(s):
    return "P %d %d %d %d %d %d %d %d %d" % (s["job"], s["ch"], s["gen"], s["carr"], s["code"],
                                            s["phase"], s["frac"], s["start_sc"], s["refused"])


class Writer:
    def __init__(self, model):
        self.model = model
        self.cmds = []
        self.expect = []

    def cfg(self, ch, cfg):
        self.model.lcfg(ch, cfg)
        self.cmds.append("C %d %d %d %d %d %d %d %d" % (
            ch, cfg["pll_k1"], cfg["pll_k2"], cfg["fll_k1"], cfg["dll_k1"], cfg["alpha_log2"],
            cfg["lock_thresh"], cfg["fll_en"]))

    def reinit(self, ch, gen, carr, code):
        self.model.reinit(ch, gen, carr, code)
        self.cmds.append("R %d %d %d %d" % (ch, gen, carr & 0xFFFFFFFF, code & 0xFFFFFFFF))

    def reset(self, delay):
        """Core reset while the last dump is still in the engine."""
        m = self.model
        self.model = lm.LoopModel(m.num_l1, m.num_ch - m.num_l1, m.en_l5, m.en_mpmon)
        self.cmds.append("X %d" % delay)
        # Records still due at the reset are dropped by the testbench
        self.expect.append("X")

    def back_to_back(self, on):
        self.cmds.append("B %d" % (1 if on else 0))

    def dump(self, d):
        out = self.model.dump(d)
        taps = [v & 0xFFFFFF for v in d["tap_i"]] + [v & 0xFFFFFF for v in d["tap_q"]]
        taps = [v - (1 << 24) if v >> 23 else v for v in taps]
        self.cmds.append("D %d %d %d %d %x %d %d %d %s" % (
            d["ch"], d["gen"], d["band"], d["partial"], d["sc"], d["ms"], d["carr_phase"],
            d["code_frac"], " ".join(str(v) for v in taps)))
        if out["upd"] is not None:
            self.expect.append("U %d %d %d %d" % out["upd"])
        if out["confirm"] is not None:
            self.expect.append("F %d 1" % out["confirm"])
        locked, cn0 = out["corr"]
        self.expect.append("K %d %d %d %d %d" % (d["ch"], d["gen"], d["ms"], locked, cn0))
        return out

    def handoff(self, ho, sc):
        s = self.model.handoff(ho, sc)
        self.cmds.append("H %d %d %d %d %d %x %x" % (ho["job"], ho["ch"], ho["bin"], ho["dopp"],
                                                     ho["centre"] & 0xFFFFFFFF, ho["snap_sc"], sc))
        self.expect.append(start_line(s))
        return s

    def seed(self, req, sc):
        s = self.model.seed(req, sc)
        self.cmds.append("S %d %d %d %d %x" % (req["l1_ch"], req["l5_ch"], req["l5_gen"],
                                               req["bias"] & 0xFFFFFFFF, sc))
        self.expect.append(start_line(s))
        return s

    def status(self, ch):
        st = self.model.status(ch)
        self.cmds.append("T %d" % ch)
        self.expect.append("Q %d %d %d %d %d %d %d %d %d %s %d" % (
            st["locked"], st["bit_sync"], st["false_lock"], st["cn0"], st["slips"], st["prompt_i"],
            st["prompt_q"], st["carr_rate"], st["code_phase"],
            " ".join(str(a) for a in st["tap_amp"]), st["mp_asym"]))
        return st

    def save(self, extra=None):
        with open("cmds.txt", "w") as f:
            f.write("\n".join(self.cmds) + "\n")
        with open("expect.txt", "w") as f:
            f.write("\n".join(self.expect) + "\n")
        if extra is not None:
            with open("scenario.json", "w") as f:
                json.dump(extra, f, indent=1)


class SimChannel:
    """Correlator outputs of one channel, one millisecond per dump."""

    def __init__(self, rng, ch, band, cn0_dbhz, dopp_hz, ramp_hz_s, sigma=None,
                 data=True, bit_offset=7, amp_taps=None, code_err=0.0, phase=0.3, fast_noise=False,
                 noise=True, nh=False, ms_base=0):
        self.rng = rng
        self.ch = ch
        self.band = band
        self.fs = FS_L5 if band else FS_L1
        self.chip_rate = 10.23e6 if band else 1.023e6
        self.fc = F_L5 if band else F_L1
        self.sigma = NOISE_SIGMA[band] if sigma is None else sigma
        self.amp = self.sigma * math.sqrt(2 * 10 ** (cn0_dbhz / 10) * 1e-3)
        self.dopp = dopp_hz
        self.ramp = ramp_hz_s
        self.theta = phase
        self.code_err = code_err
        self.data = data
        self.bit_offset = bit_offset
        self.amp_taps = amp_taps
        self.bits = rng.choice([-1, 1], size=100000)
        self.fast_noise = fast_noise
        self.noise = noise
        self.nh = nh
        self.ms_base = ms_base
        self.gain = 1.0
        self.n = 0

    def step(self, carr_rate, code_rate, gen, partial=False):
        fs = self.fs
        samples = fs * 1e-3
        f_nco = lm.s32(carr_rate) * fs / 2 ** 32
        df = self.dopp - f_nco
        att = np.sinc(df * 1e-3)
        ph = self.theta + df * 0.5e-3
        bit = 1
        if self.nh:
            bit = -1 if lm.NH20[(self.n + self.bit_offset) % 20] else 1
        elif self.data:
            bit = self.bits[(self.n + self.bit_offset) // 20]
        d = {"ch": self.ch, "gen": gen, "band": self.band, "partial": int(partial),
             "sc": 1000 * MS_SC + (self.n + 1) * MS_SC, "ms": self.ms_base + self.n,
             "carr_phase": int((self.theta % 1.0) * 2 ** 32) & 0xFFFFFFFF,
             "code_frac": (self.n * 0x9E3779B9) % max(1, code_rate & 0xFFFFFFFF)}
        ti, tq = [], []
        noise = self.rng.normal(0, self.sigma, 14) if self.fast_noise else None
        if not self.noise:
            noise = [0.0] * 14
        for k in range(7):
            r = max(0.0, 1.0 - abs(self.code_err - TAP_OFFSETS[k]))
            if self.amp_taps is not None:
                r = self.amp_taps[k]
            s = self.amp * self.gain * bit * r * att
            if noise is None:
                vi = s * math.cos(2 * math.pi * ph) + self.rng.normal(0, self.sigma)
                vq = s * math.sin(2 * math.pi * ph) + self.rng.normal(0, self.sigma)
            else:
                vi = s * math.cos(2 * math.pi * ph) + noise[k]
                vq = s * math.sin(2 * math.pi * ph) + noise[7 + k]
            ti.append(int(max(-(1 << 23), min((1 << 23) - 1, round(vi)))))
            tq.append(int(max(-(1 << 23), min((1 << 23) - 1, round(vq)))))
        d["tap_i"], d["tap_q"] = ti, tq

        # Advance one millisecond
        true_chips = self.chip_rate * (1 + self.dopp / self.fc) * 1e-3
        self.code_err += true_chips - (code_rate & 0xFFFFFFFF) * samples / 2 ** 32
        self.theta += df * 1e-3 + 0.5 * self.ramp * 1e-6
        self.dopp += self.ramp * 1e-3
        self.n += 1
        return d


def nominal_code(band):
    return (1 << 31) if band else (1 << 30)


def run_tracking(w, rng, ch, band, cn0, dopp, ramp, n_ms, cfg, gen=1, start_err_hz=20.0,
                 code_err=0.1, data=True, amp_taps=None, stat_every=0, sigma=None):
    """Closed loop: the model's updates steer the simulated NCO with the
    engine's one-epoch delay."""
    fs = FS_L5 if band else FS_L1
    carr = int(round((dopp - start_err_hz) * rate_per_hz(fs)))
    aid = lm.mul(carr, lm.AID_L5 if band else lm.AID_L1, 37)
    code = nominal_code(band) + aid
    w.cfg(ch, cfg)
    w.reinit(ch, gen, carr, code)
    sim = SimChannel(rng, ch, band, cn0, dopp, ramp, data=data, amp_taps=amp_taps,
                     code_err=code_err, sigma=sigma)
    rates = [(carr, code), (carr, code)]
    trace = []
    for n in range(n_ms):
        cr, kr = rates[n]
        d = sim.step(cr, kr, gen, partial=(n == 0))
        out = w.dump(d)
        if out["upd"] is not None:
            rates.append((lm.s32(out["upd"][2]), out["upd"][3]))
        else:
            rates.append(rates[-1])
        trace.append(dict(ms=n, dopp=sim.dopp, nco=lm.s32(cr) * fs / 2 ** 32, code_err=sim.code_err))
        if stat_every and (n + 1) % stat_every == 0:
            w.status(ch)
    return sim, trace


def default_cfg(band, lock=int(0.6 * 65536), alpha=4, pll=18.0, fll=5.0, dll=1.0):
    fs = FS_L5 if band else FS_L1
    g = gains(fs, pll, fll, dll)
    g.update(alpha_log2=alpha, lock_thresh=lock, fll_en=1)
    return g


# Hand-offs as gnl_det makes them: 484.375 Hz bins around a centre in 2.046 Msps rate units
DOPP_BIN_HZ = 484.375
ACQ_RATE = 2.046e6
HANDOFF_DELAY_SC = 70 * MS_SC
TRACE_EVERY = 10
STATE_WORDS = ("freq", "acc", "fll", "fcnt", "lockm")


def handoff_request(rng, job, ch, freq_hz, snap_sc):
    """A hand-off whose Doppler bin centre is freq_hz, with a random bin and code bin."""
    dopp = int(rng.integers(-32, 32))
    centre = int(round((freq_hz - dopp * DOPP_BIN_HZ) * 2 ** 32 / ACQ_RATE))
    return dict(job=job, ch=ch, bin=int(rng.integers(0, 2046)), dopp=dopp, centre=centre, snap_sc=snap_sc)


class Run:
    """One seeded channel run, from its start to its stop rule."""

    def __init__(self, index, spec):
        self.index = index
        self.spec = spec
        self.events = sorted(spec.get("events", []))
        self.last_event = self.events[-1][0] if self.events else 0
        self.sim = None
        self.rates = []
        self.lock_ms = None
        self.held_from = None
        self.phase_ref = 0.0
        self.phase_dev = 0.0
        self.trace = []

    def done(self):
        n = self.sim.n
        if n >= self.spec["max_ms"]:
            return True
        return self.held_from is not None and n - self.held_from >= self.spec["hold_ms"]


class Slots:
    """Closed-loop runs on a few channels at once. A channel takes the next run when its
    current one stops, so short runs leave no idle channel behind."""

    def __init__(self, w, rng, channels, cfg, state_words=()):
        self.w = w
        self.rng = rng
        self.channels = list(channels)
        self.cfg = cfg
        self.state_words = state_words
        self.gen = {ch: w.model.ch[ch].gen for ch in self.channels}

    def start(self, ch, run):
        spec = run.spec
        band = self.w.model.band(ch)
        fs = FS_L5 if band else FS_L1
        self.w.cfg(ch, spec.get("cfg", self.cfg))
        gen = (self.gen[ch] + 1) % 16
        self.gen[ch] = gen
        if spec.get("handoff"):
            job = run.index % 8
            snap = 40920 * 1000 * (run.index + 1)
            ho = handoff_request(self.rng, job, ch, spec["dopp"] - spec["offset"], snap)
            start = self.w.handoff(ho, snap + HANDOFF_DELAY_SC)
            carr, code = lm.s32(start["carr"]), start["code"]
            run.handoff = ho
        else:
            carr = int(round((spec["dopp"] - spec["offset"]) * rate_per_hz(fs)))
            code = nominal_code(band) + lm.mul(carr, lm.AID_L5 if band else lm.AID_L1, 37)
        self.w.reinit(ch, gen, carr, code)
        run.ch, run.gen = ch, gen
        run.start_carr, run.start_code = carr, code
        run.sim = SimChannel(self.rng, ch, band, spec["cn0"], spec["dopp"], spec.get("ramp", 0.0),
                             phase=float(self.rng.uniform(0, 1)), code_err=spec.get("code_err", 0.0),
                             bit_offset=int(self.rng.integers(0, 20)), fast_noise=True, nh=bool(band),
                             ms_base=100000 * run.index)
        run.rates = [(carr, code), (carr, code)]

    def step(self, run):
        sim = run.sim
        n = sim.n
        for at, gain in run.events:
            if at == n:
                sim.gain = gain
        cr, kr = run.rates[n]
        out = self.w.dump(sim.step(cr, kr, run.gen, partial=(n == 0)))
        run.rates.append((lm.s32(out["upd"][2]), out["upd"][3]) if out["upd"] is not None else run.rates[-1])
        locked = out["corr"][0]
        if n >= run.last_event:
            if locked and run.lock_ms is None:
                run.lock_ms = n - run.last_event
                run.phase_ref = sim.theta
            if locked and run.held_from is None:
                run.held_from = n
            elif not locked:
                run.held_from = None
            if run.lock_ms is not None:
                run.phase_dev = max(run.phase_dev, abs(sim.theta - run.phase_ref))
        if n % run.spec.get("trace_every", TRACE_EVERY) == 0 or run.done():
            c = self.w.model.ch[run.ch]
            fs = sim.fs
            entry = dict(n=n, locked=locked, phase=sim.theta, code_err=sim.code_err, dopp=sim.dopp,
                         freq_err=sim.dopp - lm.s32(run.rates[-1][0]) * fs / 2 ** 32, gain=sim.gain)
            entry.update({name: getattr(c, name) for name in self.state_words})
            run.trace.append(entry)

    def play(self, specs):
        pending = [Run(i, s) for i, s in enumerate(specs)]
        runs = list(pending)
        active = {}
        while pending or active:
            for ch in self.channels:
                if ch in active:
                    continue
                band = self.w.model.band(ch)
                run = next((r for r in pending if r.spec.get("band", 0) == band), None)
                if run is not None:
                    pending.remove(run)
                    active[ch] = run
                    self.start(ch, run)
            if not active:
                raise SystemExit("no channel of the band of run %d" % pending[0].index)
            for ch in list(active):
                run = active[ch]
                self.step(run)
                if run.done():
                    del active[ch]
        return runs


def run_record(run):
    rec = dict(index=run.index, ch=run.ch, gen=run.gen, ms_base=run.sim.ms_base, dumps=run.sim.n,
               lock_ms=run.lock_ms, held_from=run.held_from, phase_dev=run.phase_dev, trace=run.trace,
               start_carr=run.start_carr, start_code=run.start_code, bit_offset=run.sim.bit_offset)
    rec.update({k: v for k, v in run.spec.items() if k != "cfg"})
    if hasattr(run, "handoff"):
        rec["handoff"] = run.handoff
    return rec


def scenario_track(args, w, rng):
    cfg = default_cfg(0)
    w.back_to_back(True)
    sim, trace = run_tracking(w, rng, 1, 0, 40.0, 1500.0, 20.0, args.ms, cfg, stat_every=100)
    w.back_to_back(False)
    w.status(1)
    return dict(trace=trace[-50:], cfg=cfg)


def scenario_gen(args, w, rng):
    """Stale generations are dropped and a partial dump does not update."""
    cfg = default_cfg(0)
    sim, _ = run_tracking(w, rng, 0, 0, 40.0, 800.0, 0.0, 60, cfg, gen=3)
    # Dumps of the old generation after a reinit
    w.reinit(0, 4, 123456, (1 << 30) + 80)
    for _ in range(5):
        d = sim.step(123456, (1 << 30) + 80, 3)
        w.dump(d)
    d = sim.step(123456, (1 << 30) + 80, 4, partial=True)
    w.dump(d)
    for _ in range(30):
        d = sim.step(123456, (1 << 30) + 80, 4)
        w.dump(d)
    # Wrapped generation number
    w.reinit(0, 0, 5000, (1 << 30))
    d = sim.step(5000, 1 << 30, 15)
    w.dump(d)
    d = sim.step(5000, 1 << 30, 0)
    w.dump(d)
    w.status(0)
    return {}


def scenario_handoff(args, w, rng):
    cases = []
    bins = [0, 1, 2, 1023, 2045, 777, 1500, 5]
    dopps = [-32, -1, 0, 31, 12, -20, 7, 3]
    centres = [0, -10240000, 2099200, 5000000, -3000000, 123456, 7654321, -1]
    snap = 40920 * 1234
    for i, (b, d, c) in enumerate(zip(bins, dopps, centres)):
        ho = dict(job=i % 8, ch=i % w.model.num_l1, bin=b, dopp=d, centre=c, snap_sc=snap)
        sc = snap + [0, 5, 40919, 40920, 409200, 1 << 27, (1 << 30), 2 * 40920 + 17][i]
        s = w.handoff(ho, sc)
        cases.append(dict(ho=ho, sc=sc))
    # Stale snapshot (elapsed above the clamp) and a snapshot in the future
    ho = dict(job=3, ch=0, bin=100, dopp=4, centre=1000, snap_sc=snap)
    w.handoff(ho, snap + (1 << 40))
    cases.append(dict(ho=ho, sc=snap + (1 << 40)))
    ho = dict(job=4, ch=1, bin=100, dopp=4, centre=1000, snap_sc=snap)
    w.handoff(ho, snap - 100)
    cases.append(dict(ho=ho, sc=snap - 100))
    return dict(cases=cases)


def scenario_reset(args, w, rng):
    """Resets in mid-traffic, then tracking restarts from a clean state."""
    cfg = default_cfg(0)
    for i, delay in enumerate([30, 200, 0]):
        run_tracking(w, rng, 1, 0, 40.0, 900.0 + 100 * i, 5.0, 60, cfg, gen=2 + i)
        w.reset(delay)
        # A dump right after reset, for a channel that was only swept
        sim = SimChannel(rng, 2, 0, 40.0, 0.0, 0.0)
        w.dump(sim.step(0, 1 << 30, 0))
        w.status(1)
    run_tracking(w, rng, 1, 0, 40.0, 700.0, 5.0, 120, cfg, gen=9)
    w.status(1)
    return {}


def scenario_cn0(args, w, rng):
    """Open loop at a known C/N0: perfect carrier and code, data bits on."""
    res = []
    cfg = default_cfg(0, alpha=6)
    for i, cn0 in enumerate([30.0, 40.0, 45.0, -20.0]):
        ch = i
        carr = int(round(1000.0 * rate_per_hz(FS_L1)))
        code = (1 << 30) + lm.mul(carr, lm.AID_L1, 37)
        w.cfg(ch, cfg)
        w.reinit(ch, 1, carr, code)
        sim = SimChannel(rng, ch, 0, cn0, 1000.0, 0.0, data=True, phase=0.0, bit_offset=5 + i)
        for n in range(args.ms):
            # The NCO follows the truth exactly
            sim.theta = 0.0
            sim.code_err = 0.0
            d = sim.step(carr, code, 1, partial=(n == 0))
            w.dump(d)
            sim.dopp = 1000.0
        st = w.status(ch)
        res.append(dict(cn0=cn0, status=st, amp=sim.amp, sigma=sim.sigma))
    return dict(results=res)


def scenario_alpha(args, w, rng):
    """Fixed tap profile, the alpha trackers converge to it."""
    res = []
    profile = [0.10, 0.25, 0.55, 1.0, 0.55, 0.40, 0.20]
    for i, k in enumerate([2, 5, 8]):
        cfg = default_cfg(0, alpha=k)
        ch = i
        carr = 0
        w.cfg(ch, cfg)
        w.reinit(ch, 2, carr, 1 << 30)
        sim = SimChannel(rng, ch, 0, 45.0, 0.0, 0.0, data=True, amp_taps=profile, phase=0.0)
        trace = []
        for n in range(args.ms):
            sim.theta = 0.0
            d = sim.step(0, 1 << 30, 2, partial=(n == 0))
            w.dump(d)
            if n in (20, 50, 100, 200, 400) or n == args.ms - 1:
                w.status(ch)
                trace.append(dict(ms=n, amp=list(w.model.ch[ch].amp)))
        res.append(dict(k=k, trace=trace, true=[sim.amp * p for p in profile], sigma=sim.sigma))
    return dict(results=res, en_mpmon=w.model.en_mpmon)


def scenario_seed(args, w, rng):
    l1 = 0
    l5 = w.model.num_l1
    req = dict(l1_ch=l1, l5_ch=l5, l5_gen=5, bias=3 << 15)
    # Before bit sync the seed is refused
    cfg = default_cfg(0, alpha=4)
    w.cfg(l5, default_cfg(1))
    sim, _ = run_tracking(w, rng, l1, 0, 45.0, -2500.0, 0.0, 40, cfg)
    w.seed(req, sim.n * MS_SC + 1000 * MS_SC + 300)
    # Track on until bit sync, then seed twice with different biases
    fs = FS_L1
    rates = []
    for n in range(args.ms):
        c = w.model.ch[l1]
        carr = c.rate
        code = lm.satu(lm.s48(lm.mul(carr, lm.AID_L1, 37) + c.cbase), 32)
        sim.theta = 0.0
        sim.code_err = 0.0
        sim.dopp = lm.s32(carr) * fs / 2 ** 32
        d = sim.step(carr, code, 1)
        w.dump(d)
    sync = w.model.ch[l1].sync
    w.status(l1)
    sc = sim.n * MS_SC + 1000 * MS_SC + 1234
    s1 = w.seed(req, sc)
    req2 = dict(l1_ch=l1, l5_ch=l5, l5_gen=6, bias=-(1234 << 16) + 99)
    s2 = w.seed(req2, sc + 40920 * 3)
    # The L5 channel starts with the seeded NH phase
    w.reinit(l5, 6, s2["carr"], s2["code"])
    w.status(l5)
    return dict(sync=sync, seeds=[dict(req=req, sc=sc, start=s1), dict(req=req2, sc=sc + 40920 * 3,
                                                                       start=s2)],
                l1_rate=w.model.ch[l1].rate)


def scenario_bandwidth(args, w, rng):
    """Closed-loop DLL on four channels at one C/N0, long enough to measure its noise bandwidth."""
    cfg = default_cfg(0, alpha=5)
    sims, rates, truth = [], [], []
    for ch in range(4):
        dopp = float(rng.uniform(-4000.0, 4000.0))
        carr = int(round(dopp * rate_per_hz(FS_L1)))
        code = nominal_code(0) + lm.mul(carr, lm.AID_L1, 37)
        w.cfg(ch, cfg)
        w.reinit(ch, 1, carr, code)
        sims.append(SimChannel(rng, ch, 0, args.cn0, dopp, 0.0, phase=0.0, bit_offset=3 * ch,
                               fast_noise=True))
        rates.append([(carr, code), (carr, code)])
        truth.append(dict(ch=ch, carr=carr, code=code, x=[]))
    for n in range(args.ms):
        for ch, sim in enumerate(sims):
            truth[ch]["x"].append(sim.code_err)
            cr, kr = rates[ch][n]
            out = w.dump(sim.step(cr, kr, 1, partial=(n == 0)))
            if out["upd"] is not None:
                rates[ch].append((lm.s32(out["upd"][2]), out["upd"][3]))
            else:
                rates[ch].append(rates[ch][-1])
    for ch in range(4):
        truth[ch]["model_upd"] = [[cr, kr] for cr, kr in rates[ch][3:]]
    return dict(cn0=args.cn0, cfg=cfg, channels=truth)


def scenario_fll_pullin(args, w, rng):
    """Handed-off channels at one C/N0, each started 30 Hz off, with the FLL assist allowed."""
    cfg = default_cfg(0, alpha=5)
    cfg["lock_thresh"] = 32768
    sims, rates, traces = [], [], []
    for ch in range(4):
        dopp = float(rng.uniform(-4000.0, 4000.0))
        offset = 30.0 if ch % 2 else -30.0
        w.cfg(ch, cfg)
        ho = dict(job=ch, ch=ch, bin=100 + ch, dopp=2, centre=0, snap_sc=40920 * 100)
        w.handoff(ho, 40920 * 101)
        carr = int(round((dopp - offset) * rate_per_hz(FS_L1)))
        code = nominal_code(0) + lm.mul(carr, lm.AID_L1, 37)
        w.reinit(ch, 2, carr, code)
        sims.append(SimChannel(rng, ch, 0, args.cn0, dopp, 0.0, phase=float(rng.uniform(0, 1)),
                               code_err=0.05, bit_offset=5 * ch, fast_noise=True))
        rates.append([(carr, code), (carr, code)])
        traces.append(dict(ch=ch, offset_hz=offset, trace=[]))
    for n in range(args.ms):
        for ch, sim in enumerate(sims):
            cr, kr = rates[ch][n]
            out = w.dump(sim.step(cr, kr, 2, partial=(n == 0)))
            rates[ch].append((lm.s32(out["upd"][2]), out["upd"][3]) if out["upd"] is not None else rates[ch][-1])
        if (n + 1) % 50 == 0:
            for ch, sim in enumerate(sims):
                st = w.status(ch)
                assist = (w.model.ch[ch].fll & 3) == lm.MODE_PULL
                traces[ch]["trace"].append(dict(
                    ms=n + 1, locked=st["locked"], assist=assist, bit_sync=st["bit_sync"],
                    freq_err=sim.dopp - lm.s32(rates[ch][-1][0]) * FS_L1 / 2 ** 32, phase=sim.theta))
    return dict(channels=traces, cn0=args.cn0)


def scenario_pullin(args, w, rng):
    """Seeded hand-offs with the L1 reset loop configuration, the true Doppler args.offset Hz off the
    handed-off bin centre and ramping at args.ramp Hz/s, both signs in turn. A run stops once it has
    held lock for args.hold ms, or args.hold ms after the stated lock time."""
    cfg = reset_loop_cfg(0)
    specs = []
    for i in range(args.runs):
        specs.append(dict(handoff=True, cn0=args.cn0, dopp=float(rng.uniform(-4000.0, 4000.0)),
                          offset=args.offset * (1 if i % 2 else -1), ramp=args.ramp * (1 if i % 4 < 2 else -1),
                          code_err=float(rng.uniform(-0.25, 0.25)), hold_ms=args.hold,
                          max_ms=args.lock_ms + 2 * args.hold))
    runs = Slots(w, rng, range(w.model.num_l1), cfg, STATE_WORDS).play(specs)
    return dict(cn0=args.cn0, offset=args.offset, lock_limit_ms=args.lock_ms, hold_ms=args.hold, cfg=cfg,
                runs=[run_record(r) for r in runs])


def scenario_outage(args, w, rng):
    """Host-started channels that lock, lose their signal for args.gap ms after args.settle ms,
    and must lock again once it returns. Every dump's state words go into the trace."""
    cfg = reset_loop_cfg(0)
    specs = []
    for i in range(args.runs):
        gone = args.settle
        specs.append(dict(cn0=args.cn0, dopp=float(rng.uniform(-4000.0, 4000.0)), offset=float(rng.uniform(-5.0, 5.0)),
                          ramp=args.ramp * (1 if i % 2 else -1), code_err=float(rng.uniform(-0.1, 0.1)),
                          events=[(gone, 0.0), (gone + args.gap, 1.0)], hold_ms=args.hold,
                          max_ms=gone + args.gap + args.lock_ms + args.hold, trace_every=1))
    runs = Slots(w, rng, range(w.model.num_l1), cfg, STATE_WORDS).play(specs)
    return dict(cn0=args.cn0, gap_ms=args.gap, lock_limit_ms=args.lock_ms, hold_ms=args.hold,
                runs=[run_record(r) for r in runs])


def scenario_reset_gains(args, w, rng):
    """Host starts on both bands with the loop configuration each band holds after reset."""
    reset = {band: reset_loop_cfg(band) for band in (0, 1)}
    specs = []
    for i in range(2 * args.runs):
        band = i % 2
        specs.append(dict(band=band, cfg=reset[band], cn0=args.cn0, dopp=float(rng.uniform(-4000.0, 4000.0)),
                          offset=float(rng.uniform(-args.offset, args.offset)),
                          ramp=args.ramp * (1 if i % 4 < 2 else -1), code_err=float(rng.uniform(-0.1, 0.1)),
                          hold_ms=args.hold, max_ms=args.lock_ms + args.hold))
    channels = [0, 1, w.model.num_l1, w.model.num_l1 + 1]
    runs = Slots(w, rng, channels, None, STATE_WORDS).play(specs)
    return dict(cn0=args.cn0, lock_limit_ms=args.lock_ms, hold_ms=args.hold, reset=reset,
                runs=[run_record(r) for r in runs])


def scenario_halfslip(args, w, rng):
    """Half-cycle carrier slip in the middle of a data bit, after bit sync."""
    cfg = default_cfg(0, alpha=5)
    ch = 0
    dopp = -800.0
    carr = int(round(dopp * rate_per_hz(FS_L1)))
    code = nominal_code(0) + lm.mul(carr, lm.AID_L1, 37)
    w.cfg(ch, cfg)
    w.reinit(ch, 1, carr, code)
    sim = SimChannel(rng, ch, 0, args.cn0, dopp, 0.0, phase=0.0, bit_offset=4, fast_noise=True)
    rates = [(carr, code), (carr, code)]
    before = after = None
    slipped_at = None
    for n in range(args.ms):
        c = w.model.ch[ch]
        # The slip lands on the first sample of the second half of a bit
        if slipped_at is None and c.sync & 32 and n > 200 and (n + sim.bit_offset) % 20 == 10:
            before = w.status(ch)
            sim.theta += 0.5
            slipped_at = n
        cr, kr = rates[n]
        out = w.dump(sim.step(cr, kr, 1, partial=(n == 0)))
        rates.append((lm.s32(out["upd"][2]), out["upd"][3]) if out["upd"] is not None else rates[-1])
    after = w.status(ch)
    return dict(slipped_at=slipped_at, before=before, after=after)


def scenario_sidelobe(args, w, rng):
    """Channels held beside the correlation peak, with perfect carrier."""
    cfg = default_cfg(0, alpha=5)
    offsets = [0.25, 0.5, -0.5, 0.75]
    sims = []
    for ch, off in enumerate(offsets):
        w.cfg(ch, cfg)
        w.reinit(ch, 1, 0, nominal_code(0))
        sims.append(SimChannel(rng, ch, 0, args.cn0, 0.0, 0.0, phase=0.0, bit_offset=ch, fast_noise=True))
    for n in range(args.ms):
        for off, sim in zip(offsets, sims):
            sim.theta = 0.0
            sim.code_err = off
            w.dump(sim.step(0, nominal_code(0), 1, partial=(n == 0)))
    status = [w.status(ch) for ch in range(len(offsets))]
    return dict(offsets=offsets, status=status)


def l1_dump_timing(k_rate, epoch0, n):
    """SC of the first sample after L1 code epoch n and the code fraction there, for a code rate of
    k_rate chips per sample times 2^32, epoch 0 falling epoch0 samples after SC 0."""
    epoch = epoch0 + n * 1023 * 2 ** 32 / k_rate
    sample = math.floor(epoch) + 1
    frac = int(round((sample - epoch) * k_rate))
    return 10 * sample, frac


def scenario_seed_l5(args, w, rng):
    """L1 channel on a noise-free signal, then seeds whose L5 start phase is held to the truth."""
    cfg = default_cfg(0, alpha=4)
    l1, l5 = 0, w.model.num_l1
    dopp = 2345.6
    w.cfg(l1, cfg)
    w.cfg(l5, default_cfg(1))
    carr = int(round(dopp * rate_per_hz(FS_L1)))
    code = nominal_code(0) + lm.mul(carr, lm.AID_L1, 37)
    w.reinit(l1, 1, carr, code)
    sim = SimChannel(rng, l1, 0, 45.0, dopp, 0.0, phase=0.0, noise=False)
    epoch0 = 1000 * 4092 + 0.37
    for n in range(args.ms):
        c = w.model.ch[l1]
        if n > 1:
            carr = c.rate
            code = lm.satu(lm.s48(lm.mul(carr, lm.AID_L1, 37) + c.cbase), 32)
        # The signal follows the loop's own rate, so the replica stays on it
        sim.theta = 0.0
        sim.code_err = 0.0
        sim.dopp = lm.s32(carr) * FS_L1 / 2 ** 32
        d = sim.step(carr, code, 1, partial=(n == 0))
        d["sc"], d["code_frac"] = l1_dump_timing(code, epoch0, n)
        w.dump(d)
    c = w.model.ch[l1]
    w.status(l1)
    seeds = []
    last_sc, last_frac = w.model.ch[l1].lastsc, w.model.ch[l1].lastfrac
    k_rate = lm.satu(lm.s48(lm.mul(c.rate, lm.AID_L1, 37) + c.cbase), 32)
    for i, (bias, delay) in enumerate([(3 << 15, 1234), (-(1234 << 16) + 99, 40920 + 17),
                                       (5000 << 16, 40920 * 2 + 4321), (0, 8)]):
        req = dict(l1_ch=l1, l5_ch=l5, l5_gen=(5 + i) % 16, bias=bias)
        sc = last_sc + delay
        start = w.seed(req, sc)
        seeds.append(dict(req=req, sc=sc, start=start))
    return dict(seeds=seeds, last_sc=last_sc, last_frac=last_frac, k_rate=k_rate, l1_rate=c.rate,
                sync=c.sync)


def scenario_l5_nh(args, w, rng):
    """Host-started L5 channels on the NH20 pilot reach bit sync and wipe the NH code."""
    cfg = default_cfg(1, alpha=5)
    res = []
    for i, offset in enumerate([0, 7, 13]):
        ch = w.model.num_l1 + (i % (w.model.num_ch - w.model.num_l1))
        dopp = 500.0 * (i + 1)
        carr = int(round(dopp * rate_per_hz(FS_L5)))
        code = nominal_code(1) + lm.mul(carr, lm.AID_L5, 37)
        w.cfg(ch, cfg)
        w.reinit(ch, 1 + i, carr, code)
        sim = SimChannel(rng, ch, 1, args.cn0, dopp, 0.0, phase=0.0, bit_offset=offset, nh=True,
                         fast_noise=True)
        for n in range(args.ms):
            sim.theta = 0.0
            sim.code_err = 0.0
            w.dump(sim.step(carr, code, 1 + i, partial=(n == 0)))
        st = w.status(ch)
        res.append(dict(ch=ch, offset=offset, status=st, sync=w.model.ch[ch].sync, cn0=args.cn0))
    return dict(results=res)


def scenario_bitsync(args, w, rng):
    """L1 bit sync with the data edge on chosen histogram bins, perfect carrier and code."""
    cfg = default_cfg(0, alpha=5)
    edges = [7, 15, 3, 19]
    sims = []
    for ch, edge in enumerate(edges):
        w.cfg(ch, cfg)
        w.reinit(ch, 1, 0, nominal_code(0))
        # Dump n > 0 sits in bin n - 1, and a bit starts where (n + offset) is a multiple of 20
        sims.append(SimChannel(rng, ch, 0, args.cn0, 0.0, 0.0, phase=0.0, bit_offset=(-edge - 1) % 20,
                               fast_noise=True))
    for n in range(args.ms):
        for sim in sims:
            sim.theta = 0.0
            sim.code_err = 0.0
            w.dump(sim.step(0, nominal_code(0), 1, partial=(n == 0)))
    status = [w.status(ch) for ch in range(len(edges))]
    return dict(edges=edges, status=status, sync=[w.model.ch[ch].sync for ch in range(len(edges))])


def main():
    ap = argparse.ArgumentParser()
    ap.add_argument("scenario")
    ap.add_argument("--seed", type=int, default=1)
    ap.add_argument("--ms", type=int, default=600)
    ap.add_argument("--l1", type=int, default=4)
    ap.add_argument("--l5", type=int, default=2)
    ap.add_argument("--no-l5", action="store_true")
    ap.add_argument("--no-mpmon", action="store_true")
    ap.add_argument("--cn0", type=float, default=30.0)
    ap.add_argument("--runs", type=int, default=20)
    ap.add_argument("--offset", type=float, default=242.0, help="Hz between the true Doppler and the hand-off")
    ap.add_argument("--ramp", type=float, default=0.0, help="largest Doppler rate, Hz/s")
    ap.add_argument("--hold", type=int, default=1000, help="ms of lock that end a run")
    ap.add_argument("--lock-ms", type=int, default=1000, help="stated lock time")
    ap.add_argument("--gap", type=int, default=500, help="ms without signal")
    ap.add_argument("--settle", type=int, default=1000, help="ms before the signal goes")
    args = ap.parse_args()
    rng = np.random.default_rng(args.seed)
    model = lm.LoopModel(args.l1, args.l5, not args.no_l5, not args.no_mpmon)
    w = Writer(model)
    fn = globals()["scenario_" + args.scenario]
    extra = fn(args, w, rng)
    extra = extra or {}
    extra["scenario"] = args.scenario
    w.save(extra)
    print("%s: %d commands, %d expected records" % (args.scenario, len(w.cmds), len(w.expect)))


if __name__ == "__main__":
    main()
