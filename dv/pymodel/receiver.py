"""The double-precision receiver: FFT pages, RS estimates, time weights and
equalization of every data symbol of a job, in the block's element order."""

from dataclasses import dataclass, field

import numpy as np

import chest
import equalizer
import timeinterp
from desc import TIME_WIENER


@dataclass
class RxSettings:
    placement: int = 0  # sample index of the first CP sample of slot 0, symbol 0
    backoff: int = 0
    carrier_step: int = 0
    nco_hz: float = 0.0  # frequency removed before the FFT
    loaded_sets: dict = field(default_factory=dict)  # 'A', 'B': taps [24, 4]
    wiener: dict = field(default_factory=dict)  # weight set index: [14, 4]


@dataclass
class SymbolOut:
    symbol: int
    sc: np.ndarray  # carrier subcarriers of the data elements
    x: np.ndarray  # [element, rank] unbiased symbols
    sinr: np.ndarray  # [element, rank] linear
    ill: np.ndarray


class Receiver:
    def __init__(self, num, rx, settings):
        self.num = num
        self.rx = np.asarray(rx)
        self.set = settings
        self.est = chest.Estimator(settings.loaded_sets)
        self._pages = {}
        if settings.nco_hz:
            n = np.arange(self.rx.shape[1])
            self.rx = self.rx * np.exp(-2j * np.pi * settings.nco_hz * n / num.fs)[None, :]

    def page(self, slot, sym):
        """Carrier subcarriers [antenna, n_sc] of one symbol after ramp and CPE."""
        key = (slot, sym)
        if key in self._pages:
            return self._pages[key]
        num = self.num
        n = num.n_fft
        b = self.set.backoff
        start = self.set.placement + slot * num.slot_len + num.sym_start(sym)
        w = start + num.cp(sym) - b
        seg = self.rx[:, w:w + n]
        spec = np.fft.fft(seg, axis=1) / np.sqrt(n)
        k = num.bin_of(np.arange(num.n_sc))
        out = spec[:, k % n]
        # window backoff and the NR per-symbol carrier phase
        turns = b * k / n + (self.set.carrier_step * (start + num.cp(sym) - self.set.placement)
                             % (1 << 32)) / 2.0 ** 32
        out = out * np.exp(2j * np.pi * turns)[None, :]
        self._pages[key] = out
        return out

    def job_pages(self, job, sym):
        base = 12 * job.prb_start
        return self.page(job.slot, sym)[:, base:base + job.n_sc]

    def run_job(self, job):
        """Estimates in symbol order, then every data symbol."""
        entries = []
        for i, syms in enumerate(job.rs_estimates()):
            pages = [self.job_pages(job, s) for s in syms]
            entries.append(self.est.estimate(job, i, pages))
        rs_syms = [e.symbol for e in entries]
        outs = []
        wiener = self.set.wiener.get(job.tset) if job.tmode == TIME_WIENER else None
        seg_of_sc = np.zeros(job.n_sc, int)
        for si, (first, count) in enumerate(job.segments()):
            seg_of_sc[first:first + count] = si
        rank = job.eff_rank
        for sym in job.data_symbols():
            idx, w = timeinterp.weights(rs_syms, sym, job.tmode, job.extrap, wiener)
            h = sum(wi * entries[i].rows for i, wi in zip(idx, w))[:, :, :rank]
            used = [i for i, wi in zip(idx, w) if wi != 0] or [idx[0]]
            cov = sum(entries[i].cov for i in used) / len(used)
            mask = job.data_mask_of_symbol(sym)
            rel = np.nonzero(mask)[0]
            y = self.job_pages(job, sym)[:, rel].T
            pairs = equalizer.pair_list(rel, seg_of_sc, rank, job.perre)
            x, sinr, ill = equalizer.equalize(y, h[rel], cov[seg_of_sc[rel]], job.eqmode, pairs)
            outs.append(SymbolOut(sym, rel + 12 * job.prb_start, x, sinr, ill))
        return entries, outs
