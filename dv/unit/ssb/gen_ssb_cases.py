#!/usr/bin/env python3
"""Writes the fi_ssb unit-test cases from ssb_model: page words, work item,
expected m_pbch beats and record words."""

import argparse
import os
import sys

import numpy as np
import py3gpp

sys.path.insert(0, os.path.dirname(__file__))
import ssb_model  # noqa: E402

SCALE = 2000.0


def ssb_grid(rng, nid, h, snr_db, delay, exps):
    """Received SSB symbols as page words, grid[sym][k][a] = (re, im)."""
    v = nid & 3
    tx = np.zeros((4, 240), complex)
    tx[0, 56:183] = py3gpp.nrPSS(nid % 3)
    tx[2, 56:183] = py3gpp.nrSSS(nid)
    dmrs = py3gpp.nrPBCHDMRS(nid, h)
    for m, (sym, k) in enumerate(ssb_model.dmrs_positions(v)):
        tx[sym, k] = dmrs[m]
    for sym, k in ssb_model.data_positions(v):
        tx[sym, k] = (rng.choice([-1, 1]) + 1j * rng.choice([-1, 1])) / np.sqrt(2)
    k = np.arange(240)
    grid = []
    for sym in range(4):
        grid.append([[None] * 4 for _ in range(240)])
    for a in range(4):
        g0 = (rng.normal() + 1j * rng.normal()) / np.sqrt(2)
        g1 = (rng.normal() + 1j * rng.normal()) / np.sqrt(4)
        chan = g0 + g1 * np.exp(-2j * np.pi * k * delay / 256)
        for sym in range(4):
            noise = (rng.normal(size=240) + 1j * rng.normal(size=240)) / np.sqrt(2) * 10 ** (-snr_db / 20)
            y = (chan * tx[sym] + noise) * SCALE / 2.0 ** exps[sym][a]
            for kk in range(240):
                re = int(np.clip(np.round(y[kk].real), -32768, 32767))
                im = int(np.clip(np.round(y[kk].imag), -32768, 32767))
                grid[sym][kk][a] = (re, im)
    return grid


def make_case(path, seed, lmax, known, snr_db, flush_at=-1, backpressure=0):
    rng = np.random.default_rng(seed)
    nid = int(rng.integers(0, 1008))
    h = int(rng.integers(0, 8))
    exps = [[int(rng.integers(-2, 2)) for _ in range(4)] for _ in range(4)]
    grid = ssb_grid(rng, nid, h, snr_db, float(rng.uniform(0, 6)), exps)
    nprb = 273
    kssb = int(rng.integers(0, 12 * nprb - 240))
    pages = [int(p) for p in rng.choice(18, 4, replace=False)]
    wi = dict(tag=int(rng.integers(0, 16)), nid2=nid % 3, lmax=lmax, nid1v=known, nid1=(nid // 3) if known else 0,
              slot=int(rng.integers(0, 65536)), first=int(rng.integers(0, 11)))
    model = ssb_model.SsbModel(grid, exps)
    beats, record, info = model.run(wi)
    ok = info["nid1"] == nid // 3 and info["h"] == h
    with open(path, "w") as f:
        f.write("%d %d %d %d %d %d %d %d\n" % (wi["tag"], wi["nid2"], wi["lmax"], wi["nid1v"], wi["nid1"], wi["slot"],
                                               wi["first"], kssb))
        f.write(" ".join(str(p) for p in pages) + "\n")
        f.write(" ".join(str(exps[s][a]) for s in range(4) for a in range(4)) + "\n")
        f.write("%d %d\n" % (flush_at, backpressure))
        for s in range(4):
            for k in range(240):
                word = 0
                for a in range(4):
                    word |= (grid[s][k][a][0] & 0xFFFF) << (32 * a)
                    word |= (grid[s][k][a][1] & 0xFFFF) << (32 * a + 16)
                f.write("%032x\n" % word)
        for beat in beats:
            f.write("%016x %08x %d\n" % beat)
        f.write(" ".join("%08x" % w for w in record) + "\n")
    return nid, h, info, ok


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", default="build/ssb/cases")
    args = parser.parse_args()
    os.makedirs(args.out, exist_ok=True)
    plan = [
        ("ssb_l8_unknown", 8, 1, 0, 10.0, -1, 0),
        ("ssb_l4_unknown", 9, 0, 0, 10.0, -1, 0),
        ("ssb_l4_known", 10, 0, 1, 6.0, -1, 0),
        ("ssb_l8_known", 11, 1, 1, 15.0, -1, 1),
        ("ssb_l4_backpressure", 12, 0, 0, 20.0, -1, 1),
        ("ssb_l8_lowsnr", 13, 1, 0, 3.0, -1, 0),
        ("ssb_l4_flush", 14, 0, 1, 10.0, 100, 1),
        ("ssb_l8_flush_early", 15, 1, 1, 10.0, 0, 0),
    ]
    # further random cells, SSB indices and SNRs
    picker = np.random.default_rng(2024)
    for n in range(6):
        plan.append(("ssb_random%d" % n, 30 + n, int(picker.integers(0, 2)), int(picker.integers(0, 2)),
                     float(picker.uniform(4.0, 25.0)), -1, int(picker.integers(0, 2))))
    names = []
    for name, seed, lmax, known, snr, flush_at, bp in plan:
        for attempt in range(50):
            nid, h, info, ok = make_case(os.path.join(args.out, name + ".txt"), seed * 100 + attempt, lmax, known, snr,
                                         flush_at, bp)
            # half-frame 1 is wanted in at least one L_max 4 case
            if ok and not (name == "ssb_l4_unknown" and h < 4):
                break
        print(name, "nid", nid, "h", h, info, "detected" if ok else "MISSED")
        names.append(name)
    with open(os.path.join(args.out, "ssb_list.txt"), "w") as f:
        f.write("\n".join(names) + "\n")


if __name__ == "__main__":
    main()
