#!/usr/bin/env python3
"""Measure the fractional-CFO error variance of the bit-true fi_cpml numerics
at the known timing (window 0) in AWGN, against the Cramer-Rao bound of the
front-end numerics document, at N = 256 and N = 4096 and SNR 0 to 20 dB.
Exits non-zero if any point is more than 3 dB above the bound."""

import argparse
import math
import sys

import numpy as np

import front_model as model

LEVEL = -12.0
CFO_SPAN = 0.45


def cordic_vector_array(x, y):
    """Vectorized copy of front_model.cordic_vector."""
    x = np.asarray(x, dtype=np.int64)
    y = np.asarray(y, dtype=np.int64)
    mask_x = (1 << model.CORDIC_XW) - 1
    mask_z = (1 << model.CORDIC_ZW) - 1

    def wrap(v, bits, mask):
        v = v & mask
        return np.where(v >> (bits - 1), v - (1 << bits), v)

    x_ext = x << model.CORDIC_GUARD
    y_ext = y << model.CORDIC_GUARD
    negative = x < 0
    x_ext = np.where(negative, -x_ext, x_ext)
    y_ext = np.where(negative, -y_ext, y_ext)
    z = np.where(negative, -(1 << (model.CORDIC_ZW - 1)), 0).astype(np.int64)
    for i in range(model.CORDIC_ITER):
        up = y_ext < 0
        x_new = np.where(up, x_ext - (y_ext >> i), x_ext + (y_ext >> i))
        y_new = np.where(up, y_ext + (x_ext >> i), y_ext - (x_ext >> i))
        z = np.where(up, z - model.CORDIC_ATAN[i], z + model.CORDIC_ATAN[i])
        x_ext = wrap(x_new, model.CORDIC_XW, mask_x)
        y_ext = wrap(y_new, model.CORDIC_XW, mask_x)
        z = wrap(z, model.CORDIC_ZW, mask_z)
    return ((z + (1 << (model.CORDIC_GUARD - 1))) >> model.CORDIC_GUARD) & 0xFFFF


def estimate(rng, log2n, snr_db, trials, level_dbfs):
    n = 1 << log2n
    cp = 9 << (log2n - 7)
    eps = rng.uniform(-CFO_SPAN, CFO_SPAN, size=trials)
    shape = (trials, cp, model.NANT)
    signal = (rng.standard_normal(shape) + 1j * rng.standard_normal(shape)) / math.sqrt(2)
    index = np.arange(cp)[None, :, None]
    rot_early = np.exp(2j * math.pi * eps[:, None, None] * index / n)
    rot_late = np.exp(2j * math.pi * eps[:, None, None] * (index + n) / n)
    noise_var = 10 ** (-snr_db / 10)
    sigma = math.sqrt(noise_var / 2)
    early = signal * rot_early + sigma * (rng.standard_normal(shape) + 1j * rng.standard_normal(shape))
    late = signal * rot_late + sigma * (rng.standard_normal(shape) + 1j * rng.standard_normal(shape))
    scale = 32767 * 10 ** (level_dbfs / 20) / math.sqrt(1 + noise_var)

    def quantize(v):
        re = np.clip(np.round(v.real * scale), -32768, 32767).astype(np.int64)
        im = np.clip(np.round(v.imag * scale), -32768, 32767).astype(np.int64)
        return re, im

    ar, ai = quantize(early)
    br, bi = quantize(late)
    p_re = (ar * br + ai * bi).sum(axis=2)
    p_im = (ai * br - ar * bi).sum(axis=2)
    g_re = ((p_re + (1 << 11)) >> 12).sum(axis=1)
    g_im = ((p_im + (1 << 11)) >> 12).sum(axis=1)
    span = (g_re ^ (g_re >> 31)) | (g_im ^ (g_im >> 31))
    span &= (1 << 31) - 1
    msb = np.floor(np.log2(np.maximum(span, 1))).astype(np.int64)
    shift = np.where(span > 0, np.maximum(0, msb - 15), 0)
    angle = cordic_vector_array(g_re >> shift, g_im >> shift)
    cfo = ((-angle) & 0xFFFF).astype(np.int64)
    cfo = np.where(cfo >= 32768, cfo - 65536, cfo) / 65536.0
    error = cfo - eps
    error -= np.round(error)
    return float(np.mean(error**2)), cp


def crb(snr_db, products):
    snr = 10 ** (snr_db / 10)
    return (1 + 2 * snr) / (8 * math.pi**2 * products * snr**2)


def fisher_bound(snr_db, products, rng, trials=200000):
    """The same bound from the Fisher information of the product model, with the
    score of one product taken by Monte Carlo instead of in closed form."""
    snr = 10 ** (snr_db / 10)
    amplitude = snr
    sigma = math.sqrt((2 * snr + 1) / 2)
    theta = 0.3
    noise = sigma * (rng.standard_normal(trials) + 1j * rng.standard_normal(trials))
    z = amplitude * np.exp(1j * theta) + noise
    score = np.imag(np.conj(z) * amplitude * np.exp(1j * theta)) / sigma**2
    info_theta = products * np.mean(score**2)
    return 1.0 / (info_theta * (2 * math.pi) ** 2)


# the figures the numerics document gives for the bound at 0 dB
DOCUMENTED = ((4096, 0, 3.30e-5), (256, 0, 5.28e-4))


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--trials", type=int, default=2000)
    parser.add_argument("--seed", type=int, default=11)
    parser.add_argument("--level", type=float, default=LEVEL, help="input level per antenna, dBFS")
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)
    for n, snr_db, figure in DOCUMENTED:
        products = model.NANT * (9 * n // 128)
        closed = crb(snr_db, products)
        sampled = fisher_bound(snr_db, products, np.random.default_rng(args.seed + 1))
        print(f"bound at N = {n}, {snr_db} dB: {closed:.3e} closed form, {sampled:.3e} from the score, {figure:.2e} documented")
        if abs(closed / figure - 1) > 0.01 or abs(sampled / closed - 1) > 0.02:
            print("bound does not match the documented figure")
            return 1
    worst = -100.0
    print("   N   SNR dB   variance      CRB     ratio dB")
    for log2n in (8, 12):
        for snr_db in (0, 5, 10, 15, 20):
            trials = args.trials if log2n == 8 else max(200, args.trials // 4)
            variance, cp = estimate(rng, log2n, snr_db, trials, args.level)
            bound = crb(snr_db, model.NANT * cp)
            ratio = 10 * math.log10(variance / bound)
            worst = max(worst, ratio)
            print(f"{1 << log2n:5d} {snr_db:7d} {variance:10.3e} {bound:10.3e} {ratio:8.2f}")
    print(f"worst ratio {worst:.2f} dB against a limit of 3 dB")
    return 0 if worst <= 3.0 else 1


if __name__ == "__main__":
    sys.exit(main())
