"""Bit-true model of fi_search, written from the numerics of the search unit."""

import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(__file__), "..", "..", "..", "scripts"))
import gen_ssb_search as tables  # noqa: E402

HB_TAPS = (3, 0, -25, 0, 150, 256, 150, 0, -25, 0, 3)
PEAK_SPAN = 4
NPEAK = 8


def sat(x, bits):
    lo = -(1 << (bits - 1))
    hi = (1 << (bits - 1)) - 1
    return np.clip(x, lo, hi)


def mix(x, word):
    """x: int64 array [n, 4, 2]; returns the mixed samples."""
    n = np.arange(x.shape[0], dtype=np.int64)
    phase = (n * word) & 0xFFFFFFFF
    u = phase >> 23
    quadrant = u >> 7
    index = u & 127
    tbl = np.array(tables.mixer(), dtype=np.int64)
    c0 = tbl[index, 0]
    s0 = tbl[index, 1]
    c = np.select([quadrant == 0, quadrant == 1, quadrant == 2], [c0, -s0, -c0], s0)
    s = np.select([quadrant == 0, quadrant == 1, quadrant == 2], [s0, c0, -s0], -c0)
    c = c[:, None]
    s = s[:, None]
    xr = x[:, :, 0]
    xi = x[:, :, 1]
    yr = sat((xr * c + xi * s + (1 << 14)) >> 15, 16)
    yi = sat((xi * c - xr * s + (1 << 14)) >> 15, 16)
    return np.stack([yr, yi], axis=2)


def halfband(x):
    """One decimate-by-two stage; output m follows input 2m+1."""
    n = x.shape[0]
    pad = np.concatenate([np.zeros((10,) + x.shape[1:], dtype=np.int64), x], axis=0)
    acc = np.zeros_like(x)
    for k, h in enumerate(HB_TAPS):
        if h:
            acc = acc + h * pad[10 - k:10 - k + n]
    y = sat((acc + 256) >> 9, 16)
    return y[1::2]


def decimate(x, log2n):
    stages = log2n - 8
    for _ in range(stages):
        x = halfband(x)
    return x


def quantize(x, log2n):
    shift = 8 - ((log2n - 8) >> 1)
    return sat((x + (1 << (shift - 1))) >> shift, 8)


class SearchModel:
    def __init__(self, scs, log2n, mix_word):
        self.scs = scs
        self.log2n = log2n
        self.mix_word = mix_word
        rep = tables.replica()
        self.qr = np.array([[p[0] for p in rep[u]] for u in range(3)], dtype=np.int64)
        self.qi = np.array([[p[1] for p in rep[u]] for u in range(3)], dtype=np.int64)
        self.block = 16 if scs else 8
        self.npair = 32 // self.block
        rot = tables.rotation()[scs]
        self.rc = np.array([[rot[k][p][0] for p in range(self.npair)] for k in range(4)], dtype=np.int64)
        self.rz = np.array([[rot[k][p][1] for p in range(self.npair)] for k in range(4)], dtype=np.int64)
        self.weight = tables.replica_energy(rep)

    def candidates(self, r8, e):
        """Candidate sums num[nid2][hyp] and energy of the window ending at decimated sample e."""
        w = np.zeros((256, 4, 2), dtype=np.int64)
        lo = e - 255
        if lo >= 0:
            w[:] = r8[lo:e + 1]
        else:
            w[-lo:] = r8[0:e + 1]
        nb = 64 // self.block
        rr = w[:, :, 0].T.reshape(4, 4, nb, self.block)
        ri = w[:, :, 1].T.reshape(4, 4, nb, self.block)
        qr = self.qr.reshape(3, 4, nb, self.block)
        qi = self.qi.reshape(3, 4, nb, self.block)
        pr = np.einsum("usbi,asbi->ausb", qr, rr) + np.einsum("usbi,asbi->ausb", qi, ri)
        pi = np.einsum("usbi,asbi->ausb", qr, ri) - np.einsum("usbi,asbi->ausb", qi, rr)
        low = [self.npair - 1 - p for p in range(self.npair)]
        high = [self.npair + p for p in range(self.npair)]
        s_re = (pr[..., low] + pr[..., high] + 4) >> 3
        s_im = (pi[..., low] + pi[..., high] + 4) >> 3
        d_re = (pr[..., low] - pr[..., high] + 4) >> 3
        d_im = (pi[..., low] - pi[..., high] + 4) >> 3
        num = np.zeros((3, 9), dtype=np.int64)

        def mag(a_re, a_im):
            q_re = sat((a_re + 256) >> 9, 12)
            q_im = sat((a_im + 256) >> 9, 12)
            return (q_re * q_re + q_im * q_im).sum(axis=(0, 2))

        num[:, 4] = mag(256 * s_re.sum(axis=3), 256 * s_im.sum(axis=3))
        for k in range(1, 5):
            c = self.rc[k - 1]
            z = self.rz[k - 1]
            num[:, 4 + k] = mag((c * s_re - z * d_im).sum(axis=3), (c * s_im + z * d_re).sum(axis=3))
            num[:, 4 - k] = mag((c * s_re + z * d_im).sum(axis=3), (c * s_im - z * d_re).sum(axis=3))
        energy = int((w.astype(np.int64) ** 2).sum())
        return num, energy

    def window(self, r8, e):
        """Window ending at decimated sample e: (metric, nid2, hyp, energy, num)."""
        num, energy = self.candidates(r8, e)
        best = (-1, 0, 0, 0)
        for u in range(3):
            h = int(np.argmax(num[u]))
            m = self.metric(int(num[u, h]), energy, self.weight[u])
            if m > best[0]:
                best = (m, u, h, int(num[u, h]))
        return best[0], best[1], best[2], energy, best[3]

    @staticmethod
    def metric(num, energy, weight):
        den = energy * weight
        if energy == 0:
            return 0
        if 256 * num >= den:
            return 65535
        return (num << 24) // den

    def run(self, x, index0, window):
        """x: int array [nvec, 4, 2]; returns (peaks, candidates)."""
        xm = mix(x.astype(np.int64), self.mix_word)
        xd = decimate(xm, self.log2n)
        r8 = quantize(xd, self.log2n)
        ratio = 1 << (self.log2n - 8)
        cands = []
        for e in range(min(window, r8.shape[0])):
            metric, u, h, energy, num = self.window(r8, e)
            tag = (index0 + (e + 1) * ratio - 1) & 0xFFFFFFFF
            start = (tag - 255 * ratio - 5 * (ratio - 1)) & 0xFFFFFFFF
            cands.append((metric, u, h, start, num, energy))
        peaks = []
        n = len(cands)
        for e in range(n):
            m = cands[e][0]
            ok = all(m > cands[t][0] for t in range(max(0, e - PEAK_SPAN), e))
            ok = ok and all(m >= cands[t][0] for t in range(e + 1, min(n, e + PEAK_SPAN + 1)))
            if ok:
                pos = sum(1 for p in peaks if p[0] >= m)
                if pos < NPEAK:
                    peaks.insert(pos, cands[e])
                    peaks = peaks[:NPEAK]
        return peaks, cands


def peak_word(p):
    metric, u, h, start = p[0], p[1], p[2], p[3]
    return start | (u << 32) | (h << 34) | (1 << 38) | (metric << 48)
