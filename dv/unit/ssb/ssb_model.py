"""Bit-true model of fi_ssb, written from the numerics of the SSB unit."""

import math
import os
import sys

import py3gpp

sys.path.insert(0, os.path.join(os.path.dirname(__file__), "..", "..", "..", "scripts"))
import gen_ssb_seq as seq  # noqa: E402

PSS_FIRST = 56
SEQ_LEN = 127
NDMRS_SC = 60
EXP_OUT = -12


def sat(x, bits):
    lo = -(1 << (bits - 1))
    hi = (1 << (bits - 1)) - 1
    return max(lo, min(hi, x))


def align(w, s):
    if s == 0:
        return w
    if s > 16:
        return 0
    return (w + (1 << (s - 1))) >> s


LOG_TABLE = [int(round(4096 * math.log2(1 + i / 32))) for i in range(33)]
LOG2_120 = 28291
DB_PER_LOG2 = 49321
SINR_MAX = 32767
SINR_MIN = -32768


def lg(m):
    """log2(m / 2^15) in Q0.12 for m in [2^15, 2^16), table and interpolation."""
    i = (m >> 10) & 31
    f = m & 1023
    return LOG_TABLE[i] + (((LOG_TABLE[i + 1] - LOG_TABLE[i]) * f + 512) >> 10)


def db(level):
    """level: log2 in Q.12; returns 10 log10 in signed Q8.8."""
    return sat((level * DB_PER_LOG2 + (1 << 17)) >> 18, 16)


def recip(g):
    """(mantissa, shift, reciprocal) with g = mantissa * 2^shift."""
    t = g.bit_length() - 16
    gm = g >> t if t >= 0 else g << -t
    return gm, t, (1 << 31) // gm


def dmrs_positions(v):
    """(symbol, subcarrier) of PBCH DMRS element m, in m order."""
    pos = [(1, v + 4 * i) for i in range(60)]
    pos += [(2, v + 4 * i) for i in range(12)] + [(2, v + 4 * i) for i in range(48, 60)]
    pos += [(3, v + 4 * i) for i in range(60)]
    return pos


def data_positions(v):
    out = []
    for sym in (1, 2, 3):
        for k in range(240):
            if sym == 2 and 48 <= k < 192:
                continue
            if k % 4 == v:
                continue
            out.append((sym, k))
    return out


def cinit(nid, h):
    return ((h + 1) * ((nid >> 2) + 1) << 11) + ((h + 1) << 6) + (nid & 3)


class SsbModel:
    """grid[sym][k][a] = (re, im) page words of the SSB, exps[sym][a] page exponents."""

    def __init__(self, grid, exps):
        self.exps = exps
        ec = max(max(e) for e in exps)
        self.ec = ec
        self.y = [[[(align(grid[s][k][a][0], ec - exps[s][a]), align(grid[s][k][a][1], ec - exps[s][a]))
                    for a in range(4)] for k in range(240)] for s in range(4)]

    def sss(self, nid2, nid1_known):
        pss = seq.pss_bits(nid2)
        z = []
        p_sss = 0
        for n in range(SEQ_LEN):
            k = PSS_FIRST + n
            nr = ni = 0
            for a in range(4):
                y0r, y0i = self.y[0][k][a]
                y2r, y2i = self.y[2][k][a]
                nr += y2r * y0r + y2i * y0i
                ni += y2r * y0i - y2i * y0r
                p_sss += y2r * y2r + y2i * y2i
            zr = (nr + (1 << 15)) >> 16
            zi = (ni + (1 << 15)) >> 16
            sign = -1 if pss[n] else 1
            z.append((sign * zr, sign * zi))
        x0 = seq.sss_x0()
        x1 = seq.sss_x1()
        cands = [nid1_known] if nid1_known is not None else range(336)
        best = None
        for nid1 in cands:
            m0 = 15 * (nid1 // 112) + 5 * nid2
            m1 = nid1 % 112
            cr = ci = 0
            for n in range(SEQ_LEN):
                s = (1 - 2 * x0[(n + m0) % SEQ_LEN]) * (1 - 2 * x1[(n + m1) % SEQ_LEN])
                cr += s * z[n][0]
                ci += s * z[n][1]
            metric = (cr >> 6) ** 2 + (ci >> 6) ** 2
            if best is None or metric > best[0]:
                best = (metric, nid1)
        return best[1], best[0], p_sss

    def dmrs_bits(self, nid, h):
        return [int(b) for b in py3gpp.nrPRBS(cinit(nid, h), 288)]

    def ls(self, c, m, sym, k, a):
        cr = 1 - 2 * c[2 * m]
        ci = 1 - 2 * c[2 * m + 1]
        yr, yi = self.y[sym][k][a]
        return cr * yr + ci * yi, cr * yi - ci * yr

    def dmrs(self, nid):
        v = nid & 3
        pos = dmrs_positions(v)
        best = None
        for h in range(8):
            c = self.dmrs_bits(nid, h)
            score = 0
            for g in range(36):
                for a in range(4):
                    gr = gi = 0
                    for m in range(4 * g, 4 * g + 4):
                        sym, k = pos[m]
                        ur, ui = self.ls(c, m, sym, k, a)
                        gr += ur
                        gi += ui
                    score += sat(gr >> 3, 16) ** 2 + sat(gi >> 3, 16) ** 2
            if best is None or score > best[0]:
                best = (score, h)
        return best[1], best[0]

    def channel(self, c, v):
        havg = []
        s_noise = 0
        g_sum = 0
        for i in range(NDMRS_SC):
            k = v + 4 * i
            row = []
            for a in range(4):
                h1 = self.ls(c, i, 1, k, a)
                h3 = self.ls(c, 84 + i, 3, k, a)
                h1 = (sat(h1[0] >> 1, 16), sat(h1[1] >> 1, 16))
                h3 = (sat(h3[0] >> 1, 16), sat(h3[1] >> 1, 16))
                d = ((h1[0] - h3[0]) >> 1, (h1[1] - h3[1]) >> 1)
                hv = ((h1[0] + h3[0]) >> 1, (h1[1] + h3[1]) >> 1)
                s_noise += d[0] ** 2 + d[1] ** 2
                g_sum += hv[0] ** 2 + hv[1] ** 2
                row.append(hv)
            havg.append(row)
        return havg, s_noise, g_sum

    def equalize(self, hrow, y, s_noise):
        nr = ni = g = 0
        for a in range(4):
            hr, hi = hrow[a]
            yr, yi = y[a]
            nr += hr * yr + hi * yi
            ni += hr * yi - hi * yr
            g += hr * hr + hi * hi
        if g == 0:
            return 0, 0, SINR_MIN
        gm, t, r = recip(g)
        sh = t + 3
        out = []
        for n in (nr, ni):
            ns = n >> sh if sh >= 0 else n << -sh
            ns = sat(ns, 20)
            out.append(sat((ns * r + (1 << 15)) >> 16, 16))
        if s_noise == 0:
            sinr = SINR_MAX
        else:
            sm, ts, _ = recip(s_noise)
            sinr = db(LOG2_120 + ((t - ts) << 12) + lg(gm) - lg(sm))
        return out[0], out[1], sinr

    def run(self, wi):
        """wi: dict with tag, nid2, lmax, nid1v, nid1, slot, first. Returns (beats, record)."""
        nid1, sss_metric, p_sss = self.sss(wi["nid2"], wi["nid1"] if wi["nid1v"] else None)
        nid = 3 * nid1 + wi["nid2"]
        v = nid & 3
        h, dmrs_score = self.dmrs(nid)
        c = self.dmrs_bits(nid, h)
        havg, s_noise, g_sum = self.channel(c, v)
        if g_sum == 0:
            sinr_rep = SINR_MIN
        elif s_noise == 0:
            sinr_rep = SINR_MAX
        else:
            gm, tg, _ = recip(g_sum)
            sm, ts, _ = recip(s_noise)
            sinr_rep = db(((tg - ts - 1) << 12) + lg(gm) - lg(sm))
        if wi["lmax"]:
            ssb_index, hf, hf_known = h, 0, 0
        else:
            ssb_index, hf, hf_known = h & 3, h >> 2, 1
        beats = []
        for idx, (sym, k) in enumerate(data_positions(v)):
            if k < v:
                hrow = havg[0]
            elif k > v + 236:
                hrow = havg[59]
            else:
                m = (k - v + 3) // 4
                w = k - (v + 4 * (m - 1))
                hrow = [(((4 - w) * havg[m - 1][a][0] + w * havg[m][a][0]) >> 2,
                         ((4 - w) * havg[m - 1][a][1] + w * havg[m][a][1]) >> 2) for a in range(4)]
            xr, xi, sinr = self.equalize(hrow, self.y[sym][k], s_noise)
            tdata = (xr & 0xFFFF) | ((xi & 0xFFFF) << 16) | ((sinr & 0xFFFF) << 32) | ((EXP_OUT & 0xFFFF) << 48)
            tuser = idx | (ssb_index << 9) | (hf << 12) | (hf_known << 13) | (nid << 14) | (wi["tag"] << 24)
            beats.append((tdata, tuser, 1 if idx == 431 else 0))
        w = [0] * 8
        w[0] = 0x04 | (8 << 8) | (wi["tag"] << 12) | (nid1 << 16) | (wi["nid2"] << 25) | (ssb_index << 27) | \
            (hf << 30) | (hf_known << 31)
        w[1] = wi["slot"] | (wi["first"] << 16) | (wi["lmax"] << 20) | (wi["nid1v"] << 21) | ((self.ec & 0x3F) << 22)
        w[2] = min(0xFFFFFFFF, sss_metric >> 8)
        w[3] = min(0xFFFFFFFF, dmrs_score >> 7)
        w[4] = min(0xFFFFFFFF, p_sss >> 9)
        w[5] = sinr_rep & 0xFFFF
        w[6] = min(0xFFFFFFFF, s_noise >> 7)
        w[7] = min(0xFFFFFFFF, g_sum >> 7)
        return beats, w, dict(nid1=nid1, h=h, sss_metric=sss_metric, dmrs_score=dmrs_score, s_noise=s_noise,
                              g_sum=g_sum, sinr=sinr_rep)
