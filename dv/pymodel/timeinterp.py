"""Entry lists and time weights of a data symbol, and Jakes-Wiener weight sets."""

import numpy as np
from scipy.special import j0

from desc import TIME_HOLD, TIME_LINEAR


def entry_list(rs_syms, l, tmode, extrap):
    """Indices into rs_syms (ascending RS symbols of the job) used by symbol l."""
    before = [i for i, r in enumerate(rs_syms) if r <= l]
    if tmode == TIME_HOLD:
        return [before[-1]] if before else [0]
    if tmode == TIME_LINEAR:
        if extrap:
            if len(before) >= 2:
                return before[-2:]
            return [before[-1]] if before else [0]
        if l in rs_syms:
            return [rs_syms.index(l)]
        lower = [i for i, r in enumerate(rs_syms) if r < l]
        upper = [i for i, r in enumerate(rs_syms) if r > l]
        if lower and upper:
            return [lower[-1], upper[0]]
        return [lower[-1]] if lower else [upper[0]]
    if extrap:
        return before if before else [0]
    return list(range(len(rs_syms)))


def weights(rs_syms, l, tmode, extrap, wiener=None):
    """(entry indices, real weights) for data symbol l."""
    idx = entry_list(rs_syms, l, tmode, extrap)
    if tmode == TIME_HOLD or len(idx) == 1 and tmode == TIME_LINEAR:
        w = [1.0] + [0.0] * (len(idx) - 1)
        return idx, np.array(w)
    if tmode == TIME_LINEAR:
        a, b = sorted(rs_syms[i] for i in idx)
        wb = (l - a) / (b - a)
        w = {a: 1 - wb, b: wb}
        return idx, np.array([w[rs_syms[i]] for i in idx])
    return idx, np.array([wiener[l][p] for p in range(len(idx))])


def jakes_wiener_set(rs_syms, num, doppler_hz, snr_lin, extrap):
    """Weights [14][4] for every data symbol l and list position, from the J0
    time correlation and the noise of an estimate relative to the channel,
    scaled to a unit sum."""
    t = np.array([num.sym_start(s) + num.cp(s) + num.n_fft / 2 for s in range(14)]) / num.fs
    out = np.zeros((14, 4))
    for l in range(14):
        idx = entry_list(rs_syms, l, 2, extrap)
        te = t[[rs_syms[i] for i in idx]]
        rpp = j0(2 * np.pi * doppler_hz * (te[:, None] - te[None, :])) + np.eye(len(idx)) / snr_lin
        rdp = j0(2 * np.pi * doppler_hz * (t[l] - te))
        w = np.linalg.solve(rpp, rdp)
        # unit sum, because the equalizer unbiases with the interpolated estimate itself
        out[l, :len(idx)] = w / np.sum(w)
    return out
