#!/usr/bin/env python3
"""Host scripts and sample files for the sample path tests."""

import argparse
import json
import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[1] / "model"))
import gnl_regs  # noqa: E402
import gnl_signal as sig  # noqa: E402

OKAY = 0
SAMPLES_LOST = 1 << 1
AGC_MANUAL = 0x80
PATH_KINDS = ("path", "mitigation", "snapshot", "escape")
SNAPSHOT_SAMPLES = 40920 + 20 * 40920 + 3000

# Frozen requantizer steps near 0.59 sigma of each stream's sums at 2 ADC steps of noise
RQ_MANUAL = dict(l1_trk=60, l1_acq=85, l5_trk=27)

# Blanker and notches as the unit tests of gnl_imit run them
MITIGATION = dict(blank_en=1, blank_thresh=100, blank_holdoff=4, notch_en=3, notch_track=3,
                  notch_freq_init=(0, 0), notch_mu_log2=4, notch_rho_log2=6)
PULSE_PERIOD = 410
PULSE_LENGTH = 41
PULSE_HZ = 1.5e6
PULSE_STEPS = 20.0
TONE_HZ = 1.1e6
TONE_STEPS = 5.0
TONE_NOISE = 0.42

# DC escape: blanker alone on both bands, windows of 128 samples at the recommended limit
ESCAPE_BLANKER = dict(blank_en=1, blank_thresh=70, blank_holdoff=4, notch_en=0, notch_track=0,
                      notch_freq_init=(0, 0), notch_mu_log2=0, notch_rho_log2=0)
ESCAPE_DC_SHIFT = (6, 10)
ESCAPE_WIN_LOG2 = 7
ESCAPE_LIMIT = 128
ESCAPE_NOISE = 0.5
ESCAPE_COUNT = 12288
STUCK_END = 4146
L1_PULSES = dict(period=820, length=41, first=1640)
L5_PULSES = dict(period=410, length=41, first=0)
L5_STEP = 6000
FE_STATUS_ESCAPE = 1 << 17


def imit_words(cfg):
    cfg0 = (cfg["blank_en"] | (cfg["notch_en"] << 1) | (cfg["notch_track"] << 3) | (cfg["notch_mu_log2"] << 12)
            | (cfg["notch_rho_log2"] << 16) | (cfg["blank_holdoff"] << 24))
    init = (cfg["notch_freq_init"][0] & 0xFFFF) | ((cfg["notch_freq_init"][1] & 0xFFFF) << 16)
    return cfg0, cfg["blank_thresh"], init


def path_script(args, params, write, ops, rng):
    """Configure, trace from a still input, then start the samples.

    The ADC model drives code 0 until the file is opened, and a zero input
    leaves every filter and loop of the path at its reset state. So the
    configuration lands before any sample that matters, and the model can
    start from SC 0 with zeros up to the first file sample.
    """
    count = SNAPSHOT_SAMPLES if args.kind == "snapshot" else args.count
    dc_shift = 4
    config = dict(kind=args.kind, dc_shift=[dc_shift, dc_shift], rq={k: dict(freeze=1, manual=v)
                                                                     for k, v in RQ_MANUAL.items()},
                  imit=[None, None], en_l5=params["EN_L5"], first=[3, -2, -3, 2], win_log2=[0, 0],
                  blank_limit=[0, 0])
    for band in ("L1", "L5"):
        write(f"FE_CFG0_{band}", (AGC_MANUAL << 24) | (4 << 8) | dc_shift)
    for name, stream in (("l1_trk", "DEC_L1_TRK"), ("l1_acq", "DEC_L1_ACQ"), ("l5_trk", "DEC_L5_TRK")):
        write(stream, (RQ_MANUAL[name] << 24) | (1 << 20))

    if args.kind == "mitigation":
        config["imit"][0] = MITIGATION
        cfg0, cfg1, init = imit_words(MITIGATION)
        write("IMIT_CFG0_L1", cfg0)
        write("IMIT_CFG1_L1", cfg1)
        write("IMIT_NOTCH_INIT_L1", init)
        n = np.arange(count)
        x = sig.noise(rng, count, TONE_NOISE) + sig.tone(count, TONE_HZ, TONE_STEPS)
        on = (n % PULSE_PERIOD) < PULSE_LENGTH
        x = x + on * PULSE_STEPS * np.exp(2j * np.pi * PULSE_HZ * n / sig.SAMPLE_RATE)
    else:
        x = sig.noise(rng, count, 2.0) + 0.7 - 0.4j
        x += sig.gps_signal(count, 3, 60.0, 1250.0, 100.0, sigma=2.0)
    l1_i, l1_q = sig.adc_codes(x, 1.0)
    l5_i, l5_q = sig.adc_codes(sig.noise(rng, count, 2.0) - 0.3 + 0.5j, 1.0)

    # A known non-zero first sample marks where the file starts in SC
    l1_i[0], l1_q[0], l5_i[0], l5_q[0] = config["first"]
    marks = [1000, 1001, 5001]
    if args.mark_phases:
        # Marks 41 samples apart fall on every sample of an L1 pair in turn
        marks += [7000 + 41 * k for k in range(20)]
    sig.write_sample_file("samples.txt", l1_i, l1_q, l5_i, l5_q, marks=marks)
    pathlib.Path("path_config.json").write_text(json.dumps(config, indent=1) + "\n")

    ops.append("WAIT 200")
    ops.append("TRACE 1")
    ops.append("WAIT 100")
    if args.kind == "snapshot":
        write("RING_ADDR_ACQ", 0x10000)
        write("RING_SIZE_ACQ", 4)
        write("RING_CTRL_ACQ", 1)
        ops.append("RING ACQ 00010000 400")
        write("JOB_CTRL", (1 << 8) | 1)
        write("JOB_SUBMIT", 0)
    ops.append("SAMPLES samples.txt")
    ops.append(f"WAIT {int((args.div + 0.01) * count) + 2000}")
    ops.append("TRACE 0")


def escape_script(args, params, write, read, ops, rng):
    """Blanker on from the first sample: L1 I stuck at +7, then released, and a DC step on L5 under pulses.

    L1 pulses start after the stuck stretch has recovered and leave the stretch after the release free, so
    both L1 recoveries take the bound without pulses. The L5 pulses run through its escape, and its loop is
    slow enough for the bound with pulses to exist.
    """
    count = ESCAPE_COUNT
    n = np.arange(count)
    config = dict(kind=args.kind, dc_shift=list(ESCAPE_DC_SHIFT),
                  rq={k: dict(freeze=1, manual=v) for k, v in RQ_MANUAL.items()},
                  imit=[ESCAPE_BLANKER, ESCAPE_BLANKER], en_l5=params["EN_L5"],
                  win_log2=[ESCAPE_WIN_LOG2] * 2, blank_limit=[ESCAPE_LIMIT] * 2)
    for band, shift in zip(("L1", "L5"), ESCAPE_DC_SHIFT):
        write(f"FE_CFG0_{band}", (AGC_MANUAL << 24) | (4 << 8) | (ESCAPE_WIN_LOG2 << 4) | shift)
        write(f"FE_CFG1_{band}", ESCAPE_LIMIT << 16)
        cfg0, cfg1, init = imit_words(ESCAPE_BLANKER)
        write(f"IMIT_CFG0_{band}", cfg0)
        write(f"IMIT_CFG1_{band}", cfg1)
    for name, stream in (("l1_trk", "DEC_L1_TRK"), ("l1_acq", "DEC_L1_ACQ"), ("l5_trk", "DEC_L5_TRK")):
        write(stream, (RQ_MANUAL[name] << 24) | (1 << 20))

    # L1: I stuck at the top code, then noise at +0.7 of a step, a step of about -6.3
    l1_i, l1_q = sig.adc_codes(sig.noise(rng, count, ESCAPE_NOISE) + 0.7 - 0.4j, 1.0)
    l1_i[:STUCK_END] = 7
    l1_pulse = (n >= L1_PULSES["first"]) & ((n % L1_PULSES["period"]) < L1_PULSES["length"])
    l1_q[l1_pulse] = 7
    l1_i[l1_pulse & (n >= STUCK_END)] = 7

    # L5: 10% duty pulses throughout and a step of -6 steps on both parts
    x = sig.noise(rng, count, ESCAPE_NOISE) - 0.3 + 0.5j - 6 * (1 + 1j) * (n >= L5_STEP)
    l5_i, l5_q = sig.adc_codes(x, 1.0)
    l5_pulse = (n % L5_PULSES["period"]) < L5_PULSES["length"]
    l5_i[l5_pulse] = 7
    l5_q[l5_pulse] = 7
    config["first"] = [int(l1_i[0]), int(l1_q[0]), int(l5_i[0]), int(l5_q[0])]
    config["recovery"] = dict(
        pulses=[L1_PULSES, L5_PULSES], file_samples=count,
        events=[[0, STUCK_END], [0, L5_STEP]],
        no_escape=[[], [[0, L5_STEP]]])
    sig.write_sample_file("samples.txt", l1_i, l1_q, l5_i, l5_q, marks=[1000])
    pathlib.Path("path_config.json").write_text(json.dumps(config, indent=1) + "\n")

    # The escape flag rises and falls after each blanked stretch, and stays low under pulses alone
    ops.append("WAIT 200")
    ops.append("TRACE 1")
    ops.append("WAIT 100")
    ops.append("SAMPLES samples.txt")
    ops.append("WAITREG {:04x} {:08x} {:08x} 3000".format(args.regs["FE_STATUS_L1"].addr, FE_STATUS_ESCAPE,
                                                          FE_STATUS_ESCAPE))
    ops.append("WAITREG {:04x} {:08x} {:08x} 6000".format(args.regs["FE_STATUS_L1"].addr, 0, FE_STATUS_ESCAPE))
    ops.append(f"WAITF {STUCK_END} {4 * count}")
    ops.append("WAITREG {:04x} {:08x} {:08x} 3000".format(args.regs["FE_STATUS_L1"].addr, FE_STATUS_ESCAPE,
                                                          FE_STATUS_ESCAPE))
    ops.append("WAITREG {:04x} {:08x} {:08x} 6000".format(args.regs["FE_STATUS_L1"].addr, 0, FE_STATUS_ESCAPE))
    ops.append(f"WAITF {L5_STEP - 100} {4 * count}")
    read("FE_STATUS_L5", 0, FE_STATUS_ESCAPE)
    ops.append("WAITREG {:04x} {:08x} {:08x} 3000".format(args.regs["FE_STATUS_L5"].addr, FE_STATUS_ESCAPE,
                                                          FE_STATUS_ESCAPE))
    ops.append("WAITREG {:04x} {:08x} {:08x} 15000".format(args.regs["FE_STATUS_L5"].addr, 0, FE_STATUS_ESCAPE))
    ops.append(f"WAITF {count - 1} {4 * count}")
    read("FE_STATUS_L1", 0, FE_STATUS_ESCAPE)
    read("FE_STATUS_L5", 0, FE_STATUS_ESCAPE)
    ops.append("TRACE 0")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("kind", choices=PATH_KINDS + ("flags", "overflow"))
    parser.add_argument("--seed", type=int, default=21)
    parser.add_argument("--count", type=int, default=16384)
    parser.add_argument("--div", type=int, default=12, help="core cycles per sample in the run")
    parser.add_argument("--EN_L5", type=int, default=1)
    parser.add_argument("--mark-phases", action="store_true", help="time marks on every sample of a pair")
    args = parser.parse_args()
    params = dict(NUM_LANES=8, NUM_L1_CH=2, NUM_L5_CH=1, EN_L5=args.EN_L5, EN_MPMON=args.EN_L5, CODE_CHIPS=1023,
                  JOB_DEPTH=8)
    r = gnl_regs.by_label(gnl_regs.register_map(params))
    ops = []

    def read(name, value, mask=0xFFFFFFFF):
        ops.append(f"R {r[name].addr:04x} {value:08x} {mask:08x} {OKAY}  # {name}")

    def write(name, value):
        ops.append(f"W {r[name].addr:04x} {value:08x} {OKAY}  # {name}")

    rng = np.random.default_rng(args.seed)
    if args.kind == "escape":
        args.regs = r
        escape_script(args, params, write, read, ops, rng)
        pathlib.Path("host.txt").write_text("\n".join(ops) + "\n")
        return 0
    if args.kind in PATH_KINDS:
        path_script(args, params, write, ops, rng)
        pathlib.Path("host.txt").write_text("\n".join(ops) + "\n")
        return 0

    # AGC and requantizer levels frozen, so the path is a pure function of the samples
    for band in ("L1", "L5"):
        write(f"FE_CFG0_{band}", (AGC_MANUAL << 24) | (4 << 8) | 4)
    for stream in ("DEC_L1_TRK", "DEC_L1_ACQ", "DEC_L5_TRK"):
        write(stream, (0x40 << 24) | (1 << 20))

    if args.kind == "flags":
        sig.write_noise_file("samples.txt", args.count, args.seed)
        ops.append("WAIT 2000")
        read("FE_STATUS_L1", 0, 0x1FF00)
        # L1 I bit 2 stuck at one, L5 Q bit 0 stuck at zero
        ops.append("STUCK 0 40 40")
        ops.append("STUCK 1 01 00")
        ops.append(f"WAIT {12 * 4096}")
        read("FE_STATUS_L1", 0x4000, 0xFF00)
        read("FE_STATUS_L5", 0x0100, 0xFF00)
        ops.append("STUCK 0 00 00")
        ops.append("STUCK 1 00 00")
        ops.append(f"WAIT {12 * 4096}")
        read("FE_STATUS_L1", 0, 0xFF00)
        read("FE_STATUS_L5", 0, 0xFF00)
        # Full-scale input saturates
        ops.append("STUCK 0 f0 70")
        ops.append(f"WAIT {12 * 4096}")
        read("FE_STATUS_L1", 0x10000, 0x10000)
        ops.append("STUCK 0 00 00")
    else:
        sig.write_noise_file("samples.txt", args.count, args.seed)
        ops.append("WAIT 2000")
        read("STATUS", 0, SAMPLES_LOST)
        ops.append("HOLDCORE 64")
        ops.append("WAIT 400")
        read("STATUS", SAMPLES_LOST, SAMPLES_LOST)
        write("STATUS", SAMPLES_LOST)
        ops.append("WAIT 2000")
        read("STATUS", 0, SAMPLES_LOST)
    pathlib.Path("host.txt").write_text("\n".join(ops) + "\n")
    return 0


if __name__ == "__main__":
    sys.exit(main())
