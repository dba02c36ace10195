"""Channel estimation of one RS estimate: LS, mean-delay de-rotation, CDM
despreading, frequency interpolation and the residual covariance per bundle."""

from dataclasses import dataclass

import numpy as np

import kernels
import nrseq
from desc import KERN_SET_A, KERN_SET_B

NANT = 4


@dataclass
class Entry:
    symbol: int
    rows: np.ndarray  # [n_sc, antenna, layer]
    cov: np.ndarray  # [segment, 4, 4], noise covariance at a data element
    slope_in: float = 0.0  # turns per subcarrier used for this estimate
    slope_out: float = 0.0


class Estimator:
    """Keeps the running mean-delay slope from one RS estimate to the next."""

    def __init__(self, loaded_sets=None):
        self.sigma = 0.0  # turns per subcarrier
        self.loaded = loaded_sets or {}

    def _kernel_set(self, job):
        if job.kernel == KERN_SET_A:
            return self.loaded["A"]
        if job.kernel == KERN_SET_B:
            return self.loaded["B"]
        return None

    def _unit_segments(self, job):
        """First unit and unit count of every segment."""
        upp = job.units_per_prb
        return [(first_sc // 12 * upp, count // 12 * upp) for first_sc, count in job.segments()]

    def _pilot_offsets(self, job):
        if job.lf == 1:
            return [0.0]
        if job.pair:
            return [-0.5 / job.span, 0.5 / job.span]
        return [-0.25, 0.25]

    def estimate(self, job, index, pages):
        """pages: list of [antenna, n_sc] for the estimate's symbols (carrier
        subcarriers of the PRB range only)."""
        syms = job.rs_estimates()[index]
        rank = job.eff_rank
        n_sc = job.n_sc
        rel = np.arange(n_sc)
        sigma = self.sigma
        phasor = np.exp(2j * np.pi * sigma * rel)
        m0 = job.first_pilot_index()
        loaded = self._kernel_set(job)
        L = job.lf * job.lt
        rows = np.zeros((n_sc, NANT, 4), complex)
        seg_list = job.segments()
        nseg = len(seg_list)
        sums = np.zeros((nseg, NANT, NANT), complex)
        counts = np.zeros(nseg)
        units = {}
        ls = {}
        for g in job.groups_in_use():
            sc, kprime = job.pilots(g)
            pil = [nrseq.qpsk_pilots(job.cinit[job.rs_symbol_index(sym)][g], m0, len(sc)) for sym in syms]
            v = np.stack([pages[s][:, sc] / (job.beta * pil[s]) for s in range(len(syms))])
            ls[g] = (sc, kprime, v)
            vd = v * phasor[sc][None, None, :]
            nunit = len(sc) // job.lf
            h = {}
            for lay in job.layers_of_group(g):
                acc = np.zeros((NANT, nunit), complex)
                for s in range(len(syms)):
                    for kp in range(job.lf):
                        sign = job.cover_sign(lay, kp, s)
                        acc += sign * vd[s][:, kp::job.lf]
                h[lay] = acc / L
            units[g] = h

        # mean delay from layer 0's group
        g0 = job.layers[0].group
        segs = self._unit_segments(job)
        c = 0j
        h0 = units[g0][0]
        for u0, n in segs:
            if n > 1:
                c += np.sum(h0[:, u0 + 1:u0 + n] * np.conj(h0[:, u0:u0 + n - 1]))
        slope_in = sigma
        if c != 0:
            residual = -np.angle(c) / (2 * np.pi) / job.span
            self.sigma = sigma + residual / 2

        # frequency interpolation
        for g in job.groups_in_use():
            o = job.unit_origin(g)
            D = job.span
            for (first_sc, count), (u0, n) in zip(seg_list, segs):
                taps = np.zeros((count, 4), int)
                coefs = np.zeros((count, 4))
                for e, i in enumerate(range(first_sc, first_sc + count)):
                    coord = 2 * i - o
                    m = coord // (2 * D)
                    mu = (coord - 2 * D * m) / (2 * D)
                    f, coef = kernels.select(job.kernel, n, m - u0, mu, loaded)
                    taps[e, :len(coef)] = u0 + f + np.arange(len(coef))
                    taps[e, len(coef):] = u0 + f
                    coefs[e, :len(coef)] = coef
                for lay in job.layers_of_group(g):
                    hu = units[g][lay]
                    rows[first_sc:first_sc + count, :, lay] = np.einsum('et,aet->ea', coefs, hu[:, taps])
        rows *= np.conj(phasor)[:, None, None]

        # residuals
        beta2 = job.beta ** 2
        for g in job.groups_in_use():
            lays = job.layers_of_group(g)
            ng = len(lays)
            sc, kprime, v = ls[g]
            if ng == L:
                a_mid = np.sqrt(2 * L / 3)
                a_end = np.sqrt(L / 2)
                for si, (u0, n) in enumerate(segs):
                    if n < 2:
                        continue
                    for lay in lays:
                        hu = units[g][lay][:, u0:u0 + n]
                        x = np.zeros((NANT, n), complex)
                        x[:, 1:-1] = (hu[:, 1:-1] - (hu[:, :-2] + hu[:, 2:]) / 2) * a_mid
                        x[:, 0] = (hu[:, 0] - hu[:, 1]) * a_end
                        x[:, -1] = (hu[:, -1] - hu[:, -2]) * a_end
                        sums[si] += x @ x.conj().T
                        counts[si] += n
            elif ng > 0:
                rho = ng / L
                f = kernels.bias_factor(job.kernel, rho, self._pilot_offsets(job), loaded)
                a = 1 / np.sqrt(f)
                seg_of_sc = np.zeros(n_sc, int)
                for si, (first_sc, count) in enumerate(seg_list):
                    seg_of_sc[first_sc:first_sc + count] = si
                for s in range(len(syms)):
                    pred = np.zeros((NANT, len(sc)), complex)
                    for lay in lays:
                        sign = np.array([job.cover_sign(lay, k, s) for k in kprime])
                        pred += sign[None, :] * rows[sc, :, lay].T
                    x = (v[s] - pred) * a
                    for si in range(nseg):
                        sel = seg_of_sc[sc] == si
                        xs = x[:, sel]
                        sums[si] += xs @ xs.conj().T
                        counts[si] += xs.shape[1]
        cov = np.zeros((nseg, NANT, NANT), complex)
        run_sum = np.zeros((NANT, NANT), complex)
        run_count = 0
        for si in range(nseg):
            run_sum += sums[si]
            run_count += counts[si]
            if counts[si] > 0:
                cov[si] = beta2 * sums[si] / counts[si]
            elif run_count > 0:
                cov[si] = beta2 * run_sum / run_count
        rows[:, :, rank:] = 0
        return Entry(symbol=syms[0], rows=rows, cov=cov, slope_in=slope_in, slope_out=self.sigma)
