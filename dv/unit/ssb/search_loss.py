#!/usr/bin/env python3
"""Loss of the quantized, factored PSS correlation of fi_search against the
exact correlation, measured on the post-correlation SNR of the four coherent
segments at 0 dB input SNR."""

import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(__file__))
import search_model  # noqa: E402

TRIALS = 300
SNR_DB = 0.0
LIMIT_DB = 0.5
FULL_SCALE_RMS = 8192.0


def pss_waveform(nid2):
    return search_model.tables.pss_waveform(nid2)


def trial_pair(rng, model, scs, nid2, cfo_hz, with_signal):
    """num of the true candidate, bit-true and exact, for one random window."""
    fs = 256 * (30e3 if scs else 15e3)
    n = np.arange(256)
    p = pss_waveform(nid2)
    p = p / np.sqrt(np.mean(np.abs(p) ** 2))
    noise_rms = 10 ** (-SNR_DB / 20)
    y = np.zeros((256, 4), complex)
    for a in range(4):
        noise = (rng.normal(size=256) + 1j * rng.normal(size=256)) * noise_rms / np.sqrt(2)
        y[:, a] = noise
        if with_signal:
            y[:, a] += p * np.exp(2j * np.pi * (cfo_hz * n / fs + rng.uniform()))
    scale = FULL_SCALE_RMS / np.sqrt(1 + (10 ** (SNR_DB / 10)))
    x = np.zeros((256, 4, 2), dtype=np.int64)
    x[:, :, 0] = np.clip(np.round(y.real * scale), -32768, 32767)
    x[:, :, 1] = np.clip(np.round(y.imag * scale), -32768, 32767)
    r8 = search_model.quantize(search_model.mix(x, 0), 8)
    hyp = int(round(cfo_hz / 10e3)) + 4
    num, _ = model.candidates(r8, 255)
    ramp = np.exp(-2j * np.pi * cfo_hz * n / fs)
    exact = 0.0
    for a in range(4):
        for s in range(4):
            seg = slice(64 * s, 64 * s + 64)
            exact += abs(np.sum(np.conj(p[seg]) * y[seg, a] * ramp[seg])) ** 2
    return float(num[nid2, hyp]), exact


def loss_db(scs, cfo_hz, seed):
    rng = np.random.default_rng(seed)
    model = search_model.SearchModel(scs, 8, 0)
    sums = np.zeros((2, 2))
    for with_signal in (1, 0):
        for t in range(TRIALS):
            nid2 = t % 3
            fact, exact = trial_pair(rng, model, scs, nid2, cfo_hz, with_signal)
            sums[with_signal] += (fact, exact)
    snr_fact = (sums[1, 0] - sums[0, 0]) / sums[0, 0]
    snr_exact = (sums[1, 1] - sums[0, 1]) / sums[0, 1]
    return 10 * np.log10(snr_exact / snr_fact)


def main():
    worst = 0.0
    ok = True
    for scs, label in ((1, "30 kHz"), (0, "15 kHz")):
        parts = []
        for cfo_khz in (0, 20, -40, 40):
            value = loss_db(scs, cfo_khz * 1e3, 1000 + cfo_khz + 7 * scs)
            if not np.isfinite(value):
                ok = False
            worst = max(worst, value)
            parts.append("%+d kHz %.2f dB" % (cfo_khz, value))
        print("search loss at 0 dB SNR, %s: %s" % (label, ", ".join(parts)))
    ok = ok and worst <= LIMIT_DB
    print("%s search loss: worst %.2f dB against the %.2f dB budget" % ("PASS" if ok else "FAIL", worst, LIMIT_DB))
    return 0 if ok else 1


if __name__ == "__main__":
    sys.exit(main())
