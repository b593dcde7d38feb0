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
import loop_batch  # noqa: E402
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

    def keep(self, ch, gen):
        self.model.keep(ch, gen)
        self.cmds.append("K %d %d" % (ch, gen))

    def reset(self, delay):
        """Core reset while the last dump is still in the engine."""
        m = self.model
        self.model = lm.LoopModel(m.num_l1, m.num_ch - m.num_l1, m.en_l5, m.en_mpmon)
        self.cmds.append("X %d" % delay)
        # Records still due at the reset are dropped by the testbench
        self.expect.append("X")

    def wait(self, cycles):
        self.cmds.append("W %d" % cycles)

    def globals(self, sec_code, sec_len, jump_limit):
        """E1 secondary code, its length and the move limit, as gnl_time drives them."""
        self.model.globals(sec_code, sec_len, jump_limit)
        self.cmds.append("G %d %d %d" % (sec_code & 0xFFFFFFFF, sec_len, jump_limit))

    def back_to_back(self, on):
        self.cmds.append("B %d" % (1 if on else 0))

    def dump(self, d):
        out = self.model.dump(d)
        taps = [v & 0xFFFFFF for v in d["tap_i"]] + [v & 0xFFFFFF for v in d["tap_q"]]
        taps = [v - (1 << 24) if v >> 23 else v for v in taps]
        e1 = [d.get(k, 0) for k in ("sig", "quarter", "jump", "jump_dir", "sec_count")]
        self.cmds.append("D %d %d %d %d %x %d %d %d %s %s" % (
            d["ch"], d["gen"], d["band"], d["partial"], d["sc"], d["ms"], d["carr_phase"],
            d["code_frac"], " ".join(str(v) for v in taps), " ".join(str(v) for v in e1)))
        if out["upd"] is not None:
            self.expect.append("U %d %d %d %d %d %d %d %d" % out["upd"])
        if out["confirm"] is not None:
            self.expect.append("F %d 1" % out["confirm"])
        locked, cn0 = out["corr"]
        self.expect.append("K %d %d %d %d %d %d %d %d %d" % (d["ch"], d["gen"], d["ms"], locked, cn0, *e1[:4]))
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
        self.expect.append("Q %d %d %d %d %d %d %d %d %d %s %d %d %d %d %d %d" % (
            st["locked"], st["bit_sync"], st["false_lock"], st["cn0"], st["slips"], st["prompt_i"],
            st["prompt_q"], st["carr_rate"], st["code_phase"],
            " ".join(str(a) for a in st["tap_amp"]), st["mp_asym"], st["jumps"], st["jump_dir"], st["bump"],
            st["sec_known"], st["sec_chip"]))
        return st

    def save(self, extra=None):
        with open("cmds.txt", "w") as f:
            f.write("\n".join(self.cmds) + "\n")
        with open("expect.txt", "w") as f:
            f.write("\n".join(self.expect) + "\n")
        if extra is not None:
            with open("scenario.json", "w") as f:
                json.dump(extra, f, indent=1)


def sinc(x):
    """np.sinc of one value without its array handling, with NumPy's sine so that the value stays the same."""
    y = math.pi * x
    if y == 0:
        y = float(np.finfo(float).eps)
    return float(np.sin(y)) / y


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

        att = sinc(df * 1e-3)
        ph = self.theta + df * 0.5e-3
        bit = 1
        if self.nh:
            bit = -1 if lm.NH20[(self.n + self.bit_offset) % 20] else 1
        elif self.data:
            bit = int(self.bits[(self.n + self.bit_offset) // 20])
        d = {"ch": self.ch, "gen": gen, "band": self.band, "partial": int(partial),
             "sc": 1000 * MS_SC + (self.n + 1) * MS_SC, "ms": self.ms_base + self.n,
             "carr_phase": int((self.theta % 1.0) * 2 ** 32) & 0xFFFFFFFF,
             "code_frac": (self.n * 0x9E3779B9) % max(1, code_rate & 0xFFFFFFFF)}
        ti, tq = [], []
        noise = self.rng.normal(0, self.sigma, 14).tolist() if self.fast_noise else None
        if not self.noise:
            noise = [0.0] * 14
        cos = math.cos(2 * math.pi * ph)
        sin = math.sin(2 * math.pi * ph)
        top = (1 << 23) - 1
        scale = self.amp * self.gain * bit
        for k in range(7):
            r = max(0.0, 1.0 - abs(self.code_err - TAP_OFFSETS[k]))
            if self.amp_taps is not None:
                r = self.amp_taps[k]
            s = scale * r * att
            if noise is None:
                vi = round(s * cos + float(self.rng.normal(0, self.sigma)))
                vq = round(s * sin + float(self.rng.normal(0, self.sigma)))
            else:
                vi = round(s * cos + noise[k])
                vq = round(s * sin + noise[7 + k])
            ti.append(top if vi > top else (-top - 1 if vi < -top - 1 else vi))
            tq.append(top if vq > top else (-top - 1 if vq < -top - 1 else vq))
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


# Most cycles between two host commits while the reset sweep runs, against about 100 per channel of the sweep
SWEEP_GAP = 60


def sweep_starts(w, rng, channels):
    """Full reinits of the channels in random order while the reset sweep runs, a keep reinit after every
    third, each channel with its own rates, the default gains and lock threshold 0."""
    starts = {}
    for i, ch in enumerate(rng.permutation(channels).tolist()):
        band = w.model.band(ch)
        fs = FS_L5 if band else FS_L1
        w.wait(int(rng.integers(0, SWEEP_GAP)))
        w.cfg(ch, default_cfg(band, lock=0))
        dopp = float(rng.uniform(-4000.0, 4000.0))
        carr = int(round(dopp * rate_per_hz(fs)))
        code = nominal_code(band) + lm.mul(carr, lm.AID_L5 if band else lm.AID_L1, 37)
        gen = int(rng.integers(1, 16))
        w.reinit(ch, gen, carr, code)
        if i % 3 == 2:
            gen = (gen + 1) % 16
            w.keep(ch, gen)
        starts[ch] = dict(dopp=dopp, carr=carr, code=code, gen=gen)
    return starts


def sweep_track(w, rng, starts, ms):
    """Statuses of every channel, ms closed-loop dumps of strong signals on the started channels, and their
    statuses again."""
    for ch in range(w.model.num_ch):
        w.status(ch)
    sims, rates = {}, {}
    for ch, s in starts.items():
        band = w.model.band(ch)
        sims[ch] = SimChannel(rng, ch, band, 45.0, s["dopp"], 0.0, fast_noise=True, nh=bool(band),
                              bit_offset=int(rng.integers(0, 20)))
        rates[ch] = [(s["carr"], s["code"])] * 2
    for n in range(ms):
        for ch, s in starts.items():
            cr, kr = rates[ch][n]
            out = w.dump(sims[ch].step(cr, kr, s["gen"], partial=(n == 0)))
            rates[ch].append((lm.s32(out["upd"][2]), out["upd"][3]) if out["upd"] is not None else rates[ch][-1])
    for ch in starts:
        w.status(ch)


def scenario_reset_sweep(args, w, rng):
    """Host starts that meet the reset sweep begin from cleared loop state: after power-up (with +power_up, random
    RAM contents), after a core reset that follows hand-offs, and after a second core reset in mid-sweep."""
    num_ch, num_l1 = w.model.num_ch, w.model.num_l1
    count = min(num_ch, args.runs)
    first = sorted(rng.choice(num_ch, count, replace=False).tolist())
    sweep_track(w, rng, sweep_starts(w, rng, first), args.ms)

    # Hand-offs arm the confirmation and the pull-in FLL of their channels, and no start follows
    handed = sorted(rng.choice(num_l1, min(num_l1, 8), replace=False).tolist())
    for i, ch in enumerate(handed):
        snap = MS_SC * 1000 * (i + 2)
        w.handoff(handoff_request(rng, i % 8, ch, float(rng.uniform(-3000.0, 3000.0)), snap),
                  snap + HANDOFF_DELAY_SC)
    w.status(handed[0])
    w.reset(0)

    # Starts cut short by a second reset in mid-sweep
    others = [ch for ch in range(num_ch) if ch not in handed]
    second = sorted(handed + rng.choice(others, max(0, count // 2 - len(handed)), replace=False).tolist())
    sweep_starts(w, rng, second[len(second) // 2:])
    w.reset(int(rng.integers(0, 4 * SWEEP_GAP)))
    sweep_track(w, rng, sweep_starts(w, rng, second), args.ms)
    return dict(first=first, handed=handed, second=second)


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


# Seeds from L1 dumps on both SC phases mod 4
SPLIT_DOPPLER_HZ = -4500.0
SPLIT_EPOCH0 = 1000 * 4092 + 0.61
SPLIT_SEED_EVERY = 7
SPLIT_BIASES = [0, 3 << 15, -(1234 << 16) + 99, (5114 << 16) + 40000, -(5114 << 16) - 40000,
                int(2345.678 * 2 ** 16), 1, -1]
# SC from the dump to the seed, up to just below the one second for which the seed error is bounded
SPLIT_DELAYS = [8, 0, 1234, 40920 + 17, 2 * 40920 + 4321, 40919, 500 * 40920 + 3, 1000 * 40920 - 10]


def scenario_seed_split(args, w, rng):
    """An L1 channel on a noise-free signal at a fixed Doppler, seeded after dumps whose SC is 0 or 2 mod 4.
    The signal's code epochs are placed in floating point from its own chip rate, and the Doppler moves them
    by 0.0117 sample per millisecond, so the SC phase of the dumps changes about every 86 ms."""
    cfg = default_cfg(0, alpha=4)
    l1, l5 = 0, w.model.num_l1
    dopp = SPLIT_DOPPLER_HZ
    chip_rate = 0.25 * (1 + dopp / F_L1)
    w.cfg(l1, cfg)
    w.cfg(l5, default_cfg(1))
    carr = int(round(dopp * rate_per_hz(FS_L1)))
    code = nominal_code(0) + lm.mul(carr, lm.AID_L1, 37)
    w.reinit(l1, 1, carr, code)
    sim = SimChannel(rng, l1, 0, 45.0, dopp, 0.0, phase=0.0, noise=False)

    # Every bit differs from the one before, so bit sync needs the fewest bits
    sim.bits = np.array([1, -1] * (len(sim.bits) // 2))

    seeds = []
    count = {0: 0, 2: 0}
    n = 0
    while n < args.ms and min(count.values()) < args.runs:
        c = w.model.ch[l1]
        if n > 1:
            carr = c.rate
            code = lm.satu(lm.s48(lm.mul(carr, lm.AID_L1, 37) + c.cbase), 32)
        sim.theta = 0.0
        sim.code_err = 0.0
        sim.dopp = lm.s32(carr) * FS_L1 / 2 ** 32
        d = sim.step(carr, code, 1, partial=(n == 0))
        epoch = SPLIT_EPOCH0 + n * 1023 / chip_rate
        sample = math.floor(epoch) + 1
        d["sc"] = 10 * sample
        d["code_frac"] = min(int(round((sample - epoch) * chip_rate * 2 ** 32)), code - 1)
        w.dump(d)
        n += 1
        phase = d["sc"] % 4
        if not (c.sync & 32) or n % SPLIT_SEED_EVERY or count[phase] >= args.runs:
            continue
        k = count[phase]
        count[phase] += 1
        bias = SPLIT_BIASES[k % len(SPLIT_BIASES)]
        delay = SPLIT_DELAYS[(k + phase) % len(SPLIT_DELAYS)]
        req = dict(l1_ch=l1, l5_ch=l5, l5_gen=len(seeds) % 16, bias=bias)
        sc = d["sc"] + delay
        start = w.seed(req, sc)
        seeds.append(dict(req=req, sc=sc, dump_sc=d["sc"], dump_frac=d["code_frac"], epoch=epoch, start=start))
    return dict(seeds=seeds, doppler=dopp, chip_rate=chip_rate, dumps=n, per_phase=args.runs)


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


# Galileo E1 dumps. Tap offsets in chips, positive early: very early, early and late at +-26/256, very late
E1_TAP_OFFSETS = [0.75, 0.5, 26 / 256, 0.0, -26 / 256, -0.5, -0.75]

# Recommended E1 channel configuration: early and late at +-64/256 chip, 16 Hz PLL, 1 Hz DLL, lock at 0.35
E1_SPACING = 64
E1_LOOP = dict(pll_k1=3211, pll_k2=7684, fll_k1=1312, dll_k1=110, alpha_log2=5, lock_thresh=22938, fll_en=0)
E1_NOISE_SIGMA = math.sqrt(lm.NZ_E1 * 256 / 2)
E1_SAMPLE_CHIPS = 0.25
E1_GRID = 960
E1_SIDE_LOCK = 0.576
JUMP_RATE = 524801
E1_SEC_LEN = 25


def e1_pulse(kind):
    """One chip of the spreading waveform: the sine-phased BOC(1,1) replica, or the CBOC(6,1,1/11)
    signal of E1-B (plus) or E1-C (minus)."""
    t = (np.arange(E1_GRID) + 0.5) / E1_GRID
    boc1 = np.where(t < 0.5, 1.0, -1.0)
    if kind == "boc":
        return boc1
    boc6 = np.where(np.floor(t * 12) % 2 == 0, 1.0, -1.0)
    sign = 1.0 if kind == "e1b" else -1.0
    return math.sqrt(10 / 11) * boc1 + sign * math.sqrt(1 / 11) * boc6


class E1Shape:
    """Correlation per chip of a random code between the signal as the 4.092 Msps stream sums it and the
    replica as the edge weights average it. Each waveform is averaged over one sample first, then the two
    are correlated, in double precision on a grid of 1/960 chip."""

    def __init__(self, signal):
        n = int(E1_SAMPLE_CHIPS * E1_GRID)
        box = np.ones(n) / n
        pad = np.zeros(E1_GRID)
        sig = np.convolve(np.concatenate([pad, e1_pulse(signal), pad]), box)
        rep = np.convolve(np.concatenate([pad, e1_pulse("boc"), pad]), box)
        full = np.correlate(sig, rep, "full") / E1_GRID
        self.lags = (np.arange(len(full)) - (len(rep) - 1)) / E1_GRID
        self.values = full

    def __call__(self, tau):
        return np.interp(np.asarray(tau, dtype=float), self.lags, self.values)

    def slope(self, spacing):
        """Slope of early minus late power per chip of code error, relative to the prompt power."""
        h = 1e-4
        p = float(self(0.0))

        def disc(e):
            return self(spacing - e) ** 2 - self(-spacing - e) ** 2

        return float((disc(h) - disc(-h)) / (2 * h)) / p ** 2

    def zero_beyond_side(self, spacing=26 / 256):
        """Where early minus late crosses zero beyond the side peak, as a DLL settles there."""
        taus = np.linspace(0.45, 0.75, 30001)
        disc = self(taus - spacing) ** 2 - self(taus + spacing) ** 2
        return float(taus[np.nonzero(np.diff(np.sign(disc)))[0][0]])


E1_SHAPES = {}


def e1_shape(kind):
    if kind not in E1_SHAPES:
        E1_SHAPES[kind] = E1Shape(kind)
    return E1_SHAPES[kind]


def e1_tap_offsets(spacing):
    """E1 tap offsets in chips with early and late at +-spacing/256."""
    return [0.75, 0.5, spacing / 256, 0.0, -spacing / 256, -0.5, -0.75]


def e1_disc_scale(spacing):
    """Slope of the E1 discriminator D at this spacing, in chips per chip. The loop's constant DISC_E1 fixes
    the slope at one for the scale K of +-26/256."""
    return e1_shape("boc").slope(spacing / 256) * lm.DISC_E1 / 2 ** 17


def e1_sec_code(rng, length=E1_SEC_LEN, distance=9):
    """A random secondary code whose every rotation, and every rotation's complement, differs from the code
    in at least distance chips, as a search needs."""
    while True:
        chips = rng.integers(0, 2, length)
        worst = min(min(int(np.sum(np.roll(chips, k) != chips)), int(np.sum(np.roll(chips, k) == chips)))
                    for k in range(1, length))
        worst = min(worst, length)
        if worst >= distance:
            return int(sum(int(b) << k for k, b in enumerate(chips)))


class SimE1Channel:
    """Taps of one E1 channel, one dump per 1,023 chips. The noise of the seven taps is correlated as the
    replica's own correlation at their offsets."""

    def __init__(self, rng, ch, sig, cn0_dbhz, dopp_hz, ramp_hz_s, code_err=0.0, phase=0.3, sec_code=0,
                 sec_len=0, sec_phase=0, ms_base=0, noise=True, offsets=None):
        self.rng = rng
        self.offsets = np.array(E1_TAP_OFFSETS if offsets is None else offsets)
        self.ch = ch
        self.sig = sig
        self.fs = FS_L1
        self.sigma = E1_NOISE_SIGMA
        self.shape = e1_shape("e1b" if sig == lm.SIG_E1B else "e1c")
        replica = e1_shape("boc")
        self.gain = float(replica(0.0))
        self.cn0 = cn0_dbhz
        self.amp = self.sigma * math.sqrt(2 * 10 ** (cn0_dbhz / 10) * 1e-3 / self.gain)
        lag = np.subtract.outer(self.offsets, self.offsets)
        cov = replica(lag.ravel()).reshape(7, 7) / self.gain
        self.root = np.linalg.cholesky(cov + 1e-12 * np.eye(7))
        self.dopp = dopp_hz
        self.ramp = ramp_hz_s
        self.theta = phase
        self.code_err = code_err
        self.noise = noise
        self.sec_code = sec_code
        self.sec_len = sec_len
        self.sec_chip = sec_phase
        self.sec_phase = sec_phase
        self.symbols = rng.choice([-1, 1], size=100000)
        self.quarter = 0
        self.count = 0
        self.period = 0
        self.ms_base = ms_base
        self.level = 1.0
        self.n = 0

    def sign(self):
        if self.sig == lm.SIG_E1B:
            return int(self.symbols[self.period % len(self.symbols)])
        if self.sec_len and (self.sec_code >> self.sec_chip) & 1:
            return -1
        return 1

    def step(self, carr_rate, code_rate, gen, partial=False, jump=0, jump_dir=0, alter=None, still=False):
        fs = self.fs
        samples = fs * 1e-3
        f_nco = lm.s32(carr_rate) * fs / 2 ** 32
        df = self.dopp - f_nco
        att = sinc(df * 1e-3)
        ph = self.theta + df * 0.5e-3
        true_chips = 1023 * (1 + self.dopp / F_L1)
        rate = code_rate & 0xFFFFFFFF
        if jump and not still:
            rate = (rate + (-JUMP_RATE if jump_dir else JUMP_RATE)) % 2 ** 32
        moved = true_chips - rate * samples / 2 ** 32
        offsets = self.offsets
        if jump and not still:
            # The replica sweeps across the interval
            path = self.code_err + np.linspace(0.0, 1.0, 21)[:, None] * moved
            r = self.shape(path - offsets[None, :]).mean(axis=0)
        else:
            r = self.shape(self.code_err - offsets)
        s = self.amp * self.level * self.sign() * r * att
        if self.noise:
            noise = self.root @ self.rng.standard_normal((7, 2)) * self.sigma
        else:
            noise = np.zeros((7, 2))
        vi = s * math.cos(2 * math.pi * ph) + noise[:, 0]
        vq = s * math.sin(2 * math.pi * ph) + noise[:, 1]
        if alter is not None:
            vi, vq = alter(vi, vq)
        clip = (1 << 23) - 1
        d = {"ch": self.ch, "gen": gen, "band": 0, "partial": int(partial),
             "sc": 1000 * MS_SC + (self.n + 1) * MS_SC, "ms": self.ms_base + self.n,
             "carr_phase": int((self.theta % 1.0) * 2 ** 32) & 0xFFFFFFFF,
             "code_frac": (self.n * 0x9E3779B9) % max(1, rate),
             "tap_i": np.minimum(np.maximum(np.rint(vi), -clip - 1), clip).astype(np.int64).tolist(),
             "tap_q": np.minimum(np.maximum(np.rint(vq), -clip - 1), clip).astype(np.int64).tolist(),
             "sig": self.sig, "quarter": self.quarter, "jump": int(jump), "jump_dir": int(jump_dir),
             "sec_count": self.count}

        # Advance one dump interval
        self.code_err += moved
        self.theta += df * 1e-3 + 0.5 * self.ramp * 1e-6
        self.dopp += self.ramp * 1e-3
        self.n += 1
        self.quarter += 1
        if self.quarter == 4:
            self.quarter = 0
            self.period += 1
            if self.sig == lm.SIG_E1C:
                self.count = self.count + 1 if self.count + 1 < self.sec_len else 0
            if self.sec_len:
                self.sec_chip = (self.sec_chip + 1) % self.sec_len
        return d


class Lockstep:
    """Closed-loop channels played one dump each in turn. An update of dump n steers dump n + 2 with its move,
    as gnl_trk applies it at the next boundary; a dump without an update keeps the rates and has no move."""

    def __init__(self, w):
        self.w = w
        self.chans = []

    def add(self, sim, gen, carr, code, cfg=None, reinit=True):
        if cfg is not None:
            self.w.cfg(sim.ch, cfg)
        if reinit:
            self.w.reinit(sim.ch, gen, carr, code)
        entry = dict(sim=sim, gen=gen, rates=[(carr, code, 0, 0), (carr, code, 0, 0)], first=sim.n, log=[],
                     start=(carr, code))
        self.chans.append(entry)
        return entry

    def step(self, entry, partial=None, alter=None, jump=None, gen=None, still=False):
        sim = entry["sim"]
        k = sim.n - entry["first"]
        cr, kr, jmp, jdir = entry["rates"][k]
        if jump is not None:
            jmp, jdir = jump
        if partial is None:
            partial = k == 0
        kwargs = dict(jump=jmp, jump_dir=jdir, alter=alter, still=still) if isinstance(sim, SimE1Channel) else {}
        err = sim.code_err
        d = sim.step(cr, kr, entry["gen"] if gen is None else gen, partial=partial, **kwargs)
        out = self.w.dump(d)
        u = out["upd"]
        if u is not None:
            entry["rates"].append((lm.s32(u[2]), u[3], u[4], u[5]))
        else:
            entry["rates"].append((cr, kr, 0, 0))
        entry["log"].append(dict(n=sim.n - 1, gen=d["gen"], err=err, quarter=d.get("quarter", 0), jump=d.get("jump", 0),
                                 sec_count=d.get("sec_count", 0), sign=sim.sign() if isinstance(sim, SimE1Channel)
                                 else 0, locked=out["corr"][0], upd=list(u) if u else None))
        return out

    def restart(self, entry, gen, carr):
        """Reinit of a running channel by an NCO commit of the carrier rate and its aided code rate: the code,
        its quarter and the secondary count go on."""
        code = nominal_code(0) + lm.mul(carr, lm.AID_L1, 37)
        self.w.reinit(entry["sim"].ch, gen, carr, code)
        entry["gen"] = gen
        entry["first"] = entry["sim"].n
        entry["rates"] = [(carr, code, 0, 0), (carr, code, 0, 0)]


def e1_start(dopp, fs=FS_L1):
    carr = int(round(dopp * rate_per_hz(fs)))
    return carr, nominal_code(0) + lm.mul(carr, lm.AID_L1, 37)


def e1_run_record(entry):
    sim = entry["sim"]
    return dict(ch=sim.ch, sig=sim.sig, cn0=sim.cn0, gen=entry["gen"], sec_phase=getattr(sim, "sec_phase", 0),
                clean=entry.get("clean", False), log=entry["log"])


def scenario_e1_track(args, w, rng):
    """C/A, E1-B, E1-C and L5 channels tracked side by side, dumps back to back. One E1-C channel starts on a
    side peak and must move to the main one."""
    code = e1_sec_code(rng)
    w.globals(code, E1_SEC_LEN, lm.JUMP_LIMIT_RESET)
    cfg = reset_loop_cfg(0)
    play = Lockstep(w)
    setups = []
    dopp = float(rng.uniform(-3000, 3000))
    carr, kc = e1_start(dopp - 3.0)
    play.add(SimChannel(rng, 0, 0, 40.0, dopp, 20.0, code_err=0.05, fast_noise=True), 1, carr, kc, cfg)
    for ch, sig, err, sec in ((1, lm.SIG_E1B, 0.02, 0), (2, lm.SIG_E1C, -0.02, 11), (3, lm.SIG_E1C, -E1_SIDE_LOCK, 4)):
        dopp = float(rng.uniform(-3000, 3000))
        carr, kc = e1_start(dopp - 3.0)
        sim = SimE1Channel(rng, ch, sig, 42.0, dopp, 20.0, code_err=err, phase=float(rng.uniform(0, 1)),
                           sec_code=code, sec_len=E1_SEC_LEN if sig == lm.SIG_E1C else 0, sec_phase=sec)
        play.add(sim, 1, carr, kc, cfg)
        setups.append(dict(ch=ch, sig=sig, start_err=err, sec_phase=sec))
    if w.model.en_l5:
        cfg5 = reset_loop_cfg(1)
        for i in range(w.model.num_ch - w.model.num_l1):
            ch = w.model.num_l1 + i
            dopp = float(rng.uniform(-2000, 2000))
            carr = int(round((dopp - 2.0) * rate_per_hz(FS_L5)))
            kc = nominal_code(1) + lm.mul(carr, lm.AID_L5, 37)
            play.add(SimChannel(rng, ch, 1, 42.0, dopp, 0.0, bit_offset=5 + 6 * i, nh=True, fast_noise=True),
                     1, carr, kc, cfg5)
    w.back_to_back(True)
    for n in range(args.ms):
        for entry in play.chans:
            play.step(entry)
    w.back_to_back(False)
    for entry in play.chans:
        w.status(entry["sim"].ch)
    return dict(sec_code=code, sec_len=E1_SEC_LEN, setups=setups,
                runs=[e1_run_record(e) for e in play.chans if isinstance(e["sim"], SimE1Channel)])


def hold_rates(entry):
    """The update of the dump just played meets a configuration commit in gnl_trk and is dropped."""
    cr, kr, _, _ = entry["rates"][-2]
    entry["rates"][-1] = (cr, kr, 0, 0)


def commit_cfg(w, play, entry, gen, marks):
    """A configuration commit while the last dump of the old generation still waits in gnl_trk's FIFO. The status
    is read on both sides of the keep reinit, the two old dumps are taken and their updates dropped, and the
    channel goes on in the new generation."""
    ch = entry["sim"].ch
    old = entry["gen"]
    w.status(ch)
    w.keep(ch, gen)
    w.status(ch)
    marks.append(dict(ch=ch, old=old, gen=gen, n=entry["sim"].n, kind="cfg"))
    for _ in range(2):
        play.step(entry, partial=False)
        hold_rates(entry)
    entry["gen"] = gen


def scenario_keep(args, w, rng):
    """Configuration commits on C/A, E1-B, E1-C and L5 channels that track, with bit sync, secondary sync and
    lock, then a full reinit with a keep waiting beside it, a keep replaced by a full reinit, and keeps across
    the 4-bit wrap of the generation."""
    code = e1_sec_code(rng)
    w.globals(code, E1_SEC_LEN, lm.JUMP_LIMIT_RESET)
    cfg = reset_loop_cfg(0)
    play = Lockstep(w)
    dopp = float(rng.uniform(-3000, 3000))
    carr, kc = e1_start(dopp - 3.0)
    ca = play.add(SimChannel(rng, 0, 0, 45.0, dopp, 20.0, code_err=0.05, fast_noise=True), 3, carr, kc, cfg)
    e1 = []
    for ch, sig, gen, sec in ((1, lm.SIG_E1B, 5, 0), (2, lm.SIG_E1C, 13, 7)):
        dopp = float(rng.uniform(-3000, 3000))
        carr, kc = e1_start(dopp - 3.0)
        sim = SimE1Channel(rng, ch, sig, 45.0, dopp, 20.0, code_err=0.02, phase=float(rng.uniform(0, 1)),
                           sec_code=code, sec_len=E1_SEC_LEN if sig == lm.SIG_E1C else 0, sec_phase=sec)
        e1.append(play.add(sim, gen, carr, kc, cfg))
    l5 = None
    if w.model.en_l5:
        ch = w.model.num_l1
        dopp = float(rng.uniform(-2000, 2000))
        carr = int(round((dopp - 2.0) * rate_per_hz(FS_L5)))
        kc = nominal_code(1) + lm.mul(carr, lm.AID_L5, 37)
        l5 = play.add(SimChannel(rng, ch, 1, 45.0, dopp, 0.0, bit_offset=9, nh=True, fast_noise=True),
                      9, carr, kc, reset_loop_cfg(1))
    marks = []

    def run(ms):
        for _ in range(ms):
            for entry in play.chans:
                play.step(entry)

    # Every channel locked and in sync, then one configuration commit each
    w.back_to_back(True)
    run(args.ms)
    for entry in play.chans:
        commit_cfg(w, play, entry, (entry["gen"] + 1) % 16, marks)
    run(200)

    # Two commits in a row on E1-C across the wrap (14 to 15 to 0), the second while a dump of 14 is still due
    e1c = e1[1]
    w.status(2)
    w.keep(2, 15)
    w.status(2)
    marks.append(dict(ch=2, old=14, gen=15, n=e1c["sim"].n, kind="cfg", passing=True))
    play.step(e1c, partial=False, gen=14)
    hold_rates(e1c)
    w.status(2)
    w.keep(2, 0)
    w.status(2)
    marks.append(dict(ch=2, old=15, gen=0, n=e1c["sim"].n, kind="cfg"))
    play.step(e1c, partial=False, gen=14)
    hold_rates(e1c)
    play.step(e1c, partial=False, gen=15)
    hold_rates(e1c)
    e1c["gen"] = 0
    run(200)

    # NCO commit with a configuration commit waiting beside it: the full reinit runs first, the keep after it
    g = ca["gen"]
    cr, kr, _, _ = ca["rates"][-1]
    play.restart(ca, (g + 1) % 16, cr)
    w.keep(0, (g + 2) % 16)
    marks.append(dict(ch=0, old=g, gen=(g + 2) % 16, n=ca["sim"].n, kind="full_then_keep"))
    play.step(ca, partial=False, gen=g)
    play.step(ca, partial=False, gen=(g + 1) % 16)
    ca["gen"] = (g + 2) % 16

    # A keep replaced by a full reinit that follows it
    e1b = e1[0]
    g = e1b["gen"]
    cr, kr, _, _ = e1b["rates"][-1]
    w.keep(1, (g + 1) % 16)
    play.restart(e1b, (g + 2) % 16, cr)
    marks.append(dict(ch=1, old=g, gen=(g + 2) % 16, n=e1b["sim"].n, kind="keep_then_full"))
    play.step(e1b, partial=False, gen=g)
    play.step(e1b, partial=False, gen=(g + 1) % 16)
    run(300)
    w.back_to_back(False)
    for entry in play.chans:
        w.status(entry["sim"].ch)
    return dict(sec_code=code, sec_len=E1_SEC_LEN, marks=marks,
                runs=[e1_run_record(e) for e in play.chans if isinstance(e["sim"], SimE1Channel)],
                l5=l5["sim"].ch if l5 else None)


def scenario_e1_mix(args, w, rng):
    """Every channel of the shipped size busy, a third of the L1 channels each C/A, E1-B and E1-C and every L5
    channel on its pilot, dumps back to back, so that the cycles per update cover E1 block ends, secondary
    searches and move requests. Four E1-C channels start on a side peak."""
    code = e1_sec_code(rng)
    w.globals(code, E1_SEC_LEN, lm.JUMP_LIMIT_RESET)
    cfg = reset_loop_cfg(0)
    play = Lockstep(w)
    third = w.model.num_l1 // 3
    for ch in range(w.model.num_l1):
        dopp = float(rng.uniform(-3000, 3000))
        carr, kc = e1_start(dopp)
        phase = float(rng.uniform(0, 1))
        if ch < third:
            sim = SimChannel(rng, ch, 0, args.cn0, dopp, 0.0, phase=phase, bit_offset=ch % 20, fast_noise=True)
        else:
            sig = lm.SIG_E1B if ch < 2 * third else lm.SIG_E1C
            err = (E1_SIDE_LOCK if ch % 2 else -E1_SIDE_LOCK) if ch >= w.model.num_l1 - 4 else 0.0
            sim = SimE1Channel(rng, ch, sig, args.cn0, dopp, 0.0, code_err=err, phase=phase, sec_code=code,
                               sec_len=E1_SEC_LEN if sig == lm.SIG_E1C else 0,
                               sec_phase=int(rng.integers(0, E1_SEC_LEN)))
        sim.dopp = lm.s32(carr) * FS_L1 / 2 ** 32
        play.add(sim, 1, carr, kc, cfg)
    cfg5 = reset_loop_cfg(1)
    for i in range(w.model.num_ch - w.model.num_l1):
        ch = w.model.num_l1 + i
        dopp = float(rng.uniform(-2000, 2000))
        carr = int(round(dopp * rate_per_hz(FS_L5)))
        kc = nominal_code(1) + lm.mul(carr, lm.AID_L5, 37)
        sim = SimChannel(rng, ch, 1, args.cn0, dopp, 0.0, bit_offset=i % 20, nh=True, fast_noise=True)
        sim.dopp = lm.s32(carr) * FS_L5 / 2 ** 32
        play.add(sim, 1, carr, kc, cfg5)
    w.back_to_back(True)
    for n in range(args.ms):
        for entry in play.chans:
            play.step(entry)
    w.back_to_back(False)
    moves = sum(e["jump"] for entry in play.chans for e in entry["log"])
    synced = sum(1 for entry in play.chans if any(e["upd"] and len(e["upd"]) > 6 and e["upd"][6]
                                                  for e in entry["log"]))
    return dict(channels=len(play.chans), moves=moves, sec_synced=synced, third=third)


def scenario_e1_sec(args, w, rng):
    """E1-C secondary code search and wipe: 25 chips at four phases with a restart by an NCO commit in a later
    quarter, then 32 chips with one period's sign turned over during the search, then no secondary code
    (lengths 1 and 0). Channels 0 and 2 start on the signal's carrier phase and frequency, so their first
    search meets a clean signal."""
    cfg = reset_loop_cfg(0)
    phases = []
    gen = 1
    for length, chips, cn0s in ((E1_SEC_LEN, None, (40.0, 40.0, 40.0, 35.0)), (32, None, (40.0, 35.0, 40.0, 35.0)),
                                (1, 0, (40.0, 40.0, 40.0, 35.0)), (0, 0, (40.0, 40.0, 40.0, 35.0))):
        code = e1_sec_code(rng, length) if chips is None else chips
        w.globals(code, length, lm.JUMP_LIMIT_RESET)
        play = Lockstep(w)
        for ch in range(4):
            dopp = float(rng.uniform(-3000, 3000))
            clean = ch in (0, 2)
            carr, kc = e1_start(dopp if clean else dopp - 2.0)
            sec_phase = int(rng.integers(0, max(length, 1)))
            sim = SimE1Channel(rng, ch, lm.SIG_E1C, cn0s[ch], dopp, 0.0, code_err=0.0 if clean else 0.02,
                               phase=0.0 if clean else float(rng.uniform(0, 1)),
                               sec_code=code if length >= 2 else 0, sec_len=length if length >= 2 else 0,
                               sec_phase=sec_phase, ms_base=10000 * len(phases))
            if clean:
                sim.dopp = lm.s32(carr) * FS_L1 / 2 ** 32
            entry = play.add(sim, gen, carr, kc, cfg)
            entry["clean"] = clean and length != 32
        restarts = {}
        flipped = None
        for n in range(args.ms):
            for i, entry in enumerate(play.chans):
                sim = entry["sim"]
                # NCO commits on channels 1 and 3 in quarters 1 and 2, after the first sync
                if length >= 2 and i in (1, 3) and n >= 200 and i not in restarts and \
                        sim.quarter == (1 if i == 1 else 2):
                    play.restart(entry, (gen + 1) % 16, entry["rates"][sim.n - entry["first"]][0])
                    restarts[i] = sim.n
                if length == E1_SEC_LEN and i == 0 and sim.n == 63:
                    # A reported move in the last dump of a code period during the search: the period's sign
                    # comes from its other three dumps
                    play.step(entry, jump=(1, lm.JUMP_EARLY), still=True)
                    continue
                alter = None
                if length == 32 and i == 2 and sim.period == 10:
                    # One period against the code, so the search empties and starts again
                    flipped = sim.period
                    alter = lambda vi, vq: (-np.asarray(vi), -np.asarray(vq))
                play.step(entry, partial=False if entry["first"] else None, alter=alter)
        for entry in play.chans:
            w.status(entry["sim"].ch)
        phases.append(dict(sec_code=code, sec_len=length, restarts=restarts, flipped=flipped,
                           runs=[e1_run_record(e) for e in play.chans]))
        gen = (gen + 2) % 16
    return dict(phases=phases)


def scenario_e1_symbols(args, w, rng):
    """E1-B symbol timing from the quarter index: channels reinitialized by NCO commits so that their first full
    dump falls in each quarter, C/N0 and lock on the 4 ms symbols."""
    cfg = reset_loop_cfg(0)
    w.globals(0, 0, lm.JUMP_LIMIT_RESET)
    play = Lockstep(w)
    for ch in range(4):
        dopp = float(rng.uniform(-3000, 3000))
        carr, kc = e1_start(dopp - 2.0)
        sim = SimE1Channel(rng, ch, lm.SIG_E1B, 40.0 if ch % 2 else 35.0, dopp, 0.0, code_err=0.02,
                           phase=float(rng.uniform(0, 1)))
        play.add(sim, 1, carr, kc, cfg)
    # Each channel runs a few dumps, then an NCO commit makes its next full dump fall in quarter ch
    for n in range(9 + 4):
        for ch, entry in enumerate(play.chans):
            if entry["sim"].n < 8 + ch:
                play.step(entry)
    for ch, entry in enumerate(play.chans):
        sim = entry["sim"]
        play.restart(entry, 2, entry["rates"][sim.n - entry["first"]][0])
        entry["restart_quarter"] = sim.quarter
    for n in range(args.ms):
        for entry in play.chans:
            play.step(entry, partial=False)
    for entry in play.chans:
        w.status(entry["sim"].ch)
    return dict(runs=[e1_run_record(e) | dict(restart_quarter=e["restart_quarter"]) for e in play.chans])


# Dumps that gnl_trk drops because its dump FIFO is full, by channel and dump index. The first full dump is
# dump 1 in quarter 1, so dump n sits at position n mod 20 of the block.
E1_DROPS = {
    0: (30, 71, 170, 219, 519),
    1: (46, 47, 99, 100, 201, 202, 459, 460),
    2: (139, 258, 259, 478, 479),
    3: (55, 119, 160, 161, 539),
}


def scenario_e1_drop(args, w, rng):
    """E1 channels that miss one or two dumps before and after the secondary sync: inside a code period, at a
    period end, at a block end and at the dump that would take the offset. Three E1-C channels and one E1-B
    channel start on the signal's carrier, so their searches meet a clean signal."""
    cfg = reset_loop_cfg(0)
    code = e1_sec_code(rng)
    w.globals(code, E1_SEC_LEN, lm.JUMP_LIMIT_RESET)
    play = Lockstep(w)
    for ch in range(4):
        dopp = float(rng.uniform(-3000, 3000))
        carr, kc = e1_start(dopp)
        sig = lm.SIG_E1B if ch == 3 else lm.SIG_E1C
        sim = SimE1Channel(rng, ch, sig, 40.0, dopp, 0.0, phase=0.0, sec_code=code if ch < 3 else 0,
                           sec_len=E1_SEC_LEN if ch < 3 else 0, sec_phase=int(rng.integers(0, E1_SEC_LEN)))
        sim.dopp = lm.s32(carr) * FS_L1 / 2 ** 32
        play.add(sim, 1, carr, kc, cfg)

    def drop(entry):
        # The channel dumps and goes on, but no update comes back, so the rates of the next interval stay
        sim = entry["sim"]
        k = sim.n - entry["first"]
        cr, kr, jmp, jdir = entry["rates"][k]
        d = sim.step(cr, kr, entry["gen"], jump=jmp, jump_dir=jdir)
        entry["rates"].append(entry["rates"][k + 1][:2] + (0, 0))
        entry["log"].append(dict(n=sim.n - 1, gen=d["gen"], quarter=d["quarter"], sec_count=d["sec_count"],
                                 sign=sim.sign(), upd=None, dropped=True))

    for n in range(args.ms):
        for entry in play.chans:
            if n in E1_DROPS[entry["sim"].ch]:
                drop(entry)
            else:
                play.step(entry)
    for entry in play.chans:
        w.status(entry["sim"].ch)
    return dict(sec_len=E1_SEC_LEN, runs=[e1_run_record(e) for e in play.chans])


def scenario_e1_jump(args, w, rng):
    """Half-chip moves: requested from either side peak and reported two dumps later, a move that a dump reports
    without a request, a reported move in a stale dump and on a C/A channel, the limit 0, and a reinit that
    clears the E1 status. Every status read is named in the scenario."""
    code = e1_sec_code(rng)
    w.globals(code, E1_SEC_LEN, lm.JUMP_LIMIT_RESET)
    cfg = reset_loop_cfg(0)
    play = Lockstep(w)
    reads = []

    def status(ch, what, n=None):
        w.status(ch)
        reads.append(dict(ch=ch, what=what, n=n))

    for ch, sig, err in ((0, lm.SIG_E1C, E1_SIDE_LOCK), (1, lm.SIG_E1B, -E1_SIDE_LOCK), (2, lm.SIG_E1B, 0.0)):
        dopp = float(rng.uniform(-3000, 3000))
        carr, kc = e1_start(dopp - 2.0)
        sim = SimE1Channel(rng, ch, sig, 45.0, dopp, 0.0, code_err=err, phase=float(rng.uniform(0, 1)),
                           sec_code=code, sec_len=E1_SEC_LEN if sig == lm.SIG_E1C else 0, sec_phase=3)
        play.add(sim, 1, carr, kc, cfg)
    dopp = 1200.0
    carr, kc = e1_start(dopp)
    play.add(SimChannel(rng, 3, 0, 45.0, dopp, 0.0, code_err=0.02, fast_noise=True), 1, carr, kc, cfg)

    # Early, very early and very late far above the signal and the prompt three times its amplitude, which any
    # DLL term or block sum would show
    def alter(vi, vq):
        vi = np.array(vi)
        vi[[1, 2, 5]] = 6000000.0
        vi[3] *= 3.0
        return vi, vq

    # Reported moves without a request: the replica stays, so only the flag and the taps differ from the dumps
    # around them. Dumps 559 and 579 end a code period and a block.
    plan = {(2, 400): lm.JUMP_LATE, (2, 559): lm.JUMP_LATE, (0, 579): lm.JUMP_EARLY}
    injected = []
    for n in range(args.ms):
        for i, entry in enumerate(play.chans):
            sim = entry["sim"]
            if (i, n) in plan:
                injected.append(dict(ch=i, n=sim.n, quarter=sim.quarter, dir=plan[(i, n)]))
                play.step(entry, jump=(1, plan[(i, n)]), alter=alter if i == 2 else None, still=True)
                status(i, "after_move", sim.n - 1)
            elif i == 3 and n == 300:
                play.step(entry, jump=(1, lm.JUMP_LATE))
            else:
                play.step(entry)
        if n % 20 == 19:
            for entry in play.chans:
                status(entry["sim"].ch, "block", n)

    # A stale dump reporting a move after a reinit of channel 2
    entry = play.chans[2]
    sim = entry["sim"]
    cr, kr = entry["rates"][-1][:2]
    play.restart(entry, 2, cr)
    stale_n = sim.n
    w.dump(sim.step(cr, kr, 1, jump=1, jump_dir=lm.JUMP_EARLY, still=True))
    for _ in range(30):
        play.step(entry, partial=False)
    status(2, "after_stale")

    # The limit 0 turns moves off on a channel held on a side peak
    w.globals(code, E1_SEC_LEN, 0)
    held = SimE1Channel(rng, 1, lm.SIG_E1B, 45.0, 0.0, 0.0, code_err=-E1_SIDE_LOCK, phase=0.0, ms_base=50000)
    w.cfg(1, cfg)
    w.reinit(1, 5, 0, nominal_code(0))
    for n in range(args.ms):
        held.theta = 0.0
        held.code_err = -E1_SIDE_LOCK
        w.dump(held.step(0, nominal_code(0), 5, partial=(n == 0)))
    status(1, "held")

    # Every reinit clears the E1 status
    for ch in range(3):
        w.reinit(ch, 9, 0, nominal_code(0))
        status(ch, "cleared")
    return dict(runs=[e1_run_record(e) for e in play.chans[:3]], injected=injected, reads=reads, stale_n=stale_n,
                starts={e["sim"].ch: e["start"] for e in play.chans})


def scenario_e1_escape(args, w, rng):
    """Channels started on either side peak at one C/N0 must reach the main peak. A run stops once it has held
    the main peak for args.hold dumps after its move, or after args.ms dumps."""
    code = e1_sec_code(rng)
    w.globals(code, E1_SEC_LEN, lm.JUMP_LIMIT_RESET)
    cfg = reset_loop_cfg(0)
    runs = []
    active = {}
    pending = list(range(args.runs))
    gens = {ch: 0 for ch in range(w.model.num_l1)}
    while pending or active:
        for ch in range(w.model.num_l1):
            if ch in active or not pending:
                continue
            i = pending.pop(0)
            sig = lm.SIG_E1C if i % 4 < 2 else lm.SIG_E1B
            side = 1 if i % 2 == 0 else -1
            dopp = float(rng.uniform(-3000, 3000))
            carr, kc = e1_start(dopp - float(rng.uniform(-3.0, 3.0)))
            sim = SimE1Channel(rng, ch, sig, args.cn0, dopp, args.ramp * side, code_err=side * E1_SIDE_LOCK,
                               phase=float(rng.uniform(0, 1)), sec_code=code,
                               sec_len=E1_SEC_LEN if sig == lm.SIG_E1C else 0,
                               sec_phase=int(rng.integers(0, E1_SEC_LEN)), ms_base=10000 * i)
            gens[ch] = (gens[ch] + 1) % 16
            play = Lockstep(w)
            entry = play.add(sim, gens[ch], carr, kc, cfg)
            active[ch] = dict(index=i, side=side, play=play, entry=entry, moved_at=None)
        for ch in list(active):
            run = active[ch]
            entry = run["entry"]
            run["play"].step(entry)
            last = entry["log"][-1]
            if last["jump"] and run["moved_at"] is None:
                run["moved_at"] = last["n"]
            n = entry["sim"].n
            if n >= args.ms or (run["moved_at"] is not None and n - run["moved_at"] >= args.hold):
                runs.append(dict(index=run["index"], side=run["side"]) | e1_run_record(entry))
                del active[ch]
    return dict(cn0=args.cn0, runs=sorted(runs, key=lambda r: r["index"]), limit_blocks=10, block_ms=20,
                latency=2, side_lock=E1_SIDE_LOCK)


def scenario_e1_bump(args, w, rng):
    """Replicas held at args.tau chip with a perfect carrier and moves off, status read after every block end,
    so every step of the move counter shows."""
    code = e1_sec_code(rng)
    w.globals(code, E1_SEC_LEN, 0)
    cfg = reset_loop_cfg(0)
    sims = []
    for ch in range(4):
        w.cfg(ch, cfg)
        w.reinit(ch, 1, 0, nominal_code(0))
        tau = args.tau if ch % 2 == 0 else -args.tau
        sims.append(SimE1Channel(rng, ch, lm.SIG_E1C, args.cn0, 0.0, 0.0, code_err=tau, phase=0.0, sec_code=code,
                                 sec_len=E1_SEC_LEN, sec_phase=int(rng.integers(0, E1_SEC_LEN))))
    for n in range(args.ms):
        for sim in sims:
            tau = sim.code_err
            sim.theta = 0.0
            w.dump(sim.step(0, nominal_code(0), 1, partial=(n == 0)))
            sim.code_err = tau
            # Block ends fall on the dumps 19 mod 20 of a channel started at quarter 0
            if n % 20 == 19:
                w.status(sim.ch)
    shape = e1_shape("e1c")
    return dict(cn0=args.cn0, tau=args.tau, channels=4, want=args.want, shape_lock=shape.zero_beyond_side())


def scenario_e1_bandwidth(args, w, rng):
    """Closed-loop E1 DLL on two E1-B and two E1-C channels at one C/N0, as the C/A bandwidth tests, with the
    recommended E1 configuration unless the spacing is given. Moves are off: a false move at 30 dB-Hz puts a
    half-chip step into the code error, and the regression of the bandwidth measurement assumes a linear loop."""
    code = e1_sec_code(rng)
    w.globals(code, E1_SEC_LEN, 0)
    spacing = getattr(args, "spacing", None) or E1_SPACING
    cfg = dict(E1_LOOP)
    if spacing != E1_SPACING:
        cfg = default_cfg(0, alpha=5)
        cfg["dll_k1"] = round(cfg["dll_k1"] / e1_disc_scale(spacing))
    sims, rates, truth = [], [], []
    for ch in range(4):
        dopp = float(rng.uniform(-4000.0, 4000.0))
        carr, kc = e1_start(dopp)
        w.cfg(ch, cfg)
        w.reinit(ch, 1, carr, kc)
        sig = lm.SIG_E1B if ch < 2 else lm.SIG_E1C
        sims.append(SimE1Channel(rng, ch, sig, args.cn0, dopp, 0.0, phase=0.0, sec_code=code,
                                 sec_len=E1_SEC_LEN if sig == lm.SIG_E1C else 0,
                                 sec_phase=int(rng.integers(0, E1_SEC_LEN)), offsets=e1_tap_offsets(spacing)))
        rates.append([(carr, kc, 0, 0), (carr, kc, 0, 0)])
        truth.append(dict(ch=ch, carr=carr, code=kc, x=[], sig=sig))
    for n in range(args.ms):
        for ch, sim in enumerate(sims):
            truth[ch]["x"].append(sim.code_err)
            cr, kr, jmp, jdir = rates[ch][n]
            out = w.dump(sim.step(cr, kr, 1, partial=(n == 0), jump=jmp, jump_dir=jdir))
            u = out["upd"]
            rates[ch].append((lm.s32(u[2]), u[3], u[4], u[5]) if u is not None else (cr, kr, 0, 0))
    for ch in range(4):
        truth[ch]["model_upd"] = [[cr, kr] for cr, kr, _, _ in rates[ch][3:]]
        truth[ch]["moves"] = sum(1 for r in rates[ch] if r[2])
    return dict(cn0=args.cn0, cfg=cfg, channels=truth, spacing=spacing, disc_scale=e1_disc_scale(spacing))


class E1Group:
    """SimE1Channel on arrays, for channels that start together at the true code phase and take one dump each per
    step. Each channel draws its setup and then its noise in the order of SimE1Channel, one batch after another,
    so the taps are exactly those of the scalar channels played batch by batch."""

    def __init__(self, rng, batch, sigs, draws, cn0_dbhz, steps, sec_code, sec_len, offsets):
        setups, noise = [], []
        for first in range(0, len(sigs), batch):
            size = min(batch, len(sigs) - first)
            for ch in range(size):
                # Only the symbols that the steps reach are kept
                setups.append(draws(first + ch) + (rng.choice([-1, 1], size=100000)[:steps // 4 + 1],))
            noise.append(rng.standard_normal((steps, size, 7, 2)))
        self.noise = np.concatenate(noise, axis=1)
        self.sig = np.array(sigs, dtype=np.int64)
        self.dopp = np.array([u[0] for u in setups])
        self.ramp = np.array([u[1] for u in setups])
        self.sec_chip = np.array([u[2] for u in setups], dtype=np.int64)
        self.sec_phase = self.sec_chip.copy()
        self.symbols = np.array([u[3] for u in setups])
        self.offsets = np.array(offsets)
        self.shapes = {sig: (self.sig == sig, e1_shape("e1b" if sig == lm.SIG_E1B else "e1c")) for sig in
                       (lm.SIG_E1B, lm.SIG_E1C)}
        replica = e1_shape("boc")
        gain = float(replica(0.0))
        self.amp = E1_NOISE_SIGMA * math.sqrt(2 * 10 ** (cn0_dbhz / 10) * 1e-3 / gain)
        lag = np.subtract.outer(self.offsets, self.offsets)
        cov = replica(lag.ravel()).reshape(7, 7) / gain
        self.root = np.linalg.cholesky(cov + 1e-12 * np.eye(7))
        self.sec_code = sec_code
        self.sec_len = sec_len
        self.code_err = np.zeros(len(sigs))
        self.theta = np.zeros(len(sigs))
        self.quarter = 0
        self.count = np.zeros(len(sigs), dtype=np.int64)
        self.period = 0
        self.n = 0

    def sign(self):
        data = self.symbols[:, self.period]
        pilot = np.where((self.sec_code >> self.sec_chip) & 1 if self.sec_len else 0, -1, 1)
        return np.where(self.sig == lm.SIG_E1B, data, pilot)

    def correlation(self, errors):
        """The signal's correlation at code errors shaped (channels, taps)."""
        r = np.empty_like(errors)
        for rows, shape in self.shapes.values():
            r[rows] = shape(errors[rows])
        return r

    def step(self, carr_rate, code_rate, jump, jump_dir):
        """Taps of one dump per channel as (channels, 7) integer arrays, and the code rate the dump ran at."""
        fs = FS_L1
        samples = fs * 1e-3
        f_nco = carr_rate * fs / 2 ** 32
        df = self.dopp - f_nco
        att = np.sinc(df * 1e-3)
        ph = self.theta + df * 0.5e-3
        true_chips = 1023 * (1 + self.dopp / F_L1)
        rate = code_rate & 0xFFFFFFFF
        rate = np.where(jump != 0, (rate + np.where(jump_dir != 0, -JUMP_RATE, JUMP_RATE)) % 2 ** 32, rate)
        moved = true_chips - rate * samples / 2 ** 32
        r = self.correlation(self.code_err[:, None] - self.offsets[None, :])
        for ch in np.flatnonzero(jump):
            # The replica sweeps across the interval
            path = self.code_err[ch] + np.linspace(0.0, 1.0, 21)[:, None] * moved[ch]
            rows = self.shapes[int(self.sig[ch])][1]
            r[ch] = rows(path - self.offsets[None, :]).mean(axis=0)
        s = (self.amp * 1.0 * self.sign())[:, None] * r * att[:, None]
        noise = np.matmul(self.root, self.noise[self.n]) * E1_NOISE_SIGMA
        turn = 2 * math.pi * ph
        cos = np.array([math.cos(t) for t in turn])
        sin = np.array([math.sin(t) for t in turn])
        clip = (1 << 23) - 1
        tap_i = np.clip(np.rint(s * cos[:, None] + noise[:, :, 0]), -clip - 1, clip).astype(np.int64)
        tap_q = np.clip(np.rint(s * sin[:, None] + noise[:, :, 1]), -clip - 1, clip).astype(np.int64)
        theta = self.theta.copy()
        count = self.count.copy()

        # Advance one dump interval
        self.code_err = self.code_err + moved
        self.theta = self.theta + (df * 1e-3 + 0.5 * self.ramp * 1e-6)
        self.dopp = self.dopp + self.ramp * 1e-3
        self.n += 1
        self.quarter += 1
        if self.quarter == 4:
            self.quarter = 0
            self.period += 1
            self.count = np.where(self.sig == lm.SIG_E1C, np.where(self.count + 1 < self.sec_len, self.count + 1, 0),
                                  self.count)
            if self.sec_len:
                self.sec_chip = (self.sec_chip + 1) % self.sec_len
        return tap_i, tap_q, rate, theta, count


def e1_slip_runs(w, rng, runs, args, cfg, spacing, sec_code, batch=None, globals_=None):
    """Closed-loop E1 runs started at the true phase and rates under a Doppler ramp of either sign, as the
    tracking target has them, in batches of the writer's channel count. A run slips when the carrier phase error
    moves half a cycle from its start. Every batch runs on E1Batch. With a writer (runs through the engine) the
    batches are played one after another, each dump also goes to the writer's model for the records, and every
    update and correlation record of the two models must agree. Without one (w None) all runs go side by side on
    the model alone."""
    if w is not None:
        batch = w.model.num_l1
        result = []
        for first in range(0, runs, batch):
            result += e1_slip_group(w, rng, min(batch, runs - first), batch, (first // batch) % 15 + 1, args, cfg,
                                    spacing, sec_code, (w.model.sec_code, w.model.sec_len, w.model.jump_limit))
        return result
    return e1_slip_group(None, rng, runs, batch, 1, args, cfg, spacing, sec_code, globals_)


def e1_slip_group(w, rng, runs, batch, gen, args, cfg, spacing, sec_code, globals_):
    sigs = [lm.SIG_E1B if (i % batch) % 2 == 0 else lm.SIG_E1C for i in range(runs)]

    def draws(_):
        dopp = float(rng.uniform(-4000.0, 4000.0))
        ramp = args.ramp if rng.integers(0, 2) else -args.ramp
        return dopp, ramp, int(rng.integers(0, E1_SEC_LEN))

    group = E1Group(rng, batch, sigs, draws, args.cn0, args.ms, sec_code, E1_SEC_LEN, e1_tap_offsets(spacing))
    starts = [e1_start(float(dopp)) for dopp in group.dopp]
    carr = np.array([c for c, _ in starts], dtype=np.int64)
    code = np.array([k for _, k in starts], dtype=np.int64)
    model = loop_batch.E1Batch(sigs, cfg, *globals_)
    model.reinit(carr, code)
    if w is not None:
        for ch in range(runs):
            w.cfg(ch, cfg)
            w.reinit(ch, gen, int(carr[ch]), int(code[ch]))
    zero = np.zeros(runs, dtype=np.int64)
    rates = [(carr, code, zero, zero)] * 2
    phase, locked, jumps, err = [], [], [], []
    for n in range(args.ms):
        cr, kr, jmp, jdir = rates[n]
        err.append(group.code_err.copy())
        quarter = group.quarter
        tap_i, tap_q, rate, theta, count = group.step(cr, kr, jmp, jdir)
        if n == 0:
            upd = None
            lock, cn0 = np.zeros(runs, dtype=bool), zero
        else:
            r, k, jo, do, sec, lock, cn0 = model.dump(tap_i, tap_q, quarter, jmp, jdir, count)
            upd = (r, k, jo, do)
        if w is not None:
            for ch in range(runs):
                d = {"ch": ch, "gen": gen, "band": 0, "partial": int(n == 0), "sc": 1000 * MS_SC + (n + 1) * MS_SC,
                     "ms": n, "carr_phase": int((float(theta[ch]) % 1.0) * 2 ** 32) & 0xFFFFFFFF,
                     "code_frac": (n * 0x9E3779B9) % max(1, int(rate[ch])),
                     "tap_i": tap_i[ch].tolist(), "tap_q": tap_q[ch].tolist(), "sig": sigs[ch], "quarter": quarter,
                     "jump": int(jmp[ch]), "jump_dir": int(jdir[ch]), "sec_count": int(count[ch])}
                out = w.dump(d)
                want = None if upd is None else (ch, gen, int(r[ch]) & 0xFFFFFFFF, int(k[ch]), int(jo[ch]), int(do[ch]),
                                                 (int(sec[ch]) >> 5) & 1, int(sec[ch]) & 31)
                if out["upd"] != want or out["corr"] != (int(lock[ch]), int(cn0[ch])):
                    raise SystemExit("E1Batch differs from the model on channel %d at dump %d: %s %s against %s %s"
                                     % (ch, n, want, (int(lock[ch]), int(cn0[ch])), out["upd"], out["corr"]))
        rates.append((cr, kr, zero, zero) if upd is None else upd)
        phase.append(group.theta.copy())
        locked.append(lock.astype(np.int64))
        jumps.append(jmp)
    phase, locked, jumps, err = np.array(phase), np.array(locked), np.array(jumps), np.array(err)
    result = []
    for ch in range(runs):
        dev = np.abs(phase[:, ch] - phase[0, ch]) >= 0.5
        flags = locked[:, ch]
        at = int(np.argmax(dev)) if dev.any() else -1
        result.append(dict(sig=sigs[ch], slip=at, locked_at_slip=int(flags[at]) if at >= 0 else 0,
                           ever_locked=int(any(flags[:at + 1] if at >= 0 else flags)),
                           first_lock=int(np.argmax(flags)) if flags.any() else -1,
                           moves=int(jumps[:, ch].sum()), err=[float(e) for e in err[args.settle:, ch]]))
    return result


def scenario_e1_slip(args, w, rng):
    """Carrier slips of E1 runs at the recommended configuration, args.runs played through the engine and
    args.model_runs more on the model alone."""
    code = e1_sec_code(rng)
    w.globals(code, E1_SEC_LEN, lm.JUMP_LIMIT_RESET)
    spacing = args.spacing or E1_SPACING
    cfg = dict(E1_LOOP)
    if args.loop == "reset":
        cfg = dict(reset_loop_cfg(0), fll_en=0)
        cfg["dll_k1"] = round(cfg["dll_k1"] / e1_disc_scale(spacing))
    played = e1_slip_runs(w, rng, args.runs, args, cfg, spacing, code)
    extra = e1_slip_runs(None, rng, args.model_runs, args, cfg, spacing, code, batch=w.model.num_l1,
                         globals_=(code, E1_SEC_LEN, lm.JUMP_LIMIT_RESET))
    return dict(cn0=args.cn0, ramp=args.ramp, ms=args.ms, settle=args.settle, cfg=cfg, spacing=spacing,
                want=args.want, played=played, model=extra)

class ModelOnly:
    """Writer stand-in for runs on the model alone, which keeps no commands or records."""

    def __init__(self, model):
        self.model = model

    def cfg(self, ch, cfg):
        self.model.lcfg(ch, cfg)

    def reinit(self, ch, gen, carr, code):
        self.model.reinit(ch, gen, carr, code)

    def globals(self, sec_code, sec_len, jump_limit):
        self.model.globals(sec_code, sec_len, jump_limit)

    def dump(self, d):
        return self.model.dump(d)


def e1_noise_runs(w, rng, ms, cfg, sec_code, gen=1):
    """E1-B (even) and E1-C (odd) channels of the writer's model on noise alone, ms dumps each, started as a
    host start at zero Doppler. The taps carry only the correlated tap noise of SimE1Channel. A move that an
    update asks for is reported by the dump two later, as in Lockstep. Returns the lock flag of every dump,
    whether the model's filtered lock metric lies above the threshold after it, and per channel the carrier
    offset (Hz) and Doppler rate (Hz/s) that the loop holds at the end, the moves it asked for and the C/N0
    (dB-Hz) of its dumps in lock."""
    chans = w.model.num_l1
    offsets = np.array(e1_tap_offsets(E1_SPACING))
    replica = e1_shape("boc")
    cov = replica(np.subtract.outer(offsets, offsets).ravel()).reshape(7, 7) / float(replica(0.0))
    root = np.linalg.cholesky(cov + 1e-12 * np.eye(7))
    clip = (1 << 23) - 1
    carr, code = e1_start(0.0)
    rates, flags, above, phase, lock_cn0 = [], [], [], [], []
    for ch in range(chans):
        w.cfg(ch, cfg)
        w.reinit(ch, gen, carr, code)
        rates.append([(carr, code, 0, 0), (carr, code, 0, 0)])
        flags.append([])
        above.append([])
        lock_cn0.append([])
        phase.append(int(rng.integers(0, 2 ** 32)))
    for n in range(ms):
        # Noise drawn a second at a time
        if n % 1000 == 0:
            draw = rng.standard_normal((chans, min(1000, ms - n), 7, 2))
            taps = np.einsum("ij,cnjk->cnik", root, draw) * E1_NOISE_SIGMA
            taps = np.clip(np.rint(taps), -clip - 1, clip).astype(np.int64).tolist()
        for ch in range(chans):
            cr, kr, jmp, jdir = rates[ch][n]
            sig = lm.SIG_E1B if ch % 2 == 0 else lm.SIG_E1C
            period = n // 4
            tap = taps[ch][n % 1000]
            d = {"ch": ch, "gen": gen, "band": 0, "partial": int(n == 0), "sc": 1000 * MS_SC + (n + 1) * MS_SC,
                 "ms": n, "carr_phase": phase[ch], "code_frac": (n * 0x9E3779B9) % max(1, kr),
                 "tap_i": [t[0] for t in tap], "tap_q": [t[1] for t in tap],
                 "sig": sig, "quarter": n % 4, "jump": jmp, "jump_dir": jdir,
                 "sec_count": period % E1_SEC_LEN if sig == lm.SIG_E1C else 0}
            phase[ch] = (phase[ch] + lm.s32(cr) * 4092) % 2 ** 32
            out = w.dump(d)
            u = out["upd"]
            rates[ch].append((lm.s32(u[2]), u[3], u[4], u[5]) if u is not None else (cr, kr, 0, 0))
            flags[ch].append(out["corr"][0])
            if out["corr"][0]:
                lock_cn0[ch].append(out["corr"][1] / 256)
            above[ch].append(int(w.model.ch[ch].lockm > cfg["lock_thresh"]))
    ends = []
    for ch in range(chans):
        c = w.model.ch[ch]
        ends.append(dict(carrier_hz=(rates[ch][-1][0] - carr) / rate_per_hz(FS_L1),
                         rate_hz_s=c.acc / 2 ** 14 * 1000 / rate_per_hz(FS_L1),
                         moves=sum(1 for r in rates[ch] if r[2]),
                         lock_cn0=[float(np.mean(lock_cn0[ch])), max(lock_cn0[ch])] if lock_cn0[ch] else []))
    return flags, above, ends


def lock_counts(flags, settle):
    """Dumps in lock and lock entries after the first settle dumps of each run (settle at least 1)."""
    locked = entries = 0
    for run in flags:
        tail = run[settle:]
        locked += sum(tail)
        entries += sum(1 for a, b in zip(run[settle - 1:], tail) if b and not a)
    return locked, entries


def scenario_e1_falselock(args, w, rng):
    """E1-B and E1-C channels without a signal, args.ms through the engine on each channel and args.model_runs
    more runs of args.model_ms on the model alone, with the recommended E1 configuration or, with --loop reset,
    its lock threshold replaced by the L1 reset one. The lock flags of the played runs are read back from the
    engine's records, and the model runs give their counts."""
    code = e1_sec_code(rng)
    cfg = dict(E1_LOOP)
    if args.loop == "reset":
        cfg["lock_thresh"] = reset_loop_cfg(0)["lock_thresh"]
    w.globals(code, E1_SEC_LEN, lm.JUMP_LIMIT_RESET)
    played, _, _ = e1_noise_runs(w, rng, args.ms, cfg, code)
    model_ms = args.model_ms or args.ms
    extra, passes, ends = [], 0, []
    for first in range(0, args.model_runs, w.model.num_l1):
        spare = ModelOnly(lm.LoopModel(w.model.num_l1, 1))
        spare.globals(code, E1_SEC_LEN, lm.JUMP_LIMIT_RESET)
        flags, above, last = e1_noise_runs(spare, rng, model_ms, cfg, code)
        extra.extend(flags[:args.model_runs - first])
        ends.extend(last[:args.model_runs - first])
        passes += sum(sum(run[args.settle:]) for run in above[:args.model_runs - first])
    locked, entries = lock_counts(extra, args.settle)
    stretches = []
    for run in extra:
        edges = np.flatnonzero(np.diff(np.concatenate([[0], run, [0]])))
        stretches.extend(int(b - a) for a, b in zip(edges[0::2], edges[1::2]))
    return dict(cfg=cfg, ms=args.ms, model_ms=model_ms, settle=args.settle, played=len(played),
                model_runs=len(extra), model_locked=locked, model_entries=entries, model_above=passes,
                model_stretches=sorted(stretches, reverse=True)[:20], model_ends=ends,
                want=args.want, want_entry=args.want_entry, spread=args.spread)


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
    ap.add_argument("--tau", type=float, default=0.0, help="chips between replica and signal")
    ap.add_argument("--want", type=float, default=0.0, help="stated per-block up-probability")
    ap.add_argument("--spacing", type=int, default=None, help="E1 early and late offset, 1/256 chip")
    ap.add_argument("--model-runs", type=int, default=0, help="runs on the model alone")
    ap.add_argument("--model-ms", type=int, default=0, help="length of a run on the model alone, if not --ms")
    ap.add_argument("--want-entry", type=float, default=0.0, help="stated lock entries per block")
    ap.add_argument("--spread", type=float, default=1.0, help="variance of a lock fraction over the binomial one")
    ap.add_argument("--loop", choices=("e1", "reset"), default="e1",
                    help="E1 configuration, or the L1 reset PLL and lock threshold with dll_k1 for the spacing")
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
