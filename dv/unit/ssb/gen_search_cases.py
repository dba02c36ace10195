#!/usr/bin/env python3
"""Writes the fi_search unit-test cases into dv/tests/cases/ssb from search_model."""

import os
import sys

import numpy as np
import py3gpp

sys.path.insert(0, os.path.dirname(__file__))
import search_model  # noqa: E402

OUT = "build/ssb/cases"


def ofdm_stream(rng, log2n, scs, nid2, i0, nvec, nprb, kssb):
    n = 1 << log2n
    cp = 288 * n // 4096
    nsc = 12 * nprb
    first = i0 - cp
    sym_len = n + cp
    start = first - sym_len * ((first // sym_len) + 1)
    out = np.zeros(nvec + 2 * sym_len, complex)
    pos = start
    while pos < nvec:
        grid = np.zeros(n, complex)
        qpsk = (rng.choice([-1, 1], nsc) + 1j * rng.choice([-1, 1], nsc)) / np.sqrt(2)
        bins = np.arange(nsc) - 6 * nprb
        grid[bins % n] = qpsk
        if pos == first:
            ssb = np.arange(240) + kssb - 6 * nprb
            grid[ssb % n] = 0
            pss = py3gpp.nrPSS(nid2).astype(float)
            grid[(ssb[56:183]) % n] = pss * 1.5
        body = np.fft.ifft(grid) * np.sqrt(n)
        sym = np.concatenate([body[-cp:], body])
        lo = max(pos, 0)
        hi = min(pos + sym_len, nvec)
        if hi > lo:
            out[lo:hi] = sym[lo - pos:hi - pos]
        pos += sym_len
    return out[:nvec]


def make_case(name, seed, log2n, scs, nid2, cfo_khz, snr_db, window, pace, index0):
    rng = np.random.default_rng(seed)
    n = 1 << log2n
    ratio = n // 256
    nprb = max(20, min(273, (n * 8 // 10) // 12))
    kssb = int(rng.integers(0, 12 * nprb - 239))
    centre = kssb + 120 - 6 * nprb
    mix_word = int(round(centre / n * 2 ** 32)) & 0xFFFFFFFF
    dec_pss = int(rng.integers(window // 2, window - 20))
    i0 = (dec_pss - 255) * ratio + int(rng.integers(0, ratio))
    nvec = window * ratio
    fs = n * (30e3 if scs else 15e3)
    sig = np.zeros((nvec, 4), complex)
    base = ofdm_stream(rng, log2n, scs, nid2, i0, nvec, nprb, kssb)
    t = np.arange(nvec)
    rot = np.exp(2j * np.pi * cfo_khz * 1e3 * t / fs)
    for a in range(4):
        g = (rng.normal() + 1j * rng.normal()) / np.sqrt(2)
        g2 = (rng.normal() + 1j * rng.normal()) / np.sqrt(8)
        chan = g * base + g2 * np.roll(base, 3)
        noise = (rng.normal(size=nvec) + 1j * rng.normal(size=nvec)) / np.sqrt(2)
        sig[:, a] = chan * rot + noise * 10 ** (-snr_db / 20)
    scale = 32768 / 4 / np.sqrt(np.mean(np.abs(sig) ** 2))
    x = np.zeros((nvec, 4, 2), dtype=np.int64)
    x[:, :, 0] = np.clip(np.round(sig.real * scale), -32768, 32767)
    x[:, :, 1] = np.clip(np.round(sig.imag * scale), -32768, 32767)
    model = search_model.SearchModel(scs, log2n, mix_word)
    peaks, cands = model.run(x, index0, window)
    path = os.path.join(OUT, name + ".txt")
    with open(path, "w") as f:
        f.write("%d %d %d %d %d %d %d\n" % (scs, log2n, mix_word, window, pace, index0, nvec))
        f.write("%d %d %d\n" % (nid2, (cfo_khz // 10) + 4, (i0 + index0) & 0xFFFFFFFF))
        f.write("%d\n" % len(peaks))
        for i in range(8):
            f.write("%016x\n" % (search_model.peak_word(peaks[i]) if i < len(peaks) else 0))
        for v in range(nvec):
            word = 0
            for a in range(4):
                word |= (int(x[v, a, 0]) & 0xFFFF) << (32 * a)
                word |= (int(x[v, a, 1]) & 0xFFFF) << (32 * a + 16)
            f.write("%032x\n" % word)
    best = peaks[0]
    return best, i0 + index0, ratio


def main():
    global OUT
    if "--out" in sys.argv:
        OUT = sys.argv[sys.argv.index("--out") + 1]
    os.makedirs(OUT, exist_ok=True)
    names = []
    seed = 100
    for nid2 in range(3):
        for cfo in (0, 20, -20, 40, -40):
            name = "search_n%d_f%+d" % (nid2, cfo)
            best, i0, ratio = make_case(name, seed, 12, 1, nid2, cfo, 0.0, 420, 23, 0x7FFFF000 + seed)
            seed += 1
            names.append(name)
            print(name, "rank0 nid2 %d hyp %d metric %d err %d" % (best[1], best[2], best[0], ((best[3] - i0 + 2 ** 31) % 2 ** 32) - 2 ** 31))
    # paces in eighths of a cycle: 2.875 cycles at N = 4096 and 30 kHz, and
    # the correlator's own limit of 44 (88 at 15 kHz) cycles a decimated
    # sample elsewhere
    # and -1, bursts of 80 vectors two cycles apart between 72-cycle pauses
    for name, log2n, scs, pace in (("search_15k", 12, 0, 47), ("search_n256", 8, 1, 352), ("search_n512", 9, 0, 352),
                                   ("search_n1024", 10, 1, 88), ("search_n2048", 11, 1, 44),
                                   ("search_burst", 12, 1, -1)):
        best, i0, ratio = make_case(name, seed, log2n, scs, 1, 30 if scs == 0 else -10, 3.0, 420, pace, seed * 977)
        seed += 1
        names.append(name)
        print(name, "rank0 nid2 %d hyp %d metric %d err %d" % (best[1], best[2], best[0], ((best[3] - i0 + 2 ** 31) % 2 ** 32) - 2 ** 31))
    with open(os.path.join(OUT, "search_list.txt"), "w") as f:
        f.write("\n".join(names) + "\n")


if __name__ == "__main__":
    main()
