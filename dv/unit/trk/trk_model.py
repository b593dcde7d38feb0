"""Bit-exact transaction model of gnl_trk, one channel at a time."""

M32 = (1 << 32) - 1
NUM_TAPS = 7
TAP_MAX = (1 << 23) - 1
TAP_MIN = -(1 << 23)
HALF_SC = {0: 10, 1: 2}

CMT_CFG, CMT_NCO, CMT_START, CMT_DISABLE = 0, 1, 2, 3
SIG_CA, SIG_E1B, SIG_E1C = 0, 1, 2
JUMP_EARLY, JUMP_LATE = 0, 1
JUMP_RATE = 524801
E1_DUMP_CHIPS = 1023


def table_value(k):
    import math
    return int(round(7.5 * math.cos(2 * math.pi * (k + 0.5) / 64)))


COS = [table_value(k) for k in range(64)]
SIN = [COS[(k - 16) % 64] for k in range(64)]


def signed(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


def level(sign, mag, blank):
    if blank:
        return 0
    v = 2 * mag + 1
    return -v if sign else v


def reciprocal(rate):
    """Normalized reciprocal of a code rate: (rec, shift)."""
    if rate == 0:
        return 0, 0
    shift = 32 - rate.bit_length()
    top = ((rate << shift) & M32) >> 16
    return ((1 << 31) - 1) // top, shift


def weight(over, rec, shift):
    top = ((over << shift) & M32) >> 16
    return min(32, (top * rec + (1 << 25)) >> 26)


def sat(v):
    return max(TAP_MIN, min(TAP_MAX, v))


class Channel:
    """Active state of one channel, as held in the state RAM."""

    def __init__(self, ch, band, code, en_mpmon=True, sec_len=0):
        self.ch = ch
        self.band = band
        self.code = code
        self.en_mpmon = en_mpmon
        self.sec_len = sec_len
        self.enabled = False
        self.gen = 0
        self.pending_cmt = None
        self.pending_upd = None
        self.pointer = 0
        self.dumps = []
        self.meas = []
        self.done = []
        self.epochs = {"split": 0, "boundary": 0}
        self.quarters = {}
        self.replica = {}
        self.owed = 0

    def reset(self):
        self.enabled = False
        self.gen = 0
        self.pending_cmt = None
        self.pending_upd = None
        self.owed = 0

    # Pending configuration, as written between two services. A disable
    # replaces whatever commit is pending, and on an idle channel it completes
    # at once and drops a start that still waits for its pair.
    def commit(self, kind, gen, cfg=None, nco=None, start_sc=0):
        if kind == CMT_START or self.enabled:
            self.pending_cmt = dict(kind=kind, gen=gen, cfg=cfg, nco=nco, start_sc=start_sc)
            return "pending"
        self.gen = gen
        self.pending_cmt = None
        self.pending_upd = None
        self.owed = 0
        self.done.append(gen)
        return "done"

    def update(self, gen, carr_rate, code_rate, jump=0, jump_dir=0, sec_known=0, sec_offset=0):
        if not self.enabled or gen != self.gen:
            return "dropped"
        self.pending_upd = dict(gen=gen, carr_rate=carr_rate, code_rate=code_rate, jump=jump, jump_dir=jump_dir,
                                sec_known=sec_known, sec_offset=sec_offset)
        late = self.owed >= 2
        self.owed = max(0, self.owed - 1)
        return "late" if late else "stored"

    def e1(self):
        return self.band == 0 and self.en_mpmon and self.cfg.get("sig", SIG_CA) in (SIG_E1B, SIG_E1C)

    def sig(self):
        return self.cfg.get("sig", SIG_CA) if self.e1() else SIG_CA

    def moved_rate(self, rate, move, direction):
        if not move:
            return rate
        return (rate + (JUMP_RATE if direction == JUMP_EARLY else -JUMP_RATE)) & M32

    def _start(self, cmt):
        nco = cmt["nco"]
        self.enabled = True
        self.gen = cmt["gen"]
        self.carr_phase = nco["carr_phase"] & M32
        self.carr_cycles = 0
        self.code_chip = 0
        self.code_frac = nco["code_frac"] & M32
        self.carr_rate = nco["carr_rate"] & M32
        self.code_rate = nco["code_rate"] & M32
        self.win = [0, 0, 0, 0]
        self.win_valid = [0, 0, 0, 0]
        self.debt = 3
        self.ms_count = 0
        self.partial = 1
        self.cfg = dict(cmt["cfg"])
        self.tap_i = [0] * NUM_TAPS
        self.tap_q = [0] * NUM_TAPS
        self.pointer = 0
        self.pending_upd = None
        self.owed = 0
        self.quarter = 0
        self.sec_count = 0
        self.move = 0
        self.move_dir = JUMP_EARLY
        self.sec_known = 0
        self.sec_offset = 0

    def service(self, pair, sc, meas_sc=None):
        """One pair of this channel's band. pair = ((i_s, i_m, q_s, q_m, blank) x 2)."""
        cmt = self.pending_cmt
        if cmt is not None and cmt["kind"] == CMT_START and sc >= cmt["start_sc"]:
            self._start(cmt)
            self.pending_cmt = None
            self.done.append(cmt["gen"])
            cmt = None
        elif cmt is not None and cmt["kind"] == CMT_DISABLE:
            if meas_sc is not None and sc == meas_sc:
                self._meas()
            self.enabled = False
            self.gen = cmt["gen"]
            self.pending_cmt = None
            self.pending_upd = None
            self.owed = 0
            self.done.append(cmt["gen"])
            return
        if not self.enabled:
            return
        if meas_sc is not None and sc == meas_sc:
            self._meas()

        # Candidate configuration for an epoch in this pair
        nco_cmt = cmt is not None and cmt["kind"] == CMT_NCO
        cfg_cmt = cmt is not None and cmt["kind"] == CMT_CFG
        gen_after = cmt["gen"] if (nco_cmt or cfg_cmt) else self.gen
        upd = self.pending_upd
        upd_ok = upd is not None and not nco_cmt and upd["gen"] == gen_after
        if nco_cmt:
            carr_new, code_new = cmt["nco"]["carr_rate"] & M32, cmt["nco"]["code_rate"] & M32
        elif upd_ok:
            carr_new, code_new = upd["carr_rate"] & M32, upd["code_rate"] & M32
        else:
            carr_new, code_new = self.carr_rate, self.code_rate
        cfg_new = cmt["cfg"] if cfg_cmt else self.cfg
        move_new = int(bool(upd_ok and upd.get("jump", 0)))
        move_dir_new = upd.get("jump_dir", JUMP_EARLY) if move_new else JUMP_EARLY

        # Moved rates step the phase, the applied rates give the weights
        L = self.cfg["code_len"]
        e1 = self.e1()
        bound = E1_DUMP_CHIPS * (self.quarter + 1) if e1 and self.quarter < 3 else L
        f0 = self.code_frac
        r = self.moved_rate(self.code_rate, self.move, self.move_dir)
        rn = self.moved_rate(code_new, move_new, move_dir_new)
        f1 = f0 + r
        f2 = f0 + 2 * r
        f2n = f0 + r + rn
        c = self.code_chip
        split = (f1 >> 32) == 1 and c == bound - 1
        boundary = (not split) and ((c == bound - 1 and (f2 >> 32) != 0) or (c == bound - 2 and (f2 >> 32) == 2))
        epoch = split or boundary
        adv = (f2n >> 32) if split else (f2 >> 32)
        fetch = min(2, self.debt + adv)
        chips = [self.code[self.pointer % len(self.code)], self.code[(self.pointer + 1) % len(self.code)]]
        self.pointer = (self.pointer + fetch) % len(self.code)

        cr = signed(self.carr_rate, 32)
        crn = signed(carr_new, 32)
        th0 = self.carr_phase
        th1 = (th0 + cr) & M32
        th_next_full = th0 + cr + (crn if split else cr)
        g1 = f2n if split else f2

        # Window extended by the fetched chips
        ext = list(self.win) + [0, 0]
        ext_v = list(self.win_valid) + [0, 0]
        first = 4 - self.debt
        for j in range(fetch):
            ext[first + j] = chips[j]
            ext_v[first + j] = 1

        rates = [reciprocal(self.code_rate), reciprocal(code_new if split else self.code_rate)]
        levels = []
        for s in range(2):
            i_s, i_m, q_s, q_m, blank = pair[s]
            levels.append((level(i_s, i_m, blank), level(q_s, q_m, blank)))
        thetas = [th0, th1]
        wiped = []
        for s in range(2):
            k = thetas[s] >> 26
            i, q = levels[s]
            wiped.append((i * COS[k] + q * SIN[k], q * COS[k] - i * SIN[k]))

        contrib = [[(0, 0), (0, 0)] for _ in range(NUM_TAPS)]
        for t in range(NUM_TAPS):
            if not self.en_mpmon and t not in (2, 3, 4):
                continue
            off = max(-256, min(256, signed(self.cfg["tap_off"][t], 10)))
            u0 = ((f0 >> 24) + off) >> 8
            v0 = (f1 >> 24) + off
            v1 = (g1 >> 24) + off
            iv0 = v0 >> 8
            iv1 = v1 >> 8
            if e1:
                spec = [self._boc_tap(f0, f1, off), self._boc_tap(f1, g1, off)]
            else:
                spec = [
                    (u0 + 1, iv0 != u0, ((v0 & 0xFF) << 24) | (f1 & 0xFFFFFF)),
                    (iv0 + 1, iv1 != iv0, ((v1 & 0xFF) << 24) | (g1 & 0xFFFFFF)),
                ]
            for s in range(2):
                if e1:
                    idx, edge, over, flip, second = spec[s]
                else:
                    idx, edge, over = spec[s]
                    flip, second = 0, 1
                m = weight(over, rates[s][0], rates[s][1]) if edge else 0
                a = ext[idx] ^ flip
                if second:
                    b, b_valid = ext[idx + 1], ext_v[idx + 1]
                else:
                    b, b_valid = ext[idx] ^ 1, ext_v[idx]
                usable = ext_v[idx] and (m == 0 or b_valid)
                h = 16 if (m == 0 or a == b) else 16 - m
                if not usable:
                    h = 0
                if e1:
                    self._replica_case(t, off, edge, second, a == b, m, ext_v[idx], b_valid)
                fac = -h if a else h
                contrib[t][s] = (wiped[s][0] * fac, wiped[s][1] * fac)

        dump = None
        for t in range(NUM_TAPS):
            ci = contrib[t][0][0] + (0 if split else contrib[t][1][0])
            cq = contrib[t][0][1] + (0 if split else contrib[t][1][1])
            di, dq = sat(self.tap_i[t] + ci), sat(self.tap_q[t] + cq)
            if not epoch:
                self.tap_i[t], self.tap_q[t] = di, dq
            else:
                if dump is None:
                    dump = dict(ch=self.ch, gen=self.gen, band=self.band, partial=self.partial, sig=self.sig(),
                                quarter=self.quarter, jump=self.move, jump_dir=self.move_dir if self.move else 0,
                                sec_count=self.sec_count,
                                sc=sc + (HALF_SC[self.band] if split else 2 * HALF_SC[self.band]),
                                ms_count=self.ms_count,
                                carr_phase=(th1 if split else (th0 + 2 * cr) & M32),
                                code_frac=(f1 if split else f2) & M32,
                                tap_i=[0] * NUM_TAPS, tap_q=[0] * NUM_TAPS)
                dump["tap_i"][t], dump["tap_q"][t] = di, dq
                self.tap_i[t] = contrib[t][1][0] if split else 0
                self.tap_q[t] = contrib[t][1][1] if split else 0

        # Step the state
        self.code_frac = (f2n if split else f2) & M32
        self.carr_phase = th_next_full & M32
        self.carr_cycles = (self.carr_cycles + (th_next_full >> 32)) & M32
        self.win = ext[adv:adv + 4]
        self.win_valid = ext_v[adv:adv + 4]
        self.debt = self.debt + adv - fetch
        chip = c + adv
        self.code_chip = chip - L if chip >= L else chip
        if epoch:
            if not self.partial:
                self.owed = min(3, self.owed + 1)
            kind = "split" if split else "boundary"
            self.epochs[kind] += 1
            self.quarters[(self.quarter, kind)] = self.quarters.get((self.quarter, kind), 0) + 1
            self.dumps.append(dump)
            self.carr_rate, self.code_rate = carr_new, code_new
            self.move, self.move_dir = move_new, move_dir_new
            if upd_ok:
                self.sec_known, self.sec_offset = upd.get("sec_known", 0), upd.get("sec_offset", 0)
            if e1 and self.quarter == 3 and self.sig() == SIG_E1C:
                step = self.sec_count + 1
                self.sec_count = 0 if step >= self.sec_len else step
            self.quarter = self.quarter + 1 if e1 and self.quarter < 3 else 0
            if cfg_cmt or nco_cmt:
                self.gen = cmt["gen"]
                self.pending_cmt = None
                self.done.append(cmt["gen"])
                # The updates still owed carry the old generation and are never stored
                self.owed = 0
            self.cfg = dict(cfg_new)
            self.ms_count = (self.ms_count + 1) & M32
            self.partial = 0
            self.pending_upd = None

    def _replica_case(self, t, off, edge, chip_edge, same, m, a_valid, b_valid):
        """Which E1 replica rule one tap's sample took, with the weights seen for each kind of edge."""
        if not a_valid:
            label = "a invalid"
        elif not b_valid:
            label = "b invalid, edge" if edge else "b invalid, no edge"
        elif not edge:
            label = "no edge"
        elif not chip_edge:
            label = "mid-chip edge"
        else:
            label = "chip edge, equal chips" if not same else "chip edge, differing chips"
        seen = self.replica.setdefault((t, off), {})
        seen.setdefault(label, set()).add(m)

    @staticmethod
    def _boc_tap(start, end, off):
        """Half-chip index, edge, overlap, first-bit flip and which chip gives the second bit."""
        p_start = (start >> 24) + off
        p_end = (end >> 24) + off
        half = (p_start >> 7) & 1
        edge = (p_end >> 7) != (p_start >> 7)
        over = ((p_end & 0x7F) << 24) | (end & 0xFFFFFF)
        return (p_start >> 8) + 1, edge, over, half, half

    def _meas(self):
        known = self.enabled and self.sig() == SIG_E1C and self.sec_known
        chip = 0
        if known:
            chip = self.sec_count + self.sec_offset
            if chip >= self.sec_len:
                chip -= self.sec_len
            chip &= 31
        self.meas.append(dict(ch=self.ch, gen=self.gen, band=self.band, code_chip=self.code_chip,
                              code_frac=self.code_frac, carr_phase=self.carr_phase,
                              carr_cycles=self.carr_cycles, carr_rate=self.carr_rate,
                              code_rate=self.moved_rate(self.code_rate, self.move, self.move_dir),
                              ms_count=self.ms_count, sig=self.sig(), sec_known=int(bool(known)),
                              sec_chip=chip))
