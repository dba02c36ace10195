"""Frequency-interpolation kernels, their tap selection near segment edges,
the loadable raised-cosine and Wiener sets, and the bias scale of the
smoothed residual route."""

import numpy as np

from desc import KERN_CUBIC, KERN_LINEAR, KERN_PARABOLIC, KERN_SECOND

ALPHA = 0.5


def linear(x):
    return [1 - x, x]


def second(x):
    return [(x - 1) * (x - 2) / 2, -x * (x - 2), x * (x - 1) / 2]


def cubic(x):
    return [-x ** 3 / 6 + x ** 2 / 2 - x / 3,
            x ** 3 / 2 - x ** 2 - x / 2 + 1,
            -x ** 3 / 2 + x ** 2 / 2 + x,
            x ** 3 / 6 - x / 6]


def parabolic(x):
    a = ALPHA
    return [a * x ** 2 - a * x,
            -a * x ** 2 + (a - 1) * x + 1,
            -a * x ** 2 + (a + 1) * x,
            a * x ** 2 - a * x]


BUILTIN4 = {KERN_CUBIC: cubic, KERN_PARABOLIC: parabolic}


def raised_cosine_set(rolloff=0.5):
    """Four taps per position mu24 of a raised-cosine interpolator, unit DC gain.

    Taps sit at unit offsets -1, 0, 1, 2 from the left unit; the window shift
    of the raised cosine is left to the mean-delay rotation."""
    out = np.zeros((24, 4))
    for mu24 in range(24):
        x = mu24 / 24
        d = x - np.arange(-1, 3)
        den = 1 - (2 * rolloff * d) ** 2
        with np.errstate(divide="ignore", invalid="ignore"):
            c = np.sinc(d) * np.cos(np.pi * rolloff * d) / den
        # the removable singularity at |d| = 1 / (2 rolloff)
        sing = np.abs(den) < 1e-12
        c[sing] = np.pi / 4 * np.sinc(1 / (2 * rolloff))
        out[mu24] = c / c.sum()
    return out


def wiener_set(rms_delay_s, scs_hz, span, snr_db):
    """Four real taps per position of a frequency Wiener filter on units of
    `span` subcarriers, exponential profile, after mean-delay de-rotation.

    The de-rotated correlation exp(j 2 pi tau k df) / (1 + j 2 pi tau k df)
    has a small imaginary part; the set uses its real part, because loaded
    taps are real. Every position is scaled to a unit sum, because the
    equalizer unbiases with the interpolated estimate itself."""
    tau = rms_delay_s
    noise = 10 ** (-snr_db / 10)

    def corr(k):
        k = np.asarray(k, float)
        w = 2 * np.pi * tau * k * scs_hz
        return np.real(np.exp(1j * w) / (1 + 1j * w))

    base = np.arange(-1, 3) * span
    rpp = corr(base[:, None] - base[None, :]) + noise * np.eye(4)
    out = np.zeros((24, 4))
    for mu24 in range(24):
        pos = mu24 / 24 * span
        w = np.linalg.solve(rpp, corr(pos - base))
        out[mu24] = w / np.sum(w)
    return out


def select(kernel, n, mloc, mu, loaded=None):
    """Taps for one output: (first tap relative to the segment, coefficients).

    mloc is the unit left of the output relative to the segment's first unit,
    mu the position between it and the next unit (0 <= mu < 1)."""
    if n == 1:
        return 0, [1.0]
    if mloc < 0 or mloc >= n - 1:
        f = min(max(mloc, 0), n - 2)
        return f, linear(mloc - f + mu)
    if kernel == KERN_LINEAR or n == 2:
        return mloc, linear(mu)
    if kernel == KERN_SECOND or n == 3 or mloc == 0 or mloc == n - 2:
        f = min(mloc, n - 3)
        return f, second(mloc - f + mu)
    if kernel in BUILTIN4:
        return mloc - 1, BUILTIN4[kernel](mu)
    mu24 = int(round(mu * 24))
    return mloc - 1, list(loaded[mu24])


def bias_factor(kernel, rho, offsets, loaded=None):
    """Noise left in a smoothed residual, averaged over the pilot offsets (in
    units of the unit span) of one unit in the interior of a segment."""
    n = 64
    mid = 32
    fs = []
    for off in offsets:
        pos = mid + off
        m = int(np.floor(pos))
        mu = pos - m
        first, c = select(kernel, n, m, mu, loaded)
        c = np.asarray(c, float)
        own = c[mid - first] if 0 <= mid - first < len(c) else 0.0
        fs.append(1 - 2 * rho * own + rho * np.sum(c ** 2))
    return float(np.mean(fs))
