#!/usr/bin/env python3
"""Sample files and host scripts for the directed E1 top-level tests: half-chip moves and refusals."""

import argparse
import json
import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[1] / "model"))
sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))
import check_e1_commits as check  # noqa: E402
import gen_track_tests as gen_track  # noqa: E402
import gnl_signal as sig  # noqa: E402
import gnl_track as track  # noqa: E402

MS = gen_track.MS
OKAY, SLVERR = gen_track.OKAY, gen_track.SLVERR
SIGMA = gen_track.SIGMA
CN0 = 50.0

# REFUSE and STATUS bits, CH_CMD bits
RF = {name: 1 << bit for bit, name in enumerate(
    ("PENDING", "MARGIN", "QUEUE_FULL", "NC", "VERIFY", "SPACING", "CODE_LEN", "BIT_SYNC", "HANDOFF", "RESERVED",
     "SEED_CH", "BAD_CMD", "RING_CFG", "VMS", "SIG_TYPE", "SIG_FIXED", "SEC_CFG"))}
REFUSE_ALL = (1 << 17) - 1
ST_REFUSED = 1 << 6
ST_TRACKING = gen_track.ST_TRACKING
COMMIT_CFG, COMMIT_NCO, START, DISABLE, CANCEL = 1, 2, 4, 8, 16

# Moves come from the first 20 ms block that ends locked: a low lock
# threshold declares lock at that block, and a limit of 1 moves on it
JUMP_LIMIT = 1
LOCK_THRESH = 8192

# The model's file start when the generator predicts the moves. The run's
# own file start shifts them by less than a pair, and the checker places the
# commits against the real dumps.
GUESS_FILE_SC = 430
SPAN_MS = 40
TAIL_MS = 5

# Measurement epochs every millisecond, from the fourth, in L1 pairs
MEAS_FIRST = 4 * MS // 20
MEAS_PERIOD = MS // 20

# Taps a configuration commit writes into a moving channel: early and late
# narrowed to 0.16 chip and the monitors moved in
COMMIT_TAPS = [160, 128, 20, 0, -20, -128, -160]


def side_channel(ch, kind, doppler, offset, phase, rng, mem_base, lead=400):
    """An E1 channel whose replica starts on a side peak: the signal sits
    offset chips from it, and the code's fraction at the replica's pairs is
    phase plus the run's sub-pair shift."""
    channel = gen_track.e1_channel(ch, kind, CN0, doppler, rng, mem_base, lead)
    channel["code_phase"] = float(np.floor(channel["code_phase"])) + phase
    channel["signal_offset"] = offset
    channel["loop"] = dict(channel["loop"], lock_thresh=LOCK_THRESH)
    channel.update(rec_corr=1, rec_meas=1)
    return channel


def signal_of(channel):
    return dict(channel, code_phase=channel["code_phase"] + channel["signal_offset"])


def write_samples(channels, count, rng):
    return gen_track.sample_codes([signal_of(c) for c in channels], count, rng)


def predict(channels, params, e1, codes, file_sc):
    """The models' dumps and updates for a run whose file starts at file_sc."""
    padded = np.zeros((file_sc + len(codes), 4), dtype=np.int64)
    padded[file_sc:] = codes
    pairs = track.sample_path_pairs(padded, bool(params["EN_L5"]))
    starts = {}
    for channel in channels:
        carr, code = track.rate_words(channel)
        starts[channel["ch"]] = dict(track.start_values(channel, file_sc), carr_rate=carr, code_rate=code,
                                     gen=channel["gen"], sig=channel["sig"])
    last = {0: len(pairs[0]) - 1, 1: len(pairs[1]) - 1 if pairs[1] is not None else -1}
    return check.run_channels(channels, starts, pairs, last, params, e1, [], [])


def first_move(result):
    """Index of the dump whose update asks for the first move."""
    asked = [u["dump"] for u in result["updates"] if u["jump"]]
    if not asked:
        raise SystemExit("the model makes no move within the generated span; the stimulus misses its case")
    return asked[0]


def prologue(script, channels, e1, ring_log2=10):
    """Frozen path, E1 globals, shadows, stored codes and both rings."""
    gen_track.frozen_path(script)
    gen_track.write_e1_globals(script, e1)
    for channel in channels:
        gen_track.shadow(script, channel)
        if channel["code"]["use_mem"]:
            gen_track.cmem_block(script, channel["code"]["mem_base"], track.memory_words(channel["chips"]))
    gen_track.corr_ring(script, log2=ring_log2)
    gen_track.meas_ring(script, 8, MEAS_FIRST, MEAS_PERIOD)


def epochs_before(count):
    """Measurement epochs (SC) that lie inside the traced span of a run of count file samples."""
    out = []
    pair = MEAS_FIRST
    while 20 * pair < count - 2 * MS:
        out.append(20 * pair)
        pair += MEAS_PERIOD
    return out


def moves(args, params):
    """Channels started on a side peak with a bump-jump limit of 1, so each
    asks for a half-chip move at its first locked block. With cfg, a
    configuration commit lands in one channel's moved interval and in the
    other's interval before it. With split, four channels share out the code
    fractions a quarter chip apart, so at least one move of each direction
    opens and closes at a split pair whatever the run's sub-pair shift."""
    rng = np.random.default_rng(args.seed)
    script = gen_track.Script(params)
    e1 = dict(sec_code=sig.E1C_SECONDARY, sec_len=sig.E1_SEC_CHIPS, jump_limit=JUMP_LIMIT)
    if args.kind == "move_cfg":
        channels = [side_channel(0, sig.SIG_E1C, 250.0, 0.5, 0.10, rng, 0),
                    side_channel(1, sig.SIG_E1B, -180.0, -0.5, 0.35, rng, 128, lead=2100)]
        plan = {0: "moved", 1: "opening"}
    else:
        phases = (0.0625, 0.3125, 0.1875, 0.4375)
        offsets = (0.5, 0.5, -0.5, -0.5)
        kinds = (sig.SIG_E1C, sig.SIG_E1B, sig.SIG_E1B, sig.SIG_E1C)
        dopplers = (120.0, -90.0, 60.0, -150.0)
        channels = [side_channel(ch, kinds[ch], dopplers[ch], offsets[ch], phases[ch], rng, 128 * ch,
                                 lead=400 + 700 * ch) for ch in range(4)]
        plan = {}

    # Signal over the longest span, cut once the models have placed the moves
    count = int(track.START_AFTER + SPAN_MS * MS)
    codes = np.stack(write_samples(channels, count, rng), axis=1).astype(np.int64)
    predicted = predict(channels, params, e1, codes, GUESS_FILE_SC)
    writes = []
    last_sc = 0
    for channel in channels:
        ch = channel["ch"]
        result = predicted[ch]
        n = first_move(result)
        dumps = result["dumps"]
        if n + 2 >= len(dumps):
            raise SystemExit(f"channel {ch}: the predicted move ends past the generated span")
        last_sc = max(last_sc, dumps[n + 2]["sc"])
        moved = n + 2 if plan.get(ch) != "opening" else None
        channel["moves"] = dict(reported=int(moved is not None), asked=1,
                                dir=sig_dir(channel["signal_offset"]), main_peak=moved is not None,
                                split=None)
        if ch in plan:
            # Halfway through the interval the commit must land in
            k = n + 2 if plan[ch] == "moved" else n + 1
            entry = (dumps[k - 1]["sc"] + dumps[k]["sc"]) // 2 - GUESS_FILE_SC
            writes.append((entry, ch))
            channel["commit_in"] = plan[ch]
            channel["commits"] = [dict(kind=0, gen=2, taps=track.tap_words(COMMIT_TAPS),
                                       code_len=sig.E1_CHIPS, sig=channel["sig"])]
    count = min(count, last_sc - GUESS_FILE_SC + TAIL_MS * MS)
    sig.write_sample_file("samples.txt", *(codes[:count, k] for k in range(4)))

    # Program, start from the table, then the commits at their file samples
    prologue(script, channels, e1)
    script.op("WAIT 200")
    script.op("TRACE 3")
    script.op("WAIT 100")
    script.op("SAMPLES samples.txt")
    gen_track.start_table(script, channels, "starts.txt")
    script.op("TAB starts.txt 200000")
    for ch in plan:
        state = script.r[f"CH_STATE_{ch}"].addr
        script.op(f"WAITREG {state:04x} 00000002 00000003 {args.div * 3 * MS}")
        taps = track.tap_words(COMMIT_TAPS)
        script.write(f"CH_TAP01_{ch}", taps[0] | (taps[1] << 16))
        script.write(f"CH_TAP23_{ch}", taps[2] | (taps[3] << 16))
        script.write(f"CH_TAP45_{ch}", taps[4] | (taps[5] << 16))
        script.write(f"CH_TAP6_{ch}", taps[6] | (1 << 16) | (1 << 17))
    for entry, ch in sorted(writes):
        script.op(f"WAITF {entry} {args.div * (entry + MS) * 2}")
        script.write(f"CH_CMD_{ch}", COMMIT_CFG)

    script.op(f"WAITF {count - 2000} {args.div * count * 2}")
    script.op("TRACE 0")
    for channel in channels:
        gen = 1 + len(channel.get("commits", []))
        script.read(f"CH_STATE_{channel['ch']}", 0x2 | (gen << 4) | (channel["sig"] << 16), 0x300F3)
        reported = channel["moves"]["reported"]
        stat = reported | ((channel["moves"]["dir"] if reported else 0) << 16)
        script.read(f"CH_STAT_E1_{channel['ch']}", stat, 0x0001FFFF)
    script.read("STATUS", 0, ST_TRACKING)
    script.read("RING_DROPS_CORR", 0)
    script.read("RING_DROPS_MEAS", 0)
    script.read("MEAS_SKIPPED", 0)

    config = dict(kind=args.kind, params=params, channels=channels, div=args.div, min_dumps=10, corr_ring="CORR",
                  meas_ring="MEAS", meas_sc=epochs_before(count), e1=e1, split_moves=args.kind == "move_split")
    pathlib.Path("track_config.json").write_text(json.dumps(config, indent=1, default=int) + "\n")
    pathlib.Path("host.txt").write_text("\n".join(script.ops) + "\n")
    return 0


class Host:
    """Host script with the channel generations it has bumped."""

    def __init__(self, params):
        self.script = gen_track.Script(params)
        self.r = self.script.r
        self.gen = {}

    def write(self, name, value, resp=OKAY):
        self.script.write(name, value, resp)

    def read(self, name, value, mask=0xFFFFFFFF):
        self.script.read(name, value, mask)

    def op(self, text):
        self.script.op(text)

    def refused(self, name, value, causes):
        self.write(name, value, SLVERR)
        self.read("REFUSE", causes, REFUSE_ALL)
        self.read("STATUS", ST_REFUSED, ST_REFUSED)
        self.write("REFUSE", REFUSE_ALL)
        self.write("STATUS", ST_REFUSED)

    def command(self, ch, bits, causes=0):
        if causes:
            self.refused(f"CH_CMD_{ch}", bits, causes)
        else:
            self.write(f"CH_CMD_{ch}", bits)
            self.gen[ch] = (self.gen.get(ch, 0) + 1) & 0xF

    def start_ahead(self, ch, samples):
        lo, hi = self.r[f"CH_START_LO_{ch}"].addr, self.r[f"CH_START_HI_{ch}"].addr
        self.op(f"WSC {lo:04x} {hi:04x} {samples}")

    def state(self, ch, enabled, pending, kind):
        value = int(pending) | (int(enabled) << 1) | (self.gen.get(ch, 0) << 4) | (kind << 16)
        self.read(f"CH_STATE_{ch}", value, 0x300F3)

    def wait_state(self, ch, enabled, cycles):
        addr = self.r[f"CH_STATE_{ch}"].addr
        self.op(f"WAITREG {addr:04x} {int(enabled) << 1:08x} 00000003 {cycles}")

    # Shadow fields
    def taps(self, ch, early=26, late=-26, very_early=128, very_late=-128):
        self.write(f"CH_TAP23_{ch}", (early & 0x3FF))
        self.write(f"CH_TAP45_{ch}", (late & 0x3FF) | ((very_late & 0x3FF) << 16))
        self.write(f"CH_TAP01_{ch}", (192 & 0x3FF) | ((very_early & 0x3FF) << 16))

    def code(self, ch, kind, length=sig.E1_CHIPS, mem_base=0, use_mem=1):
        self.write(f"CH_CODE_LEN_{ch}", length | (length << 16))
        self.write(f"CH_CODE_CTRL_{ch}", (use_mem << 9) | (kind << 10) | (mem_base << 16))


def refusals(args, params):
    """Every E1 refusal of a channel command, a seed and the secondary code
    registers, each beside the nearest request that is accepted. Two E1
    channels run on noise in between, so their dumps are checked too."""
    rng = np.random.default_rng(args.seed)
    host = Host(params)
    mpmon = bool(params["EN_MPMON"])
    l5 = params["NUM_L1_CH"] if params["EN_L5"] else None
    e1 = dict(sec_code=sig.E1C_SECONDARY, sec_len=sig.E1_SEC_CHIPS, jump_limit=6)
    count = int(14 * MS)
    codes = [sig.e1_code(rng), sig.e1_code(rng)]
    if mpmon:
        channels = [gen_track.host_e1_channel(0, sig.SIG_E1B, rng, codes[0], 0),
                    gen_track.host_e1_channel(1, sig.SIG_E1C, rng, codes[1], 128)]
    else:
        # The L1-only part runs C/A only, on a stored code with taps that E1 would accept
        channels = [gen_track.host_channel(0, 0, rng, rng.integers(0, 2, 1023), 256)]
        channels[0]["taps"] = list(gen_track.E1_TAPS)
    for channel in channels:
        channel["rec_corr"] = 1
    x = sig.noise(rng, count, SIGMA)
    l1_i, l1_q = sig.adc_codes(x, 1.0)
    l5_i, l5_q = sig.adc_codes(sig.noise(rng, count, SIGMA), 1.0)
    l1_i[0], l1_q[0], l5_i[0], l5_q[0] = 3, -2, -3, 2
    sig.write_sample_file("samples.txt", l1_i, l1_q, l5_i, l5_q)

    # Path, globals, stored codes, shadows and the correlation ring
    gen_track.frozen_path(host.script)
    host.read("E1_JUMP_LIMIT", 6)
    host.write("E1_SEC_CODE", e1["sec_code"])
    host.write("E1_SEC_LEN", e1["sec_len"])
    for channel in channels:
        gen_track.shadow(host.script, channel)
        gen_track.cmem_block(host.script, channel["code"]["mem_base"], track.memory_words(channel["chips"]))
    gen_track.corr_ring(host.script)
    host.op("WAIT 200")
    host.op("TRACE 3")
    host.op("WAIT 100")
    host.op("SAMPLES samples.txt")
    host.op(f"WAITF 100 {args.div * MS}")

    # Secondary code length: above 32 refused, 32 taken, while no E1-C channel runs
    host.refused("E1_SEC_LEN", 33, RF["SEC_CFG"])
    host.read("E1_SEC_LEN", e1["sec_len"])
    host.write("E1_SEC_LEN", 32)
    host.read("E1_SEC_LEN", 32)
    host.write("E1_SEC_LEN", e1["sec_len"])
    host.write("E1_SEC_CODE", e1["sec_code"])

    if not mpmon:
        return refusals_l1only(args, params, host, channels, count)

    # Disabled channel 0 holds E1-B: the E1 spacing limits, each edge on both sides
    ch = 0
    for early, late, causes in ((86, -26, RF["SPACING"]), (85, -26, 0), (26, -86, RF["SPACING"]), (26, -85, 0),
                                (12, -26, RF["SPACING"]), (128, -128, RF["SPACING"])):
        host.taps(ch, early, late)
        host.command(ch, COMMIT_CFG, causes)
    host.taps(ch)
    host.code(ch, sig.SIG_E1B, 1023)
    host.command(ch, COMMIT_CFG, RF["CODE_LEN"])

    # Signal type 3 takes the C/A limits and is refused for itself
    host.code(ch, 3, 1023)
    host.taps(ch, 128, -128)
    host.command(ch, COMMIT_CFG, RF["SIG_TYPE"])
    host.taps(ch)
    host.code(ch, sig.SIG_E1B, sig.E1_CHIPS, 0)

    # Starts: the same limits, with the start well ahead
    host.taps(ch, 86, -26)
    host.start_ahead(ch, 8000)
    host.command(ch, START, RF["SPACING"])
    host.taps(ch)
    host.code(ch, sig.SIG_E1B, 2046)
    host.start_ahead(ch, 8000)
    host.command(ch, START, RF["CODE_LEN"])
    host.code(ch, sig.SIG_E1B, sig.E1_CHIPS, 0)
    host.state(ch, False, False, 0)

    # E1 on the L5 channel, alone and with the E1 limits the shadow's type brings
    host.write(f"CH_CODE_CTRL_{l5}", (sig.SIG_E1C << 10) | 13 | (13 << 4))
    host.command(l5, COMMIT_CFG, RF["SIG_TYPE"] | RF["SPACING"] | RF["CODE_LEN"])
    host.taps(l5)
    host.code(l5, sig.SIG_E1B, sig.E1_CHIPS, 256)
    host.start_ahead(l5, 8000)
    host.command(l5, START, RF["SIG_TYPE"])
    host.state(l5, False, False, 0)

    # Both E1 channels start about a millisecond ahead
    for channel in channels:
        host.start_ahead(channel["ch"], MS)
        host.command(channel["ch"], START)
        channel["gen"] = host.gen[channel["ch"]]
    for channel in channels:
        host.wait_state(channel["ch"], True, args.div * 3 * MS)
        host.state(channel["ch"], True, False, channel["sig"])

    # No seed from an E1 channel, once both have their symbol or secondary chip timing
    for channel in channels:
        flags = host.r[f"CH_STAT_FLAGS_{channel['ch']}"].addr
        host.op(f"WAITREG {flags:04x} 00000002 00000002 {args.div * 4 * MS}")
    host.write("SEED_BIAS", 0)
    host.refused("SEED_REQ", 0 | (l5 << 8), RF["SEED_CH"])
    host.refused("SEED_REQ", 1 | (l5 << 8), RF["SEED_CH"])
    host.state(l5, False, False, 0)

    # With E1-C running, the secondary code registers are fixed
    host.refused("E1_SEC_CODE", 0x1234567, RF["SEC_CFG"])
    host.refused("E1_SEC_LEN", e1["sec_len"], RF["SEC_CFG"])
    host.refused("E1_SEC_LEN", 33, RF["SEC_CFG"])
    host.read("E1_SEC_CODE", e1["sec_code"])

    # Running channels keep their signal type and code length
    host.code(1, sig.SIG_E1B, sig.E1_CHIPS, 128)
    host.command(1, COMMIT_CFG, RF["SIG_FIXED"])
    host.code(1, sig.SIG_E1C, sig.E1_CHIPS, 128)
    host.code(0, sig.SIG_E1B, 1023, 0)
    host.command(0, COMMIT_CFG, RF["SIG_FIXED"] | RF["CODE_LEN"])
    host.code(0, 3, sig.E1_CHIPS, 0)
    host.command(0, COMMIT_CFG, RF["SIG_TYPE"] | RF["SIG_FIXED"])
    host.code(0, sig.SIG_CA, sig.E1_CHIPS, 0)
    host.command(0, COMMIT_CFG, RF["SIG_FIXED"])
    host.code(0, sig.SIG_E1B, sig.E1_CHIPS, 0)
    host.taps(0, 86, -26)
    host.command(0, COMMIT_CFG, RF["SPACING"])

    # A configuration commit that keeps both is taken at the next dump boundary
    host.taps(0, 20, -20, 120, -120)
    host.command(0, COMMIT_CFG)
    host.wait_state(0, True, args.div * 3 * MS)
    channels[0]["commits"] = [dict(kind=0, gen=host.gen[0], taps=track.tap_words([192, 120, 20, 0, -20, -120, -192]),
                                   code_len=sig.E1_CHIPS, sig=sig.SIG_E1B)]

    # Once E1-C is disabled the registers are free again, with E1-B still running.
    # The disable's reinit clears the loop state, bit sync included.
    host.command(1, DISABLE)
    host.wait_state(1, False, args.div * 3 * MS)
    host.state(1, False, False, sig.SIG_E1C)
    host.read("CH_STAT_PROMPT_I_1", 0)
    host.read("CH_STAT_PROMPT_Q_1", 0)
    host.read("CH_STAT_FLAGS_1", 0, 0x7)
    host.read("CH_STAT_E1_1", 0)
    host.write("E1_SEC_LEN", e1["sec_len"])
    host.write("E1_SEC_CODE", e1["sec_code"])
    host.refused("SEED_REQ", 1 | (l5 << 8), RF["SEED_CH"] | RF["BIT_SYNC"])

    # An E1-C start far ahead fixes them while it is pending, and a cancel frees them
    host.start_ahead(1, 100 * MS)
    host.command(1, START)
    host.state(1, False, True, sig.SIG_E1C)
    host.refused("E1_SEC_LEN", e1["sec_len"], RF["SEC_CFG"])
    host.refused("E1_SEC_CODE", e1["sec_code"], RF["SEC_CFG"])
    host.command(1, CANCEL)
    host.op("WAIT 200")
    host.state(1, False, False, sig.SIG_E1C)
    host.write("E1_SEC_LEN", e1["sec_len"])

    host.op(f"WAITF {count - 2000} {args.div * count * 2}")
    host.op("TRACE 0")
    host.state(0, True, False, sig.SIG_E1B)
    host.read("STATUS", 0, ST_TRACKING)
    host.read("RING_DROPS_CORR", 0)
    channels[1]["commits"] = [dict(kind=3, gen=host.gen[1] - 2), dict(kind=3, gen=host.gen[1])]
    channels[1]["starts"] = 2
    return finish(args, params, host, channels, e1, [l5])


def refusals_l1only(args, params, host, channels, count):
    """E1 in the L1-only part: refused for itself, with the E1 limits besides, and a C/A channel still runs."""
    ch = 0
    host.taps(ch)
    for kind in (sig.SIG_E1B, sig.SIG_E1C, 3):
        host.code(ch, kind, sig.E1_CHIPS if kind != 3 else 1023, 0)
        host.command(ch, COMMIT_CFG, RF["SIG_TYPE"])
        host.start_ahead(ch, 8000)
        host.command(ch, START, RF["SIG_TYPE"])
    host.code(ch, sig.SIG_E1B, sig.E1_CHIPS, 0)
    host.taps(ch, 128, -128)
    host.command(ch, COMMIT_CFG, RF["SIG_TYPE"] | RF["SPACING"])
    host.taps(ch)
    host.code(ch, sig.SIG_E1C, 1023, 0)
    host.command(ch, COMMIT_CFG, RF["SIG_TYPE"] | RF["CODE_LEN"])
    host.state(ch, False, False, 0)

    # A C/A start from the restored shadow runs, and E1 stays refused on it
    gen_track.shadow(host.script, channels[0])
    host.start_ahead(ch, MS)
    host.command(ch, START)
    channels[0]["gen"] = host.gen[ch]
    host.wait_state(ch, True, args.div * 3 * MS)
    host.state(ch, True, False, 0)
    host.code(ch, sig.SIG_E1B, 1023, 256)
    host.command(ch, COMMIT_CFG, RF["SIG_TYPE"] | RF["SIG_FIXED"] | RF["CODE_LEN"])
    host.read(f"CH_STAT_E1_{ch}", 0)

    host.op(f"WAITF {count - 2000} {args.div * count * 2}")
    host.op("TRACE 0")
    host.state(ch, True, False, 0)
    host.read("STATUS", 0, ST_TRACKING)
    host.read("RING_DROPS_CORR", 0)
    return finish(args, params, host, channels, dict(sec_code=sig.E1C_SECONDARY, sec_len=sig.E1_SEC_CHIPS,
                                                      jump_limit=6), [1])


def finish(args, params, host, channels, e1, idle):
    config = dict(kind=args.kind, params=params, channels=channels, div=args.div, min_dumps=1, corr_ring="CORR",
                  e1=e1, idle=idle)
    pathlib.Path("track_config.json").write_text(json.dumps(config, indent=1, default=int) + "\n")
    pathlib.Path("host.txt").write_text("\n".join(host.script.ops) + "\n")
    return 0


def sig_dir(offset):
    """Move direction towards a signal offset chips ahead of the replica."""
    return 0 if offset > 0 else 1


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("kind", choices=("move_cfg", "move_split", "refusals"))
    parser.add_argument("--seed", type=int, default=101)
    parser.add_argument("--div", type=int, default=3)
    parser.add_argument("--l1", type=int, default=2)
    parser.add_argument("--l5", type=int, default=1)
    parser.add_argument("--EN_L5", type=int, default=1)
    parser.add_argument("--EN_MPMON", type=int, default=1)
    args = parser.parse_args()
    params = dict(NUM_LANES=8, NUM_L1_CH=args.l1, NUM_L5_CH=args.l5, EN_L5=args.EN_L5, EN_MPMON=args.EN_MPMON,
                  CODE_CHIPS=1023, JOB_DEPTH=8)
    if args.kind == "refusals":
        return refusals(args, params)
    return moves(args, params)


if __name__ == "__main__":
    sys.exit(main())
