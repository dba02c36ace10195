"""NR sequences of TS 38.211 written from the specification: Gold sequence
(clause 5.2.1), PSS and SSS (7.4.2.2, 7.4.2.3), PBCH DMRS (7.4.1.4) and the
SS/PBCH block layout (7.4.3.1)."""

import numpy as np

NC = 1600
SSB_SC = 240
PSS_FIRST = 56
SEQ_LEN = 127


def _m_sequence_31(init, taps, length):
    # x(n + 31) = sum of x(n + t); taps at least 3 below 31, so blocks of 28 are independent
    x = np.zeros(length + 31 + 28, dtype=np.uint8)
    x[:31] = init
    n = 0
    while n + 31 < length + 31:
        acc = np.zeros(28, dtype=np.uint8)
        for t in taps:
            acc ^= x[n + t:n + t + 28]
        x[n + 31:n + 59] = acc
        n += 28
    return x[:length]


def gold(c_init, length, offset=0):
    """c(offset) .. c(offset + length - 1) of TS 38.211 clause 5.2.1."""
    total = NC + offset + length
    init1 = np.zeros(31, dtype=np.uint8)
    init1[0] = 1
    init2 = np.array([(int(c_init) >> i) & 1 for i in range(31)], dtype=np.uint8)
    x1 = _m_sequence_31(init1, (0, 3), total)
    x2 = _m_sequence_31(init2, (0, 1, 2, 3), total)
    start = NC + offset
    return x1[start:start + length] ^ x2[start:start + length]


def qpsk_pilots(c_init, first, count):
    """Pilots m = first .. first + count - 1, pilot m from bits c(2m), c(2m + 1)."""
    c = gold(c_init, 2 * count, 2 * first).astype(float)
    return ((1 - 2 * c[0::2]) + 1j * (1 - 2 * c[1::2])) / np.sqrt(2)


def _m_sequence_7(init, taps):
    x = list(init)
    while len(x) < SEQ_LEN:
        i = len(x) - 7
        x.append(sum(x[i + t] for t in taps) % 2)
    return np.array(x, dtype=int)


def pss(n_id2):
    x = _m_sequence_7([0, 1, 1, 0, 1, 1, 1], (4, 0))
    n = np.arange(SEQ_LEN)
    return 1 - 2 * x[(n + 43 * n_id2) % SEQ_LEN]


def sss(n_id1, n_id2):
    x0 = _m_sequence_7([1, 0, 0, 0, 0, 0, 0], (4, 0))
    x1 = _m_sequence_7([1, 0, 0, 0, 0, 0, 0], (1, 0))
    m0 = 15 * (n_id1 // 112) + 5 * n_id2
    m1 = n_id1 % 112
    n = np.arange(SEQ_LEN)
    return (1 - 2 * x0[(n + m0) % SEQ_LEN]) * (1 - 2 * x1[(n + m1) % SEQ_LEN])


def pbch_dmrs_cinit(n_cell, i_ssb_bar):
    return (1 << 11) * (i_ssb_bar + 1) * (n_cell // 4 + 1) + (1 << 6) * (i_ssb_bar + 1) + (n_cell % 4)


def pbch_dmrs(n_cell, i_ssb_bar):
    return qpsk_pilots(pbch_dmrs_cinit(n_cell, i_ssb_bar), 0, 144)


def i_ssb_bar(i_ssb, n_hf, l_max):
    """DMRS index of TS 38.211 clause 7.4.1.4.1: L_max 4 carries the half-frame."""
    if l_max == 4:
        return (i_ssb & 3) + 4 * n_hf
    return i_ssb & 7


def pbch_dmrs_positions(n_cell):
    """(symbol, subcarrier) of the 144 DMRS elements in SSB coordinates."""
    nu = n_cell % 4
    outer = np.arange(nu, SSB_SC, 4)
    middle = np.concatenate((np.arange(nu, 48, 4), np.arange(192 + nu, SSB_SC, 4)))
    return [(1, k) for k in outer] + [(2, k) for k in middle] + [(3, k) for k in outer]


def pbch_data_positions(n_cell):
    """(symbol, subcarrier) of the 432 PBCH elements in clause 7.3.3 order."""
    nu = n_cell % 4
    out = []
    for sym in (1, 2, 3):
        ks = range(SSB_SC) if sym != 2 else list(range(48)) + list(range(192, SSB_SC))
        out += [(sym, k) for k in ks if k % 4 != nu]
    return out


def ssb_grid(n_id1, n_id2, i_ssb, n_hf, l_max, pbch_qpsk):
    """Four symbols by 240 subcarriers of one SS/PBCH block, PSS and SSS at amplitude 1."""
    n_cell = 3 * n_id1 + n_id2
    g = np.zeros((4, SSB_SC), complex)
    g[0, PSS_FIRST:PSS_FIRST + SEQ_LEN] = pss(n_id2)
    g[2, PSS_FIRST:PSS_FIRST + SEQ_LEN] = sss(n_id1, n_id2)
    dmrs = pbch_dmrs(n_cell, i_ssb_bar(i_ssb, n_hf, l_max))
    for v, (s, k) in zip(dmrs, pbch_dmrs_positions(n_cell)):
        g[s, k] = v
    for v, (s, k) in zip(pbch_qpsk, pbch_data_positions(n_cell)):
        g[s, k] = v
    return g
