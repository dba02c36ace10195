#!/usr/bin/env python3
"""Reads the fi_fft simulation log and page dump, checks accuracy and prints the summary line."""

import os
import re
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import fft_model  # noqa: E402

# lower bounds of page SQNR in dB, by input kind and FFT size
SQNR_MIN = {
    "ofdm12": {256: 60, 512: 58, 1024: 56, 2048: 52, 4096: 50},
    "ofdm24": {256: 60, 512: 60, 2048: 55, 4096: 53},
    "uniform": {256: 62, 512: 60, 1024: 58},
    "tone": {256: 60, 512: 60, 1024: 60, 2048: 60, 4096: 60},
    "ofdm0": {256: 60},
    "signs": {256: 60, 1024: 60},
    "corner": {256: 65},
}


class Results:
    def __init__(self):
        self.passed = 0
        self.failed = 0

    def record(self, name, ok, detail=""):
        print("TEST %s %s%s" % (name, "PASS" if ok else "FAIL", (" (%s)" % detail) if detail else ""))
        if ok:
            self.passed += 1
        else:
            self.failed += 1


def read_sim(results, build):
    path = os.path.join(build, "sim.log")
    if not os.path.exists(path):
        results.record("simulation", False, "no simulation log")
        return False
    text = open(path).read()
    for match in re.finditer(r"^TEST (\S+) (PASS|FAIL)(.*)$", text, re.M):
        print(match.group(0))
        if match.group(2) == "PASS":
            results.passed += 1
        else:
            results.failed += 1
    finished = re.search(r"^fft-sim: \d+ passed, \d+ failed", text, re.M) is not None
    clean_exit = re.search(r"^exit 0$", text, re.M) is not None
    assertion = re.search(r"Assertion failed|%Error", text) is not None
    results.record("simulation_completes", finished and clean_exit and not assertion,
                   "" if finished else "no end of test")
    if assertion:
        for line in text.splitlines():
            if "Assertion failed" in line or "%Error" in line:
                print(line)
                break
    for line in text.splitlines():
        if line.startswith("latency symbol") and "size 4096" in line:
            print(line)
    return finished


def accuracy(results, build):
    cases = os.path.join(build, "cases")
    dump = os.path.join(build, "dump.txt")
    if not os.path.exists(dump):
        results.record("accuracy", False, "no page dump")
        return
    kinds = {}
    for line in open(os.path.join(cases, "kinds.txt")):
        sid, kind, log2, n_prb, ramp, cpe = line.split()
        kinds[int(sid)] = (kind, int(log2), int(n_prb), int(ramp), int(cpe))
    windows = np.load(os.path.join(cases, "windows.npz"))
    exps = {}
    pages = {}
    for line in open(dump):
        parts = line.split()
        if parts[0] == "H":
            field = int(parts[2], 16)
            values = [(field >> (6 * ant)) & 63 for ant in range(4)]
            exps[int(parts[1])] = [v - 64 if v >= 32 else v for v in values]
        elif parts[0] == "W":
            sid, addr, value = int(parts[1]), int(parts[2]), int(parts[3], 16)
            words = pages.setdefault(sid, {})
            words[addr] = value
    figures = {}
    full_scale_tone = []
    for sid, words in pages.items():
        kind, log2, n_prb, ramp, cpe = kinds[sid]
        n_sc = 12 * n_prb
        if len(words) != n_sc or sid not in exps:
            results.record("dump_sym%d" % sid, False, "incomplete page in dump")
            continue
        page = np.zeros((4, n_sc), dtype=complex)
        for addr, value in words.items():
            for ant in range(4):
                re_part = (value >> (32 * ant)) & 0xFFFF
                im_part = (value >> (32 * ant + 16)) & 0xFFFF
                re_part -= (re_part & 0x8000) << 1
                im_part -= (im_part & 0x8000) << 1
                page[ant, addr] = (re_part + 1j * im_part) * 2.0 ** exps[sid][ant]
        ideal = fft_model.ideal_page(windows["s%d" % sid], log2, n_prb, ramp, cpe)
        if kind == "zero":
            results.record("zero_input_sym%d" % sid, not np.any(page), "")
            continue
        error = np.sum(np.abs(page - ideal) ** 2)
        power = np.sum(np.abs(ideal) ** 2)
        sqnr = 10 * np.log10(power / error) if error > 0 else 200.0
        figures.setdefault((kind, 1 << log2), []).append(sqnr)
        if kind == "tone":
            peak = max(abs(((v >> (16 * c)) & 0xFFFF) - (((v >> (16 * c)) & 0x8000) << 1))
                       for v in words.values() for c in range(8))
            full_scale_tone.append(peak)
    for (kind, n_fft), values in sorted(figures.items()):
        bound = SQNR_MIN.get(kind, {}).get(n_fft)
        worst = min(values)
        label = "sqnr_%s_%d" % (kind, n_fft)
        print("sqnr %s N=%d: %s dB" % (kind, n_fft, " ".join("%.1f" % v for v in values)))
        if bound is not None:
            results.record(label, worst >= bound, "worst %.1f dB, bound %d dB" % (worst, bound))
    for (kind, n_fft) in [("ofdm12", 256), ("ofdm12", 4096), ("tone", 4096), ("uniform", 1024)]:
        if (kind, n_fft) not in figures:
            results.record("sqnr_%s_%d" % (kind, n_fft), False, "not measured")
    # a full-scale tone must use the top bit of the word
    results.record("tone_uses_full_word", len(full_scale_tone) > 0 and min(full_scale_tone) >= 16384,
                   "smallest tone peak %s" % (min(full_scale_tone) if full_scale_tone else "none"))


def table(results, build):
    """The committed twiddle table must match its generator."""
    root = os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "..")
    fresh = os.path.join(build, "fi_fft_sincos_tbl.vh")
    code = os.system("python3 %s --out %s" % (os.path.join(root, "scripts", "gen_fft_twiddle.py"), fresh))
    same = code == 0 and open(fresh).read() == open(os.path.join(root, "rtl", "fft", "fi_fft_sincos_tbl.vh")).read()
    results.record("twiddle_table", same, "" if same else "rtl/fft/fi_fft_sincos_tbl.vh differs from its generator")


def main():
    build = sys.argv[1] if len(sys.argv) > 1 else "build/fft"
    status = int(sys.argv[2]) if len(sys.argv) > 2 else 0
    results = Results()
    table(results, build)
    if status == 1:
        results.record("case_generation", False, "see %s/gen.log" % build)
    elif status == 2:
        results.record("build", False, "see %s/build.log" % build)
    else:
        if read_sim(results, build):
            accuracy(results, build)
    print("fft: %d passed, %d failed" % (results.passed, results.failed))
    sys.exit(0 if results.failed == 0 and results.passed > 0 else 1)


if __name__ == "__main__":
    main()
