"""Cyclic-prefix maximum-likelihood timing and fractional frequency, and the
Cramer-Rao bound of the frequency estimate."""

import numpy as np


def cpml(r, start, cp, n_fft, window, rho=0.5):
    """Estimate on the symbol whose expected CP starts at sample `start`.

    r is [antenna, samples]. Returns (timing offset, cfo in subcarrier
    spacings, metric, gamma) for the candidate d in -window .. window with the
    largest |gamma(d)| - rho Phi(d)."""
    best = None
    for d in range(-window, window + 1):
        a = r[:, start + d:start + d + cp]
        b = r[:, start + d + n_fft:start + d + n_fft + cp]
        gamma = np.sum(a * np.conj(b))
        phi = 0.5 * np.sum(np.abs(a) ** 2 + np.abs(b) ** 2)
        j = np.abs(gamma) - rho * phi
        if best is None or j > best[0]:
            best = (j, d, gamma, phi)
    _, d, gamma, phi = best
    cfo = -np.angle(gamma) / (2 * np.pi)
    metric = np.abs(gamma) / phi if phi > 0 else 0.0
    return d, cfo, metric, gamma


def crb(snr_lin, products):
    """Bound on the variance of the fractional CFO (squared subcarrier spacings)
    from `products` independent CP products at the known timing."""
    return (1 + 2 * snr_lin) / (8 * np.pi ** 2 * products * snr_lin ** 2)


def cfo_trials(n_fft, cp, n_ant, snr_db, cfo, trials, rng, source="gaussian", occupied=None):
    """Errors (estimate - truth, subcarrier spacings) of the ungated estimator at
    the known timing, one symbol per trial."""
    snr = 10 ** (snr_db / 10)
    errors = np.empty(trials)
    n = np.arange(cp + n_fft)
    rot = np.exp(2j * np.pi * cfo * n / n_fft)
    for t in range(trials):
        if source == "gaussian":
            body = (rng.standard_normal((n_ant, n_fft)) + 1j * rng.standard_normal((n_ant, n_fft))) / np.sqrt(2)
        else:
            spec = np.zeros((n_ant, n_fft), complex)
            k = np.arange(-occupied // 2, occupied // 2) % n_fft
            bits = rng.integers(0, 4, (n_ant, occupied))
            spec[:, k] = (np.exp(1j * np.pi / 4 * (2 * bits + 1)))
            body = np.fft.ifft(spec, axis=1) * n_fft / np.sqrt(occupied)
        sym = np.concatenate([body[:, n_fft - cp:], body], axis=1) * rot
        noise = np.sqrt(0.5 / snr) * (rng.standard_normal(sym.shape) + 1j * rng.standard_normal(sym.shape))
        _, est, _, _ = cpml(sym + noise, 0, cp, n_fft, 0)
        errors[t] = (est - cfo + 0.5) % 1.0 - 0.5
    return errors
