"""Bit-true model of fi_fft numerics, written from doc/numerics_fft.rst."""

import numpy as np

LOG2_MAX = 12
TW_ONE = 1 << 14
STAGE_LSB = [0, 0, 1, 1, 2, 2, 3, 3, 4, 4, 5, 5]
OUT_LSB = 5
STAGE_W = [16, 17, 18, 19, 19, 20, 20, 21, 21, 22, 22, 23]
OUT_W = 24
SHIFT_MIN = -8


def octant_table():
    """cos and sin of 2 pi i / 4096 for i = 0..512, Q2.14, round half up."""
    i = np.arange(513)
    cos = np.floor(TW_ONE * np.cos(2 * np.pi * i / 4096) + 0.5).astype(np.int64)
    sin = np.floor(TW_ONE * np.sin(2 * np.pi * i / 4096) + 0.5).astype(np.int64)
    return cos, sin


OCT_COS, OCT_SIN = octant_table()


def sincos(angle):
    """cos and sin of 2 pi angle / 4096 from the octant table."""
    angle = np.asarray(angle, dtype=np.int64) % 4096
    quadrant = angle >> 10
    rest = angle & 1023
    fold = rest > 512
    index = np.where(fold, 1024 - rest, rest)
    c0 = np.where(fold, OCT_SIN[index], OCT_COS[index])
    s0 = np.where(fold, OCT_COS[index], OCT_SIN[index])
    cos = np.select([quadrant == 0, quadrant == 1, quadrant == 2], [c0, -s0, -c0], s0)
    sin = np.select([quadrant == 0, quadrant == 1, quadrant == 2], [s0, c0, -s0], -c0)
    return cos, sin


def round_shift(value, shift):
    """Round half up and shift right (left for a negative shift)."""
    value = np.asarray(value, dtype=np.int64)
    if shift > 0:
        return (value + (1 << (shift - 1))) >> shift
    return value << (-shift)


def check_range(value, width, what):
    lo = -(1 << (width - 1))
    hi = (1 << (width - 1)) - 1
    if value.size and (value.min() < lo or value.max() > hi):
        raise OverflowError("%s exceeds %d bits" % (what, width))


def twiddle_angle(stage, first, log2, position):
    """Angle (units of 2 pi / 4096) of the twiddle after stage, at output position."""
    delay = 1 << (11 - stage)
    if first and (log2 % 2 == 1):
        block = 2 * delay
        n = position % delay
        upper = (position % block) >= delay
        return n * upper * (4096 // block)
    block = 4 * delay
    quarter = (position % block) // delay
    n = position % delay
    factor = np.array([0, 2, 1, 3])[quarter]
    return n * factor * (4096 // block)


def fft_core(xr, xi, log2):
    """Pipeline output y at positions 0..N-1 (bin = bit reverse of position), LSB weight 2^OUT_LSB in 4096 scale."""
    n_fft = 1 << log2
    first = LOG2_MAX - log2
    inject = first - STAGE_LSB[first]
    vr = np.asarray(xr, dtype=np.int64) << inject
    vi = np.asarray(xi, dtype=np.int64) << inject
    check_range(vr, STAGE_W[first], "input")
    check_range(vi, STAGE_W[first], "input")
    position = np.arange(n_fft)
    for stage in range(first, LOG2_MAX):
        delay = 1 << (11 - stage)
        single = (stage == first) and (log2 % 2 == 1)
        shaped_r = vr.reshape(-1, 2, delay)
        shaped_i = vi.reshape(-1, 2, delay)
        ar, br = shaped_r[:, 0, :], shaped_r[:, 1, :]
        ai, bi = shaped_i[:, 0, :], shaped_i[:, 1, :]
        if stage % 2 == 1 and not single:
            odd = (np.arange(shaped_r.shape[0]) % 2 == 1)[:, None]
            br, bi = np.where(odd, bi, br), np.where(odd, -br, bi)
        vr = np.stack([ar + br, ar - br], 1).reshape(-1)
        vi = np.stack([ai + bi, ai - bi], 1).reshape(-1)
        check_range(vr, STAGE_W[stage] + 1, "stage %d" % stage)
        check_range(vi, STAGE_W[stage] + 1, "stage %d" % stage)
        if stage % 2 == 1 and stage <= 9:
            cos, sin = sincos(twiddle_angle(stage, stage == first, log2, position))
            pr = vr * cos + vi * sin
            pi = vi * cos - vr * sin
            shift = 14 + STAGE_LSB[stage + 1] - STAGE_LSB[stage]
            vr = round_shift(pr, shift)
            vi = round_shift(pi, shift)
            check_range(vr, STAGE_W[stage + 1], "twiddle %d" % stage)
            check_range(vi, STAGE_W[stage + 1], "twiddle %d" % stage)
    return vr, vi


def bit_reverse(value, bits):
    value = np.asarray(value, dtype=np.int64)
    out = np.zeros_like(value)
    for b in range(bits):
        out |= ((value >> b) & 1) << (bits - 1 - b)
    return out


def energy_shift(xr, xi, log2):
    """Normalization shift t and page exponent from the window energy."""
    energy = int(np.sum(np.asarray(xr, dtype=np.int64) ** 2 + np.asarray(xi, dtype=np.int64) ** 2))
    length = energy.bit_length()
    magnitude_log2 = (length + log2 + 1) >> 1
    shift = max(magnitude_log2 - log2 - 8, SHIFT_MIN)
    return shift, shift + log2 - 7, energy


def normalize(yr, yi, shift):
    wr = np.clip(round_shift(yr, shift), -32768, 32767)
    wi = np.clip(round_shift(yi, shift), -32768, 32767)
    return wr, wi


def rotation_angle(bins, ramp, cpe):
    phase = (np.asarray(bins, dtype=np.int64) * ramp + (cpe << 4)) & ((1 << 20) - 1)
    return ((phase + 128) >> 8) & 4095


def rotate(wr, wi, angle):
    cos, sin = sincos(angle)
    pr = round_shift(wr * cos - wi * sin, 14)
    pi = round_shift(wi * cos + wr * sin, 14)
    return np.clip(pr, -32768, 32767), np.clip(pi, -32768, 32767)


def symbol_page(samples, log2, n_prb, ramp, cpe):
    """samples: int array (4, N, 2) of I, Q. Returns words (4, 12 n_prb, 2), exponents, energies."""
    n_fft = 1 << log2
    n_sc = 12 * n_prb
    position = np.arange(n_fft)
    unsigned_bin = bit_reverse(position, log2)
    signed_bin = np.where(unsigned_bin >= n_fft // 2, unsigned_bin - n_fft, unsigned_bin)
    address = signed_bin + 6 * n_prb
    keep = (address >= 0) & (address < n_sc)
    angle = rotation_angle(signed_bin, ramp, cpe)
    words = np.zeros((4, n_sc, 2), dtype=np.int64)
    exps = []
    energies = []
    for ant in range(4):
        xr = samples[ant, :, 0]
        xi = samples[ant, :, 1]
        yr, yi = fft_core(xr, xi, log2)
        shift, exp, energy = energy_shift(xr, xi, log2)
        wr, wi = normalize(yr, yi, shift)
        pr, pi = rotate(wr, wi, angle)
        words[ant, address[keep], 0] = pr[keep]
        words[ant, address[keep], 1] = pi[keep]
        exps.append(exp)
        energies.append(energy)
    return words, exps, energies


def ideal_page(samples, log2, n_prb, ramp, cpe):
    """Double-precision reference of the rotated carrier bins, complex (4, 12 n_prb)."""
    n_fft = 1 << log2
    n_sc = 12 * n_prb
    bins = np.arange(n_sc) - 6 * n_prb
    phase = 2 * np.pi * (cpe * 2.0 ** -16 + ramp * bins * 2.0 ** -20)
    out = np.zeros((4, n_sc), dtype=complex)
    for ant in range(4):
        x = samples[ant, :, 0] + 1j * samples[ant, :, 1]
        spectrum = np.fft.fft(x.astype(complex))
        out[ant] = spectrum[bins % n_fft] * np.exp(1j * phase)
    return out
