"""Tracking at the top level: test signals, channel starts and the chained sample path, tracking and loop models."""

import math
import pathlib
import sys

import numpy as np

import gnl_acq_model as acq
import gnl_path as path
import gnl_signal as sig

ROOT = pathlib.Path(__file__).resolve().parents[2]
for unit in ("trk", "loop"):
    folder = str(ROOT / "dv" / "unit" / unit)
    if folder not in sys.path:
        sys.path.insert(0, folder)
import loop_model as lm  # noqa: E402
import trk_model as tm  # noqa: E402

M32 = (1 << 32) - 1
FS = sig.SAMPLE_RATE
BANDS = {
    0: dict(name="L1", chip_rate=1.023e6, carrier=1575.42e6, inputs=10, pair_samples=20),
    1: dict(name="L5", chip_rate=10.23e6, carrier=1176.45e6, inputs=2, pair_samples=4),
}

# Requantizer steps frozen as in the sample path tests
RQ_MANUAL = dict(l1_trk=60, l1_acq=85, l5_trk=27)
DC_SHIFT = 12

# Early, prompt and late half a chip apart, multipath taps around them
TAPS = [192, 64, 128, 0, -128, -64, -192]

L5_CODE = dict(poly_a=0x1B00, poly_b=0x18ED, init_a=0x1FFF, stages_a=13, stages_b=13, len_a=8190, code_len=10230,
               out_inv=0, use_mem=0, mem_base=0)

# E1 globals at their register reset values
E1_RESET = dict(sec_code=0, sec_len=0, jump_limit=6)

# Earliest start after the first file sample, clear of the start margin
START_AFTER = 6000


def loop_gains(fs, pll_bn, fll_bn, dll_bn):
    """Loop gains from noise bandwidths at one tracking sample rate."""
    w0 = pll_bn / 0.53
    per_hz = 2 ** 32 / fs
    k1 = round(1.414 * w0 * per_hz / 65536 * 4096)
    k2 = round(w0 * w0 * 1e-3 * per_hz * 256 * 4096 / 65536)
    kf = round(4 * fll_bn * 1e-3 * per_hz * 256 * 16 / 65.536)
    kd = round(4 * dll_bn * 1e-3 / (fs * 1e-3) * 2 ** 32 / 4 / 65536 * 4096)
    return dict(pll_k1=min(k1, 65535), pll_k2=min(k2, 65535), fll_k1=min(kf, 65535), dll_k1=min(kd, 65535))


def loop_cfg(band):
    """15 Hz PLL and 1 Hz DLL, FLL off."""
    fs = FS / BANDS[band]["inputs"]
    cfg = loop_gains(fs, 15.0, 5.0, 1.0)
    cfg.update(alpha_log2=5, lock_thresh=32768, fll_en=0)
    return cfg


def l5_code_cfg(init_b):
    cfg = dict(L5_CODE)
    cfg["init_b"] = init_b
    return cfg


def memory_code_cfg(length, mem_base):
    return dict(poly_a=0, poly_b=0, init_a=0, init_b=0, stages_a=0, stages_b=0, len_a=length, code_len=length,
                out_inv=0, use_mem=1, mem_base=mem_base)


def memory_words(chips):
    """Code memory words of a stored code, chip k at bit k mod 32."""
    words = []
    for base in range(0, len(chips), 32):
        word = 0
        for bit, chip in enumerate(chips[base:base + 32]):
            word |= int(chip) << bit
        words.append(word)
    return words


def code_chips(channel):
    cfg = channel["code"]
    if cfg["use_mem"]:
        return np.asarray(channel["chips"], dtype=np.int64)
    return acq.lfsr_code(cfg, cfg["code_len"])


# Signals

def chip_rate(channel):
    band = BANDS[channel["band"]]
    return band["chip_rate"] * (1.0 + channel["doppler"] / band["carrier"])


def code_position(channel, k):
    """Code phase in chips at file sample k."""
    return channel["code_phase"] + np.asarray(k, dtype=np.float64) * chip_rate(channel) / FS


def band_signal(channels, band, count, rng, sigma):
    """Complex baseband of one band: every source of the band in complex noise."""
    x = sig.noise(rng, count, sigma)
    k = np.arange(count)
    for channel in channels:
        if channel["band"] != band:
            continue

        # A sample stands for the code from its phase to the next sample's,
        # so it takes the chip in the middle. An L5 sample spans a quarter chip.
        chips = code_chips(channel)
        position = code_position(channel, k + 0.5)
        kind = channel.get("sig", sig.SIG_CA)
        if kind != sig.SIG_CA:
            # An E1 sample takes the waveform's mean over its interval, as the
            # RF filter would smooth the BOC(6,1) part
            start = code_position(channel, k)
            end = code_position(channel, k + 1)
            value = sig.e1_interval_mean(chips, start, end, kind, channel.get("symbols"), channel.get("secondary"))
        else:
            period = np.floor(position / len(chips)).astype(np.int64)
            value = 1.0 - 2.0 * chips[np.floor(position).astype(np.int64) % len(chips)]
            if channel.get("bits"):
                # Data edges fall on code epochs, 20 code periods a bit
                bits = np.asarray(channel["bits"], dtype=np.float64)
                value = value * bits[(period // 20) % len(bits)]
        phase = 2 * np.pi * channel["doppler"] * k / FS + channel["carrier_phase"]
        x += sig.amplitude_for_cn0(channel["cn0"], sigma, FS) * value * np.exp(1j * phase)
    return x


# Starts

def rate_words(channel):
    inputs = BANDS[channel["band"]]["inputs"]
    carr = int(round(channel["doppler"] * inputs / FS * 2 ** 32)) & M32
    code = int(round(chip_rate(channel) * inputs / FS * 2 ** 32)) & M32
    return carr, code


def start_values(channel, file_sc):
    """Start pair, code fraction and carrier phase that put the replica on the
    signal, for a sample file whose first entry popped at file_sc."""
    band = BANDS[channel["band"]]
    step = band["pair_samples"]
    length = channel["code"]["code_len"]
    sc = -(-(file_sc + START_AFTER + channel.get("start_delay", 0)) // step) * step
    per_sample = chip_rate(channel) / FS
    while True:
        position = float(code_position(channel, sc - file_sc))
        if int(math.floor(position)) % length == 0:
            break
        # Jump to the first pair at or after the next code epoch
        epoch = math.ceil(position / length) * length
        pairs = max(1, math.ceil((epoch - position) / per_sample / step))
        sc += pairs * step
    frac = int((position - math.floor(position)) * 2 ** 32) & M32
    centre = sc - file_sc + (band["inputs"] - 1) / 2
    cycles = channel["doppler"] * centre / FS + channel["carrier_phase"] / (2 * np.pi)
    phase = int((cycles - math.floor(cycles)) * 2 ** 32) & M32
    return dict(start_sc=sc, code_frac=frac, carr_phase=phase)


def tap_words(taps):
    return [t & 0x3FF for t in taps]


# Chained models

def pair_fields(value):
    """pair_t as the tracking model takes it, s0 first."""
    out = []
    for s in range(2):
        smp = (value >> (7 * s)) & 0x7F
        out.append(((smp >> 6) & 1, (smp >> 4) & 3, (smp >> 3) & 1, (smp >> 1) & 3, smp & 1))
    return tuple(out)


def sample_path_pairs(codes, en_l5=True, dc_shift=DC_SHIFT):
    rq = {name: dict(freeze=1, manual=value) for name, value in RQ_MANUAL.items()}
    out = path.SamplePath(dc_shift=(dc_shift, dc_shift), rq=rq, en_l5=en_l5).run(codes)
    return {0: out["l1_pairs"], 1: out.get("l5_pairs")}


def loop_update(ch, upd):
    """A loop model update tuple as the fields the tracking model and the trace carry."""
    _, gen, carr_rate, code_rate, jump, jump_dir, sec_known, sec_offset = upd
    return dict(ch=ch, gen=gen, carr_rate=carr_rate, code_rate=code_rate, jump=jump, jump_dir=jump_dir,
                sec_known=sec_known, sec_offset=sec_offset)


def loop_commit(loop, ch, kind, gen, carr_rate=0, code_rate=0):
    """The reinit that gnl_time sends the loop engine with a commit. A configuration commit sends a keep reinit,
    which only moves the generation on, and every other commit a full one with its rates."""
    if kind == tm.CMT_CFG:
        loop.keep(ch, gen)
    else:
        loop.reinit(ch, gen, carr_rate, code_rate)


def loop_engine(params, e1=None):
    """The loop engine model of a build with its E1 globals. Returns the globals, reset values filled in, and the
    model."""
    e1 = dict(E1_RESET, **(e1 or {}))
    loop = lm.LoopModel(params["NUM_L1_CH"], params["NUM_L5_CH"], bool(params["EN_L5"]), bool(params["EN_MPMON"]))
    loop.globals(e1["sec_code"], e1["sec_len"], e1["jump_limit"])
    return e1, loop


def start_channel(loop, channel, start, params, e1):
    """A channel's tracking model after its start commit, with its loop configured and reinitialized to the
    start's rates. start may override the table's rates, generation and signal type."""
    ch = channel["ch"]
    carr, code = rate_words(channel)
    carr, code = start.get("carr_rate", carr), start.get("code_rate", code)
    gen = start.get("gen", channel["gen"])
    model = tm.Channel(ch, channel["band"], [int(c) for c in code_chips(channel)], en_mpmon=bool(params["EN_MPMON"]),
                       sec_len=e1["sec_len"])
    cfg = dict(tap_off=tap_words(channel["taps"]), code_len=channel["code"]["code_len"],
               rec_corr=channel.get("rec_corr", 0), rec_meas=channel.get("rec_meas", 0),
               sig=start.get("sig", channel.get("sig", sig.SIG_CA)))
    nco = dict(carr_rate=carr, code_rate=code, carr_phase=start["carr_phase"], code_frac=start["code_frac"])
    model.commit(tm.CMT_START, gen, cfg=cfg, nco=nco, start_sc=start["start_sc"])
    loop.lcfg(ch, channel["loop"])
    if "handoff" in start:
        loop.handoff(*start["handoff"])
    loop.reinit(ch, gen, carr, code)
    return model


def run_channels(channels, starts, pairs, last_pair, params, e1=None, meas_sc=()):
    """Dumps and loop updates of every channel, pair by pair.

    An update is handed to the tracking model as soon as its dump is taken,
    which is how the design behaves while the loop engine answers within an
    epoch. e1 holds the E1 globals (sec_code, sec_len, jump_limit) and meas_sc
    the measurement epochs. Returns per channel the dumps, the updates, the
    lock flag and C/N0 that go with each dump's correlation record, and the
    measurement records' fields."""
    e1, loop = loop_engine(params, e1)
    epochs = set(meas_sc)
    out = {}
    for channel in channels:
        ch = channel["ch"]
        band = channel["band"]
        start = starts[ch]
        model = start_channel(loop, channel, start, params, e1)
        step = BANDS[band]["pair_samples"]
        updates = []
        corr = []
        meas = []
        taken = 0
        for n in range(start["start_sc"] // step, last_pair[band] + 1):
            sc = n * step
            before = len(model.meas)
            model.service(pair_fields(int(pairs[band][n])), sc, sc if sc in epochs else None)
            if len(model.meas) > before:
                meas.append(dict(model.meas[-1], epoch_sc=sc))
            while taken < len(model.dumps):
                dump = model.dumps[taken]
                taken += 1
                result = loop.dump(dump)
                corr.append(result["corr"])
                if result["upd"] is not None:
                    update = loop_update(ch, result["upd"])
                    updates.append(update)
                    model.update(update["gen"], update["carr_rate"], update["code_rate"], update["jump"],
                                 update["jump_dir"], update["sec_known"], update["sec_offset"])
        out[ch] = dict(dumps=model.dumps, updates=updates, corr=corr, meas=meas, status=loop.status(ch))
    return out


def corr_record(dump, locked, cn0):
    """Correlation record bytes of doc/interface.rst from a dump and the loop's lock and C/N0."""
    out = bytearray(64)
    out[0] = 0x03
    out[1] = (dump["band"] | (dump["partial"] << 1) | (int(locked) << 2) | (dump.get("jump", 0) << 3)
              | (dump.get("jump_dir", 0) << 4) | (dump.get("quarter", 0) << 5))
    out[2] = dump["ch"]
    out[3] = dump["gen"] | (dump.get("sig", 0) << 4)
    out[4:8] = (dump["ms_count"] & M32).to_bytes(4, "little")
    out[8:16] = (dump["sc"] & ((1 << 64) - 1)).to_bytes(8, "little")
    out[16:20] = (dump["carr_phase"] & M32).to_bytes(4, "little")
    out[20:22] = (cn0 & 0xFFFF).to_bytes(2, "little")
    for k in range(7):
        out[22 + 6 * k:25 + 6 * k] = (dump["tap_i"][k] & 0xFFFFFF).to_bytes(3, "little")
        out[25 + 6 * k:28 + 6 * k] = (dump["tap_q"][k] & 0xFFFFFF).to_bytes(3, "little")
    return bytes(out)


def meas_record(meas):
    """Measurement record bytes of doc/interface.rst from the tracking model's epoch fields."""
    out = bytearray(64)
    out[0] = 0x02
    out[1] = meas["band"]
    out[2] = meas["ch"]
    out[3] = meas["gen"] | (meas.get("sig", 0) << 4)
    out[4:8] = (meas["ms_count"] & M32).to_bytes(4, "little")
    out[8:16] = (meas["epoch_sc"] & ((1 << 64) - 1)).to_bytes(8, "little")
    out[16:18] = (meas["code_chip"] & 0xFFFF).to_bytes(2, "little")
    out[18] = (meas.get("sec_chip", 0) & 31) | (meas.get("sec_known", 0) << 7)
    for at, name in ((20, "code_frac"), (24, "carr_phase"), (28, "carr_cycles"), (32, "carr_rate"), (36, "code_rate")):
        out[at:at + 4] = (meas[name] & M32).to_bytes(4, "little")
    return bytes(out)
