#!/usr/bin/env python3
"""Sample files, host scripts and start tables for the top-level tracking tests."""

import argparse
import json
import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[1] / "model"))
import gnl_acq_model as acq  # noqa: E402
import gnl_regs  # noqa: E402
import gnl_signal as sig  # noqa: E402
import gnl_track as track  # noqa: E402

OKAY = 0
AGC_MANUAL = 0x80
SIGMA = 2.0
START_CMD = 0x4
MS = 40920

# STATUS bits that tracking must leave clear: overruns, late updates, dropped dumps
ST_TRACKING = 0x3C

# File samples of the first entry's SC the start tables cover
TABLE_SPAN = range(0, 3000)

# Code memory layout of the memory-coded test
CMEM_L1_BASE = (0, 512)
CMEM_L5_BASE = 1024
CMEM_ROUNDS = 4
L5_STORED = 4

# REFUSE bits and the STATUS bit of a refusal
RF_SIG_TYPE = 1 << 14
REFUSE_ALL = (1 << 17) - 1
ST_REFUSED = 1 << 6
SLVERR = 2

# E1 channels of the full-load mix: kinds of the host-started ones, and the
# stored E1 codes they share, placed ahead of the C/A codes
E1_HOSTED = (1, 2) * 4
E1_SHARED = 4

# E1 taps: monitors, very early and very late half a chip out, early and late at 0.2 chip spacing
E1_TAPS = [192, 128, 26, 0, -26, -128, -192]
E1_SYMBOLS = 50


def l1_channel(ch, prn, cn0, doppler, code_phase, rng, chips=None, mem_base=0):
    channel = dict(ch=ch, band=0, cn0=cn0, doppler=doppler, code_phase=code_phase,
                   carrier_phase=float(rng.uniform(0, 2 * np.pi)), bits=[int(b) for b in rng.choice([-1, 1], 8)],
                   taps=track.TAPS, loop=track.loop_cfg(0), gen=1, prn=prn)
    if chips is None:
        channel["code"] = acq.ca_code_cfg(prn)
    else:
        channel["code"] = track.memory_code_cfg(len(chips), mem_base)
        channel["chips"] = [int(c) for c in chips]
    return channel


def e1_channel(ch, kind, cn0, doppler, rng, mem_base, lead=400):
    """A host-started E1-B or E1-C channel on a random stored code, whose code
    period begins about lead samples after the earliest start."""
    channel = dict(ch=ch, band=0, sig=kind, cn0=cn0, doppler=doppler, code_phase=0.0,
                   carrier_phase=float(rng.uniform(0, 2 * np.pi)), bits=None, taps=list(E1_TAPS),
                   loop=track.loop_cfg(0), gen=1, code=track.memory_code_cfg(sig.E1_CHIPS, mem_base),
                   chips=[int(c) for c in sig.e1_code(rng)])
    per_sample = track.chip_rate(channel) / track.FS
    channel["code_phase"] = sig.E1_CHIPS - (track.START_AFTER + lead) * per_sample + float(rng.uniform(0, 0.5))
    if kind == sig.SIG_E1B:
        channel["symbols"] = [int(b) for b in rng.choice([-1, 1], E1_SYMBOLS)]
    else:
        channel["secondary"] = [int(c) for c in sig.secondary_chips()]
    return channel


def l5_channel(ch, cn0, doppler, code_phase, rng, chips=None, mem_base=0):
    channel = dict(ch=ch, band=1, cn0=cn0, doppler=doppler, code_phase=code_phase,
                   carrier_phase=float(rng.uniform(0, 2 * np.pi)), bits=None, taps=track.TAPS,
                   loop=track.loop_cfg(1), gen=1)
    if chips is None:
        channel["code"] = track.l5_code_cfg(0x0A5F)
    else:
        channel["code"] = track.memory_code_cfg(len(chips), mem_base)
        channel["chips"] = [int(c) for c in chips]
    return channel


class Script:
    def __init__(self, params):
        self.r = gnl_regs.by_label(gnl_regs.register_map(params))
        self.ops = []

    def line(self, name, value, resp=OKAY):
        return f"W {self.r[name].addr:04x} {value & 0xFFFFFFFF:08x} {resp}  # {name}"

    def write(self, name, value, resp=OKAY):
        self.ops.append(self.line(name, value, resp))

    def read(self, name, value, mask=0xFFFFFFFF):
        self.ops.append(f"R {self.r[name].addr:04x} {value & 0xFFFFFFFF:08x} {mask:08x} {OKAY}  # {name}")

    def op(self, text):
        self.ops.append(text)


def shadow(script, channel):
    """Every shadow word but the phases and the start, which the table writes."""
    ch = channel["ch"]
    taps = track.tap_words(channel["taps"])
    code = channel["code"]
    loop = channel["loop"]
    carr, rate = track.rate_words(channel)
    script.write(f"CH_TAP01_{ch}", taps[0] | (taps[1] << 16))
    script.write(f"CH_TAP23_{ch}", taps[2] | (taps[3] << 16))
    script.write(f"CH_TAP45_{ch}", taps[4] | (taps[5] << 16))
    script.write(f"CH_TAP6_{ch}", taps[6] | (channel.get("rec_corr", 0) << 16) | (channel.get("rec_meas", 0) << 17))
    script.write(f"CH_CODE_POLY_{ch}", code["poly_a"] | (code["poly_b"] << 16))
    script.write(f"CH_CODE_INIT_{ch}", code["init_a"] | (code["init_b"] << 16))
    script.write(f"CH_CODE_LEN_{ch}", code["len_a"] | (code["code_len"] << 16))
    script.write(f"CH_CODE_CTRL_{ch}", code["stages_a"] | (code["stages_b"] << 4) | (code["out_inv"] << 8)
                 | (code["use_mem"] << 9) | (channel.get("sig", 0) << 10) | (code["mem_base"] << 16))
    script.write(f"CH_LOOP_PLL_{ch}", loop["pll_k1"] | (loop["pll_k2"] << 16))
    script.write(f"CH_LOOP_FD_{ch}", loop["fll_k1"] | (loop["dll_k1"] << 16))
    script.write(f"CH_LOOP_CTRL_{ch}", loop["lock_thresh"] | (loop["alpha_log2"] << 16) | (loop["fll_en"] << 20))
    script.write(f"CH_CARR_RATE_{ch}", carr)
    script.write(f"CH_CODE_RATE_{ch}", rate)


def start_table(script, channels, name):
    """For every SC the first file entry may pop at, the writes that start the channels there."""
    lines = []
    for file_sc in TABLE_SPAN:
        for channel in channels:
            ch = channel["ch"]
            start = track.start_values(channel, file_sc)
            for reg, value in ((f"CH_CARR_PHASE_{ch}", start["carr_phase"]), (f"CH_CODE_FRAC_{ch}", start["code_frac"]),
                               (f"CH_START_HI_{ch}", start["start_sc"] >> 32),
                               (f"CH_START_LO_{ch}", start["start_sc"] & 0xFFFFFFFF), (f"CH_CMD_{ch}", START_CMD)):
                lines.append(f"{file_sc} {script.line(reg, value)}")
    pathlib.Path(name).write_text("\n".join(lines) + "\n")


# Longest hold of a CMEM_DATA answer beyond an unheld one
CMEM_HOLD_CYCLES = 124


def cmem_block(script, base, words, timed=False):
    script.write("CMEM_ADDR", base)
    for word in words:
        if timed:
            script.op(f"WT {script.r['CMEM_DATA'].addr:04x} {word:08x} {OKAY} {CMEM_HOLD_CYCLES}  # CMEM_DATA")
        else:
            script.write("CMEM_DATA", word)


def host_channel(ch, band, rng, chips=None, mem_base=0):
    """A channel started by the host at a start SC it reads from the block, on nominal rates."""
    if band == 0:
        channel = l1_channel(ch, 1 + ch % 32, 0.0, 0.0, 0.0, rng, chips, mem_base)
    else:
        channel = l5_channel(ch, 0.0, 0.0, 0.0, rng, chips, mem_base)
        if chips is None:
            channel["code"]["init_b"] = 1 + (ch * 0x2F1) % 0x1FFF
    channel.update(start="traced", carrier_phase=0.0, bits=None)
    return channel


def host_e1_channel(ch, kind, rng, chips, mem_base):
    """An E1 channel on noise, started by the host on nominal rates."""
    channel = e1_channel(ch, kind, 0.0, 0.0, rng, mem_base)
    channel.update(start="traced", carrier_phase=0.0, code_phase=0.0, chips=[int(c) for c in chips])
    return channel


def write_e1_globals(script, e1):
    script.write("E1_SEC_CODE", e1["sec_code"])
    script.write("E1_SEC_LEN", e1["sec_len"])
    script.write("E1_JUMP_LIMIT", e1["jump_limit"])


def e1_globals(script):
    e1 = dict(sec_code=sig.E1C_SECONDARY, sec_len=sig.E1_SEC_CHIPS, jump_limit=6)
    write_e1_globals(script, e1)
    return e1


def sample_codes(channels, count, rng):
    """ADC codes of both bands for the channels' signals in noise."""
    x1 = track.band_signal(channels, 0, count, rng, SIGMA)
    x5 = track.band_signal(channels, 1, count, rng, SIGMA)
    l1_i, l1_q = sig.adc_codes(x1, 1.0)
    l5_i, l5_q = sig.adc_codes(x5, 1.0)
    l1_i[0], l1_q[0], l5_i[0], l5_q[0] = 3, -2, -3, 2
    return l1_i, l1_q, l5_i, l5_q


def frozen_path(script):
    """DC removal, AGC and requantizers held at fixed settings, as in the sample path tests."""
    for band in ("L1", "L5"):
        script.write(f"FE_CFG0_{band}", (AGC_MANUAL << 24) | (4 << 8) | track.DC_SHIFT)
    for name, stream in (("l1_trk", "DEC_L1_TRK"), ("l1_acq", "DEC_L1_ACQ"), ("l5_trk", "DEC_L5_TRK")):
        script.write(stream, (track.RQ_MANUAL[name] << 24) | (1 << 20))


def corr_ring(script, base=0x100000, log2=10):
    script.write("RING_ADDR_CORR", base)
    script.write("RING_SIZE_CORR", log2)
    script.write("RING_CTRL_CORR", 1)
    script.op(f"RING CORR {base:08x} {64 << log2:x}")


def meas_ring(script, log2, first, period):
    """Measurement ring and the time base's epochs, every period L1 pairs from pair first."""
    base = 0x200000
    script.write("RING_ADDR_MEAS", base)
    script.write("RING_SIZE_MEAS", log2)
    script.write("RING_CTRL_MEAS", 1)
    script.op(f"RING MEAS {base:08x} {64 << log2:x}")
    script.write("TIMEBASE", 0x2)
    script.write("MEAS_PERIOD", period)
    script.write("MEAS_NEXT_LO", first)
    script.write("MEAS_NEXT_HI", 0)
    script.write("CTRL", 0x1)


def full_load(args, params):
    """Every channel of the build at once, at the product sample rate, with a
    correlation record for every dump and one channel's stored code rewritten
    back to back under full load before it starts. The host starts the
    channels one after another, so their code epochs fall within a few pairs
    of each other, or with --spread evenly over a millisecond."""
    rng = np.random.default_rng(args.seed)
    script = Script(params)
    l1, en_l5 = params["NUM_L1_CH"], params["EN_L5"]
    l5 = params["NUM_L5_CH"] if en_l5 else 0

    # Signal channels on LFSR codes at their true phase, the rest on stored
    # codes and noise. Every stored-code service reads both memory banks, so
    # the chip service leaves the host few free cycles at full load.
    table = [l1_channel(0, 3, args.cn0, 1250.0, 100.3, rng), l1_channel(1, 17, args.cn0, -2130.0, 611.7, rng)]
    if en_l5:
        table.append(l5_channel(l1, args.cn0, 1250.0 * 115 / 154, 4021.4, rng))
    hosted = []
    base = 0
    first = 2

    # E1 channels: with the multipath taps an E1-C signal at its true phase
    # and E1 channels on noise, in the L1-only build E1 starts to be refused
    refused = []
    if args.e1:
        e1_codes = [(128 * k, sig.e1_code(rng)) for k in range(E1_SHARED)]
        base = 128 * E1_SHARED
        if params["EN_MPMON"]:
            table.append(e1_channel(first, sig.SIG_E1C, args.cn0, -1520.0, rng, base))
            base += 128
            first += 1
        for k, kind in enumerate(E1_HOSTED):
            mem_base, chips = e1_codes[k % E1_SHARED]
            channel = host_e1_channel(first + k, kind, rng, chips, mem_base)
            (hosted if params["EN_MPMON"] else refused).append(channel)
        first += len(E1_HOSTED)
    for ch in range(first, l1 - 1):
        hosted.append(host_channel(ch, 0, rng, rng.integers(0, 2, 1023), base))
        base += 32
    l5_codes = [(base + 320 * k, rng.integers(0, 2, 10230)) for k in range(L5_STORED)]
    base += 320 * L5_STORED
    for k, ch in enumerate(range(l1 + 1, l1 + l5)):
        hosted.append(host_channel(ch, 1, rng, *reversed(l5_codes[k % L5_STORED])))
    late = host_channel(l1 - 1, 0, rng, rng.integers(0, 2, 1023), base)
    every = table + hosted + [late]
    for channel in every + refused:
        channel["taps"] = list(E1_TAPS if channel.get("sig") else track.TAPS)
        channel["rec_corr"] = 1

    # Signal
    count = int(6 * MS)
    sig.write_sample_file("samples.txt", *sample_codes(table, count, rng))

    # Path, ring and channels
    frozen_path(script)
    corr_ring(script)
    e1 = e1_globals(script) if args.e1 and params["EN_MPMON"] else None
    written = set()
    for channel in every + refused:
        shadow(script, channel)
        base = channel["code"]["mem_base"]
        if channel["code"]["use_mem"] and channel is not late and base not in written:
            cmem_block(script, base, track.memory_words(channel["chips"]))
            written.add(base)
    cmem_block(script, late["code"]["mem_base"], [int(w) for w in rng.integers(0, 2 ** 32, 32)])
    script.write("CMEM_ADDR", late["code"]["mem_base"])
    script.op(f"WTB {script.r['CMEM_DATA'].addr:04x} 00000000 {OKAY} 0  # CMEM_DATA")

    # Starts: the signal channels from the table, the others a little ahead of SC
    script.op("WAIT 200")
    script.op("TRACE 3")
    script.op("WAIT 100")
    script.op("SAMPLES samples.txt")
    start_table(script, table, "starts.txt")
    script.op("TAB starts.txt 200000")
    for channel in refused:
        ch = channel["ch"]
        script.op(f"WSC {script.r[f'CH_START_LO_{ch}'].addr:04x} {script.r[f'CH_START_HI_{ch}'].addr:04x} 8000")
        script.write(f"CH_CMD_{ch}", START_CMD, SLVERR)
        script.read("REFUSE", RF_SIG_TYPE, REFUSE_ALL)
        script.read("STATUS", ST_REFUSED, ST_REFUSED)
        script.read(f"CH_STATE_{ch}", 0, 0x300F3)
        script.write("REFUSE", REFUSE_ALL)
        script.write("STATUS", ST_REFUSED)
    for k, channel in enumerate(hosted):
        ch = channel["ch"]
        ahead = 8000 + (k * MS // len(hosted) if args.spread else 0)
        script.op(f"WSC {script.r[f'CH_START_LO_{ch}'].addr:04x} {script.r[f'CH_START_HI_{ch}'].addr:04x} {ahead}")
        script.write(f"CH_CMD_{ch}", START_CMD)

    # Once all run, rewrite the late channel's stored code back to back, then start it
    script.op(f"WAITF {track.START_AFTER + MS * (2 if args.spread else 1) + 2000} {args.div * 4 * MS}")
    for channel in table + hosted:
        script.read(f"CH_STATE_{channel['ch']}", 0x2 | (channel["gen"] << 4), 0xF3)
    words = track.memory_words(late["chips"])
    for round_index in range(CMEM_ROUNDS):
        last = round_index == CMEM_ROUNDS - 1
        cmem_block(script, late["code"]["mem_base"], words if last else [int(w) for w in rng.integers(0, 2 ** 32, 32)],
                   timed=True)
    ch = late["ch"]
    script.op(f"WSC {script.r[f'CH_START_LO_{ch}'].addr:04x} {script.r[f'CH_START_HI_{ch}'].addr:04x} 8000")
    script.write(f"CH_CMD_{ch}", START_CMD)

    script.op(f"WAITF {count - 2000} {args.div * count * 2}")
    script.op("TRACE 0")
    for channel in every:
        script.read(f"CH_STATE_{channel['ch']}", 0x2 | (channel["gen"] << 4) | (channel.get("sig", 0) << 16), 0x300F3)
    for channel in refused:
        script.read(f"CH_STATE_{channel['ch']}", 0, 0x300F3)
    script.read("STATUS", 0, ST_TRACKING)
    script.read("RING_DROPS_CORR", 0)

    config = dict(kind=args.kind, params=params, channels=every, div=args.div, min_dumps=2, corr_ring="CORR",
                  idle=[channel["ch"] for channel in refused])
    if e1:
        config["e1"] = e1
    pathlib.Path("track_config.json").write_text(json.dumps(config, indent=1, default=int) + "\n")
    pathlib.Path("host.txt").write_text("\n".join(script.ops) + "\n")
    return 0


# Measurement epochs of the E1 test, in L1 pairs: the first 12 ms into the run, then every 10 ms
MEAS_FIRST = 12 * MS // 20
MEAS_PERIOD = 10 * MS // 20


def measurement_ring(script, count):
    """Time base, measurement epochs and their ring. Returns the epoch SCs inside the run."""
    meas_ring(script, 6, MEAS_FIRST, MEAS_PERIOD)
    epochs = []
    pair = MEAS_FIRST
    while 20 * pair < count - 4 * MS:
        epochs.append(20 * pair)
        pair += MEAS_PERIOD
    return epochs


def e1_track(args, params):
    """One C/A, one E1-B and one E1-C channel started by the host at the true
    phase and tracked past the E1-C channel's secondary code sync, with every
    correlation and measurement record checked."""
    rng = np.random.default_rng(args.seed)
    script = Script(params)
    channels = [l1_channel(0, 3, args.cn0, 1250.0, 100.3, rng),
                e1_channel(1, sig.SIG_E1B, args.cn0, 830.0, rng, 0),
                e1_channel(2, sig.SIG_E1C, args.cn0, -1520.0, rng, 128)]
    for channel in channels:
        channel.update(rec_corr=1, rec_meas=1)
    e1 = dict(sec_code=sig.E1C_SECONDARY, sec_len=sig.E1_SEC_CHIPS, jump_limit=6)

    # Signal
    count = int(track.START_AFTER + MS + (args.ms + 1.5) * MS)
    sig.write_sample_file("samples.txt", *sample_codes(channels, count, rng))

    # Path frozen, E1 globals, shadows and stored codes
    frozen_path(script)
    script.read("E1_JUMP_LIMIT", 6)
    write_e1_globals(script, e1)
    for channel in channels:
        shadow(script, channel)
        if channel["code"]["use_mem"]:
            cmem_block(script, channel["code"]["mem_base"], track.memory_words(channel["chips"]))

    # Records
    corr_ring(script)
    epochs = measurement_ring(script, count)

    script.op("WAIT 200")
    script.op("TRACE 3")
    script.op("WAIT 100")
    script.op("SAMPLES samples.txt")
    start_table(script, channels, "starts.txt")
    script.op("TAB starts.txt 200000")
    for channel in channels:
        script.read(f"CH_STATE_{channel['ch']}", (channel["gen"] << 4) | (channel.get("sig", 0) << 16), 0x300F0)

    script.op(f"WAITF {count - 2000} {args.div * count * 2}")
    script.op("TRACE 0")
    for channel in channels:
        script.read(f"CH_STATE_{channel['ch']}", 0x2 | (channel["gen"] << 4) | (channel.get("sig", 0) << 16), 0x300F3)
    script.read("STATUS", 0, ST_TRACKING)
    script.read("RING_DROPS_CORR", 0)
    script.read("RING_DROPS_MEAS", 0)
    script.read("MEAS_SKIPPED", 0)

    # No move on the main peak, the secondary phase known on E1-C only, all zero on C/A
    script.read("CH_STAT_E1_0", 0, 0x1FF3FFFF)
    script.read("CH_STAT_E1_1", 0, 0x1F03FFFF)
    script.read("CH_STAT_E1_2", 1 << 17, 0x0003FFFF)

    config = dict(kind=args.kind, params=params, channels=channels, div=args.div, min_dumps=100, corr_ring="CORR",
                  meas_ring="MEAS", meas_sc=epochs, e1=e1, sec_sync=True)
    pathlib.Path("track_config.json").write_text(json.dumps(config, indent=1, default=int) + "\n")
    pathlib.Path("host.txt").write_text("\n".join(script.ops) + "\n")
    return 0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("kind", choices=("one", "all", "cmem", "full", "e1"))
    parser.add_argument("--seed", type=int, default=51)
    parser.add_argument("--ms", type=float, default=24.0, help="milliseconds of tracking after the last start")
    parser.add_argument("--div", type=int, default=3)
    parser.add_argument("--cn0", type=float, default=45.0)
    parser.add_argument("--lanes", type=int, default=8)
    parser.add_argument("--l1", type=int, default=2)
    parser.add_argument("--l5", type=int, default=1)
    parser.add_argument("--EN_L5", type=int, default=1)
    parser.add_argument("--EN_MPMON", type=int, default=1)
    parser.add_argument("--spread", action="store_true", help="spread the host starts over a millisecond")
    parser.add_argument("--e1", action="store_true", help="E1 channels in the full-load mix")
    args = parser.parse_args()
    params = dict(NUM_LANES=args.lanes, NUM_L1_CH=args.l1, NUM_L5_CH=args.l5, EN_L5=args.EN_L5,
                  EN_MPMON=args.EN_MPMON, CODE_CHIPS=1023, JOB_DEPTH=8)
    if args.kind == "full":
        return full_load(args, params)
    if args.kind == "e1":
        return e1_track(args, params)
    rng = np.random.default_rng(args.seed)
    script = Script(params)
    l5 = params["NUM_L1_CH"]

    # Channels and their starts, in table order
    late = []
    if args.kind == "one":
        channels = [l1_channel(0, 3, args.cn0, 1250.0, 100.3, rng)]
    elif args.kind == "all":
        channels = [l1_channel(0, 3, args.cn0, 1250.0, 100.3, rng),
                    l1_channel(1, 17, args.cn0, -2130.0, 611.7, rng),
                    l5_channel(l5, args.cn0, 1250.0 * 115 / 154, 4021.4, rng)]
    else:
        chips = [rng.integers(0, 2, 1023), rng.integers(0, 2, 1023), rng.integers(0, 2, 10230)]
        channels = [l1_channel(0, 0, args.cn0, 1250.0, 100.3, rng, chips[0], CMEM_L1_BASE[0]),
                    l5_channel(l5, args.cn0, 1250.0 * 115 / 154, 4021.4, rng, chips[2], CMEM_L5_BASE)]
        late = [l1_channel(1, 0, args.cn0, -2130.0, 611.7, rng, chips[1], CMEM_L1_BASE[1])]
        late[0]["start_delay"] = 3 * MS

    # Signal, long enough for the last start plus the tracking span
    every = channels + late
    lead = max(track.START_AFTER + c.get("start_delay", 0) for c in every) + MS
    count = int(lead + (args.ms + 1.5) * MS)
    sig.write_sample_file("samples.txt", *sample_codes(every, count, rng))

    # Path frozen as in the sample path tests
    frozen_path(script)
    for channel in every:
        shadow(script, channel)

    # Stored codes, and a stale pattern where the late channel's code will go
    if args.kind == "cmem":
        cmem_block(script, CMEM_L1_BASE[0], track.memory_words(channels[0]["chips"]))
        cmem_block(script, CMEM_L5_BASE, track.memory_words(channels[1]["chips"]))
        cmem_block(script, CMEM_L1_BASE[1], [int(w) for w in rng.integers(0, 2 ** 32, 32)])
        script.write("CMEM_ADDR", CMEM_L1_BASE[1])
        script.op(f"WTB {script.r['CMEM_DATA'].addr:04x} 00000000 {OKAY} 0  # CMEM_DATA")

    script.op("WAIT 200")
    script.op("TRACE 3")
    script.op("WAIT 100")
    script.op("SAMPLES samples.txt")
    start_table(script, channels, "starts.txt")
    script.op("TAB starts.txt 200000")
    for channel in channels:
        script.read(f"CH_STATE_{channel['ch']}", channel["gen"] << 4, 0xF0)

    if args.kind == "cmem":
        # While the first two track, rewrite the late channel's code back to
        # back, stale rounds first, so any lost or reordered write shows
        for channel in channels:
            state = script.r[f"CH_STATE_{channel['ch']}"].addr
            script.op(f"WAITREG {state:04x} 00000002 00000003 {args.div * 3 * MS}")
        words = track.memory_words(late[0]["chips"])
        for round_index in range(CMEM_ROUNDS):
            last = round_index == CMEM_ROUNDS - 1
            cmem_block(script, CMEM_L1_BASE[1], words if last else [int(w) for w in rng.integers(0, 2 ** 32, 32)],
                       timed=True)
        start_table(script, late, "starts_late.txt")
        script.op("TAB starts_late.txt 1000")

    script.op(f"WAITF {count - 2000} {args.div * count * 2}")
    script.op("TRACE 0")
    for channel in every:
        script.read(f"CH_STATE_{channel['ch']}", 0x2 | (channel["gen"] << 4), 0xF3)
    script.read("STATUS", 0, ST_TRACKING)

    config = dict(kind=args.kind, params=params, channels=every, div=args.div, min_dumps=20)
    pathlib.Path("track_config.json").write_text(json.dumps(config, indent=1) + "\n")
    pathlib.Path("host.txt").write_text("\n".join(script.ops) + "\n")
    return 0


if __name__ == "__main__":
    sys.exit(main())
