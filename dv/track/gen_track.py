#!/usr/bin/env python3
"""Writes the sample streams and parameters of the seeded tracking trials."""

import argparse
import json
import math
import pathlib
import sys

import numpy as np

import track_signal as sig

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[1] / "unit" / "loop"))
import gen_loop  # noqa: E402

TAPS = (256, 128, 128, 0, -128, -128, -256)

# Host default loop, the L1 reset configuration of the register package
LOOP = {key: value for key, value in gen_loop.reset_loop_cfg(0).items() if key != "fll_en"}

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
               meas_count=meas_count, meas_pairs=sig.MS_PAIRS, pair_cycles=args.pair_cycles)
    truths = []
    total = np.zeros(count, dtype=np.complex128)
    level = sig.amplitude(args.cn0)
    loop = dict(LOOP, fll_en=args.fll)
    for ch, prn in enumerate(rng.permutation(32)[:channels] + 1):
        start_sc = sig.PAIR_SC * (START_PAIR + spread * ch)
        ramp = args.ramp if rng.integers(0, 2) else -args.ramp
        doppler = rng.uniform(-4000.0, 4000.0)
        carrier0 = rng.uniform(0.0, 1.0)
        code0 = 0.5 if args.code_offset else rng.uniform(0.0, 1.0)
        traj = sig.Trajectory(start_sc, doppler, ramp, carrier0, code0)
        bits = np.where(rng.integers(0, 2, pairs // (sig.MS_PAIRS * sig.BIT_MS) + 4) == 1, -1.0, 1.0)
        bit_offset = int(rng.integers(0, sig.BIT_MS))
        total += sig.signal(traj, sig.ca_chips(int(prn))[0], bits, bit_offset, count, level)

        # Rates at the start pair, phases of its first sample
        t_start = traj.t_start
        nco = dict(carr_rate=word(traj.doppler_at(t_start) / sig.TRACK_RATE),
                   code_rate=word(sig.CHIP_RATE * (1 + traj.doppler_at(t_start) / sig.L1_HZ) / sig.TRACK_RATE),
                   carr_phase=word(traj.carrier(t_start + 0.5 / sig.TRACK_RATE) % 1.0),
                   code_frac=word(traj.code(t_start) + args.code_offset * (-1) ** ch))
        fields = dict(start_sc=start_sc, **sig.ca_code_cfg(int(prn)), **loop, **nco)
        fields.update({f"tap{k}": off % 1024 for k, off in enumerate(TAPS)})
        par.update({f"c{ch}_{key}": value for key, value in fields.items()})
        truths.append(dict(stream=stream, ch=ch, prn=int(prn), start_sc=start_sc, doppler=traj.doppler,
                           ramp=ramp, carrier0=traj.carrier0, code0=traj.code0, bit_offset=bit_offset,
                           cn0=args.cn0, nco=nco, code_offset=args.code_offset * (-1) ** ch))

    total += rng.standard_normal(count) + 1j * rng.standard_normal(count)
    packed, step = sig.pack(total, math.sqrt(1.0 + channels * level**2 / 2))
    packed.tofile(f"stream_{stream:02d}.smp")
    with open(f"stream_{stream:02d}.par", "w") as out:
        for key, value in par.items():
            out.write(f"{key} {value}\n")
    for truth in truths:
        truth.update(amplitude=level, step=step, ms=args.ms, settle_ms=args.settle_ms, loop=loop, taps=TAPS)
    return truths


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--streams", type=int, default=2)
    parser.add_argument("--channels", type=int, default=6)
    parser.add_argument("--seed", type=int, default=300)
    parser.add_argument("--ms", type=int, default=300, help="measured window")
    parser.add_argument("--settle-ms", type=int, default=0, help="tracking before the measured window")
    parser.add_argument("--pair-cycles", type=int, default=20, help="core cycles per L1 pair")
    parser.add_argument("--cn0", type=float, default=30.0)
    parser.add_argument("--ramp", type=float, default=20.0)
    parser.add_argument("--fll", type=int, choices=(0, 1), default=0)
    parser.add_argument("--code-offset", type=float, default=0.0,
                        help="chips by which even channels start ahead of the signal and odd ones behind")
    args = parser.parse_args()

    check_codes()
    truths = []
    for stream in range(args.streams):
        truths += write_stream(stream, args)
    with open("truth.json", "w") as out:
        json.dump(truths, out, indent=1)


if __name__ == "__main__":
    main()
