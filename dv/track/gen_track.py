#!/usr/bin/env python3
"""Writes the sample streams and parameters of the seeded tracking trials."""

import argparse
import json
import math
import pathlib
import sys

import numpy as np

import track_signal as sig
import gnl_signal as gnl

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[1] / "unit" / "loop"))
import gen_loop  # noqa: E402

TAPS = (256, 128, 128, 0, -128, -128, -256)

# E1: early and late at +-26/256 chip, very early and very late at +-0.5 chip, monitor taps at +-0.75
E1_TAPS = (192, 128, 26, 0, -26, -128, -192)
E1_CODE_WORDS = (gnl.E1_CHIPS + 31) // 32

# Host default loop, the L1 reset configuration of the register package
LOOP = {key: value for key, value in gen_loop.reset_loop_cfg(0).items() if key != "fll_en"}
LOOP_LIMITS = dict(pll_k1=65535, pll_k2=65535, fll_k1=65535, dll_k1=65535, alpha_log2=15, lock_thresh=65535)

# Early tap range of an E1 start in 1/256 chip, mirrored for the late tap
E1_EARLY_RANGE = (13, 85)
TAP_LIMIT = 256

# Channel starts are spread over the first millisecond so that their dumps do not arrive together
START_PAIR = 64


def check_codes():
    chips, _ = sig.ca_chips(1)
    first = int("".join(str(c) for c in chips[:10]), 2)
    if first != 0o1440:
        raise SystemExit(f"C/A PRN 1 starts {first:o}, expected 1440")
    for prn in sig.G2_TAPS:
        if not np.array_equal(sig.lfsr_chips(sig.ca_code_cfg(prn), sig.CA_CHIPS), sig.ca_chips(prn)[0]):
            raise SystemExit(f"LFSR setup of PRN {prn} does not give its C/A code")


def word(value):
    return int(round(value * 2**32)) % 2**32


def write_stream(stream, args):
    rng = np.random.default_rng([args.seed, stream])
    channels = args.channels
    spread = sig.MS_PAIRS // channels
    last_start = START_PAIR + spread * (channels - 1)
    run_ms = args.settle_ms + args.ms
    meas_count = run_ms + math.ceil((last_start - START_PAIR) / sig.MS_PAIRS) + 1
    pairs = START_PAIR + (meas_count - 1) * sig.MS_PAIRS + 4
    count = 2 * pairs

    par = dict(pairs=pairs, channels=channels, meas_first_sc=sig.PAIR_SC * START_PAIR,
               meas_count=meas_count, meas_pairs=sig.MS_PAIRS, pair_cycles=args.pair_cycles,
               l5_pairs=args.l5_pairs)
    truths = []
    total = np.zeros(count, dtype=np.complex128)
    level = sig.amplitude(args.cn0)
    loop = dict(LOOP, **args.loop, fll_en=args.fll)
    if args.signal == "e1":
        secondary = gnl.secondary_chips()
        par.update(sec_code=gnl.E1C_SECONDARY, sec_len=len(secondary), jump_limit=args.jump_limit)
        words = []
    for ch, prn in enumerate(rng.permutation(32)[:channels] + 1):
        start_sc = sig.PAIR_SC * (START_PAIR + spread * ch)
        ramp = args.ramp if rng.integers(0, 2) else -args.ramp
        doppler = rng.uniform(-4000.0, 4000.0)
        carrier0 = rng.uniform(0.0, 1.0)
        code0 = 0.5 if args.code_offset else rng.uniform(0.0, 1.0)
        traj = sig.Trajectory(start_sc, doppler, ramp, carrier0, code0)
        truth = dict(stream=stream, ch=ch, start_sc=start_sc, doppler=traj.doppler, ramp=ramp,
                     carrier0=traj.carrier0, code0=traj.code0, cn0=args.cn0,
                     code_offset=args.code_offset * (-1) ** ch)
        if args.signal == "e1":
            # E1-B on even channels and E1-C on odd ones, each on its own random code in its own 128 words
            kind = gnl.SIG_E1B if ch % 2 == 0 else gnl.SIG_E1C
            chips = gnl.e1_code(rng)
            periods = pairs // (sig.MS_PAIRS * 4) + 4
            symbols = np.where(rng.integers(0, 2, periods) == 1, -1.0, 1.0)
            sec_phase = int(rng.integers(0, len(secondary)))
            rotated = np.roll(secondary, -sec_phase)
            total += sig.e1_signal(traj, chips, kind, count, level,
                                   symbols if kind == gnl.SIG_E1B else None,
                                   rotated if kind == gnl.SIG_E1C else None)
            base = 128 * ch
            padded = np.concatenate([chips, np.zeros(32 * E1_CODE_WORDS - len(chips), dtype=np.uint8)])
            for k in range(E1_CODE_WORDS):
                bits = padded[32 * k:32 * (k + 1)]
                words.append((base + k, int(sum(int(b) << n for n, b in enumerate(bits)))))
            code_cfg = dict(poly_a=0, poly_b=0, init_a=0, init_b=0, stages_a=0, stages_b=0, len_a=0,
                            code_len=gnl.E1_CHIPS, out_inv=0, use_mem=1, mem_base=base)
            taps = args.taps or E1_TAPS
            truth.update(sig=kind, prn=0, code_len=gnl.E1_CHIPS, sec_phase=sec_phase, jump_limit=args.jump_limit)
        else:
            bits = np.where(rng.integers(0, 2, pairs // (sig.MS_PAIRS * sig.BIT_MS) + 4) == 1, -1.0, 1.0)
            bit_offset = int(rng.integers(0, sig.BIT_MS))
            total += sig.signal(traj, sig.ca_chips(int(prn))[0], bits, bit_offset, count, level)
            code_cfg = sig.ca_code_cfg(int(prn))
            taps = args.taps or TAPS
            truth.update(sig=gnl.SIG_CA, prn=int(prn), code_len=sig.CA_CHIPS, bit_offset=bit_offset)

        # Rates at the start pair, phases of its first sample
        t_start = traj.t_start
        nco = dict(carr_rate=word(traj.doppler_at(t_start) / sig.TRACK_RATE),
                   code_rate=word(sig.CHIP_RATE * (1 + traj.doppler_at(t_start) / sig.L1_HZ) / sig.TRACK_RATE),
                   carr_phase=word(traj.carrier(t_start + 0.5 / sig.TRACK_RATE) % 1.0),
                   code_frac=word(traj.code(t_start) + args.code_offset * (-1) ** ch))
        fields = dict(start_sc=start_sc, sig=truth["sig"], **code_cfg, **loop, **nco)
        fields.update({f"tap{k}": off % 1024 for k, off in enumerate(taps)})
        par.update({f"c{ch}_{key}": value for key, value in fields.items()})
        truth.update(nco=nco, taps=taps)
        truths.append(truth)

    total += rng.standard_normal(count) + 1j * rng.standard_normal(count)
    packed, step = sig.pack(total, math.sqrt(1.0 + channels * level**2 / 2))
    packed.tofile(f"stream_{stream:02d}.smp")
    with open(f"stream_{stream:02d}.par", "w") as out:
        for key, value in par.items():
            out.write(f"{key} {value}\n")
    with open(f"stream_{stream:02d}.cmem", "w") as out:
        for address, data in (words if args.signal == "e1" else []):
            out.write(f"{address} {data}\n")
    for truth in truths:
        truth.update(amplitude=level, step=step, ms=args.ms, settle_ms=args.settle_ms, loop=loop)
    return truths


def tap_set(text):
    taps = tuple(int(value) for value in text.split(","))
    if len(taps) != 7 or any(abs(tap) > TAP_LIMIT for tap in taps):
        raise argparse.ArgumentTypeError(f"expected seven offsets within +-{TAP_LIMIT}, got {text}")
    return taps


def loop_field(text):
    key, _, value = text.partition("=")
    if key not in LOOP_LIMITS or not value.isdigit() or int(value) > LOOP_LIMITS[key]:
        raise argparse.ArgumentTypeError(f"{text} is not a loop field of {sorted(LOOP_LIMITS)} with its range")
    return key, int(value)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--streams", type=int, default=2)
    parser.add_argument("--channels", type=int, default=6)
    parser.add_argument("--seed", type=int, default=300)
    parser.add_argument("--ms", type=int, default=300, help="measured window")
    parser.add_argument("--settle-ms", type=int, default=0, help="tracking before the measured window")
    parser.add_argument("--pair-cycles", type=int, default=20, help="core cycles per L1 pair")
    parser.add_argument("--l5-pairs", type=int, choices=(1, 5), default=5,
                        help="blank L5 pairs landed per L1 pair, since no L5 channel is enabled")
    parser.add_argument("--cn0", type=float, default=30.0)
    parser.add_argument("--ramp", type=float, default=20.0)
    parser.add_argument("--signal", choices=("ca", "e1"), default="ca",
                        help="C/A channels, or E1-B and E1-C channels in turn")
    parser.add_argument("--taps", type=tap_set, help="offsets of taps 0 to 6 in 1/256 chip, comma separated, "
                        "in place of the signal's normal set")
    parser.add_argument("--loop", type=loop_field, action="append", default=[], metavar="FIELD=VALUE",
                        help="a loop configuration field in place of its reset value, repeatable")
    parser.add_argument("--jump-limit", type=int, default=6, help="E1 move limit (E1_JUMP_LIMIT)")
    parser.add_argument("--fll", type=int, choices=(0, 1), default=0)
    parser.add_argument("--code-offset", type=float, default=0.0,
                        help="chips by which even channels start ahead of the signal and odd ones behind")
    args = parser.parse_args()
    args.loop = dict(args.loop)
    low, high = E1_EARLY_RANGE
    if args.signal == "e1" and args.taps and not (low <= args.taps[2] <= high and low <= -args.taps[4] <= high):
        parser.error(f"an E1 start with early or late beyond {low} to {high}/256 chip is refused")
    if not 0 <= args.jump_limit < 16:
        parser.error("the move limit is a 4-bit field")

    check_codes()
    truths = []
    for stream in range(args.streams):
        truths += write_stream(stream, args)
    with open("truth.json", "w") as out:
        json.dump(truths, out, indent=1)


if __name__ == "__main__":
    main()
