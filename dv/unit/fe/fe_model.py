#!/usr/bin/env python3
"""Bit-exact model of gnl_fe, checked against the logs that tb_fe writes."""

import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))
import gnl_path  # noqa: E402

HIST_MAX = 0xFFFF
AGC_MAX = 0xFF
DC_FRAC = 15


def load(name, min_cols=1):
    path = Path(name)
    if not path.exists():
        sys.exit(f"missing log {name}")
    rows = [line.split() for line in path.read_text().splitlines() if line.strip()]
    return rows


def sgn4(value):
    value &= 0xF
    return value - 16 if value & 8 else value


class Checker:
    def __init__(self):
        self.errors = 0

    def fail(self, text):
        self.errors += 1
        if self.errors <= 20:
            print("MISMATCH:", text)


def sample_side(adc):
    """Words the write side offers at each sample edge, with reset applied."""
    d1 = d2 = (0, 0, 0, 0)
    s1 = s2 = prev = 0
    offered = {}
    for row in adc:
        k = int(row[0])
        codes = tuple(int(v) for v in row[1:5])
        mark = int(row[5])
        rst_n = int(row[6])
        offered[k] = (d2, int(s2 and not prev))
        if not rst_n:
            d1 = d2 = (0, 0, 0, 0)
            s1 = s2 = prev = 0
        else:
            d2, d1 = d1, codes
            prev, s2, s1 = s2, s1, mark
    return offered


def pack_word(codes, tmark, en_l5):
    l1i, l1q, l5i, l5q = (c & 0xF for c in codes)
    if not en_l5:
        return (l1i << 5) | (l1q << 1) | tmark
    return (l1i << 13) | (l1q << 9) | (l5i << 5) | (l5q << 1) | tmark


def unpack_word(word, en_l5):
    if not en_l5:
        return (sgn4(word >> 5), sgn4(word >> 1), 0, 0), word & 1
    return (sgn4(word >> 13), sgn4(word >> 9), sgn4(word >> 5), sgn4(word >> 1)), word & 1


def dedupe(values):
    out = []
    for value in values:
        if not out or out[-1] != value:
            out.append(value)
    return out


class Band:
    """Core-side arithmetic of one band, from the specification."""

    def __init__(self, cfg):
        self.cfg = cfg
        self.acc = [0, 0]
        self.lagged = [0, 0]
        self.unheld = [0, 0]
        self.unheld_dc = []
        self.seen_one = 0
        self.seen_zero = 0
        self.sat = False
        self.hist_pass = np.zeros(8, dtype=np.int64)
        self.hist_all = np.zeros(8, dtype=np.int64)
        self.blanked = 0
        self.agc = 0 if cfg["agc_en"] else cfg["agc_manual"]
        self.escape = 0
        self.escaped = []
        self.seq = {"dc": [(0, 0)], "stuck": [(0, 0)], "hist": [tuple([0] * 8)],
                    "agc": [0, self.agc], "escape": [0]}
        self.all_windows = 0
        self.window_counts = set()

    def output(self, code_i, code_q):
        half = 1 << (DC_FRAC - 1)
        return [code * 16 - ((self.lagged[comp] + half) >> DC_FRAC) for comp, code in enumerate((code_i, code_q))]

    def sample(self, sc, code_i, code_q, blank):
        cfg = self.cfg
        half = 1 << (DC_FRAC - 1)
        for comp, code in enumerate((code_i, code_q)):
            x = code * 16
            self.lagged[comp] = self.acc[comp]
            if cfg["dc_shift"] and (not blank or self.escape):
                self.acc[comp] += ((x << DC_FRAC) - self.acc[comp]) >> cfg["dc_shift"]

            # Loop without the hold, to show what the stimulus would move
            if cfg["dc_shift"]:
                self.unheld[comp] += ((x << DC_FRAC) - self.unheld[comp]) >> cfg["dc_shift"]
        self.seq["dc"].append(tuple((a + half) >> DC_FRAC for a in self.lagged))
        self.escaped.append(self.escape)
        self.unheld_dc.append(tuple((a + half) >> DC_FRAC for a in self.unheld))

        bits = ((code_i & 0xF) << 4) | (code_q & 0xF)
        self.seen_one |= bits
        self.seen_zero |= ~bits & 0xFF
        self.sat |= code_i in (-8, 7) or code_q in (-8, 7)
        smask = (1 << cfg["stuck_win_log2"]) - 1
        if sc & smask == smask:
            stuck = ~(self.seen_one & self.seen_zero) & 0xFF
            self.seq["stuck"].append((stuck, int(self.sat)))
            self.seen_one = self.seen_zero = 0
            self.sat = False

        for code in (code_i, code_q):
            c = code & 0xF
            b = (~c & 7) if c & 8 else (c & 7)
            self.hist_all[b] = min(self.hist_all[b] + 1, HIST_MAX)
            if not blank:
                self.hist_pass[b] = min(self.hist_pass[b] + 1, HIST_MAX)
        self.blanked += blank
        hmask = (1 << cfg["agc_win_log2"]) - 1
        if sc & hmask == hmask:
            limit = (cfg["blank_limit"] << cfg["agc_win_log2"]) >> 8
            use_all = self.blanked > limit
            self.window_counts.add(self.blanked - limit)
            self.all_windows += int(use_all)
            hist = self.hist_all if use_all else self.hist_pass
            self.seq["hist"].append(tuple(int(v) for v in hist))
            self.escape = int(use_all)
            self.seq["escape"].append(self.escape)
            metric = int(hist[4:].sum())
            if cfg["agc_en"]:
                if metric > cfg["agc_target"]:
                    self.agc = max(self.agc - cfg["agc_step"], 0)
                elif metric < cfg["agc_target"]:
                    self.agc = min(self.agc + cfg["agc_step"], AGC_MAX)
            self.seq["agc"].append(self.agc)
            self.hist_pass[:] = 0
            self.hist_all[:] = 0
            self.blanked = 0


def main():
    chk = Checker()
    adc = load("adc.txt")
    pushes = [(int(r[0]), int(r[1])) for r in load("push.txt")]
    pops = [(int(r[0]), int(r[1]), int(r[2])) for r in load("pop.txt")]
    outs = [[int(v) for v in r] for r in load("out.txt")]
    status = [[int(v) for v in r] for r in load("status.txt")]
    evt = load("evt.txt")

    cfg_row = [int(v) for v in evt[0][1:]]
    en_l5 = cfg_row[8]
    base = dict(zip(["dc_shift", "agc_en", "agc_manual", "agc_win_log2", "agc_target",
                     "agc_step", "blank_limit", "stuck_win_log2"], cfg_row))
    limit_l5 = next((int(r[1]) for r in evt if r[0] == "limit_l5"), base["blank_limit"])
    cfgs = []
    for band in range(2):
        cfg = dict(base)
        if band:
            cfg["blank_limit"] = limit_l5
        cfg["dc_shift"] = (base["dc_shift"] + band) & 0xF
        cfg["agc_manual"] = base["agc_manual"] + band
        cfg["stuck_win_log2"] = base["stuck_win_log2"] - band
        cfgs.append(cfg)
    restarts = [int(r[1]) for r in evt if r[0] == "restart"]
    core_reset_cycles = sorted(int(r[1]) for r in evt if r[0] == "core_reset")
    final = [int(v) for v in next(r for r in evt if r[0] == "final_agc")[1:]]
    blanker = next(([int(v) for v in r[1:]] for r in evt if r[0] == "blanker"), None)
    settled = next((int(a.split("=")[1]) for a in sys.argv[1:] if a.startswith("--want-hold=")), None)
    recovery = "--want-recovery" in sys.argv
    stimulus = next(([int(v) for v in r[1:]] for r in evt if r[0] == "stimulus"), None)
    if stimulus is None:
        chk.fail("no stimulus line in evt.txt")
        stimulus = [0] * 12
    pulse_period, pulse_length, _, _, _, step_at, step_size = stimulus[:7]
    escaped_bands = set()
    edge_windows = {}

    # Core reset intervals as (first, last) cycle
    resets = []
    for cycle in core_reset_cycles:
        if resets and cycle == resets[-1][1] + 1:
            resets[-1][1] = cycle
        else:
            resets.append([cycle, cycle])

    def epoch_of(cycle):
        return sum(1 for first, _ in resets if cycle > first)

    # 1. Every accepted word is the sample taken two edges earlier
    offered = sample_side(adc)
    run = {int(r[0]): int(r[8]) for r in adc}
    rst_at = {int(r[0]): int(r[6]) for r in adc}
    mark_at = {int(r[0]): int(r[5]) for r in adc}
    for s, word in pushes:
        codes, tmark = offered[s]
        if pack_word(codes, tmark, en_l5) != word:
            chk.fail(f"push at sample edge {s}: word {word:05x}, "
                     f"model {pack_word(codes, tmark, en_l5):05x}")
        if not all(rst_at.get(s - back, 0) for back in range(4)):
            chk.fail(f"push at sample edge {s} within three edges of a sample reset")

    # Write segments and overflow drops
    segment = {}
    seg = 0
    prev_run = 0
    push_set = {s for s, _ in pushes}
    lost_expected = {}
    dropped = False
    for row in adc:
        s = int(row[0])
        if run[s] and not prev_run:
            seg += 1
            dropped = False
        prev_run = run[s]
        segment[s] = seg
        if s in push_set:
            lost_expected[s] = int(dropped)
            dropped = False
        elif run[s]:
            dropped = True

    # 2. Pops follow the pushes, and skip only across a whole-FIFO reset
    restart_marks = sorted(restarts + [first for first, _ in resets])
    p = 0
    last_pop_cycle = -1
    popped_from = []
    for cycle, word, lost in pops:
        boundary = any(last_pop_cycle < r <= cycle for r in restart_marks)
        if boundary and p > 0:
            old = segment[pushes[p - 1][0]]
            while p < len(pushes) and segment[pushes[p][0]] == old:
                p += 1
        if p >= len(pushes):
            chk.fail(f"pop at {cycle} with no push left")
            break
        s, pword = pushes[p]
        if pword != word:
            chk.fail(f"pop at {cycle}: word {word:05x}, push from edge {s} was {pword:05x}")
        if lost != lost_expected[s]:
            chk.fail(f"pop at {cycle}: lost {lost}, expected {lost_expected[s]}")
        popped_from.append(s)
        p += 1
        last_pop_cycle = cycle

    # 3. Outputs, SC and status per core epoch
    by_epoch_pops = {}
    for index, (cycle, word, lost) in enumerate(pops):
        by_epoch_pops.setdefault(epoch_of(cycle), []).append((cycle, word, lost, popped_from[index]
                                                              if index < len(popped_from) else -1))
    by_epoch_outs = {}
    for row in outs:
        by_epoch_outs.setdefault(epoch_of(row[0]), []).append(row)
    by_epoch_status = {}
    for row in status:
        by_epoch_status.setdefault(epoch_of(row[0]), []).append(row)

    marks_expected = 0
    marks_seen = 0
    all_windows = 0
    stuck_windows = 0
    for epoch in sorted(set(by_epoch_pops) | set(by_epoch_outs)):
        epops = by_epoch_pops.get(epoch, [])
        eouts = by_epoch_outs.get(epoch, [])
        if len(epops) - len(eouts) not in (0, 1):
            chk.fail(f"epoch {epoch}: {len(epops)} pops but {len(eouts)} outputs")
        bands = [Band(cfgs[0]), Band(cfgs[1])]
        blankers = None
        if blanker:
            cfg = dict(gnl_path.IMIT_OFF, blank_en=1, blank_thresh=blanker[0], blank_holdoff=blanker[1])
            blankers = [gnl_path.Imit(cfg), gnl_path.Imit(cfg)]
        seen = {"codes": [], "out": [], "blank": [], "pulse": []}
        step_n = None
        for n, row in enumerate(eouts):
            cycle, sc, y1i, y1q, y5i, y5q, tmark, lost, blank0, blank1 = row
            pcycle, word, plost, s = epops[n]
            codes, wmark = unpack_word(word, en_l5)

            # The word accepted at sample edge s holds the codes driven for edge s - 2
            seen["codes"].append(codes)
            seen["out"].append((y1i, y1q, y5i, y5q))
            seen["blank"].append((blank0, blank1))
            seen["pulse"].append(bool(pulse_period) and (s - 2) % pulse_period < pulse_length)
            if step_size and step_n is None and s - 2 >= step_at:
                step_n = n
            if sc != n:
                chk.fail(f"epoch {epoch} output {n} at {cycle}: SC {sc}")
            if cycle - pcycle != 2:
                chk.fail(f"output at {cycle} is {cycle - pcycle} cycles after its pop")
            if n > 0 and cycle - eouts[n - 1][0] < 3:
                chk.fail(f"outputs at {eouts[n - 1][0]} and {cycle} closer than three cycles")
            exp1 = bands[0].output(codes[0], codes[1])
            exp5 = bands[1].output(codes[2], codes[3]) if en_l5 else [0, 0]
            blanks = [blank0, blank1]
            if blankers:
                blanks = [blankers[0].step(*exp1)[2], blankers[1].step(*exp5)[2]]
                if blanks[:1 + en_l5] != [blank0, blank1][:1 + en_l5]:
                    chk.fail(f"SC {sc}: blank decisions {[blank0, blank1]}, blanker model {blanks}")
            bands[0].sample(sc, codes[0], codes[1], blanks[0])
            if en_l5:
                bands[1].sample(sc, codes[2], codes[3], blanks[1])
            if [y1i, y1q] != exp1 or [y5i, y5q] != exp5:
                chk.fail(f"SC {sc}: output {[y1i, y1q, y5i, y5q]}, model {exp1 + exp5}")
            if tmark != wmark or lost != plost:
                chk.fail(f"SC {sc}: tmark {tmark} lost {lost}, word has {wmark} {plost}")
            marks_seen += tmark
            # Time mark exact to one sample: the edge at s - 2 carries the mark
            raw_edge = (s - 2 in offered and mark_at.get(s - 2, 0) == 1
                        and mark_at.get(s - 3, 0) == 0)
            if raw_edge and not tmark:
                chk.fail(f"SC {sc}: time mark edge at sample edge {s - 2} not flagged")
            marks_expected += int(raw_edge)

        for band in range(2 if en_l5 else 1):
            model = bands[band]
            all_windows += model.all_windows
            rows = [r for r in by_epoch_status.get(epoch, []) if r[1] == band]
            rtl = {
                "agc": dedupe([0] + [r[2] for r in rows]),
                "stuck": dedupe([(0, 0)] + [(r[3], r[4]) for r in rows]),
                "dc": dedupe([(0, 0)] + [(r[5], r[6]) for r in rows]),
                "hist": dedupe([tuple([0] * 8)] + [tuple(r[7:15]) for r in rows]),
                "escape": dedupe([0] + [r[15] for r in rows]),
            }
            for field, values in rtl.items():
                expected = dedupe(model.seq[field])
                if field == "stuck":
                    stuck_windows += sum(1 for v in expected if v[0])
                if values != expected[:len(values)] or len(expected) - len(values) > 2:
                    where = next((i for i, (a, b) in enumerate(zip(values, expected)) if a != b),
                                 min(len(values), len(expected)))
                    chk.fail(f"epoch {epoch} band {band} {field}: {len(values)} values, model "
                             f"{len(expected)}, first difference at {where}: "
                             f"{values[where] if where < len(values) else None} vs "
                             f"{expected[where] if where < len(expected) else None}")

        for band in range(2 if en_l5 else 1):
            if any(bands[band].escaped):
                escaped_bands.add(band)
            edge_windows.setdefault(band, set()).update(bands[band].window_counts & {0, 1})

        # Escape from blanking after the start of the epoch and after the DC step
        if recovery and not blanker:
            chk.fail("a recovery check needs the stand-in blanker")
        elif recovery and eouts:
            events = [0] + ([step_n] if step_n is not None else [])
            codes = np.array(seen["codes"], dtype=np.int64)
            out = np.array(seen["out"], dtype=np.int64)
            blank = np.array(seen["blank"], dtype=np.int64)
            for band in range(2 if en_l5 else 1):
                cfg = cfgs[band]
                for index, start in enumerate(events):
                    stop = events[index + 1] if index + 1 < len(events) else len(eouts)
                    error, noise, recovered, settle, distance = gnl_path.dc_recovery(
                        codes[:, 2 * band:2 * band + 2], out[:, 2 * band:2 * band + 2], blank[:, band],
                        bands[band].escaped, seen["pulse"], start, stop, blanker[0], blanker[1])
                    where = f"epoch {epoch} band {band} from SC {start}"
                    train = (pulse_length, pulse_period, distance) if pulse_period and pulse_length else None
                    try:
                        bound = gnl_path.event_bound(seen["pulse"], start, train, cfg["dc_shift"],
                                                     cfg["agc_win_log2"], cfg["blank_limit"], blanker[0],
                                                     blanker[1], error, noise)
                    except ValueError as reason:
                        bound = None
                        chk.fail(f"{where}: {reason}")
                    print(f"{where}: error {error:.0f} LSB, noise {noise:.0f} LSB, pulses {distance:.0f} LSB from "
                          f"the mean, recovered after {recovered} samples against a bound of {bound}, settled to "
                          f"half a step after {settle}")
                    if recovered is None or settle is None:
                        chk.fail(f"{where}: no recovery before SC {stop} (recovered {recovered}, settled {settle})")
                    elif bound is not None and recovered > bound:
                        chk.fail(f"{where}: recovered after {recovered} samples, bound {bound}")
                    if bound is not None and stop - start < 2 * bound:
                        chk.fail(f"{where}: the stretch of {stop - start} samples is too short for a bound of {bound}")

        # Pulses on a steady DC must leave the settled estimate alone
        if settled is not None and len(eouts) > settled:
            settle_cycle = eouts[settled][0]
            for band in range(2 if en_l5 else 1):
                seen = {(r[5], r[6]) for r in by_epoch_status.get(epoch, []) if r[1] == band and r[0] > settle_cycle}
                unheld = set(bands[band].unheld_dc[settled:])
                if len(seen) > 1:
                    chk.fail(f"epoch {epoch} band {band}: dc status took {len(seen)} values after SC {settled}, "
                             f"from {min(seen)} to {max(seen)}")
                if len(unheld) < 2:
                    chk.fail(f"epoch {epoch} band {band}: the pulses would not move a loop without the hold")
                print(f"epoch {epoch} band {band}: dc after SC {settled} {sorted(seen)}, "
                      f"a loop without the hold {min(unheld)} to {max(unheld)}")

    if marks_seen != marks_expected or marks_expected == 0:
        chk.fail(f"{marks_seen} time marks flagged, {marks_expected} expected")

    # 4. Events and the AGC word on the sample side
    if not en_l5 and (any(r[1] == 1 for r in status) or final[1] or final[3]):
        chk.fail("the L5 status or AGC word moved in an L1-only build")
    if final[0] != final[2] or final[1] != final[3]:
        chk.fail(f"sample-side AGC words {final[:2]} differ from the core's {final[2:]}")

    print(f"pushes {len(pushes)} pops {len(pops)} outputs {len(outs)} epochs {len(resets)} "
          f"restarts {len(restarts)} marks {marks_seen} all-sample windows {all_windows} "
          f"stuck windows {stuck_windows}")
    lost_count = sum(r[7] for r in outs)
    if "--want-lost" in sys.argv and lost_count == 0:
        chk.fail("no samples_lost event although the FIFO was driven into overflow")
    if "--want-lost" not in sys.argv and lost_count:
        chk.fail(f"{lost_count} samples_lost events at a sustainable rate")
    if "--want-escape" in sys.argv and escaped_bands != set(range(2 if en_l5 else 1)):
        chk.fail(f"the escape started only in bands {sorted(escaped_bands)}")
    if "--want-limit-windows" in sys.argv:
        for band, found in sorted(edge_windows.items()):
            print(f"band {band}: windows at the limit {'seen' if 0 in found else 'missing'}, "
                  f"one above it {'seen' if 1 in found else 'missing'}")
            if found != {0, 1}:
                chk.fail(f"band {band}: no window with a blanked count at the limit and one above it")
    if "--want-no-escape" in sys.argv and escaped_bands:
        chk.fail(f"the escape started in bands {sorted(escaped_bands)}")
    want_all = "--want-all-windows" in sys.argv
    if want_all and all_windows == 0:
        chk.fail("no window used the all-samples rule")
    for arg in sys.argv[1:]:
        if arg.startswith("--restarts="):
            if len(restarts) != int(arg.split("=")[1]):
                chk.fail(f"{len(restarts)} sample restarts reported, expected {arg.split('=')[1]}")
    if stuck_windows == 0:
        chk.fail("the stuck-bit flag never rose")
    if chk.errors:
        print(f"MODEL CHECK FAILED ({chk.errors} mismatches)")
        return 1
    print("MODEL CHECK PASSED")
    return 0


if __name__ == "__main__":
    sys.exit(main())
