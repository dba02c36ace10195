"""Bit-true reference of the front-end numerics (fi_ingress derotator, fi_cpml
estimator), written from the front-end numerics document."""

import math

import numpy as np

NANT = 4


def floor_shift(value, shift):
    return value >> shift


def round_shift(value, shift):
    if shift == 0:
        return value
    return (value + (1 << (shift - 1))) >> shift


def wrap(value, bits):
    value &= (1 << bits) - 1
    if value >> (bits - 1):
        value -= 1 << bits
    return value


def clamp(value, low, high):
    return max(low, min(high, value))


def cp_class(scs, sym):
    if scs == 1:
        return 11 if sym == 0 else 9
    return 10 if sym in (0, 7) else 9


def cp_length(scs, log2n, sym):
    return cp_class(scs, sym) << (log2n - 7)


# ingress derotator

SIN_TABLE = [round(32767 * math.sin(2 * math.pi * k / 1024)) for k in range(257)]


def nco_sincos(phase):
    q_phase = (phase + (1 << 21)) & 0xFFFFFFFF
    t = q_phase >> 22
    quadrant = t >> 8
    k = t & 0xFF
    f = (q_phase & ((1 << 22) - 1)) - (1 << 21)
    f16 = f >> 6
    d = (f16 * 51472 + (1 << 16)) >> 17
    s_k = SIN_TABLE[k]
    s_c = SIN_TABLE[256 - k]
    if quadrant == 0:
        sa, ca = s_k, s_c
    elif quadrant == 1:
        sa, ca = s_c, -s_k
    elif quadrant == 2:
        sa, ca = -s_k, -s_c
    else:
        sa, ca = -s_c, s_k
    sn = clamp(sa + ((d * ca + (1 << 21)) >> 22), -32767, 32767)
    cs = clamp(ca - ((d * sa + (1 << 21)) >> 22), -32767, 32767)
    return cs, sn


def derotate(x_re, x_im, phase):
    cs, sn = nco_sincos(phase)
    y_re = (x_re * cs + x_im * sn + (1 << 14)) >> 15
    y_im = (x_im * cs - x_re * sn + (1 << 14)) >> 15
    return clamp(y_re, -32768, 32767), clamp(y_im, -32768, 32767)


# shared cordic, vectoring mode, W = 18, ITER = 16, ANGLE_W = 16

CORDIC_W = 18
CORDIC_ITER = 16
CORDIC_GUARD = 5
CORDIC_XW = CORDIC_W + 2 + CORDIC_GUARD
CORDIC_ZW = 16 + CORDIC_GUARD
CORDIC_GAIN_W = CORDIC_W + 1


def _cordic_tables():
    atan = []
    for i in range(CORDIC_ITER):
        a32 = round(math.atan(2.0**-i) / (2 * math.pi) * 2**32)
        atan.append((a32 + (1 << (31 - CORDIC_ZW))) >> (32 - CORDIC_ZW))
    gain = 1.0
    for i in range(CORDIC_ITER):
        gain *= math.sqrt(1.0 + 2.0 ** (-2 * i))
    inv32 = min(round(2**32 / gain), 2**32 - 1)
    inv = (inv32 + (1 << (31 - CORDIC_GAIN_W))) >> (32 - CORDIC_GAIN_W)
    return atan, inv


CORDIC_ATAN, CORDIC_INV_GAIN = _cordic_tables()


def cordic_vector(x, y):
    x_ext = x << CORDIC_GUARD
    y_ext = y << CORDIC_GUARD
    if x < 0:
        x_ext, y_ext = -x_ext, -y_ext
        z = wrap(1 << (CORDIC_ZW - 1), CORDIC_ZW)
    else:
        z = 0
    for i in range(CORDIC_ITER):
        if y_ext < 0:
            x_ext, y_ext, z = x_ext - (y_ext >> i), y_ext + (x_ext >> i), z - CORDIC_ATAN[i]
        else:
            x_ext, y_ext, z = x_ext + (y_ext >> i), y_ext - (x_ext >> i), z + CORDIC_ATAN[i]
        x_ext = wrap(x_ext, CORDIC_XW)
        y_ext = wrap(y_ext, CORDIC_XW)
        z = wrap(z, CORDIC_ZW)
    drop = CORDIC_GUARD + CORDIC_GAIN_W
    mag = (x_ext * CORDIC_INV_GAIN + (1 << (drop - 1))) >> drop
    mag = min(mag, (1 << CORDIC_W) - 1)
    angle = ((z + (1 << (CORDIC_GUARD - 1))) >> CORDIC_GUARD) & 0xFFFF
    return mag, angle


# cp ml estimator


def msb(value):
    return value.bit_length() - 1


class Cpml:
    """Sequence state of fi_cpml: rho, drift position, sco, acquisition sum."""

    def __init__(self, gate=0xE666, acq_log2n=None):
        """acq_log2n set means one acquisition started before the first
        symbol, over 2^acq_log2n estimates."""
        self.gate = gate
        self.acq_active = acq_log2n is not None
        self.acq_log2n = acq_log2n or 0
        self.rho = 0x8000
        self.pos = 0
        self.sco = 0
        self.acq_re = 0
        self.acq_im = 0
        self.acq_energy = 0
        self.acq_count = 0

    def estimate(self, vectors, start, cp, log2n, win, late=False):
        """vectors maps sample index to a list of four (re, im); returns the
        estimate fields and the acquisition output, if any."""
        n = 1 << log2n
        if late:
            time = 0
            cfo = 0
            metric = 0
            gate = 0
            drift = 0
            best_re = 0
            best_im = 0
            best_phi = 0
        else:
            base = start - win
            count = cp + 2 * win
            p_re = []
            p_im = []
            e = []
            for j in range(count):
                m = base + j
                acc_re = 0
                acc_im = 0
                acc_e = 0
                for a in range(NANT):
                    ar, ai = vectors[m][a]
                    br, bi = vectors[m + n][a]
                    acc_re += ar * br + ai * bi
                    acc_im += ai * br - ar * bi
                    acc_e += ar * ar + ai * ai + br * br + bi * bi
                p_re.append((acc_re + (1 << 11)) >> 12)
                p_im.append((acc_im + (1 << 11)) >> 12)
                e.append((acc_e + (1 << 12)) >> 13)
            best = None
            g_re = sum(p_re[0:cp])
            g_im = sum(p_im[0:cp])
            phi = sum(e[0:cp])
            for index in range(2 * win + 1):
                if index > 0:
                    j = index + cp - 1
                    g_re += p_re[j] - p_re[j - cp]
                    g_im += p_im[j] - p_im[j - cp]
                    phi += e[j] - e[j - cp]
                u = (g_re ^ (g_re >> 31)) | (g_im ^ (g_im >> 31))
                u &= (1 << 31) - 1
                shift = max(0, msb(u) - 15) if u else 0
                mag, angle = cordic_vector(g_re >> shift, g_im >> shift)
                big_m = mag << shift
                value = big_m - ((self.rho * phi) >> 16)
                if best is None or value > best[0]:
                    best = (value, index - win, angle, big_m, phi, g_re, g_im)
            _, time, angle, big_m, phi, best_re, best_im = best
            best_phi = phi
            cfo = (-angle) & 0xFFFF
            if phi == 0:
                metric = 0
            elif big_m >= phi:
                metric = 0xFFFF
            else:
                metric = (big_m << 16) // phi
            gate = 1 if metric >= self.gate else 0
            if gate:
                drift = clamp(time - self.pos, -1, 1)
                self.pos += drift
                self.sco = wrap(self.sco + ((drift * (1 << 14) - self.sco) >> 6), 16)
            else:
                drift = 0
            self.rho = metric
        acq = None
        if self.acq_active:
            self.acq_re += best_re
            self.acq_im += best_im
            self.acq_energy += best_phi
            self.acq_count += 1
            if self.acq_count == 1 << self.acq_log2n:
                shift = self.acq_log2n
                acq = (self.acq_re >> shift, self.acq_im >> shift, self.acq_energy >> shift, self.acq_count)
                self.acq_active = False
        return (time, cfo, metric, gate, drift, self.sco), acq


# stimulus


def ofdm_stream(rng, scs, log2n, first_sym, nsym, snr_db, cfo, delay, level_dbfs, pre=0):
    """Complex Gaussian OFDM-like symbols with cyclic prefixes on four antennas,
    delayed by delay samples, rotated by cfo subcarriers and with AWGN at
    snr_db, quantized to 16 bits at level_dbfs per antenna. Returns the sample
    array (nsamp, 4) of complex ints and the nominal symbol starts."""
    n = 1 << log2n
    starts = []
    pieces = []
    position = pre
    sym = first_sym
    for _ in range(nsym):
        cp = cp_length(scs, log2n, sym % 14)
        starts.append((position, cp, sym % 14))
        body = (rng.standard_normal((n, NANT)) + 1j * rng.standard_normal((n, NANT))) / math.sqrt(2)
        pieces.append(np.concatenate([body[n - cp :], body]))
        position += n + cp
        sym += 1
    signal = np.concatenate(pieces)
    signal = np.concatenate([np.zeros((pre + max(delay, 0), NANT)), signal, np.zeros((n, NANT))])
    if delay < 0:
        signal = signal[-delay:]
    total = signal.shape[0]
    t = np.arange(total)[:, None]
    signal = signal * np.exp(2j * math.pi * cfo * t / n)
    noise_var = 10 ** (-snr_db / 10)
    noise = (rng.standard_normal(signal.shape) + 1j * rng.standard_normal(signal.shape)) * math.sqrt(noise_var / 2)
    signal = signal + noise
    scale = 32767 * 10 ** (level_dbfs / 20) / math.sqrt(1 + noise_var)
    re = np.clip(np.round(signal.real * scale), -32768, 32767).astype(np.int64)
    im = np.clip(np.round(signal.imag * scale), -32768, 32767).astype(np.int64)
    return re, im, starts
