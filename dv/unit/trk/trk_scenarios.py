"""Settings of each gnl_trk unit test."""

import trk_model as tm
from gen_trk import DEFAULT_TAPS, cmt_fields, cfg_dict, nco_dict, rate_word, carr_word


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
    args.taps_for = lambda ch: DEFAULT_TAPS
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
        args.taps_for = lambda ch: [-128, -64, -51, 0, 51, 64, 128]
        # the same signal seen by every channel, code phase stepped by 1/64 chip
        args.phase_offset = lambda ch: (ch - 8) / 64.0
        args.same_signal = True
    else:
        raise SystemExit(f"unknown scenario {s}")
