"""MMSE-IRC, MMSE and ZF on one data symbol, per element or per pair."""

import numpy as np

from desc import EQ_IRC, EQ_ZF

GAIN_FLOOR = 2.0 ** -10
PIVOT_FLOOR = 2.0 ** -12


def ldl_inverse(a, floor):
    """Inverse of a stack of Hermitian matrices [n, k, k] through LDL with
    every pivot clamped to at least floor [n]; also the clamp flags [n, k]."""
    n, k, _ = a.shape
    s = a.astype(complex).copy()
    lower = np.zeros_like(s)
    piv = np.zeros((n, k))
    clamp = np.zeros((n, k), bool)
    for c in range(k):
        p = np.real(s[:, c, c])
        clamp[:, c] = p < floor
        p = np.maximum(p, floor)
        piv[:, c] = p
        lower[:, c, c] = 1
        col = s[:, c + 1:, c] / p[:, None]
        lower[:, c + 1:, c] = col
        s[:, c + 1:, c + 1:] -= col[:, :, None] * np.conj(s[:, c + 1:, c])[:, None, :]
    linv = np.linalg.inv(lower)
    inv = np.conj(np.swapaxes(linv, 1, 2)) @ (linv / piv[:, :, None])
    return inv, clamp


def solve(h_solve, r, mode):
    """Weights W [n, rank, ant], MSE [n, rank] and pivot clamp flags [n, rank]."""
    rank = h_solve.shape[-1]
    rtrace = np.real(np.trace(r, axis1=1, axis2=2))
    rinv, _ = ldl_inverse(r, rtrace * PIVOT_FLOOR / 4)
    hh = np.conj(np.swapaxes(h_solve, -1, -2))
    a = hh @ rinv @ h_solve
    a = 0.5 * (a + np.conj(np.swapaxes(a, -1, -2)))
    if mode != EQ_ZF:
        a = a + np.eye(rank)[None]
    trace = np.real(np.trace(a, axis1=1, axis2=2))
    ainv, clamp = ldl_inverse(a, np.maximum(trace * PIVOT_FLOOR, 1e-300))
    w = ainv @ hh @ rinv
    mse = np.real(np.diagonal(ainv, axis1=1, axis2=2))
    return w, mse, clamp


def equalize(y, h, r, mode, pairs):
    """y [n, ant], h [n, ant, rank], r [n, ant, ant]; pairs lists (i, j) solved
    together from the mean channel (j = -1 for a single solve).

    Returns the unbiased symbols [n, rank], SINR (linear) [n, rank] and the
    ill-conditioning flags [n, rank]."""
    n, _, rank = h.shape
    if mode != EQ_IRC:
        sig = np.real(np.trace(r, axis1=1, axis2=2)) / 4
        r = sig[:, None, None] * np.eye(4)[None]
    zero = np.real(np.trace(r, axis1=1, axis2=2)) <= 0
    r = r.copy()
    r[zero] = 2.0 ** -50 * np.eye(4)
    first = np.array([p[0] for p in pairs])
    second = np.array([p[1] for p in pairs])
    hs = h[first].copy()
    two = second >= 0
    hs[two] = 0.5 * (h[first[two]] + h[second[two]])
    w, mse, clamp = solve(hs, r[first], mode)
    owner = np.empty(n, int)
    owner[first] = np.arange(len(pairs))
    owner[second[two]] = np.arange(len(pairs))[two]
    we = w[owner]
    g = np.real(np.einsum('nla,nal->nl', we, h))
    x = np.einsum('nla,na->nl', we, y)
    ill = g <= GAIN_FLOOR
    gs = np.where(ill, 1.0, g)
    out = x / gs
    m = mse[owner]
    if mode == EQ_ZF:
        sinr = 1 / m
        ill = ill | clamp[owner]
    else:
        sinr = g / m
    return out, sinr, ill


def pair_list(order_sc, seg_of_sc, rank, perre):
    """Solve groups over the data elements (ascending subcarriers)."""
    count = len(order_sc)
    if rank < 3 or perre:
        return [(i, -1) for i in range(count)]
    out = []
    i = 0
    while i < count:
        if i + 1 < count and seg_of_sc[order_sc[i + 1]] == seg_of_sc[order_sc[i]]:
            out.append((i, i + 1))
            i += 2
        else:
            out.append((i, -1))
            i += 1
    return out
