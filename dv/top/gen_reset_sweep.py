#!/usr/bin/env python3
"""Host script of channel commands sent while the loop engine's reset sweep runs."""

import argparse
import json
import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))
sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[1] / "model"))
import gnl_signal as sig  # noqa: E402
import gnl_track as track  # noqa: E402
from gen_track_tests import (MS, ST_TRACKING, Script, corr_ring, frozen_path, l1_channel, l5_channel,  # noqa: E402
                             sample_codes, shadow, start_table)

COMMIT_NCO = 0x2
CMT_NCO = 1

# CH_STATE: enabled, generation, kind of the last commit and signal type
STATE_MASK = 0x303F2


def status_words(status):
    """CH_STAT_* words of the interface page from the loop model's status fields."""
    amp = status["tap_amp"]
    prompt_i = status["prompt_i"] | (0xFF000000 if status["prompt_i"] >> 23 else 0)
    prompt_q = status["prompt_q"] | (0xFF000000 if status["prompt_q"] >> 23 else 0)
    return {
        "CH_STAT_FLAGS": (int(status["locked"]) | (status["bit_sync"] << 1) | (status["false_lock"] << 2)
                          | ((status["cn0"] & 0xFFFF) << 16)),
        "CH_STAT_SLIPS": status["slips"] & 0xFFFF,
        "CH_STAT_PROMPT_I": prompt_i,
        "CH_STAT_PROMPT_Q": prompt_q,
        "CH_STAT_CARR_RATE": status["carr_rate"],
        "CH_STAT_CODE_PHASE": status["code_phase"],
        "CH_STAT_AMP01": amp[0] | (amp[1] << 16),
        "CH_STAT_AMP23": amp[2] | (amp[3] << 16),
        "CH_STAT_AMP45": amp[4] | (amp[5] << 16),
        "CH_STAT_AMP6": amp[6] | (status["mp_asym"] << 16),
        "CH_STAT_E1": (status["jumps"] | (status["jump_dir"] << 16) | (status["sec_known"] << 17)
                       | (status["bump"] << 20) | (status["sec_chip"] << 24)),
    }


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--seed", type=int, default=111)
    parser.add_argument("--div", type=int, default=3)
    parser.add_argument("--cn0", type=float, default=50.0)
    parser.add_argument("--ms", type=float, default=24.0, help="milliseconds of tracking after the starts")
    parser.add_argument("--l1", type=int, default=12)
    parser.add_argument("--l5", type=int, default=4)
    parser.add_argument("--starts", type=int, default=3, help="channels started, the highest of the build")
    parser.add_argument("--EN_L5", type=int, default=1)
    parser.add_argument("--EN_MPMON", type=int, default=1)
    args = parser.parse_args()
    params = dict(NUM_LANES=8, NUM_L1_CH=args.l1, NUM_L5_CH=args.l5, EN_L5=args.EN_L5, EN_MPMON=args.EN_MPMON,
                  CODE_CHIPS=1023, JOB_DEPTH=8)
    rng = np.random.default_rng(args.seed)
    script = Script(params)
    l5 = args.l5 if args.EN_L5 else 0
    num_ch = args.l1 + l5

    # Loop state from before the reset comes from the power-up contents of the
    # loop engine's state RAM, which the manifest line randomizes
    # (+verilator+rand+reset+2). The simulator fills every word of an array
    # with one value, so the line's seed is one whose value sets bits 6 and 5
    # of sync. The commands then show bit sync on every channel that the sweep
    # has not yet passed.

    # Started channels, highest first: the top L5 channel and the top L1
    # channels, on strong signals with a lock threshold of 0
    started = []
    if l5:
        doppler = float(rng.uniform(-3000, 3000))
        started.append(l5_channel(num_ch - 1, args.cn0, doppler * 115 / 154, float(rng.uniform(0, 10230)), rng))
    for ch in range(args.l1 - 1, args.l1 - 1 - (args.starts - len(started)), -1):
        started.append(l1_channel(ch, 1 + ch % 32, args.cn0, float(rng.uniform(-3000, 3000)),
                                  float(rng.uniform(0, 1023)), rng))
    for channel in started:
        channel["loop"]["lock_thresh"] = 0
        channel["rec_corr"] = 1

    # Every other channel takes an NCO commit while it is disabled, the
    # highest first and the rest in random order
    others = [ch for ch in range(num_ch) if ch not in {c["ch"] for c in started}]
    committed = [others[-1]] + [int(ch) for ch in rng.permutation(others[:-1])]
    rates = {}
    for ch in committed:
        band = 1 if ch >= args.l1 else 0
        doppler = float(rng.uniform(-5000, 5000))
        channel = l1_channel(ch, 1, 0.0, doppler, 0.0, rng) if band == 0 else l5_channel(ch, 0.0, doppler, 0.0, rng)
        rates[ch] = track.rate_words(channel)

    # Signal, long enough for the starts plus the tracking span
    count = int(track.START_AFTER + MS + (args.ms + 1.5) * MS)
    sig.write_sample_file("samples.txt", *sample_codes(started, count, rng))

    # Global registers go through during the shadow sweep, and the first
    # channel write is answered once it has finished. The shadow writes give
    # the frozen path settings time to reach the front ends before the file.
    frozen_path(script)
    corr_ring(script)
    script.op("TRACE 3")
    for channel in started:
        shadow(script, channel)
    script.op("SAMPLES samples.txt")

    # Starts early in the loop engine's sweep, which takes about 100 cycles
    # per channel from channel 0 up
    for channel in started:
        name = f"starts_{channel['ch']}.txt"
        start_table(script, [channel], name)
        script.op(f"TAB {name} 20000")
    for ch in committed:
        carr, code = rates[ch]
        script.write(f"CH_CARR_RATE_{ch}", carr)
        script.write(f"CH_CODE_RATE_{ch}", code)
        script.write(f"CH_CMD_{ch}", COMMIT_NCO)
        script.op(f"WAIT {int(rng.integers(20, 60))}")

    # Well after both sweeps every committed channel reads as after a reinit
    # from cleared loop state, which the loop model gives
    script.op("WAIT 12000")
    _, loop = track.loop_engine(params)
    for ch in committed:
        loop.reinit(ch, 1, *rates[ch])
        script.read(f"CH_STATE_{ch}", (1 << 4) | (CMT_NCO << 8), STATE_MASK)
        for name, value in status_words(loop.status(ch)).items():
            script.read(f"{name}_{ch}", value)

    # The started channels' dumps, updates and records go to the checker
    script.op(f"WAITF {count - 2000} {args.div * count * 2}")
    script.op("TRACE 0")
    for channel in started:
        script.read(f"CH_STATE_{channel['ch']}", 0x2 | (channel["gen"] << 4), 0xF3)
    script.read("STATUS", 0, ST_TRACKING)
    script.read("RING_DROPS_CORR", 0)

    config = dict(kind="sweep", params=params, channels=started, div=args.div, min_dumps=20, corr_ring="CORR")
    pathlib.Path("track_config.json").write_text(json.dumps(config, indent=1, default=int) + "\n")
    pathlib.Path("host.txt").write_text("\n".join(script.ops) + "\n")
    print(f"{len(started)} starts and {len(committed)} NCO commits on {num_ch} channels")
    return 0


if __name__ == "__main__":
    sys.exit(main())
