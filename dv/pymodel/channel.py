"""Tapped-delay-line fading: exponential power-delay profile at the sample
spacing and Jakes Doppler by a sum of sinusoids."""

import numpy as np
from scipy.optimize import brentq

SINUSOIDS = 32
GRID = 32  # tap gains are computed every GRID samples and interpolated
FLOOR_DB = -30.0


def exponential_profile(rms_delay_s, fs):
    """Tap powers (sum 1) on the sample grid whose rms delay spread is rms_delay_s."""
    target = rms_delay_s * fs
    if target < 1e-3:
        return np.array([1.0])

    def profile(decay):
        count = int(np.ceil(-FLOOR_DB / 10 * np.log(10) * decay)) + 1
        n = np.arange(count)
        p = np.exp(-n / decay)
        return n, p / p.sum()

    def rms(decay):
        n, p = profile(decay)
        mean = np.sum(n * p)
        return np.sqrt(np.sum(p * (n - mean) ** 2)) - target

    decay = brentq(rms, 1e-3, 10 * target + 10)
    return profile(decay)[1]


class Fading:
    """Independent Rayleigh taps for every receive and transmit antenna pair."""

    def __init__(self, n_rx, n_tx, powers, doppler_hz, fs, rng):
        self.n_rx = n_rx
        self.n_tx = n_tx
        self.powers = np.asarray(powers, float)
        self.doppler = doppler_hz
        self.fs = fs
        shape = (n_rx, n_tx, len(self.powers), SINUSOIDS)
        self.angle = rng.uniform(0, 2 * np.pi, shape)
        self.phase = rng.uniform(0, 2 * np.pi, shape)
        self.static = (rng.standard_normal(shape[:3]) + 1j * rng.standard_normal(shape[:3])) / np.sqrt(2)

    def gains(self, t):
        """Tap gains [rx, tx, tap, len(t)] at times t in seconds."""
        t = np.atleast_1d(np.asarray(t, float))
        amp = np.sqrt(self.powers)[None, None, :, None]
        if self.doppler <= 0:
            return np.repeat((self.static[..., None] * amp), len(t), axis=-1)
        w = 2 * np.pi * self.doppler * np.cos(self.angle)
        start = np.exp(1j * self.phase)
        out = np.empty(self.angle.shape[:3] + (len(t),), complex)
        chunk = 64
        for i in range(0, len(t), chunk):
            tc = t[i:i + chunk]
            rot = np.exp(1j * w[..., None] * tc)
            out[..., i:i + chunk] = np.einsum('rtks,rtksn->rtkn', start, rot)
        return out * amp / np.sqrt(SINUSOIDS)

    def gains_grid(self, t0, dt, count):
        """Tap gains [rx, tx, tap, count] at t0 + i dt, i = 0 .. count - 1."""
        amp = np.sqrt(self.powers)[None, None, :, None]
        if self.doppler <= 0:
            return np.repeat((self.static[..., None] * amp), count, axis=-1)
        w = 2 * np.pi * self.doppler * np.cos(self.angle)
        chunk = 64
        steps = np.exp(1j * w[..., None] * (np.arange(chunk) * dt))
        out = np.empty(self.angle.shape[:3] + (count,), complex)
        for i in range(0, count, chunk):
            base = np.exp(1j * (w * (t0 + i * dt) + self.phase))
            m = min(chunk, count - i)
            out[..., i:i + m] = np.einsum('rtks,rtksn->rtkn', base, steps[..., :m])
        return out * amp / np.sqrt(SINUSOIDS)

    def apply(self, x, t0=0.0):
        """Pass x [tx, n] through the channel, starting at time t0; returns [rx, n]."""
        n = x.shape[1]
        ntap = len(self.powers)
        blocks = -(-n // GRID)
        g = self.gains_grid(t0, GRID / self.fs, blocks + 1)
        padded = np.zeros((x.shape[0], ntap - 1 + blocks * GRID), complex)
        padded[:, ntap - 1:ntap - 1 + n] = x
        # shifted copies [tx, tap, block, j] = x[block * GRID + j - tap]
        view = np.lib.stride_tricks.sliding_window_view(padded, ntap, axis=1)[:, :blocks * GRID, ::-1]
        shifted = view.reshape(x.shape[0], blocks, GRID, ntap).transpose(0, 3, 1, 2)
        frac = np.arange(GRID) / GRID
        lo = np.einsum('rtkb,tkbj->rbj', g[..., :blocks], shifted, optimize=True)
        hi = np.einsum('rtkb,tkbj->rbj', g[..., 1:], shifted, optimize=True)
        y = lo * (1 - frac) + hi * frac
        return y.reshape(self.n_rx, blocks * GRID)[:, :n]

    def response(self, t, bins, n_fft):
        """Frequency response [rx, tx, len(bins)] at time t for FFT bins."""
        g = self.gains([t])[..., 0]
        taps = np.arange(len(self.powers))
        e = np.exp(-2j * np.pi * np.outer(taps, bins) / n_fft)
        return g @ e


def resample(x, ratio, delay):
    """Band-limited resampling, output n taken at input time n * ratio + delay."""
    half = 16
    n = x.shape[-1]
    t = np.arange(n) * ratio + delay
    base = np.floor(t).astype(int)
    frac = t - base
    k = np.arange(-half + 1, half + 1)
    offs = frac[:, None] - k[None, :]
    win = np.kaiser(2 * half + 1, 8.0)
    # window evaluated at the continuous offset
    wcont = np.interp(offs, np.arange(-half, half + 1), win)
    h = np.sinc(offs) * wcont
    idx = base[:, None] + k[None, :]
    valid = (idx >= 0) & (idx < n)
    idx = np.clip(idx, 0, n - 1)
    out = np.empty_like(x)
    for r in range(x.shape[0]):
        out[r] = np.sum(np.where(valid, x[r][idx], 0) * h, axis=1)
    return out
