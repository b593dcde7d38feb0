#!/usr/bin/env python3
"""Sample file and host script of the seeded L5 start: an L1 channel tracks to bit sync, then seeds an L5 channel."""

import argparse
import json
import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))
sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[1] / "model"))
import gnl_regs  # noqa: E402
import gnl_signal as sig  # noqa: E402
import gnl_track as track  # noqa: E402
from gen_track_tests import Script, l1_channel, l5_channel, start_table  # noqa: E402

AGC_MANUAL = 0x80
SIGMA = 2.0
MS = 40920
CHUNK = 40 * MS
SLVERR = 2

# STATUS and REFUSE bits
ST_REFUSED = 1 << 6
ST_TRACKING = 0x3C
REFUSE_BIT_SYNC = 1 << 7

# CH_STAT_FLAGS
LOCKED = 1 << 0
BIT_SYNC = 1 << 1

# NH20 of the L5 pilot, chip k in bit k, a one inverts the code period
NH20 = 0x72B20

L1_SIGNAL = dict(prn=3, doppler=1250.0, code=100.3)
BIAS_CHIPS = 2345.678


def shadow_words(script, channel, gains):
    """Shadow words of a channel, with the loop words only when gains are given."""
    ch = channel["ch"]
    taps = track.tap_words(channel["taps"])
    code = channel["code"]
    script.write(f"CH_TAP01_{ch}", taps[0] | (taps[1] << 16))
    script.write(f"CH_TAP23_{ch}", taps[2] | (taps[3] << 16))
    script.write(f"CH_TAP45_{ch}", taps[4] | (taps[5] << 16))
    script.write(f"CH_TAP6_{ch}", taps[6])
    script.write(f"CH_CODE_POLY_{ch}", code["poly_a"] | (code["poly_b"] << 16))
    script.write(f"CH_CODE_INIT_{ch}", code["init_a"] | (code["init_b"] << 16))
    script.write(f"CH_CODE_LEN_{ch}", code["len_a"] | (code["code_len"] << 16))
    script.write(f"CH_CODE_CTRL_{ch}", code["stages_a"] | (code["stages_b"] << 4) | (code["out_inv"] << 8)
                 | (code["use_mem"] << 9) | (code["mem_base"] << 16))
    if gains:
        script.write(f"CH_LOOP_PLL_{ch}", gains["pll_k1"] | (gains["pll_k2"] << 16))
        script.write(f"CH_LOOP_FD_{ch}", gains["fll_k1"] | (gains["dll_k1"] << 16))
        script.write(f"CH_LOOP_CTRL_{ch}", gains["lock_thresh"] | (gains["alpha_log2"] << 16)
                     | (gains["fll_en"] << 20))
    if channel["band"] == 0:
        carr, rate = track.rate_words(channel)
        script.write(f"CH_CARR_RATE_{ch}", carr)
        script.write(f"CH_CODE_RATE_{ch}", rate)


def write_samples(name, channels, count, rng):
    """Both bands in chunks: L1 data bits on every 20th code epoch, the L5
    pilot with NH20 on its code periods. Returns the ADC codes."""
    lookup = np.array([f"{(v >> 12) - 8} {((v >> 8) & 15) - 8} {((v >> 4) & 15) - 8} {(v & 15) - 8} 0\n"
                       for v in range(1 << 16)], dtype=object)
    nh = np.array([-1.0 if NH20 >> k & 1 else 1.0 for k in range(20)])
    codes = np.zeros((count, 4), dtype=np.int8)
    chips = {c["ch"]: track.code_chips(c) for c in channels}
    with open(name, "w") as out:
        for first in range(0, count, CHUNK):
            k = np.arange(first, min(count, first + CHUNK))
            for band in (0, 1):
                x = sig.noise(rng, len(k), SIGMA)
                for channel in channels:
                    if channel["band"] != band:
                        continue
                    code = chips[channel["ch"]]
                    position = track.code_position(channel, k + 0.5)
                    period = np.floor(position / len(code)).astype(np.int64)
                    value = 1.0 - 2.0 * code[np.floor(position).astype(np.int64) % len(code)]
                    if band == 0:
                        bits = np.asarray(channel["bits"], dtype=np.float64)
                        value = value * bits[(period // 20) % len(bits)]
                    else:
                        value = value * nh[period % 20]
                    phase = 2 * np.pi * channel["doppler"] * k / track.FS + channel["carrier_phase"]
                    x += sig.amplitude_for_cn0(channel["cn0"], SIGMA, track.FS) * value * np.exp(1j * phase)
                i, q = sig.adc_codes(x, 1.0)
                codes[k, 2 * band] = i
                codes[k, 2 * band + 1] = q
            if first == 0:
                codes[0] = (3, -2, -3, 2)
            index = (((codes[k, 0].astype(np.int64) + 8) << 12) | ((codes[k, 1].astype(np.int64) + 8) << 8)
                     | ((codes[k, 2].astype(np.int64) + 8) << 4) | (codes[k, 3].astype(np.int64) + 8))
            out.write("".join(lookup[index].tolist()))
    return codes


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("kind", choices=("seed", "defaults"))
    parser.add_argument("--seed", type=int, default=54)
    parser.add_argument("--div", type=int, default=3)
    parser.add_argument("--cn0", type=float, default=45.0)
    parser.add_argument("--ms", type=float, default=900.0, help="milliseconds of samples in the file")
    parser.add_argument("--l5-ms", type=int, default=80, help="milliseconds of L5 tracking after the seed")
    args = parser.parse_args()
    params = dict(NUM_LANES=8, NUM_L1_CH=2, NUM_L5_CH=1, EN_L5=1, EN_MPMON=1, CODE_CHIPS=1023, JOB_DEPTH=8)
    rng = np.random.default_rng(args.seed)
    script = Script(params)
    l5_ch = params["NUM_L1_CH"]
    ms_cycles = args.div * MS

    # L1 with a bit edge on every 20th code epoch, so each bit changes sign and
    # bit sync needs no more than 32 bits once the channel is locked
    l1 = l1_channel(0, L1_SIGNAL["prn"], args.cn0, L1_SIGNAL["doppler"], L1_SIGNAL["code"], rng)
    l1["bits"] = [1, -1]

    # L5 of the same satellite. Its code phase is ten times the L1 phase plus
    # the bias, so an L5 epoch lies the bias ahead of each L1 epoch, and NH
    # chip k falls on the L5 period that belongs to millisecond k of a bit.
    bias = int(round(BIAS_CHIPS * 2 ** 16))
    l5 = l5_channel(l5_ch, args.cn0, L1_SIGNAL["doppler"] * 115 / 154, 10 * L1_SIGNAL["code"] + bias / 2 ** 16, rng)

    # Loop configuration: the reset values unless the test writes L5 gains
    reset_words = {}
    for channel in (l1, l5):
        words, cfg = gnl_regs.reset_loop(channel["band"])
        reset_words[channel["ch"]] = words
        channel["loop"] = cfg
    l5_gains = None
    if args.kind == "seed":
        l5_gains = track.loop_cfg(1)
        l5["loop"] = l5_gains

    count = int(args.ms * MS)
    codes = write_samples("samples.txt", [l1, l5], count, rng)
    np.save("codes.npy", codes)

    # Path frozen, DC removal off
    for band in ("L1", "L5"):
        script.write(f"FE_CFG0_{band}", (AGC_MANUAL << 24) | (4 << 8))
    for name, stream in (("l1_trk", "DEC_L1_TRK"), ("l1_acq", "DEC_L1_ACQ"), ("l5_trk", "DEC_L5_TRK")):
        script.write(stream, (track.RQ_MANUAL[name] << 24) | (1 << 20))
    for channel in (l1, l5):
        for name, value in reset_words[channel["ch"]].items():
            script.read(f"{name}_{channel['ch']}", value)
    shadow_words(script, l1, None)
    shadow_words(script, l5, l5_gains)

    script.op("WAIT 200")
    script.op("TRACE 5")
    script.op("WAIT 100")
    script.op("SAMPLES samples.txt")
    start_table(script, [l1], "starts.txt")
    script.op("TAB starts.txt 200000")

    # A seed before bit sync is refused and leaves the L5 channel alone
    script.op(f"WAITF {track.START_AFTER + 5 * MS} {args.div * 8 * MS}")
    script.write("SEED_BIAS", bias)
    script.write("SEED_REQ", l1["ch"] | (l5_ch << 8), SLVERR)
    script.read("REFUSE", REFUSE_BIT_SYNC)
    script.read("STATUS", ST_REFUSED, ST_REFUSED)
    script.write("REFUSE", REFUSE_BIT_SYNC)
    script.write("STATUS", ST_REFUSED)
    script.read(f"CH_STATE_{l5_ch}", 0, 0x3)

    # Bit sync, then the seed
    script.op(f"WAITREG {script.r['CH_STAT_FLAGS_0'].addr:04x} {BIT_SYNC:08x} {BIT_SYNC:08x} "
              f"{int(args.div * (args.ms - args.l5_ms - 30) * MS)}")
    script.write("SEED_REQ", l1["ch"] | (l5_ch << 8))
    script.op(f"WAIT {args.l5_ms * ms_cycles}")
    script.op("TRACE 0")
    for channel in (l1, l5):
        script.read(f"CH_STATE_{channel['ch']}", 0x2, 0x3)
        script.read(f"CH_STAT_FLAGS_{channel['ch']}", LOCKED | BIT_SYNC, LOCKED | BIT_SYNC)
    script.read("REFUSE", 0)
    script.read("STATUS", 0, ST_TRACKING | ST_REFUSED)

    config = dict(kind=args.kind, params=params, channels=[l1, l5], div=args.div, bias=bias, count=count,
                  l5_ms=args.l5_ms, dc_shift=0)
    pathlib.Path("seed_config.json").write_text(json.dumps(config, indent=1, default=int) + "\n")
    pathlib.Path("host.txt").write_text("\n".join(script.ops) + "\n")
    return 0


if __name__ == "__main__":
    sys.exit(main())
