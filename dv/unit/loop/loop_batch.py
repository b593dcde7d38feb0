"""The E1 tracking path of loop_model.py on NumPy arrays, one element per channel."""

import numpy as np

import loop_model as lm

MASK32 = (1 << 32) - 1
MASK48 = (1 << 48) - 1
LOG2_TABLE = np.array(lm.LOG2_TABLE, dtype=np.int64)

# Bounds as NumPy scalars, because np.clip and Python integers cost more per call than the arithmetic
MIN48, MAX48 = np.int64(lm.MIN48), np.int64(lm.MAX48)
HALF32, FULL32, HALF48, FULL48 = np.int64(1 << 31), np.int64(MASK32), np.int64(1 << 47), np.int64(MASK48)


def s48(x):
    return np.minimum(np.maximum(x, MIN48), MAX48)


def s32(x):
    return ((x + HALF32) & FULL32) - HALF32


def wrap48(x):
    return ((x + HALF48) & FULL48) - HALF48


def mul(a, b, shift):
    return s48((s32(a) * s32(b)) >> shift)


def msb(x):
    """Index of the top bit of x, for 0 < x < 2^53, where the float holds x exactly."""
    return np.frexp(np.asarray(x, dtype=np.float64))[1].astype(np.int64) - 1


def div(n, d):
    pos = d > 0
    d = np.where(pos, d, 1)
    a = np.minimum(np.abs(n), lm.MAX48)
    s = 31 - msb(d)
    up, down = np.maximum(s, 0), np.maximum(-s, 0)
    a2 = np.where(s >= 0, a << up, a >> down)
    d2 = np.where(s >= 0, d << up, d >> down)
    q = np.where(a >= d, 1 << 16, np.minimum((np.where(a >= d, 0, a2) << 16) // d2, 1 << 16))
    return np.where(pos, np.where(n < 0, -q, q), 0)


def log2q(x):
    pos = x > 0
    x = np.where(pos, x, 1)
    p = msb(x)
    f = ((x << (47 - p)) >> 31) & 0xFFFF
    return np.where(pos, (p << 16) + f + LOG2_TABLE[f >> 10], 0)


def cn0(num, den):
    ld = s48(log2q(np.where(num > 0, num, 1)) - log2q(np.where(den > 0, den, 1)))
    value = np.minimum(np.maximum(mul(ld, lm.DB_SCALE, 24) + 7680, 0), 65535)
    return np.where(num <= 0, 0, np.where(den <= 0, 65535, value))


def power(i, q):
    return s48(mul(i, i, 0) + mul(q, q, 0))


class E1Batch:
    """E1-B and E1-C channels of one band-0 model started together by a full reinit, with one loop
    configuration and the E1 globals. Every channel takes one dump per call, with the same quarter, and the
    words that only the status reads (amplitudes, sidelobe flag, move count, prompt) are left out."""

    WORDS = ("freq", "rate", "cbase", "pavg", "samp", "acc", "fll", "mu", "cn0", "lockm", "sync", "bin",
             "si", "sq", "wbp", "li", "lq", "psi", "psq", "bve", "bvl", "np4", "hd4", "bump", "sec", "scnt",
             "s0", "s1")

    def __init__(self, sig, cfg, sec_code, sec_len, jump_limit):
        self.sig = np.asarray(sig, dtype=np.int64)
        self.e1c = self.sig == lm.SIG_E1C
        self.cfg = dict(cfg)
        self.sec_code = sec_code & MASK32
        self.sec_len = sec_len
        self.jump_limit = jump_limit
        self.npow = 0

    def reinit(self, carr, code):
        carr = s32(np.asarray(carr, dtype=np.int64))
        code = np.asarray(code, dtype=np.int64) & MASK32
        zero = np.zeros(len(self.sig), dtype=np.int64)
        for name in self.WORDS:
            setattr(self, name, zero.copy())
        self.freq = carr << 8
        self.rate = carr.copy()
        self.cbase = s48(code - mul(carr, lm.AID_L1, 37))
        self.mu = zero - 1
        self.samp = zero + lm.SAMP_START
        self.npow = 0

    def locked(self):
        return (self.fll & 3) == lm.MODE_LOCK

    def dump(self, tap_i, tap_q, quarter, jump, jump_dir, sec_count):
        """One full dump per channel (taps as (channels, 7) arrays). Returns the update's carrier and code
        rates, its move request and direction, the secondary word that the update reports, and the correlation
        record's lock flag and C/N0."""
        cfg = self.cfg
        ip, qp = tap_i[:, lm.TAP_P], tap_q[:, lm.TAP_P]
        moved = jump != 0

        # Signal power and amplitude
        pp = power(ip, qp)
        self.npow = min(self.npow + 1, 64)
        shift = min(int(log2q(np.array([self.npow]))[0]) >> 16, 6)
        self.pavg = s48(self.pavg + (s48(pp - self.pavg) >> shift))
        nz = lm.NZ_E1 << 8
        spow = np.maximum(s48(self.pavg - nz), nz >> 2)
        a2 = mul(self.samp, self.samp, 0)
        self.samp = s48(self.samp + mul(self.samp, div(s48(spow - a2), wrap48(a2 << 1)), 16))

        # Carrier loop, which never pulls in on E1
        dec = s48(self.psi + ip)
        qs = np.where(dec < 0, -qp, qp)
        ep = mul(div(qs, wrap48(self.samp << 1)), lm.INV_PI, 16)
        mode = self.fll & 3
        weak = (self.fll >> 2) & 1
        gone = (self.fll >> 3) & 1
        cnt = (self.fll >> 8) & 31
        mode = np.where(mode == lm.MODE_PULL, lm.MODE_WAIT, mode)
        t1 = np.where(gone != 0, 0, mul(cfg["pll_k1"], ep, 12))
        t2 = np.where(gone != 0, 0, mul(cfg["pll_k2"], ep, 12))
        self.acc = np.where((mode == lm.MODE_LOCK) & (weak == 0), s48(self.acc + t2), self.acc)
        self.freq = s48(s48(self.freq + t2) + (self.acc >> 6))
        r = np.minimum(np.maximum(s48((self.freq >> 8) + t1), -HALF32), HALF32 - 1)
        self.rate = r
        self.fll = mode + (weak << 2) + (gone << 3) + (cnt << 8)

        # Code loop
        pe = power(tap_i[:, lm.TAP_E], tap_q[:, lm.TAP_E])
        pl = power(tap_i[:, lm.TAP_L], tap_q[:, lm.TAP_L])
        dd = mul(div(s48(pe - pl), wrap48(spow << 3)), lm.DISC_E1, 16)
        aid = mul(r, lm.AID_L1, 37)
        hold = (gone != 0) | moved
        code = s48(s48(aid + self.cbase) + np.where(hold, 0, mul(cfg["dll_k1"], dd, 8)))
        code = np.minimum(np.maximum(code, 0), FULL32)

        # Symbol timing from the quarter index, then the secondary wipe once the offset is known
        fresh = (self.sync & 32) == 0
        self.sync = np.where(fresh, 32 + (self.sig << 7) + ((self.bin - quarter) % 20), self.sync)
        ph = self.bin - (self.sync & 31)
        ph = np.where(ph < 0, ph + 20, ph)

        # Dumps missed since the last one taken, from the quarter index
        missed = (quarter - ph) % 4
        self.bin = (self.bin + missed) % 20
        lost_period = missed > quarter
        self.psi = np.where(lost_period, 0, self.psi)
        self.psq = np.where(lost_period, 0, self.psq)
        lost_block = ph + missed >= 20
        for name in ("si", "sq", "wbp", "bve", "bvl", "np4", "hd4"):
            setattr(self, name, np.where(lost_block, 0, getattr(self, name)))
        ph = (ph + missed) % 20
        known = self.e1c & ((self.sec & lm.SEC_KNOWN) != 0)
        j = sec_count + (self.sec & 31)
        j = np.where(j >= self.sec_len, j - self.sec_len, j)
        flip = known & (((self.sec_code >> np.minimum(np.maximum(j, 0), 63)) & 1) != 0)
        ipw = np.where(flip, -ip, ip)
        qpw = np.where(flip, -qp, qp)

        # Block sums, left alone by a reported move
        keep = ~moved
        self.si = np.where(keep, s48(self.si + ipw), self.si)
        self.sq = np.where(keep, s48(self.sq + qpw), self.sq)
        self.wbp = np.where(keep, s48(self.wbp + pp), self.wbp)
        self.psi = np.where(keep, s48(self.psi + ip), self.psi)
        self.psq = np.where(keep, s48(self.psq + qp), self.psq)
        self.bve = np.where(keep, s48(self.bve + power(tap_i[:, 1], tap_q[:, 1])), self.bve)
        self.bvl = np.where(keep, s48(self.bvl + power(tap_i[:, 5], tap_q[:, 5])), self.bvl)
        if quarter == 3:
            pi4, pq4 = self.psi >> 4, self.psq >> 4
            self.np4 = s48(self.np4 + s48(mul(pi4, pi4, 0) + mul(pq4, pq4, 0)))
            self.hd4 = s48(self.hd4 + s48(mul(pi4, pi4, 0) - mul(pq4, pq4, 0)))
        self.li = np.where(ph == 9, self.si, self.li)
        self.lq = np.where(ph == 9, self.sq, self.lq)

        # Block end
        jmp = np.zeros_like(r)
        jdir = np.zeros_like(r)
        end = ph == 19
        if end.any():
            jmp, jdir = self._block_end(end, known, nz)

        # Secondary search, one step per code period
        if quarter == 3:
            if self.sec_len >= 2:
                search = self.e1c & ((self.sec & lm.SEC_KNOWN) == 0)
                if search.any():
                    self._sec_step(search, (self.psi < 0).astype(np.int64), sec_count, ph)
            self.psi = np.zeros_like(self.psi)
            self.psq = np.zeros_like(self.psq)

        self.bin = np.where(self.bin + 1 == 20, 0, self.bin + 1)
        return r, code, jmp, jdir, self.sec.copy(), self.locked(), self.cn0.copy()

    def _block_end(self, end, known, nz):
        # Code periods combined non-coherently outside a known secondary code
        wb = self.wbp >> 8
        n4 = div(self.np4, wrap48(wb << 2))
        npk_a = np.maximum(s48(mul(n4, lm.NP4_SLOPE, 16) - lm.NP4_BASE), 0)
        lk_a = div(self.hd4, self.np4)

        # Coherent over the block with the secondary code wiped
        ni, nq = self.si >> 4, self.sq >> 4
        wb20 = s48(wrap48(wb << 4) + wrap48(wb << 2))
        npk_b = div(s48(mul(ni, ni, 0) + mul(nq, nq, 0)), wb20)
        ai, aq = self.li >> 4, self.lq >> 4
        bi, bq = s48(self.si - self.li) >> 4, s48(self.sq - self.lq) >> 4
        hd = s48(s48(mul(ai, ai, 0) - mul(aq, aq, 0)) + s48(mul(bi, bi, 0) - mul(bq, bq, 0)))
        hp = s48(s48(mul(ai, ai, 0) + mul(aq, aq, 0)) + s48(mul(bi, bi, 0) + mul(bq, bq, 0)))
        lk_b = div(hd, hp)

        npk = np.where(known, npk_b, npk_a)
        lk = np.where(known, lk_b, lk_a)
        mu = np.where(self.mu < 0, npk, s48(self.mu + (s48(npk - self.mu) >> 3)))
        self.mu = np.where(end, mu, self.mu)
        m20 = s48(wrap48(self.mu << 4) + wrap48(self.mu << 2))
        self.cn0 = np.where(end, cn0(m20 - 65536, 1310720 - m20), self.cn0)
        self.lockm = np.where(end, s48(self.lockm + (s48(lk - self.lockm) >> 2)), self.lockm)

        # Carrier mode
        thr = self.cfg["lock_thresh"]
        weak = (self.wbp < s48(s48(wrap48(nz << 4) + wrap48(nz << 3)) + nz)).astype(np.int64)
        gone = weak & ((self.fll >> 2) & 1)
        mode = self.fll & 3
        cnt = (self.fll >> 8) & 31
        drop = (mode == lm.MODE_LOCK) & (self.lockm < (thr >> 1))
        pull_up = (mode == lm.MODE_PULL) & (self.lockm > thr + (thr >> 1))
        wait = (mode != lm.MODE_LOCK) & (mode != lm.MODE_PULL)
        wait_up = wait & (self.lockm > thr)
        count = wait & ~wait_up & (weak == 0)
        mode = np.where(drop, lm.MODE_WAIT, np.where(pull_up | wait_up, lm.MODE_LOCK, mode))
        cnt = np.where(drop, 0, np.where(count, cnt + 1, cnt))
        self.fll = np.where(end, mode + (weak << 2) + (gone << 3) + (cnt << 8), self.fll)

        # Move counter, which steps only at a locked block end
        step = end & self.locked()
        up = np.maximum(self.bve, self.bvl) > self.wbp
        bump = np.where(up, np.minimum(self.bump + 1, lm.BUMP_MAX), np.maximum(self.bump - 1, 0))
        self.bump = np.where(step, bump, self.bump)
        jmp = step & (self.jump_limit != 0) & (self.bump >= self.jump_limit)
        jdir = np.where(self.bve > self.bvl, lm.JUMP_EARLY, lm.JUMP_LATE)
        self.bump = np.where(jmp, 0, self.bump)
        for name in ("bve", "bvl", "np4", "hd4", "si", "sq", "wbp"):
            setattr(self, name, np.where(end, 0, getattr(self, name)))
        return jmp.astype(np.int64), np.where(jmp, jdir, lm.JUMP_EARLY)

    def _sec_step(self, search, b, k, ph):
        ls = self.sec_len
        mask = (1 << ls) - 1
        cd = self.sec_code & mask
        m = ((cd >> k) | (cd << (ls - k))) & mask
        a = np.where(b != 0, m, mask - m)
        first = self.scnt == 0
        s0 = np.where(first, mask, self.s0) & a
        s1 = np.where(first, mask, self.s1) & (mask - a)
        scnt = np.minimum(self.scnt + 1, lm.SEC_SEARCH)
        x = s0 | s1
        o = log2q(x) >> 16
        scnt = np.where(x == 0, 0, scnt)
        found = (x != 0) & (scnt == lm.SEC_SEARCH) & (ph == 19) & (x == (1 << np.minimum(np.maximum(o, 0), 62)))
        self.s0 = np.where(search, s0, self.s0)
        self.s1 = np.where(search, s1, self.s1)
        self.scnt = np.where(search, scnt, self.scnt)
        self.sec = np.where(search & found, lm.SEC_KNOWN + o, self.sec)
