"""Settings of each gnl_trk unit test."""

import trk_model as tm
from gen_trk import DEFAULT_TAPS, E1_TAPS, cmt_fields, cfg_dict, nco_dict, rate_word, carr_word

M32 = (1 << 32) - 1


def no_traffic(*_):
    pass


def base(args):
    args.l1 = 1
    args.l5 = 0
    args.gap = 3
    args.ms = 5
    args.doppler = 1000.0
    args.random_phase = False
    args.amp = 3.0
    args.noise = 0.0
    args.signals = 100
    args.code_len = 1023
    args.l5_code_len = 1023
    args.jitter = 0
    args.active_l1 = 100
    args.active_l5 = 100
    args.taps_for = lambda ch, kind: None
    args.e1 = {}
    args.e1_doppler = lambda ch: 500.0
    args.e1_lead = lambda ch: 10.3
    args.e1_rate = lambda ch: None
    args.align_pair = {}
    args.sec_len = 0
    args.phase_offset = lambda ch: 0.0
    args.extra_traffic = no_traffic
    args.meas_sc = None
    args.no_mpmon = False


def continuity(params, info, start_pair, commit_pair, code_new, carr_new, meas_pair):
    """Phase at the measurement pair as a plain per-sample sum, with the new rates
    taking over after the first sample past the first code epoch the commit can reach."""
    L = len(info["code"])
    phase = params["nco"]["code_frac"]
    carr = params["nco"]["carr_phase"]
    rate, crate = params["nco"]["code_rate"], params["nco"]["carr_rate"]
    crate = crate - (1 << 32) if crate >> 31 else crate
    carr_new = carr_new - (1 << 32) if carr_new >> 31 else carr_new
    switched = False
    for k in range(1, 2 * (meas_pair - start_pair) + 1):
        before = phase >> 32
        phase += rate
        carr += crate
        sample = 2 * start_pair + k
        if not switched and (phase >> 32) // L != before // L and sample >= 2 * commit_pair + 1:
            rate, crate = code_new, carr_new
            switched = True
    return {"kind": "continuity", "ch": info["ch"], "code_chip": (phase >> 32) % L,
            "code_frac": phase & 0xFFFFFFFF, "ms_count": (phase >> 32) // L,
            "carr_phase": carr & 0xFFFFFFFF, "carr_cycles": (carr >> 32) & 0xFFFFFFFF,
            "switched": switched}


def configure(args):
    base(args)
    s = args.scenario
    if s == "single_clean":
        pass
    elif s == "overrun":
        # eight L5 pairs in eight cycles: the L5 ring must refuse some and say so
        args.l1 = 4
        args.l5 = 4
        args.ms = 0.4
        args.code_len = 127
        args.l5_code_len = 255
        args.random_phase = True
        args.burst = (2500, 8)
        args.skip_band = 1
    elif s == "meas_refused":
        # The four L5 pairs before the epoch pair land with it in five cycles.
        # The ring is empty before them and their first pass needs a load cycle
        # and four issues, so the ring is still full when the epoch pair lands.
        # That epoch is abandoned, and the next one completes on every channel.
        args.l1 = 4
        args.l5 = 4
        args.ms = 0.6
        args.code_len = 127
        args.l5_code_len = 255
        args.random_phase = True
        args.noise = 2.0
        args.amp = 1.0
        args.meas_sc = [20 * 700, 20 * 760]
        args.burst = (5 * 700 - 4, 5)
        args.refuse = {(1, 5 * 700)}
    elif s == "drop":
        args.code_len = 31
        args.ms = 1.2
        args.stall = (30000, 60000)
        # NUM_CH of the test's build (two L1 channels, no L5)
        args.dump_depth = 2
    elif s == "reset":
        args.l1 = 2
        args.ms = 6
        args.reset = (2500, 20)
    elif s == "nompmon":
        args.noise = 4.0
        args.amp = 1.0
        args.no_mpmon = True
    elif s == "single_noisy":
        args.noise = 4.0
        args.amp = 1.0
    elif s == "split":
        args.l1 = 2
        args.code_len = 31
        args.ms = 0.5
        args.doppler = 0.0
        args.random_phase = True

        # Two off-rate replicas so that epochs land everywhere within a pair
        def traffic(sc, models, chans, started, host, pair_cycle, period, n_pairs):
            for k, (info, sp0, params) in enumerate(started):
                ch = info["ch"]
                pair = sp0 + 40 + 7 * k
                rate = rate_word(0.2437 + 0.0171 * k)
                fields = cmt_fields(tm.CMT_NCO, ch, 2, DEFAULT_TAPS, len(info["code"]),
                                    carr_word(info["fd"]), rate)
                nco = nco_dict(carr_word(info["fd"]), rate, 0, 0)
                host(pair_cycle(0, pair) + 10, "CMT", fields,
                     lambda m=models[ch], n=nco: m.commit(tm.CMT_NCO, 2, None, n))
        args.extra_traffic = traffic
    elif s == "nco_commit":
        args.ms = 3

        def traffic(sc, models, chans, started, host, pair_cycle, period, n_pairs):
            info, sp0, params = started[0]
            ch = info["ch"]
            pair = sp0 + 1000
            rate = rate_word(info["rate"] * (1 + 3e-4))
            carr = carr_word(info["fd"] + 0.002)
            fields = cmt_fields(tm.CMT_NCO, ch, 2, DEFAULT_TAPS, len(info["code"]), carr, rate,
                                0x12345678, 0x9abcdef0)
            nco = nco_dict(carr, rate, 0x12345678, 0x9abcdef0)
            host(pair_cycle(0, pair) + 10, "CMT", fields,
                 lambda m=models[ch], n=nco: m.commit(tm.CMT_NCO, 2, None, n))
            sc.expect["checks"].append(continuity(params, info, sp0, pair + 1, rate, carr,
                                                  args.meas_sc // 20))
        args.extra_traffic = traffic
        args.meas_sc = 20 * 5000
    elif s == "cfg_commit":
        args.ms = 3

        def traffic(sc, models, chans, started, host, pair_cycle, period, n_pairs):
            info, sp0, params = started[0]
            ch = info["ch"]
            pair = sp0 + 1000
            taps = [-200, -100, -51, 0, 51, 100, 200]
            fields = cmt_fields(tm.CMT_CFG, ch, 2, taps, len(info["code"]), 0x55555555, 0x1234)
            host(pair_cycle(0, pair) + 10, "CMT", fields,
                 lambda m=models[ch], t=taps, L=len(info["code"]): m.commit(tm.CMT_CFG, 2, cfg_dict(t, L)))
            sc.expect["checks"].append({"kind": "rates_kept", "ch": ch})
        args.extra_traffic = traffic
        args.meas_sc = 20 * 5000
    elif s == "stale_upd":
        args.ms = 5
        args.code_len = 255

        def traffic(sc, models, chans, started, host, pair_cycle, period, n_pairs):
            info, sp0, params = started[0]
            ch = info["ch"]
            r0 = rate_word(info["rate"])
            c0 = carr_word(info["fd"])
            plan = [
                (sp0 + 700, "UPD", [ch, 1, c0 + 1000, r0 + 40000]),
                (sp0 + 1500, "CMT", tm.CMT_NCO, 2, c0 - 500, r0 - 20000),
                (sp0 + 1560, "UPD", [ch, 1, c0 + 7000, r0 + 900000]),
                (sp0 + 2200, "UPD", [ch, 2, c0 + 300, r0 + 10000]),
                (sp0 + 2900, "UPD", [ch, 2, c0 + 200, r0 + 5000]),
                (sp0 + 3300, "UPD", [ch, 3, c0 + 100, r0 + 2000]),
                # no update for two epochs, then one arrives late
                (sp0 + 4400, "UPD", [ch, 2, c0 - 100, r0 - 1000]),
            ]
            for item in plan:
                cyc = pair_cycle(0, item[0]) + 10
                if item[1] == "UPD":
                    f = item[2]
                    host(cyc, "UPD", f, lambda m=models[ch], f=f: m.update(f[1], f[2] & 0xFFFFFFFF, f[3] & 0xFFFFFFFF))
                else:
                    _, _, kind, gen, carr, rate = item
                    fields = cmt_fields(kind, ch, gen, DEFAULT_TAPS, len(info["code"]), carr, rate)
                    nco = nco_dict(carr, rate, 0, 0)
                    host(cyc, "CMT", fields, lambda m=models[ch], n=nco, g=gen, k=kind: m.commit(k, g, None, n))
        args.extra_traffic = traffic
    elif s == "cfg_owed":
        args.ms = 4
        args.code_len = 255

        def traffic(sc, models, chans, started, host, pair_cycle, period, n_pairs):
            info, sp0, params = started[0]
            ch = info["ch"]
            r0 = rate_word(info["rate"])
            c0 = carr_word(info["fd"])
            epoch = 510
            plan = [(sp0 + epoch * m + 100, "UPD", [ch, 1, c0 + 10 * m, r0 + 100 * m]) for m in (2, 3)]
            # The commit applies at the fourth epoch, and the update of that epoch's dump is dropped
            plan.append((sp0 + epoch * 4 - 100, "CMT", tm.CMT_CFG, 2))
            plan.append((sp0 + epoch * 4 + 100, "UPD", [ch, 1, c0 + 40, r0 + 400]))
            plan += [(sp0 + epoch * m + 100, "UPD", [ch, 2, c0 + 10 * m, r0 + 100 * m]) for m in range(5, 14)]
            for item in plan:
                cyc = pair_cycle(0, item[0]) + 10
                if item[1] == "UPD":
                    f = item[2]
                    host(cyc, "UPD", f, lambda m=models[ch], f=f: m.update(f[1], f[2] & 0xFFFFFFFF, f[3] & 0xFFFFFFFF))
                else:
                    fields = cmt_fields(tm.CMT_CFG, ch, 2, DEFAULT_TAPS, len(info["code"]), 0, 0)
                    host(cyc, "CMT", fields, lambda m=models[ch], L=len(info["code"]):
                         m.commit(tm.CMT_CFG, 2, cfg_dict(DEFAULT_TAPS, L)))
        args.extra_traffic = traffic
    elif s == "start_disable":
        args.ms = 3
        args.code_len = 255

        def traffic(sc, models, chans, started, host, pair_cycle, period, n_pairs):
            info, sp0, params = started[0]
            ch = info["ch"]
            r0 = rate_word(info["rate"])
            c0 = carr_word(info["fd"])
            f = [ch, 1, c0 + 70000, r0 + 3000000]
            host(pair_cycle(0, sp0 + 900) + 10, "UPD", f,
                 lambda m=models[ch], f=f: m.update(f[1], f[2], f[3]))
            fields = cmt_fields(tm.CMT_DISABLE, ch, 2, DEFAULT_TAPS, len(info["code"]))
            host(pair_cycle(0, sp0 + 900) + 40, "CMT", fields,
                 lambda m=models[ch]: m.commit(tm.CMT_DISABLE, 2))
            # a stale update to the disabled channel is dropped
            f2 = [ch, 1, c0 + 90000, r0 + 4000000]
            host(pair_cycle(0, sp0 + 1000) + 10, "UPD", f2,
                 lambda m=models[ch], f=f2: m.update(f[1], f[2], f[3]))
            # restart three code periods later
            L = len(info["code"])
            n = sp0 + 1400
            import math
            while math.floor(info["tau0"] + 2 * n * info["rate"]) % L != 0:
                n += 1
            tau = info["tau0"] + 2 * n * info["rate"]
            frac = rate_word(tau - math.floor(tau))
            carr_phase = int(((info["fd"] * 2 * n) % 1.0) * 2 ** 32) & 0xFFFFFFFF
            fields = cmt_fields(tm.CMT_START, ch, 3, DEFAULT_TAPS, L, c0, r0, carr_phase, frac, n * 20)
            nco = nco_dict(c0, r0, carr_phase, frac)
            host(pair_cycle(0, n) - 200, "CMT", fields,
                 lambda m=models[ch], nco=nco, L=L, n=n: m.commit(tm.CMT_START, 3, cfg_dict(DEFAULT_TAPS, L), nco, n * 20))
        args.extra_traffic = traffic
    elif s == "cancel":
        # Channel 1 gets a start far ahead that a disable withdraws, and channel 0
        # an NCO commit that a disable replaces before its epoch
        args.l1 = 2
        args.ms = 5
        args.active_l1 = 1

        def traffic(sc, models, chans, started, host, pair_cycle, period, n_pairs):
            info, sp0, params = started[0]
            other = chans[1]
            L = len(other["code"])
            r1 = rate_word(other["rate"])
            c1 = carr_word(other["fd"])
            start_pair = sp0 + 1500
            fields = cmt_fields(tm.CMT_START, 1, 1, DEFAULT_TAPS, L, c1, r1, 0, 0, 20 * start_pair)
            nco = nco_dict(c1, r1, 0, 0)
            host(pair_cycle(0, sp0 + 200) + 10, "CMT", fields,
                 lambda m=models[1], n=nco, L=L, p=start_pair:
                 m.commit(tm.CMT_START, 1, cfg_dict(DEFAULT_TAPS, L), n, 20 * p))
            fields = cmt_fields(tm.CMT_DISABLE, 1, 2, DEFAULT_TAPS, L)
            host(pair_cycle(0, sp0 + 400) + 10, "CMT", fields,
                 lambda m=models[1]: m.commit(tm.CMT_DISABLE, 2))

            r0 = rate_word(info["rate"] * (1 + 1e-4))
            c0 = carr_word(info["fd"])
            fields = cmt_fields(tm.CMT_NCO, 0, 2, DEFAULT_TAPS, len(info["code"]), c0, r0)
            nco = nco_dict(c0, r0, 0, 0)
            host(pair_cycle(0, sp0 + 3000) + 10, "CMT", fields,
                 lambda m=models[0], n=nco: m.commit(tm.CMT_NCO, 2, None, n))
            fields = cmt_fields(tm.CMT_DISABLE, 0, 3, DEFAULT_TAPS, len(info["code"]))
            host(pair_cycle(0, sp0 + 3001) + 10, "CMT", fields,
                 lambda m=models[0]: m.commit(tm.CMT_DISABLE, 3))
        args.extra_traffic = traffic
    elif s == "sched8":
        args.l1 = 4
        args.l5 = 4
        args.ms = 0.6
        args.code_len = 127
        args.l5_code_len = 255
        args.jitter = 5
        args.random_phase = True
        args.noise = 2.0
        args.amp = 1.0
        args.meas_sc = 20 * 900
    elif s == "full_load":
        args.l1 = 48
        args.l5 = 24
        args.gap = 12
        args.ms = 0.35
        args.code_len = 127
        args.l5_code_len = 511
        args.random_phase = True
        args.noise = 2.0
        args.amp = 0.5
        args.signals = 4
        args.meas_sc = 20 * 500
    elif s == "el_smooth":
        args.l1 = 16
        args.ms = 4
        args.doppler = 0.0
        args.amp = 3.0
        args.signals = 1
        args.taps_for = lambda ch, kind: [-128, -64, -51, 0, 51, 64, 128]
        # the same signal seen by every channel, code phase stepped by 1/64 chip
        args.phase_offset = lambda ch: (ch - 8) / 64.0
        args.same_signal = True
    elif s == "mid_pair":
        # One L1 and one L5 channel, each started at the second sample of a pair with the code phase the
        # signal has at that sample, as a seed whose start SC is not a pair boundary would place it
        args.l1 = 4
        args.l5 = 1
        args.ms = 0.5
        args.code_len = 127
        args.l5_code_len = 255
        args.random_phase = True
        args.signals = 1
        args.active_l1 = 0
        args.active_l5 = 0

        def traffic(sc, models, chans, started, host, pair_cycle, period, n_pairs):
            import math
            for k, info in enumerate(c for c in chans if c["signal"]):
                ch, band = info["ch"], info["band"]
                step = 20 if band == 0 else 4
                L = len(info["code"])
                n = -(-(600 + 400 * k) // period[band])
                while math.floor(info["tau0"] + (2 * n + 1) * info["rate"]) % L != 0:
                    n += 1
                tau = info["tau0"] + (2 * n + 1) * info["rate"]
                frac = rate_word(tau - math.floor(tau))
                carr_phase = int(((info["fd"] * (2 * n + 1)) % 1.0) * 2 ** 32) & 0xFFFFFFFF
                rate, carr = rate_word(info["rate"]), carr_word(info["fd"])
                start_sc = n * step + step // 2
                fields = cmt_fields(tm.CMT_START, ch, 1, DEFAULT_TAPS, L, carr, rate, carr_phase, frac, start_sc)
                nco = nco_dict(carr, rate, carr_phase, frac)
                host(20 + 30 * k, "CMT", fields,
                     lambda m=models[ch], nco=nco, L=L, at=start_sc:
                     m.commit(tm.CMT_START, 1, cfg_dict(DEFAULT_TAPS, L), nco, at))
                sc.expect["checks"].append({"kind": "mid_pair", "ch": ch, "start_sc": start_sc, "step": step,
                                            "code_frac": frac, "code_rate": rate, "code_len": L})
        args.extra_traffic = traffic
    elif not configure_e1(args):
        raise SystemExit(f"unknown scenario {s}")


# Galileo E1

def e1_phase(name, params, info, start_pair, changes, meas_pair, need_split=(), epoch=0):
    """Code and carrier phase of an E1 channel at the measurement pair, by a plain per-sample sum.

    A dump boundary lies every 1,023 chips, and a sample whose start phase is at
    or past a boundary belongs to the next interval. changes holds (pair, code
    rate, move, carrier rate), None where a value stays: each applies at the
    first boundary detected in a pair after the one it was sent in, and a move
    lasts that one interval. need_split lists boundaries that must fall between
    the two samples of a pair.
    """
    bound = tm.E1_DUMP_CHIPS << 32
    phase = params["nco"]["code_frac"]
    carr = params["nco"]["carr_phase"]
    rate = params["nco"]["code_rate"]
    carr_rate = params["nco"]["carr_rate"]
    pending = sorted(changes, key=lambda c: c[0])
    interval = 0
    last = start_pair
    moved = {}
    counts = {}
    splits = {}
    pairs = {}

    def moved_rate(value, at):
        if at not in moved:
            return value
        return (value + (tm.JUMP_RATE if moved[at] == tm.JUMP_EARLY else -tm.JUMP_RATE)) & M32

    k = 2 * start_pair
    while k < 2 * meas_pair:
        if interval in moved:
            counts[interval] = counts.get(interval, 0) + 1
        phase += moved_rate(rate, interval)
        carr += carr_rate - (1 << 32) if carr_rate >> 31 else carr_rate
        k += 1
        if phase // bound != interval:
            interval += 1
            splits[interval] = k % 2 == 1
            detected = (k - 1) // 2
            pairs[interval] = detected
            last = detected
            while pending and pending[0][0] + 1 <= detected:
                _, new_rate, move, new_carr = pending.pop(0)
                if new_rate is not None:
                    rate = new_rate
                if new_carr is not None:
                    carr_rate = new_carr
                if move is not None:
                    moved[interval] = move
    return {"kind": "e1_phase", "name": name, "ch": info["ch"], "meas_sc": 20 * meas_pair,
            "code_chip": (phase >> 32) % (4 * tm.E1_DUMP_CHIPS), "code_frac": phase & M32, "ms_count": interval,
            "code_rate": moved_rate(rate, interval), "carr_phase": carr & M32, "carr_cycles": (carr >> 32) & M32,
            "moved": {str(i): d for i, d in moved.items()}, "samples": {str(i): n for i, n in counts.items()},
            "splits": {str(i): v for i, v in splits.items()}, "need_split": list(need_split),
            "pairs": {str(i): n for i, n in pairs.items()},
            "pending": sum(1 for change in pending if change[0] + 1 <= last), "epoch": epoch}


def upd_fields(ch, gen, carr, code, jump=0, jump_dir=0, sec_known=0, sec_offset=0):
    return [ch, gen, carr & M32, code & M32, jump, jump_dir, sec_known, sec_offset]


def send_update(host, models, cycle, fields):
    host(cycle, "UPD", fields, lambda m=models[fields[0]], f=fields: m.update(*f[1:]))


def e1_base(args, kinds):
    args.l1 = len(kinds)
    args.e1 = {ch: kind for ch, kind in enumerate(kinds) if kind != tm.SIG_CA}
    args.amp = 2.0
    args.noise = 1.5
    args.sec_len = 25


def configure_e1(args):
    s = args.scenario
    if s == "e1_mix":
        # E1-B, E1-C and C/A side by side for 3.5 code periods, with a short secondary length so that
        # sec_count wraps, and measurement epochs before and after the secondary phase is known
        e1_base(args, [tm.SIG_E1B, tm.SIG_E1C, tm.SIG_CA])
        args.ms = 14
        args.sec_len = 3

        def traffic(sc, models, chans, started, host, pair_cycle, period, n_pairs):
            for info, sp0, params in started:
                ch = info["ch"]
                r0 = rate_word(info["rate"])
                c0 = carr_word(info["fd"])
                send_update(host, models, pair_cycle(0, sp0 + 3000) + 10,
                            upd_fields(ch, 1, c0 + 200, r0 + 3000, 0, 0, 1, [5, 2, 4][ch]))
                send_update(host, models, pair_cycle(0, sp0 + 9200) + 10,
                            upd_fields(ch, 1, c0 - 100, r0 - 2000, 0, 0, 1, [6, 2, 1][ch]))
        args.extra_traffic = traffic
        args.meas_sc = [20 * 2000, 20 * 12000, 20 * 26000]
    elif s == "e1_split":
        # Off-rate replicas, so that the quarter boundaries fall everywhere within a pair
        e1_base(args, [tm.SIG_E1B, tm.SIG_E1C])
        args.ms = 9

        def traffic(sc, models, chans, started, host, pair_cycle, period, n_pairs):
            for k, (info, sp0, params) in enumerate(started):
                ch = info["ch"]
                rate = rate_word(0.2437 + 0.0171 * k)
                fields = cmt_fields(tm.CMT_NCO, ch, 2, E1_TAPS, 4092, carr_word(info["fd"]), rate,
                                    sig_type=info["sig"])
                nco = nco_dict(carr_word(info["fd"]), rate, 0, 0)
                host(pair_cycle(0, sp0 + 40 + 7 * k) + 10, "CMT", fields,
                     lambda m=models[ch], n=nco: m.commit(tm.CMT_NCO, 2, None, n))
        args.extra_traffic = traffic
    elif s == "e1_nco_commit":
        # An NCO commit sent in quarter 0 takes effect at chip 1,023, not at the code epoch
        e1_base(args, [tm.SIG_E1C])
        args.ms = 4

        def traffic(sc, models, chans, started, host, pair_cycle, period, n_pairs):
            info, sp0, params = started[0]
            ch = info["ch"]
            rate = rate_word(info["rate"] * (1 + 3e-4))
            carr = carr_word(info["fd"] + 0.002)
            fields = cmt_fields(tm.CMT_NCO, ch, 2, E1_TAPS, 4092, carr, rate, 0x12345678, 0x9abcdef0,
                                sig_type=info["sig"])
            nco = nco_dict(carr, rate, 0x12345678, 0x9abcdef0)
            host(pair_cycle(0, sp0 + 700) + 10, "CMT", fields,
                 lambda m=models[ch], n=nco: m.commit(tm.CMT_NCO, 2, None, n))
            meas = sp0 + 3000
            sc.expect["checks"].append(e1_phase("nco", params, info, sp0, [(sp0 + 700, rate, None, carr)], meas))
            args.meas_sc = 20 * meas
        args.extra_traffic = traffic
        args.meas_sc = 0
    elif s == "e1_move_split":
        # Zero Doppler and a start fraction of 0.37 chip put every boundary between the two samples of a
        # pair, and a half-chip move keeps that, so both boundaries of each moved interval split
        e1_base(args, [tm.SIG_E1C, tm.SIG_E1B])
        args.ms = 6
        args.e1_doppler = lambda ch: 0.0
        args.e1_lead = lambda ch: 10.63

        def traffic(sc, models, chans, started, host, pair_cycle, period, n_pairs):
            meas = started[0][1] + 9000
            inside = started[0][1] + 2 * 2046 + 1500
            for k, (info, sp0, params) in enumerate(started):
                ch = info["ch"]
                r0 = rate_word(info["rate"])
                c0 = carr_word(info["fd"])
                direction = [tm.JUMP_EARLY, tm.JUMP_LATE][k]
                # One update a quarter, the second one carrying the move
                changes = []
                for q in range(4):
                    pair = sp0 + 1000 + 2046 * q
                    jump = int(q == 1)
                    send_update(host, models, pair_cycle(0, pair) + 10,
                                upd_fields(ch, 1, c0, r0, jump, direction if jump else 0))
                    changes.append((pair, r0, direction if jump else None, c0))
                sc.expect["checks"].append(e1_phase(f"inside move {k}", params, info, sp0, changes, inside))
                sc.expect["checks"].append(e1_phase(f"move {k}", params, info, sp0, changes, meas, need_split=[2, 3],
                                                    epoch=1))
            args.meas_sc = [20 * inside, 20 * meas]
        args.extra_traffic = traffic
        args.meas_sc = 0
    elif s == "e1_move_cfg":
        # Channel 0: a move in flight meets a configuration commit, an update from before the commit that
        # the commit makes stale, and a stale update after it. Channel 1: a configuration commit pending at
        # the opening boundary drops the update and its move, and a later move goes ahead.
        e1_base(args, [tm.SIG_E1C, tm.SIG_E1B])
        args.ms = 7

        def traffic(sc, models, chans, started, host, pair_cycle, period, n_pairs):
            meas = started[0][1] + 12000
            taps = [200, 128, 20, 0, -20, -128, -200]
            for k, (info, sp0, params) in enumerate(started):
                ch = info["ch"]
                r0 = rate_word(info["rate"])
                c0 = carr_word(info["fd"])
                L = len(info["code"])
                cfg = cmt_fields(tm.CMT_CFG, ch, 2, taps, L, sig_type=info["sig"])
                commit = (lambda m=models[ch], L=L, kind=info["sig"]:
                          m.commit(tm.CMT_CFG, 2, cfg_dict(taps, L, kind)))
                if k == 0:
                    send_update(host, models, pair_cycle(0, sp0 + 1000) + 10,
                                upd_fields(ch, 1, c0, r0 + 1500, 1, tm.JUMP_EARLY))
                    host(pair_cycle(0, sp0 + 2046 + 600) + 10, "CMT", cfg, commit)
                    send_update(host, models, pair_cycle(0, sp0 + 2046 + 1000) + 10,
                                upd_fields(ch, 1, c0 + 500, r0 + 40000, 1, tm.JUMP_LATE))
                    send_update(host, models, pair_cycle(0, sp0 + 2 * 2046 + 800) + 10,
                                upd_fields(ch, 1, c0 + 500, r0 + 40000, 1, tm.JUMP_LATE))
                    changes = [(sp0 + 1000, r0 + 1500, tm.JUMP_EARLY, c0)]
                else:
                    host(pair_cycle(0, sp0 + 600) + 10, "CMT", cfg, commit)
                    send_update(host, models, pair_cycle(0, sp0 + 1000) + 10,
                                upd_fields(ch, 1, c0, r0 + 40000, 1, tm.JUMP_EARLY))
                    send_update(host, models, pair_cycle(0, sp0 + 2 * 2046 + 1000) + 10,
                                upd_fields(ch, 2, c0, r0 - 1200, 1, tm.JUMP_LATE))
                    changes = [(sp0 + 2 * 2046 + 1000, r0 - 1200, tm.JUMP_LATE, c0)]
                sc.expect["checks"].append(e1_phase(f"move {k}", params, info, sp0, changes, meas))
            args.meas_sc = 20 * meas
        args.extra_traffic = traffic
        args.meas_sc = 0
    elif s == "e1_replica":
        # E1-B and E1-C on a noisy signal at code rates a few parts per thousand off a quarter chip per
        # sample, so the sample grid slides across the chips many times and every tap meets chip and
        # mid-chip edges at every overlap. A configuration commit in quarter 1 moves each channel to its
        # second early-late spacing, so each component runs at two spacings.
        e1_base(args, [tm.SIG_E1B, tm.SIG_E1C])
        args.ms = 5.3
        args.amp = 1.5
        args.noise = 3.0
        rates = [0.2481, 0.2513]
        args.e1_rate = lambda ch: rates[ch]
        args.e1_doppler = lambda ch: [2300.0, -1700.0][ch]
        # The start pair comes 22 pairs in with its first sample at chip fraction 0.68. The far-early
        # tap 0 then reads past the two chips that pair fetches, and tap 6 reads chip -1.
        args.e1_lead = lambda ch: 44 * rates[ch] - 0.68
        first = {0: [227, 128, 85, 0, -85, -128, -197], 1: [241, 128, 29, 0, -29, -128, -211]}
        second = {0: [150, 128, 13, 0, -13, -128, -250], 1: [179, 128, 64, 0, -64, -128, -224]}
        args.taps_for = lambda ch, kind: first[ch]

        def traffic(sc, models, chans, started, host, pair_cycle, period, n_pairs):
            for info, sp0, params in started:
                ch = info["ch"]
                L = len(info["code"])
                fields = cmt_fields(tm.CMT_CFG, ch, 2, second[ch], L, sig_type=info["sig"])
                host(pair_cycle(0, sp0 + QUARTER + 700) + 10, "CMT", fields,
                     lambda m=models[ch], L=L, kind=info["sig"], taps=second[ch]:
                     m.commit(tm.CMT_CFG, 2, cfg_dict(taps, L, kind)))
            sc.expect["spacings"] = {info["ch"]: [first[info["ch"]], second[info["ch"]]] for info, _, _ in started}
            args.meas_sc = 20 * (started[0][1] + 3 * QUARTER + 300)
        args.extra_traffic = traffic
        args.meas_sc = 0
    elif configure_e1_control(args):
        pass
    elif s == "e1_nompmon":
        # With EN_MPMON = 0 a start that names E1 gives a C/A channel: no quarter boundaries, SIG_CA in
        # the dumps and records, and the C/A replica on the three taps
        e1_base(args, [tm.SIG_E1C])
        args.no_mpmon = True
        args.ms = 8.5
        args.meas_sc = 20 * 12000
    else:
        return False
    return True


# Galileo E1 control cases: late, dropped and replaced moves, restarts, the secondary length, dump drops
# and starts on every pair phase

QUARTER = 2046


def start_on(info, pair, gen, start_sc=None, offsets=None):
    """Start commit that puts the replica on the signal as it stands at the first sample of the pair."""
    import math
    step = 20 if info["band"] == 0 else 4
    tau = info["tau0"] + 2 * pair * info["rate"]
    frac = rate_word(tau - math.floor(tau))
    carr_phase = int(((info["fd"] * 2 * pair) % 1.0) * 2 ** 32) & M32
    rate, carr = rate_word(info["rate"]), carr_word(info["fd"])
    if offsets is None:
        offsets = E1_TAPS if info["sig"] != tm.SIG_CA else DEFAULT_TAPS
    length = len(info["code"])
    at = pair * step if start_sc is None else start_sc
    fields = cmt_fields(tm.CMT_START, info["ch"], gen, offsets, length, carr, rate, carr_phase, frac, at,
                        info["sig"])
    params = dict(cfg=cfg_dict(offsets, length, info["sig"]), nco=nco_dict(carr, rate, carr_phase, frac),
                  start_sc=at)
    return fields, params


def send_start(host, models, cycle, info, pair, gen, start_sc=None):
    fields, params = start_on(info, pair, gen, start_sc)
    host(cycle, "CMT", fields, lambda m=models[info["ch"]], p=params, g=gen:
         m.commit(tm.CMT_START, g, p["cfg"], p["nco"], p["start_sc"]))
    return params


def send_commit(host, models, cycle, info, kind, gen, carr=0, code=0):
    fields = cmt_fields(kind, info["ch"], gen, E1_TAPS, len(info["code"]), carr, code, sig_type=info["sig"])
    nco = nco_dict(carr, code, 0, 0)
    host(cycle, "CMT", fields, lambda m=models[info["ch"]], n=nco, k=kind, g=gen: m.commit(k, g, None, n))


def signal_epoch_pair(info, after):
    """First pair at or after the given one whose first sample lies in chip 0 of the signal."""
    import math
    n = after
    while math.floor(info["tau0"] + 2 * n * info["rate"]) % len(info["code"]) != 0:
        n += 1
    return n


def configure_e1_control(args):
    s = args.scenario
    Q = QUARTER
    if s == "e1_late_move":
        # Each channel skips the update of one full dump, so its next update is late and carries a move.
        # The move applies at the next boundary for one interval. Catching up takes one more late update
        # and one in step. Channel 1 also has a move replaced by a newer update without one.
        e1_base(args, [tm.SIG_E1C, tm.SIG_E1B])
        args.ms = 8

        def traffic(sc, models, chans, started, host, pair_cycle, period, n_pairs):
            sp = started[0][1]
            epochs = [sp + 5 * Q + 1500, sp + 6 * Q + 1500, sp + 7 * Q + 1000]
            plans = [
                [(2 * Q + 1000, 700, 100, 0, 0), (4 * Q + 1000, 900, 150, 1, tm.JUMP_EARLY),
                 (5 * Q + 700, 1100, 200, 0, 0), (5 * Q + 1300, 1000, 200, 0, 0), (6 * Q + 1000, 900, 200, 0, 0)],
                [(Q + 700, 300, 50, 1, tm.JUMP_LATE), (Q + 1300, 500, 60, 0, 0), (2 * Q + 1000, 400, 60, 0, 0),
                 (3 * Q + 1000, 300, 60, 0, 0), (5 * Q + 1000, -600, 70, 1, tm.JUMP_LATE),
                 (6 * Q + 600, -500, 80, 0, 0), (6 * Q + 1200, -400, 90, 0, 0)],
            ]
            for (info, sp0, params), plan in zip(started, plans):
                ch = info["ch"]
                r0, c0 = rate_word(info["rate"]), carr_word(info["fd"])
                changes = []
                for at, code, carr, jump, direction in plan:
                    send_update(host, models, pair_cycle(0, sp0 + at) + 10,
                                upd_fields(ch, 1, c0 + carr, r0 + code, jump, direction))
                    changes.append((sp0 + at, (r0 + code) & M32, direction if jump else None, (c0 + carr) & M32))
                if ch == 1:
                    # the newer update replaces the stored one and its move
                    del changes[0]
                for k, pair in enumerate(epochs):
                    sc.expect["checks"].append(e1_phase(f"late {ch}", params, info, sp0, changes, pair, epoch=k))
            args.meas_sc = [20 * pair for pair in epochs]
        args.extra_traffic = traffic
        args.meas_sc = 0
    elif s == "e1_disable_move":
        # Channel 0 is disabled inside a moved interval with the next update, which carries a move,
        # still pending. Channel 1 is disabled with a move pending for the boundary that would open its
        # moved interval. Channel 0 restarts on the signal's next code epoch and channel 1 a few pairs after
        # its disable, each with no move, quarter 0 and a cleared secondary phase. Stale updates with moves
        # around the restarts are dropped.
        e1_base(args, [tm.SIG_E1C, tm.SIG_E1B])
        args.ms = 7.5

        def traffic(sc, models, chans, started, host, pair_cycle, period, n_pairs):
            sp = started[0][1]
            moved_meas = sp + 2 * Q + 600
            restarts = {}
            for info, sp0, params in started:
                ch = info["ch"]
                r0, c0 = rate_word(info["rate"]), carr_word(info["fd"])
                if ch == 0:
                    send_update(host, models, pair_cycle(0, sp0 + 1000) + 10,
                                upd_fields(ch, 1, c0, r0 + 400, 0, 0, 1, 9))
                    send_update(host, models, pair_cycle(0, sp0 + Q + 1000) + 10,
                                upd_fields(ch, 1, c0, r0 + 400, 1, tm.JUMP_EARLY, 1, 9))
                    send_update(host, models, pair_cycle(0, sp0 + 2 * Q + 900) + 10,
                                upd_fields(ch, 1, c0, r0, 1, tm.JUMP_LATE, 1, 9))
                    disable_at = sp0 + 2 * Q + 1000
                    changes = [(sp0 + 1000, (r0 + 400) & M32, None, c0), (sp0 + Q + 1000, (r0 + 400) & M32,
                                                                           tm.JUMP_EARLY, c0)]
                    sc.expect["checks"].append(e1_phase("before the disable 0", params, info, sp0, changes,
                                                        moved_meas))
                else:
                    send_update(host, models, pair_cycle(0, sp0 + Q + 1000) + 10,
                                upd_fields(ch, 1, c0, r0 - 300, 1, tm.JUMP_LATE))
                    disable_at = sp0 + Q + 1400
                send_commit(host, models, pair_cycle(0, disable_at) + 40, info, tm.CMT_DISABLE, 2)
                # a gen-2 update to the disabled channel
                send_update(host, models, pair_cycle(0, disable_at + 2) + 10,
                            upd_fields(ch, 2, c0, r0, 1, tm.JUMP_EARLY))
                # channel 0 restarts on the signal, channel 1 as soon as its disable has completed
                if ch == 0:
                    restart = signal_epoch_pair(info, sp0 + 3 * Q)
                    sent = pair_cycle(0, restart) - 400
                else:
                    restart = disable_at + 5
                    sent = pair_cycle(0, disable_at + 3)
                restarts[ch] = (restart, send_start(host, models, sent, info, restart, 3))
                # a gen-1 update after the restart
                send_update(host, models, pair_cycle(0, restart + 700) + 10,
                            upd_fields(ch, 1, c0, r0, 1, tm.JUMP_LATE, 1, 4))
            final = max(r for r, _ in restarts.values()) + 2 * Q + 1000
            for info, _, _ in started:
                restart, params = restarts[info["ch"]]
                sc.expect["checks"].append(e1_phase(f"restart {info['ch']}", params, info, restart, [], final,
                                                    epoch=1))
            sc.expect["restarts"] = {info["ch"]: 20 * restarts[info["ch"]][0] for info, _, _ in started}
            args.meas_sc = [20 * moved_meas, 20 * final]
        args.extra_traffic = traffic
        args.meas_sc = 0
    elif s == "e1_move_repeat":
        # Moves in two intervals in a row, the same way on channel 0 and opposite ways on channel 1.
        # Channel 0 splits every boundary, and two epochs fall on the pairs that open and close its moves.
        # The second is also the code epoch, where the record must take the secondary chip of the period
        # that ends.
        e1_base(args, [tm.SIG_E1C, tm.SIG_E1B])
        args.ms = 6
        args.e1_doppler = lambda ch: 0.0 if ch == 0 else 500.0
        args.e1_lead = lambda ch: 10.63 if ch == 0 else 10.3

        def traffic(sc, models, chans, started, host, pair_cycle, period, n_pairs):
            plans = [[(Q + 1000, 200, tm.JUMP_EARLY), (2 * Q + 1000, 300, tm.JUMP_EARLY), (3 * Q + 1000, 100, None)],
                     [(Q + 1000, -200, tm.JUMP_LATE), (2 * Q + 1000, 100, tm.JUMP_EARLY), (3 * Q + 1000, 0, None)]]
            final = started[0][1] + 5 * Q + 1000
            changes = {}
            for (info, sp0, params), plan in zip(started, plans):
                ch = info["ch"]
                r0, c0 = rate_word(info["rate"]), carr_word(info["fd"])
                changes[ch] = []
                for at, code, direction in plan:
                    jump = int(direction is not None)
                    send_update(host, models, pair_cycle(0, sp0 + at) + 10,
                                upd_fields(ch, 1, c0, r0 + code, jump, direction if jump else 0, int(ch == 0), 7))
                    changes[ch].append((sp0 + at, (r0 + code) & M32, direction, c0))
            info, sp0, params = started[0]
            pairs = e1_phase("", params, info, sp0, changes[0], final)["pairs"]
            epochs = [pairs["2"], pairs["4"], final]
            for info, sp0, params in started:
                for k, pair in enumerate(epochs):
                    split = [2, 3, 4] if info["ch"] == 0 and k == 2 else []
                    sc.expect["checks"].append(e1_phase(f"repeat {info['ch']}", params, info, sp0, changes[info["ch"]],
                                                        pair, split, epoch=k))
            args.meas_sc = [20 * pair for pair in epochs]
        args.extra_traffic = traffic
        args.meas_sc = 0
    elif s == "e1_disable_meas":
        # Pairs every 240 cycles, so that a commit sent 30 cycles after a pair is written before the next.
        # Channel 0 is disabled inside a moved interval on the pair of a measurement epoch, and channel 1
        # restarts on that pair.
        e1_base(args, [tm.SIG_E1C, tm.SIG_E1B])
        args.gap = 12
        args.ms = 3.7

        def traffic(sc, models, chans, started, host, pair_cycle, period, n_pairs):
            sp = started[0][1]
            epoch = sp + 2 * Q + 700
            final = epoch + Q + 500
            (info0, sp0, params0), (info1, sp1, params1) = started
            r0, c0 = rate_word(info0["rate"]), carr_word(info0["fd"])
            changes = [(sp0 + Q + 1000, (r0 + 500) & M32, tm.JUMP_EARLY, c0)]
            send_update(host, models, pair_cycle(0, sp0 + Q + 1000) + 10,
                        upd_fields(0, 1, c0, r0 + 500, 1, tm.JUMP_EARLY, 1, 17))
            send_commit(host, models, pair_cycle(0, epoch - 1) + 30, info0, tm.CMT_DISABLE, 2)
            sc.expect["checks"].append(e1_phase("disabled on the epoch pair", params0, info0, sp0, changes, epoch))
            send_commit(host, models, pair_cycle(0, sp1 + Q + 500) + 30, info1, tm.CMT_DISABLE, 2)
            params = send_start(host, models, pair_cycle(0, epoch - 40), info1, epoch, 3)
            sc.expect["checks"].append(e1_phase("restart on the epoch pair", params, info1, epoch, [], final,
                                                epoch=1))
            args.meas_sc = [20 * epoch, 20 * final]
        args.extra_traffic = traffic
        args.meas_sc = 0
    elif s == "e1_reset":
        # A core reset inside channel 0's moved interval, with an update carrying a move pending on
        # channel 1. Both restart from the first cycle after the reset with no move, quarter 0 and no
        # secondary phase, and a move after the restart lasts one interval.
        e1_base(args, [tm.SIG_E1C, tm.SIG_E1B])
        args.ms = 7.5
        args.reset = (2 * Q + 600, 20)
        args.reset_restarts = False

        def traffic(sc, models, chans, started, host, pair_cycle, period, n_pairs):
            sp = started[0][1]
            reset_end = pair_cycle(0, sp + args.reset[0]) + 30 + args.reset[1]
            restart = signal_epoch_pair(started[0][0], sp + 3 * Q)
            final = restart + 3 * Q + 500
            for info, sp0, params in started:
                ch = info["ch"]
                r0, c0 = rate_word(info["rate"]), carr_word(info["fd"])
                send_update(host, models, pair_cycle(0, sp0 + Q + 1000) + 10,
                            upd_fields(ch, 1, c0, r0 + 300, int(ch == 0), tm.JUMP_EARLY, 1, 3))
                send_update(host, models, pair_cycle(0, sp0 + 2 * Q + 500) + 10,
                            upd_fields(ch, 1, c0, r0 + 300, int(ch == 1), tm.JUMP_LATE, 1, 3))
                params = send_start(host, models, reset_end + 40 * ch, info, restart, 5)
                # a gen-1 update with a move after the restart, then moves of the new gen
                send_update(host, models, pair_cycle(0, restart + 500) + 10,
                            upd_fields(ch, 1, c0, r0, 1, tm.JUMP_EARLY))
                send_update(host, models, pair_cycle(0, restart + Q + 1000) + 10,
                            upd_fields(ch, 5, c0, r0 - 100, 1, [tm.JUMP_LATE, tm.JUMP_EARLY][ch], 1, 6))
                send_update(host, models, pair_cycle(0, restart + 2 * Q + 1000) + 10,
                            upd_fields(ch, 5, c0, r0 - 200, 0, 0, 1, 6))
                changes = [(restart + Q + 1000, (r0 - 100) & M32, [tm.JUMP_LATE, tm.JUMP_EARLY][ch], c0),
                           (restart + 2 * Q + 1000, (r0 - 200) & M32, None, c0)]
                sc.expect["checks"].append(e1_phase(f"after the reset {ch}", params, info, restart, changes, final))
            sc.expect["restarts"] = {info["ch"]: 20 * restart for info, _, _ in started}
            args.meas_sc = 20 * final
        args.extra_traffic = traffic
    elif s == "e1_tap_edges":
        # Tap offsets at the ends of their range, a full chip early and late, with the narrow pair at the
        # widest E1 spacing on channel 0 and at the narrowest on channel 1. Channel 1 has offsets past the
        # range that must clamp to 256 and runs at 0.45 chip per sample, so its taps reach furthest into
        # the fetched chips.
        e1_base(args, [tm.SIG_E1C, tm.SIG_E1B])
        args.ms = 3.5
        args.e1_rate = lambda ch: 0.45 if ch == 1 else None
        taps = {0: [256, 128, 85, 0, -85, -128, -256], 1: [511, 129, 13, 0, -13, -129, -512]}
        args.taps_for = lambda ch, kind: taps[ch]
    elif s == "e1_nco_move":
        # Channel 0: an update with a move and then an NCO commit wait for the same boundary, so the commit
        # wins and the move is lost. A later move meets an NCO commit and an update with a move at its
        # closing boundary and still ends there. Channel 1: the NCO commit comes first, then an update of
        # the old gen (stored, dropped at the boundary) and one of the new gen (dropped at once), and its
        # boundaries split a pair.
        e1_base(args, [tm.SIG_E1C, tm.SIG_E1B])
        args.ms = 6
        # channel 1 at zero Doppler from 0.37 chip, so that its boundaries split a pair
        args.e1_doppler = lambda ch: 0.0 if ch == 1 else 500.0
        args.e1_lead = lambda ch: 10.63 if ch == 1 else 10.3

        def traffic(sc, models, chans, started, host, pair_cycle, period, n_pairs):
            sp = started[0][1]
            inside, final = sp + 3 * Q + 1500, sp + 5 * Q + 1000
            for info, sp0, params in started:
                ch = info["ch"]
                r0, c0 = rate_word(info["rate"]), carr_word(info["fd"])
                rn1, cn1 = rate_word(info["rate"] * (1 + 2e-6)), carr_word(info["fd"] + 0.0002)
                at = lambda pair: pair_cycle(0, sp0 + pair) + 10
                if ch == 0:
                    rn3, cn3 = rate_word(info["rate"] * (1 - 1e-6)), carr_word(info["fd"] - 0.0001)
                    send_update(host, models, at(1000), upd_fields(ch, 1, c0, r0 + 800, 1, tm.JUMP_EARLY))
                    send_commit(host, models, at(1300), info, tm.CMT_NCO, 2, cn1, rn1)
                    send_update(host, models, at(Q + 1000), upd_fields(ch, 1, c0, r0 + 800, 1, tm.JUMP_EARLY))
                    send_update(host, models, at(2 * Q + 1000), upd_fields(ch, 2, cn1, rn1 - 700, 1, tm.JUMP_LATE))
                    send_commit(host, models, at(3 * Q + 1000), info, tm.CMT_NCO, 3, cn3, rn3)
                    send_update(host, models, at(3 * Q + 1300), upd_fields(ch, 2, cn1, rn1, 1, tm.JUMP_EARLY))
                    changes = [(sp0 + 1300, rn1, None, cn1), (sp0 + 2 * Q + 1000, (rn1 - 700) & M32, tm.JUMP_LATE,
                                                              cn1), (sp0 + 3 * Q + 1000, rn3, None, cn3)]
                else:
                    send_commit(host, models, at(800), info, tm.CMT_NCO, 2, cn1, rn1)
                    send_update(host, models, at(1200), upd_fields(ch, 1, c0, r0 - 900, 1, tm.JUMP_LATE))
                    send_update(host, models, at(1300), upd_fields(ch, 2, c0, r0 - 900, 1, tm.JUMP_LATE))
                    send_update(host, models, at(Q + 1000), upd_fields(ch, 2, cn1, rn1 + 600, 1, tm.JUMP_EARLY))
                    changes = [(sp0 + 800, rn1, None, cn1), (sp0 + Q + 1000, (rn1 + 600) & M32, tm.JUMP_EARLY,
                                                             cn1)]
                sc.expect["checks"].append(e1_phase(f"inside {ch}", params, info, sp0, changes, inside))
                split = [1, 2, 3] if ch == 1 else []
                sc.expect["checks"].append(e1_phase(f"nco {ch}", params, info, sp0, changes, final, split, epoch=1))
            args.meas_sc = [20 * inside, 20 * final]
        args.extra_traffic = traffic
        args.meas_sc = 0
    elif s in ("e1_sec_short", "e1_sec_wrap"):
        # E1-C and E1-B at 0.49 chip per sample, so a code period takes 4,176 pairs. The short case runs
        # with a secondary length of 0, then restarts both channels at length 1. The wrap case runs 25
        # code periods at length 25 with pairs every 20 cycles, which one pass of two channels allows.
        e1_base(args, [tm.SIG_E1C, tm.SIG_E1B])
        args.e1_rate = lambda ch: 0.49
        period_pairs = 4092 / 0.98
        short = s == "e1_sec_short"
        args.sec_len = 0 if short else 25
        if not short:
            args.gap = 1
        args.ms = (5.3 if short else 25.3) * period_pairs / 2046

        def traffic(sc, models, chans, started, host, pair_cycle, period, n_pairs):
            import math
            info, sp0, params = started[0]
            r0, c0 = rate_word(info["rate"]), carr_word(info["fd"])
            P = lambda k: sp0 + int(math.ceil(k * period_pairs))
            epochs, want = [], []

            def offset(pair, value):
                send_update(host, models, pair_cycle(0, pair) + 10, upd_fields(0, gen, c0, r0, 0, 0, 1, value))

            gen = 1
            if short:
                offset(sp0 + 500, 7)
                epochs.append(P(1) + 300)
                want.append(7)
                offset(P(1) + 600, 31)
                epochs.append(P(2) + 300)
                want.append(31)
                for other, _, _ in started:
                    send_commit(host, models, pair_cycle(0, P(2) + 600) + 10 + 30 * other["ch"], other,
                                tm.CMT_DISABLE, 2)
                host(pair_cycle(0, P(2) + 800), "SECLEN", [1],
                     lambda: [setattr(m, "sec_len", 1) for m in models.values()])
                restart = signal_epoch_pair(info, P(2) + 900)
                for other, _, _ in started:
                    send_start(host, models, pair_cycle(0, restart) - 400 + 30 * other["ch"], other, restart, 3)
                gen = 3
                offset(restart + 500, 5)
                epochs.append(restart + int(period_pairs) + 300)
                want.append(4)
                offset(epochs[-1] + 300, 1)
                epochs.append(epochs[-1] + 1700)
                want.append(0)
                offset(epochs[-1] + 300, 31)
                epochs.append(restart + 2 * int(period_pairs) + 300)
                want.append(30)
            else:
                offset(sp0 + 500, 13)
                epochs.append(P(12) + 300)
                want.append(0)
                offset(P(12) + 600, 3)
                epochs.append(P(24) + 300)
                want.append(2)
                offset(P(24) + 600, 31)
                epochs.append(P(24) + 2000)
                want.append(30)
                epochs.append(P(25) + 300)
                want.append(6)
            sc.expect["sec_chips"] = want
            args.meas_sc = [20 * e for e in epochs]
        args.extra_traffic = traffic
        args.meas_sc = 0
    elif s == "e1_dump_drop":
        # The dump port is held off across two boundaries of two E1 channels. The FIFO keeps the first two
        # dumps and drops the two of the next boundary, channel 0's moved dump among them. The move still
        # ends on time, and the dropped dumps are no longer owed, so the updates after the stall are not
        # late. A stretch of random ready follows, which must drop nothing.
        e1_base(args, [tm.SIG_E1C, tm.SIG_E1B])
        args.ms = 6
        args.dump_depth = 2

        def traffic(sc, models, chans, started, host, pair_cycle, period, n_pairs):
            sp = started[0][1]
            final = sp + 5 * Q + 1000
            args.stall = (pair_cycle(0, sp + Q + 1500), pair_cycle(0, sp + 3 * Q + 500))
            sc.add(pair_cycle(0, sp + 4 * Q - 600), "READY", [2])
            sc.add(pair_cycle(0, sp + 4 * Q + 600), "READY", [0])
            for info, sp0, params in started:
                ch = info["ch"]
                r0, c0 = rate_word(info["rate"]), carr_word(info["fd"])
                plan = [(Q + 1000, 300, int(ch == 0)), (3 * Q + 800, 200, 0), (4 * Q + 1000, 100, 0)]
                changes = []
                for at, code, jump in plan:
                    send_update(host, models, pair_cycle(0, sp0 + at) + 10,
                                upd_fields(ch, 1, c0, r0 + code, jump, tm.JUMP_EARLY))
                    changes.append((sp0 + at, (r0 + code) & M32, tm.JUMP_EARLY if jump else None, c0))
                sc.expect["checks"].append(e1_phase(f"drop {ch}", params, info, sp0, changes, final))
            args.meas_sc = 20 * final
        args.extra_traffic = traffic
    elif s == "e1_start_phases":
        # Six groups of an E1, a C/A and an L5 channel. Every channel of a group has the same start SC, and
        # the groups' start SCs fall on every phase of the L1 pair and of the L5 pair. An epoch at the
        # first start pair takes records from the group starting on it only.
        offsets = [0, 5, 10, 15, 16, 19]
        kinds = []
        for g in range(len(offsets)):
            kinds += [tm.SIG_E1B if g % 2 == 0 else tm.SIG_E1C, tm.SIG_CA]
        e1_base(args, kinds)
        args.l5 = len(offsets)
        args.active_l1 = 0
        args.active_l5 = 0
        args.random_phase = True
        args.code_len = 1023
        args.l5_code_len = 1023
        args.ms = 2.2
        # product rate, because six L5 channels beside twelve L1 channels overrun the L5 ring at the
        # fastest test rate
        args.gap = 12
        first = 40
        for g, off in enumerate(offsets):
            at = 20 * first + off
            args.align_pair[2 * g] = args.align_pair[2 * g + 1] = -(-at // 20)
            args.align_pair[args.l1 + g] = -(-at // 4)

        def traffic(sc, models, chans, started, host, pair_cycle, period, n_pairs):
            k = 0
            for g, off in enumerate(offsets):
                at = 20 * first + off
                for info in (chans[2 * g], chans[2 * g + 1], chans[args.l1 + g]):
                    step = 20 if info["band"] == 0 else 4
                    pair = -(-at // step)
                    _, params = start_on(info, pair, 1, at)
                    send_start(host, models, 20 + 30 * k, info, pair, 1, at)
                    bound = tm.E1_DUMP_CHIPS if info["sig"] != tm.SIG_CA else len(info["code"])
                    sc.expect["checks"].append({"kind": "start_phase", "ch": info["ch"], "start_sc": at,
                                                "step": step, "code_frac": params["nco"]["code_frac"],
                                                "code_rate": params["nco"]["code_rate"], "bound": bound})
                    k += 1
            sc.expect["first_epoch"] = sorted([2 * 0, 1, args.l1])
        args.extra_traffic = traffic
        args.meas_sc = [20 * first, 20 * 3000]
    else:
        return False
    return True
