#!/usr/bin/env python3
"""Cross-port leakage within a CDM group on the bit-true model, with and without
the mean-delay derotation before despreading."""

import argparse
import math
import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import chest_model as cm  # noqa: E402

SCS = 30e3
DELAY_STEP = 5e-9
LEVEL_BITS = 13


def pattern_word(pair, spacing, gstep, ngroup):
    return pair | spacing << 1 | gstep << 7 | ngroup << 9 | 1 << 12 | 1 << 13


def ports_word():
    # two layers in group 0 with frequency cover codes +1 +1 and +1 -1
    return 2 | (0 << 2) << 8 | (1 << 2) << 12


def exponential_channel(rng, rms_delay, subcarriers):
    """one drop of an exponential profile on a fine delay grid, antennas by subcarriers"""
    delays = np.arange(0.0, 10 * rms_delay, DELAY_STEP)
    power = np.exp(-delays / rms_delay)
    power /= power.sum()
    gain = (rng.standard_normal((cm.NANT, len(delays))) +
            1j * rng.standard_normal((cm.NANT, len(delays)))) * np.sqrt(power / 2)
    steer = np.exp(-2j * np.pi * np.outer(delays, subcarriers * SCS))
    return gain @ steer


def page(rng, pat, item, rms_delay):
    """the RS symbol of the PRB range with port 0 alone, and its header"""
    prb_count = cm.field(item["prb"], 9, 9)
    nsc = 12 * prb_count
    h = exponential_channel(rng, rms_delay, np.arange(nsc) - nsc / 2)
    y = np.zeros((cm.NANT, nsc), dtype=complex)
    bits = cm.gold_bits(item["cinit"][0], 0, pat.pilots_per_prb * prb_count)
    count = 0
    for i in range(nsc):
        if pat.element(i) != 0:
            continue
        c0, c1 = bits[count]
        count += 1
        y[:, i] = h[:, i] * ((1 - 2 * c0) + 1j * (1 - 2 * c1)) / np.sqrt(2)
    peak = np.max(np.abs(np.concatenate([y.real, y.imag], axis=1)))
    exp = int(math.ceil(math.log2(peak / 2.0**LEVEL_BITS)))
    scaled = y / 2.0**exp
    re = np.clip(np.round(scaled.real), -32768, 32767).astype(int)
    im = np.clip(np.round(scaled.imag), -32768, 32767).astype(int)
    words = [[(int(re[a, k]), int(im[a, k])) for a in range(cm.NANT)] for k in range(nsc)]
    header = 1 << 20 | 12 << 21 | 1 << 53
    for a in range(cm.NANT):
        header |= (exp & 0x3f) << (29 + 6 * a)
    return words, header


def unit_power(front, layer):
    total = 0
    for unit in front["units"][0]:
        total += sum(r * r + i * i for r, i in unit["data"][layer])
    return total


def measure(rng, pair, spacing, gstep, ngroup, prb_count, drops, rms_delay, passes):
    """leakage in dB after each pass; the first pass runs without a slope"""
    pat_word = pattern_word(pair, spacing, gstep, ngroup)
    pat = cm.Pattern(pat_word, ports_word())
    leak = [0.0] * passes
    wanted = [0.0] * passes
    for _ in range(drops):
        cinit = [int(rng.integers(0, 2**31)) for _ in range(3)]
        item = dict(tag=1, entry=0, page0=0, page1=0, sym=2, rsidx=0, type=0, pattern=pat_word,
                    ports=ports_word(), prb=prb_count << 9, scale=64, kernel=cm.KERN_LINEAR,
                    cinit=cinit, cinit1=cinit)
        words, header = page(rng, pat, item, rms_delay)
        state = cm.LsState()
        for step in range(passes):
            front = cm.ls_symbol(item, [words], [header], state)
            wanted[step] += unit_power(front, 0)
            leak[step] += unit_power(front, 1)
            # the next pass uses the full slope measured by this one
            state.slope = front["measured"]
    return [10 * math.log10(leak[s] / wanted[s]) for s in range(passes)]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--drops", type=int, default=24)
    parser.add_argument("--prb", type=int, default=51)
    parser.add_argument("--delay", type=float, default=300e-9)
    args = parser.parse_args()
    rng = np.random.default_rng(15)
    status = 0
    for name, pair, spacing, gstep, ngroup in (("type1", 0, 2, 1, 2), ("type2", 1, 6, 2, 3)):
        result = measure(rng, pair, spacing, gstep, ngroup, args.prb, args.drops, args.delay, 3)
        without, derotated = result[0], result[-1]
        ok = derotated < without - 1.0
        if name == "type1":
            ok = ok and derotated < -24.0
        status |= 0 if ok else 1
        label = "chest_derotate_leakage" + ("" if name == "type1" else "_" + name)
        print("TEST %s %s (%s, %.0f ns rms: %.1f dB derotated, %.1f dB without)" %
              (label, "PASS" if ok else "FAIL", name, args.delay * 1e9, derotated, without))
    return status


if __name__ == "__main__":
    sys.exit(main())
