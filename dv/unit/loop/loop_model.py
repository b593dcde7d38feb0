"""Bit-exact model of the gnl_loop arithmetic, written from doc/spec/loop.rst."""

import math

DW = 48
MAX48 = (1 << 47) - 1
MIN48 = -(1 << 47)

AID_L1 = 89246074
AID_L5 = 1195121335
SEED_SCALE = 320728077
MS_RECIP = 859833141
DOPP_STEP = 130150524
DB_SCALE = 197283
MOD20_RECIP = 52429
NH20 = [0, 0, 0, 0, 0, 1, 0, 0, 1, 1, 0, 1, 0, 1, 0, 0, 1, 1, 1, 0]
BS_COUNT = 32
NH_COUNT = 3
NH_MASK = 0xFFFFF
NH_HIST = (0x04D4E, 0xFB2B1)
NZ = (4564403, 20817815)
NZ_E1 = 3735270
DISC_E1 = 14762
SIG_CA, SIG_E1B, SIG_E1C = 0, 1, 2
JUMP_EARLY, JUMP_LATE = 0, 1
BUMP_MAX = 15
JUMPS_MAX = 65535
SEC_KNOWN = 32
SEC_SEARCH = 32
JUMP_LIMIT_RESET = 6
NP4_SLOPE = 83012
NP4_BASE = 17476
SAMP_START = 4096
INV_PI = 20861
ELAPSED_MAX = (1 << 28) - 1

# Carrier modes and the pull-in schedule
MODE_WAIT, MODE_PULL, MODE_LOCK = 0, 1, 2
PULL_LONG_SUMS = 192
PULL_LAST_BLOCK = 119
WAIT_BLOCKS = 25
PULL_LOCKED_STAGE = 5
HALF_CYCLE = 32768

ATAN_TABLE = [round(math.atan(2.0 ** -i) / (2 * math.pi) * 2 ** 20) for i in range(16)]
LOG2_TABLE = [round(2 ** 16 * (math.log2(1 + (i + 0.5) / 64) - (i + 0.5) / 64)) for i in range(64)]
KINV = 39797

TAP_E, TAP_P, TAP_L = 2, 3, 4


# The helpers below run for every dump of every test, so they compare and mask rather than call max and min
def sat(x, bits):
    hi = (1 << (bits - 1)) - 1
    if x > hi:
        return hi
    if x < -hi - 1:
        return -hi - 1
    return x


def satu(x, bits):
    if x < 0:
        return 0
    hi = (1 << bits) - 1
    return hi if x > hi else x


def s48(x):
    if x > MAX48:
        return MAX48
    if x < MIN48:
        return MIN48
    return x


def wrap48(x):
    return ((x + (1 << 47)) & ((1 << 48) - 1)) - (1 << 47)


def s32(x):
    """Low 32 bits as a signed value, as the multiplier reads its operands."""
    return ((x + 0x80000000) & 0xFFFFFFFF) - 0x80000000


def mul(a, b, shift):
    x = ((((a + 0x80000000) & 0xFFFFFFFF) - 0x80000000) * (((b + 0x80000000) & 0xFFFFFFFF) - 0x80000000)) >> shift
    if x > MAX48:
        return MAX48
    if x < MIN48:
        return MIN48
    return x


def mull(a, b):
    return wrap48(s32(a) * s32(b))


def msb(x):
    return x.bit_length() - 1


def _cordic(x, y):
    if x == 0 and y == 0:
        return 0, 0
    p = msb(abs(x) | abs(y))
    if p > 21:
        s = p - 21
        xn, yn = x >> s, y >> s
    else:
        s = -(21 - p)
        xn, yn = x << (21 - p), y << (21 - p)
    z = 0
    for i in range(16):
        if yn >= 0:
            xn, yn, z = xn + (yn >> i), yn - (xn >> i), z + ATAN_TABLE[i]
        else:
            xn, yn, z = xn - (yn >> i), yn + (xn >> i), z - ATAN_TABLE[i]
    angle = z >> 4
    m = (xn * KINV) >> 16
    if s >= 0:
        mag = m << s
    else:
        mag = m >> (-s)
    return angle, min(mag, MAX48)


def fold(x, y):
    """Costas fold applied before the CORDIC: negate both when x < 0."""
    if x < 0:
        return min(-x, MAX48), min(-y, MAX48)
    return x, y


def atan2c(x, y):
    return _cordic(*fold(x, y))


def div(n, d):
    if d <= 0:
        return 0
    a = min(abs(n), MAX48)
    if a >= d:
        q = 1 << 16
    else:
        s = 31 - msb(d)
        if s >= 0:
            a2, d2 = a << s, d << s
        else:
            a2, d2 = a >> (-s), d >> (-s)
        q = (a2 << 16) // d2
        q = min(q, 1 << 16)
    return -q if n < 0 else q


def log2q(x):
    if x <= 0:
        return 0
    p = msb(x)
    f = ((x << (47 - p)) >> 31) & 0xFFFF
    return (p << 16) + f + LOG2_TABLE[f >> 10]


def tap(d, k):
    return d["tap_i"][k], d["tap_q"][k]


class Channel:
    def __init__(self):
        self.reinit(0, 0, 0, 0, sweep=True)
        self.sync = 0
        self.conf = 0

    def reinit(self, gen, carr, code, band, sweep=False):
        self.gen = gen
        self.freq = carr << 8
        self.rate = carr
        aid = mul(carr, AID_L5 if band else AID_L1, 37)
        self.cbase = s48(code - aid)
        self.dlld = 0
        self.pi = 0
        self.pq = 0
        self.bin = 0
        self.hist = [0] * 24
        self.si = self.sq = self.wbp = 0
        self.mu = -1
        self.cn0 = 0
        self.lockm = 0
        self.false = 0
        self.slips = 0
        self.hs = self.hm = self.ha = 0
        self.amp = [0] * 7
        self.lastsc = 0
        self.acc = 0
        self.pavg = 0
        self.npow = 0
        self.samp = SAMP_START
        self.lastfrac = 0
        self.nhs = 0
        self.fcnt = 0
        self.fcr = self.fdt = 0
        self.fsi = self.fsq = 0
        self.fpi = self.fpq = 0
        self.li = self.lq = 0

        # E1 words, kept where C/A keeps its hand-off, half-cycle and pull-in state
        self.s0 = self.s1 = self.secchip = 0
        self.bump = self.jumps = self.sec = 0
        self.scnt = 0
        self.bve = self.bvl = 0
        self.psi = self.psq = 0
        self.np4 = self.hd4 = 0
        if sweep:
            self.sync = 0
            self.conf = 0
            self.fll = 0
        else:
            self.fll = MODE_PULL if getattr(self, "conf", 0) & 32 else MODE_WAIT
            sync = getattr(self, "sync", 0)
            self.sync = (sync & 63) if sync & 64 else 0
            conf = getattr(self, "conf", 0)
            self.conf = (16 | (conf & 7)) if conf & 32 else 0


class LoopModel:
    def __init__(self, num_l1=48, num_l5=24, en_l5=True, en_mpmon=True):
        self.num_l1 = num_l1
        self.num_ch = num_l1 + (num_l5 if en_l5 else 0)
        self.en_l5 = en_l5
        self.en_mpmon = en_mpmon
        self.ch = [Channel() for _ in range(self.num_ch)]
        self.cfg = [dict(pll_k1=0, pll_k2=0, fll_k1=0, dll_k1=0, alpha_log2=0,
                         lock_thresh=0, fll_en=0) for _ in range(self.num_ch)]
        self.sec_code = 0
        self.sec_len = 0
        self.jump_limit = JUMP_LIMIT_RESET
        # Generation of each channel's last full reinit
        self.gen_base = [0] * self.num_ch

    def globals(self, sec_code, sec_len, jump_limit):
        self.sec_code = sec_code & 0xFFFFFFFF
        self.sec_len = sec_len
        self.jump_limit = jump_limit

    def band(self, ch):
        return 1 if ch >= self.num_l1 else 0

    # Host-side events
    def lcfg(self, ch, cfg):
        self.cfg[ch] = dict(cfg)

    def reinit(self, ch, gen, carr, code):
        self.ch[ch].reinit(gen, s32(carr), code & 0xFFFFFFFF, self.band(ch))
        self.gen_base[ch] = gen

    def keep(self, ch, gen):
        """Keep reinit of a configuration commit: only the generation moves on."""
        self.ch[ch].gen = gen

    def stale(self, ch, gen):
        """A dump is current when its generation lies from the last full reinit's to the channel's."""
        base = self.gen_base[ch]
        return (gen - base) % 16 > (self.ch[ch].gen - base) % 16

    def locked(self, ch):
        return int(self.ch[ch].fll & 3 == MODE_LOCK)

    # One dump, returns a dict of outputs
    def dump(self, d):
        out = {"upd": None, "confirm": None}
        c = self.ch[d["ch"]]
        cfg = self.cfg[d["ch"]]
        band = self.band(d["ch"])
        if self.stale(d["ch"], d["gen"]) or d["partial"]:
            out["corr"] = (self.locked(d["ch"]), c.cn0)
            return out
        ip, qp = tap(d, TAP_P)
        locked_old = self.locked(d["ch"])
        sig = d.get("sig", SIG_CA)
        e1 = sig in (SIG_E1B, SIG_E1C)
        e1c = sig == SIG_E1C
        quarter = d.get("quarter", 0)
        moved = d.get("jump", 0)

        # Signal power and amplitude
        pp = s48(mul(ip, ip, 0) + mul(qp, qp, 0))
        c.npow = min(c.npow + 1, 64)
        sh = min(log2q(c.npow) >> 16, 6)
        c.pavg = s48(c.pavg + (s48(pp - c.pavg) >> sh))
        nz = (NZ_E1 if e1 else NZ[band]) << 8
        spow = max(s48(c.pavg - nz), nz >> 2)
        a2 = mul(c.samp, c.samp, 0)
        c.samp = s48(c.samp + mul(c.samp, div(s48(spow - a2), wrap48(a2 << 1)), 16))

        # Carrier loop
        _, magp = atan2c(ip, qp)
        dec = s48(c.psi + ip) if e1 else ip
        qs = -qp if dec < 0 else qp
        ep = mul(div(qs, wrap48(c.samp << 1)), INV_PI, 16)
        mode = c.fll & 3
        weak = (c.fll >> 2) & 1
        gone = (c.fll >> 3) & 1
        cnt = (c.fll >> 8) & 31
        if mode == MODE_PULL and (not cfg["fll_en"] or e1):
            mode = MODE_WAIT
        t1 = 0 if gone else mul(cfg["pll_k1"], ep, 12)
        t2 = 0 if gone else mul(cfg["pll_k2"], ep, 12)
        if mode == MODE_LOCK and not weak:
            c.acc = s48(c.acc + t2)
        c.freq = s48(s48(c.freq + t2) + (c.acc >> 6))
        if mode == MODE_PULL:
            mode, cnt = self._pull_in(c, cfg, ip, qp, weak, mode, cnt)
        r = sat(s48((c.freq >> 8) + t1), 32)
        c.rate = r
        c.fll = mode + (weak << 2) + (gone << 3) + (cnt << 8)

        # Code loop
        ie, qe = tap(d, TAP_E)
        il, ql = tap(d, TAP_L)
        pe = s48(mul(ie, ie, 0) + mul(qe, qe, 0))
        pl = s48(mul(il, il, 0) + mul(ql, ql, 0))
        dd = div(s48(pe - pl), wrap48(spow << 3))
        if e1:
            dd = mul(dd, DISC_E1, 16)
        c.dlld = dd
        aid = mul(r, AID_L5 if band else AID_L1, 37)
        hold = gone or (e1 and moved)
        code = satu(s48(s48(aid + c.cbase) + (0 if hold else mul(cfg["dll_k1"], dd, 8))), 32)
        out["upd"] = (d["ch"], d["gen"], r & 0xFFFFFFFF, code, 0, 0, 0, 0)

        # Reported move
        if e1 and moved:
            n = c.jumps & JUMPS_MAX
            c.jumps = min(n + 1, JUMPS_MAX) + (d.get("jump_dir", 0) << 16)

        # Bit synchronization, from the quarter index on E1 and the NH20 code on L5
        nh_found = False
        if not e1:
            c.nhs = ((c.nhs << 1) + (1 if ip < 0 else 0)) & NH_MASK
        if e1:
            if not (c.sync & 32):
                c.sync = 32 + (sig << 7) + ((c.bin - quarter) % 20)
        elif not band:
            chg = (ip < 0) != (c.pi < 0)
            if locked_old and not (c.sync & 32) and chg:
                b = c.bin
                c.hist[b] += 1
                if c.hist[b] >= BS_COUNT:
                    c.sync = 32 | b
                    c.si = c.sq = c.wbp = 0
                    c.hs = c.hm = c.ha = 0
        elif not (c.sync & 32) and c.nhs in NH_HIST:
            b = c.bin
            c.hist[b] += 1
            if c.hist[b] >= NH_COUNT:
                c.sync = 32 | ((b + 1) % 20)
                c.si = c.sq = c.wbp = 0
                c.hs = c.hm = c.ha = 0
                nh_found = True

        # Position in the bit and data wipe
        bsync = 1 if c.sync & 32 else 0
        edge = c.sync & 31
        ph = c.bin - edge
        if ph < 0:
            ph += 20
        if e1:
            # Dumps missed since the last one taken, from the quarter index
            missed = (quarter - ph) % 4
            c.bin = (c.bin + missed) % 20
            if missed > quarter:
                c.psi = c.psq = 0
            if ph + missed >= 20:
                c.si = c.sq = c.wbp = c.bve = c.bvl = c.np4 = c.hd4 = 0
            ph = (ph + missed) % 20
        nh = NH20[ph] if (band and bsync) else 0
        ipw, qpw = (-ip, -qp) if nh else (ip, qp)
        sec_len = self.sec_len
        if e1c and c.sec & SEC_KNOWN:
            j = d.get("sec_count", 0) + (c.sec & 31)
            if j >= sec_len:
                j -= sec_len
            if (self.sec_code >> j) & 1:
                ipw, qpw = -ip, -qp
            c.secchip = j

        # Block sums
        if nh_found:
            self._after_sums(c, cfg, d, ip, band, out)
            return out
        if not (e1 and moved):
            c.si = s48(c.si + ipw)
            c.sq = s48(c.sq + qpw)
            c.wbp = s48(c.wbp + s48(mul(ip, ip, 0) + mul(qp, qp, 0)))
            if e1:
                ive, qve = tap(d, 1)
                ivl, qvl = tap(d, 5)
                c.psi = s48(c.psi + ip)
                c.psq = s48(c.psq + qp)
                c.bve = s48(c.bve + s48(mul(ive, ive, 0) + mul(qve, qve, 0)))
                c.bvl = s48(c.bvl + s48(mul(ivl, ivl, 0) + mul(qvl, qvl, 0)))

        # Code period's power, also when its last dump reports a move
        if e1 and quarter == 3:
            pi4, pq4 = c.psi >> 4, c.psq >> 4
            c.np4 = s48(c.np4 + s48(mul(pi4, pi4, 0) + mul(pq4, pq4, 0)))
            c.hd4 = s48(c.hd4 + s48(mul(pi4, pi4, 0) - mul(pq4, pq4, 0)))
        if ph == 9:
            c.li, c.lq = c.si, c.sq
        jmp, jdir = 0, JUMP_EARLY
        if ph == 19 and e1 and not (e1c and c.sec & SEC_KNOWN):
            # Code periods combined non-coherently, their ratio mapped onto the one of twenty dumps
            wb = c.wbp >> 8
            n4 = div(c.np4, wrap48(wb << 2))
            npk = max(s48(mul(n4, NP4_SLOPE, 16) - NP4_BASE), 0)
            lk = div(c.hd4, c.np4)
            mu = npk if c.mu < 0 else s48(c.mu + (s48(npk - c.mu) >> 3))
            c.mu = mu
            m20 = s48(wrap48(mu << 4) + wrap48(mu << 2))
            c.cn0 = self._cn0(m20 - 65536, 1310720 - m20)
            c.lockm = s48(c.lockm + (s48(lk - c.lockm) >> 2))
            self._carrier_mode(c, cfg, nz, band, e1)
            jmp, jdir = self._bump(c, d["ch"])
            c.si = c.sq = c.wbp = 0
        elif ph == 19:
            ni, nq = c.si >> 4, c.sq >> 4
            ni2, nq2 = mul(ni, ni, 0), mul(nq, nq, 0)
            wb = c.wbp >> 8
            wb20 = s48(wrap48(wb << 4) + wrap48(wb << 2))
            nbp = s48(ni2 + nq2)
            npk = div(nbp, wb20)
            ai, aq = c.li >> 4, c.lq >> 4
            bi, bq = s48(c.si - c.li) >> 4, s48(c.sq - c.lq) >> 4
            hd = s48(s48(mul(ai, ai, 0) - mul(aq, aq, 0)) + s48(mul(bi, bi, 0) - mul(bq, bq, 0)))
            hp = s48(s48(mul(ai, ai, 0) + mul(aq, aq, 0)) + s48(mul(bi, bi, 0) + mul(bq, bq, 0)))
            lk = div(hd, hp)
            mu = npk if c.mu < 0 else s48(c.mu + (s48(npk - c.mu) >> 3))
            c.mu = mu
            m20 = s48(wrap48(mu << 4) + wrap48(mu << 2))
            c.cn0 = self._cn0(m20 - 65536, 1310720 - m20)
            c.lockm = s48(c.lockm + (s48(lk - c.lockm) >> 2))
            self._carrier_mode(c, cfg, nz, band, e1)
            if e1:
                jmp, jdir = self._bump(c, d["ch"])
            c.si = c.sq = c.wbp = 0

        if e1:
            # Secondary search, one step per code period
            if e1c and quarter == 3 and sec_len >= 2 and not (c.sec & SEC_KNOWN):
                self._sec_step(c, 1 if c.psi < 0 else 0, d.get("sec_count", 0), ph)
            if quarter == 3:
                c.psi = c.psq = 0
            out["upd"] = (d["ch"], d["gen"], r & 0xFFFFFFFF, code, jmp, jdir, (c.sec >> 5) & 1, c.sec & 31)

        # Half-cycle check
        if bsync and not e1:
            c.hs = s48(c.hs + ipw)
            c.hm = s48(c.hm + magp)
            if ph in (9, 19):
                valid = (c.hm < s48(wrap48(min(abs(c.hs), MAX48) << 1)))
                h = (-1 if c.hs < 0 else 1) if valid else 0
                c.hs = c.hm = 0
                if ph == 9:
                    c.ha = h
                else:
                    if c.ha * h < 0:
                        c.slips = satu(c.slips + 1, 16)
                    c.ha = 0

        self._after_sums(c, cfg, d, ip, band, out)
        return out

    def _pull_in(self, c, cfg, ip, qp, weak, mode, cnt):
        """One update of the pull-in FLL, after freq has taken its PLL terms."""
        n = c.fcnt
        clen = 4 if n >= PULL_LONG_SUMS else 1
        if n == PULL_LONG_SUMS:
            c.fpi = c.fpq = 0
        c.fsi = s48(c.fsi + ip)
        c.fsq = s48(c.fsq + qp)
        if n % clen == clen - 1:
            c.fcr = s48(s48(c.fcr + mul(c.fpi, c.fsq, 0)) - mul(c.fpq, c.fsi, 0))
            c.fdt = s48(s48(c.fdt + mul(c.fpi, c.fsi, 0)) + mul(c.fpq, c.fsq, 0))
            c.fpi, c.fpq = c.fsi, c.fsq
            c.fsi = c.fsq = 0
        if n % 8 == 7:
            blk = n >> 3
            a, _ = atan2c(c.fdt, c.fcr)
            if c.fdt >= 0:
                a4 = a
            elif c.fcr >= 0:
                a4 = a + HALF_CYCLE
            else:
                a4 = a - HALF_CYCLE
            e = (a4 >> 2) if clen == 4 else a4
            st = (log2q(blk + 8) >> 16) - 3
            if c.lockm > (cfg["lock_thresh"] >> 1):
                st = PULL_LOCKED_STAGE
            if not weak:
                c.freq = s48(c.freq + mul(cfg["fll_k1"] >> st, e, 0))
            c.fcr = c.fdt = 0
            if blk == PULL_LAST_BLOCK:
                mode, cnt = MODE_WAIT, 0
        c.fcnt = n + 1
        return mode, cnt

    @staticmethod
    def _cn0(num, den):
        if num <= 0:
            return 0
        if den <= 0:
            return 65535
        ld = s48(log2q(num) - log2q(den))
        return satu(mul(ld, DB_SCALE, 24) + 7680, 16)

    def _bump(self, c, ch):
        """Move counter at an E1 block end, after the carrier mode."""
        jmp, jdir = 0, JUMP_EARLY
        if self.locked(ch):
            up = max(c.bve, c.bvl) > c.wbp
            c.bump = min(c.bump + 1, BUMP_MAX) if up else max(c.bump - 1, 0)
            if self.jump_limit != 0 and c.bump >= self.jump_limit:
                jmp = 1
                jdir = JUMP_EARLY if c.bve > c.bvl else JUMP_LATE
                c.bump = 0
        c.bve = c.bvl = c.np4 = c.hd4 = 0
        return jmp, jdir

    def _sec_step(self, c, b, k, ph):
        """One step of the secondary code search with the period's sign b and count k."""
        ls = self.sec_len
        mask = (1 << ls) - 1
        cd = self.sec_code & mask
        m = ((cd >> k) | (cd << (ls - k))) & mask
        a = m if b else mask - m
        if c.scnt == 0:
            c.s0 = c.s1 = mask
        c.s0 &= a
        c.s1 &= mask - a
        c.scnt = min(c.scnt + 1, SEC_SEARCH)
        x = c.s0 | c.s1
        if x == 0:
            c.scnt = 0
        else:
            o = log2q(x) >> 16
            if c.scnt == SEC_SEARCH and ph == 19 and x == 1 << o:
                c.sec = SEC_KNOWN + o

    def _carrier_mode(self, c, cfg, nz, band, e1=False):
        """Carrier mode checks at a block end, after the lock metric."""
        weak = 1 if c.wbp < s48(s48(wrap48(nz << 4) + wrap48(nz << 3)) + nz) else 0
        gone = weak & ((c.fll >> 2) & 1)
        mode = c.fll & 3
        cnt = (c.fll >> 8) & 31
        thr = cfg["lock_thresh"]
        if mode == MODE_LOCK:
            if c.lockm < (thr >> 1):
                mode, cnt = MODE_WAIT, 0
        elif mode == MODE_PULL:
            if c.lockm > thr + (thr >> 1):
                mode = MODE_LOCK
        elif c.lockm > thr:
            mode = MODE_LOCK
        elif not weak:
            cnt += 1
            if cnt >= WAIT_BLOCKS and cfg["fll_en"] and band == 0 and not e1:
                mode, cnt = MODE_PULL, 0
                c.fcnt = PULL_LONG_SUMS
                c.fcr = c.fdt = c.fsi = c.fsq = c.fpi = c.fpq = 0
        c.fll = mode + (weak << 2) + (gone << 3) + (cnt << 8)

    def _after_sums(self, c, cfg, d, ip, band, out):
        qp = tap(d, TAP_P)[1]
        locked_new = self.locked(d["ch"])

        # Alpha trackers
        k = cfg["alpha_log2"]
        taps = range(7) if self.en_mpmon else (TAP_E, TAP_P, TAP_L)
        for t in taps:
            x = tap(d, t)[0]
            mx = -x if ip < 0 else x
            c.amp[t] = s48(c.amp[t] + (s48(wrap48(mx << 8) - c.amp[t]) >> k))

        # Sidelobe check
        ap = c.amp[TAP_P]
        others = [c.amp[t] for t in taps if t != TAP_P]
        amax = max(others)
        thr = s48(ap + (ap >> 3))
        if locked_new and thr < amax:
            c.false = 1

        # Confirmation
        if locked_new and (c.conf & 16):
            out["confirm"] = c.conf & 7
            c.conf = 0

        c.bin = 0 if c.bin + 1 == 20 else c.bin + 1
        c.pi, c.pq = ip, qp
        c.lastsc = wrap48(d["sc"])
        c.lastfrac = d.get("code_frac", 0) & 0xFFFFFFFF
        out["corr"] = (locked_new, c.cn0)

    # Hand-off from acquisition
    def handoff(self, ho, sc):
        ch = ho["ch"]
        r = sat((((ho["centre"] << 7) + ho["dopp"] * DOPP_STEP) + 128) >> 8, 32)
        a = mul(r, AID_L1, 37)
        k = s48((1 << 30) + a)
        elapsed = max(0, min(ELAPSED_MAX, sc - ho["snap_sc"]))
        j1 = mul(elapsed >> 3, MS_RECIP, 42) + 4
        n0 = mul(j1, 4092, 0) - (ho["bin"] << 1)
        x = s48((n0 << 16) - mul(n0, a, 14))
        ns = ((x + 131071) >> 17) << 1
        delta = (ns << 16) - x
        frac = s48(mul(delta, a, 16) + (delta << 14))
        phase = mull(r, ns)
        offset = (ns << 3) + (ns << 1)
        self.ch[ch].conf = 32 | ho["job"]
        return dict(job=ho["job"], ch=ch, gen=self.ch[ch].gen, carr=r & 0xFFFFFFFF,
                    code=k & 0xFFFFFFFF, phase=phase & 0xFFFFFFFF, frac=frac & 0xFFFFFFFF,
                    start_sc=(ho["snap_sc"] + offset) & ((1 << 64) - 1), refused=0)

    # L1-to-L5 seeding
    def seed(self, req, sc):
        l1 = self.ch[req["l1_ch"]]
        if not (self.en_l5 and (l1.sync & 32)):
            return dict(job=0, ch=req["l5_ch"], gen=req["l5_gen"], carr=0, code=0, phase=0,
                        frac=0, start_sc=sc & ((1 << 64) - 1), refused=1)
        r5 = mul(l1.rate, SEED_SCALE, 31)
        a5 = mul(r5, AID_L5, 37)
        k5 = s48((1 << 31) + a5)
        # Counted from the L5 pair boundary at or before the dump
        half = l1.lastsc % 4
        elapsed = satu(wrap48(wrap48(sc) - (l1.lastsc - half)), 28)
        j1 = mul(elapsed >> 3, MS_RECIP, 42) + 4
        bias = s32(req["bias"])
        n0 = s48(wrap48(s48(wrap48(mul(j1, 10230, 0) << 16) - bias) << 1) - mul(l1.lastfrac, 20, 16))
        n0 = s48(n0 + (half << 15))
        x = s48(n0 - mul(n0 >> 16, a5, 15))
        ns = ((x + 131071) >> 17) << 1
        delta = (ns << 16) - x
        frac = s48(mul(delta, a5, 16) + (delta << 15))
        phase = mull(r5, ns)
        offset = s48((ns << 1) - elapsed)
        edge = l1.sync & 31
        u = l1.bin - edge
        if u < 0:
            u += 20
        xx = u + j1 + 1
        q = mul(xx, MOD20_RECIP, 20)
        nh = xx - q * 20
        edge5 = 0 if nh == 0 else 20 - nh
        self.ch[req["l5_ch"]].sync = 64 | 32 | edge5
        return dict(job=0, ch=req["l5_ch"], gen=req["l5_gen"], carr=r5 & 0xFFFFFFFF,
                    code=k5 & 0xFFFFFFFF, phase=phase & 0xFFFFFFFF, frac=frac & 0xFFFFFFFF,
                    start_sc=(sc + offset) & ((1 << 64) - 1), refused=0)

    def status(self, ch):
        c = self.ch[ch]
        amp = [sat(a >> 12, 16) for a in c.amp]
        asym = sat(s48(s48(s48(c.amp[4] + c.amp[5]) + c.amp[6])
                       - s48(s48(c.amp[0] + c.amp[1]) + c.amp[2])) >> 12, 16)
        e1 = (c.sync >> 7) & 3 != 0
        return dict(locked=self.locked(ch), bit_sync=(c.sync >> 5) & 1, false_lock=c.false & 1,
                    cn0=c.cn0, slips=c.slips, prompt_i=c.pi & 0xFFFFFF, prompt_q=c.pq & 0xFFFFFF,
                    carr_rate=c.rate & 0xFFFFFFFF, code_phase=c.dlld & 0xFFFFFFFF,
                    tap_amp=[a & 0xFFFF for a in amp], mp_asym=asym & 0xFFFF,
                    jumps=(c.jumps & JUMPS_MAX) if e1 else 0, jump_dir=((c.jumps >> 16) & 1) if e1 else 0,
                    bump=c.bump if e1 else 0, sec_known=((c.sec >> 5) & 1) if e1 else 0,
                    sec_chip=(c.secchip & 31) if e1 else 0)
