"""Waveform synthesis: NR OFDM grids from job descriptors and SSB settings,
fading, noise, frequency and timing impairments, clipping and 16-bit
quantization."""

import json
import os
from dataclasses import asdict, dataclass, field

import numpy as np

import channel
import nrseq
from desc import Job
from numerology import SYMBOLS_PER_SLOT, Numerology

FULL_SCALE = 32768.0
NPORT = 4


def qam(bits, qm):
    """TS 38.211 clause 5.1 modulation of bit rows [count, qm], unit mean power."""
    if qm == 1:
        raise ValueError("BPSK is not used")
    b = 1 - 2 * bits.astype(float)
    half = qm // 2
    # innermost bit pair first, outermost last
    re = b[:, qm - 2].copy()
    im = b[:, qm - 1].copy()
    for i in range(half - 2, -1, -1):
        level = 2 ** (half - 1 - i)
        re = b[:, 2 * i] * (level - re)
        im = b[:, 2 * i + 1] * (level - im)
    norm = {2: 2.0, 4: 10.0, 6: 42.0, 8: 170.0}[qm]
    return (re + 1j * im) / np.sqrt(norm)


@dataclass
class TxJob:
    words: list
    qm: int = 8
    seed: int = 1

    @property
    def job(self):
        return Job.from_words(self.words)


@dataclass
class SsbSpec:
    slot: int = 0
    first_sym: int = 2
    sc0: int = 0
    n_id1: int = 0
    n_id2: int = 0
    i_ssb: int = 0
    n_hf: int = 0
    l_max: int = 4
    seed: int = 1


@dataclass
class ChannelSpec:
    fading: str = "identity"  # identity, flat (static orthogonal) or tdl
    delay_spread: float = 0.0  # rms, seconds
    doppler: float = 0.0  # Hz
    n_rx: int = 4
    seed: int = 1


@dataclass
class Impairments:
    snr_db: float = None  # per element and receive antenna, None for no noise
    cfo_hz: float = 0.0
    sco_ppm: float = 0.0
    delay: float = 0.0  # samples, may be fractional
    level_dbfs: float = -12.0  # rms of every antenna against full scale
    carrier_step: int = 0
    clip_start: int = -1
    clip_len: int = 0
    clip_gain_db: float = 0.0
    quantize: bool = True
    seed: int = 1


@dataclass
class Scenario:
    num: Numerology = field(default_factory=Numerology)
    nslots: int = 1
    lead: int = 0  # silent samples before slot 0, the placement index
    tail: int = 0
    jobs: list = field(default_factory=list)
    ssbs: list = field(default_factory=list)
    chan: ChannelSpec = field(default_factory=ChannelSpec)
    imp: Impairments = field(default_factory=Impairments)

    def to_json(self):
        d = asdict(self)
        return json.dumps(d, indent=1)

    @classmethod
    def from_json(cls, text):
        d = json.loads(text)
        return cls(num=Numerology(**d["num"]), nslots=d["nslots"], lead=d["lead"], tail=d["tail"],
                   jobs=[TxJob(**j) for j in d["jobs"]], ssbs=[SsbSpec(**s) for s in d["ssbs"]],
                   chan=ChannelSpec(**d["chan"]), imp=Impairments(**d["imp"]))


class Waveform:
    """Samples of the four antennas and what the transmitter sent."""

    def __init__(self, scen):
        self.scen = scen
        self.num = scen.num
        nsym = scen.nslots * SYMBOLS_PER_SLOT
        self.grid = np.zeros((NPORT, nsym, self.num.n_sc), complex)
        self.data = []  # per job: {slot symbol: (symbols [n_sc, rank], mask [n_sc])}
        self.pbch = []
        self.samples = None  # int16 [rx, n, 2] as I, Q
        self.ideal = None  # rx before noise and quantization, in sample units
        self.scale = 1.0
        self.nclip = 0
        self.fading = None

    # resource grid

    def _row(self, slot, sym):
        return slot * SYMBOLS_PER_SLOT + sym

    def map_job(self, tx):
        job = tx.job
        rng = np.random.default_rng(tx.seed)
        rank = job.eff_rank
        amp = 1 / np.sqrt(rank)
        base = 12 * job.prb_start
        sent = {}
        for sym in job.data_symbols():
            mask = job.data_mask_of_symbol(sym)
            bits = rng.integers(0, 2, (job.n_sc * rank, tx.qm))
            x = qam(bits, tx.qm).reshape(job.n_sc, rank)
            x[~mask] = 0
            row = self._row(job.slot, sym)
            for lay in range(rank):
                self.grid[lay, row, base:base + job.n_sc] += amp * x[:, lay]
            sent[sym] = (x, mask)
        m0 = job.first_pilot_index()
        for syms in job.rs_estimates():
            for g in job.groups_in_use():
                sc, kprime = job.pilots(g)
                for second, sym in enumerate(syms):
                    pil = nrseq.qpsk_pilots(job.cinit[job.rs_symbol_index(sym)][g], m0, len(sc))
                    row = self._row(job.slot, sym)
                    for lay in job.layers_of_group(g):
                        sign = np.array([job.cover_sign(lay, k, second) for k in kprime])
                        self.grid[lay, row, base + sc] += amp * job.beta * sign * pil
        self.data.append(sent)

    def map_ssb(self, b):
        rng = np.random.default_rng(b.seed)
        bits = rng.integers(0, 2, (432, 2))
        pbch = qam(bits, 2)
        g = nrseq.ssb_grid(b.n_id1, b.n_id2, b.i_ssb, b.n_hf, b.l_max, pbch)
        for s in range(4):
            self.grid[0, self._row(b.slot, b.first_sym + s), b.sc0:b.sc0 + nrseq.SSB_SC] += g[s]
        self.pbch.append(pbch)

    # time domain

    def modulate(self):
        num = self.num
        n = num.n_fft
        scen = self.scen
        total = scen.lead + scen.nslots * num.slot_len + scen.tail
        x = np.zeros((NPORT, total), complex)
        bins = num.bin_of(np.arange(num.n_sc)) % n
        step = scen.imp.carrier_step
        for slot in range(scen.nslots):
            for sym in range(SYMBOLS_PER_SLOT):
                row = self._row(slot, sym)
                spec = np.zeros((NPORT, n), complex)
                spec[:, bins] = self.grid[:, row, :]
                body = np.fft.ifft(spec, axis=1) * np.sqrt(n)
                cp = num.cp(sym)
                start = scen.lead + slot * num.slot_len + num.sym_start(sym)
                useful = start + cp
                # NR restarts the upconversion phase at every useful part, phase origin at slot 0
                turns = (step * (useful - scen.lead) % (1 << 32)) / 2.0 ** 32
                rot = np.exp(-2j * np.pi * turns)
                x[:, start:useful] = body[:, n - cp:] * rot
                x[:, useful:useful + n] = body * rot
        return x

    def build(self):
        scen = self.scen
        for tx in scen.jobs:
            self.map_job(tx)
        for b in scen.ssbs:
            self.map_ssb(b)
        tx = self.modulate()
        self.tx = tx
        chan = scen.chan
        fs = self.num.fs
        if chan.fading == "identity":
            rx = tx[:chan.n_rx].copy()
        elif chan.fading == "flat":
            # static orthogonal mixing, every port reaches every antenna with unit gain
            n = np.arange(NPORT)
            mix = np.exp(-2j * np.pi * np.outer(n, n) / NPORT)
            rx = mix[:chan.n_rx] @ tx
        else:
            rng = np.random.default_rng(chan.seed)
            powers = channel.exponential_profile(chan.delay_spread, fs)
            self.fading = channel.Fading(chan.n_rx, NPORT, powers, chan.doppler, fs, rng)
            rx = self.fading.apply(tx)
        if rx.shape[0] < 4:
            rx = np.vstack([rx, np.zeros((4 - rx.shape[0], rx.shape[1]), complex)])
        imp = scen.imp
        frac = imp.delay - np.floor(imp.delay)
        if imp.sco_ppm != 0 or frac != 0:
            rx = channel.resample(rx, 1 + imp.sco_ppm * 1e-6, -frac)
        shift = int(np.floor(imp.delay))
        if shift:
            rx = np.roll(rx, shift, axis=1)
            if shift > 0:
                rx[:, :shift] = 0
            else:
                rx[:, shift:] = 0
        if imp.cfo_hz:
            rx = rx * np.exp(2j * np.pi * imp.cfo_hz * np.arange(rx.shape[1]) / fs)[None, :]
        self.ideal = rx.copy()
        rng = np.random.default_rng(imp.seed)
        if imp.snr_db is not None:
            sigma = np.sqrt(10 ** (-imp.snr_db / 10) / 2)
            rx = rx + sigma * (rng.standard_normal(rx.shape) + 1j * rng.standard_normal(rx.shape))
        active = slice(scen.lead, scen.lead + scen.nslots * self.num.slot_len)
        power = np.mean(np.abs(rx[:, active]) ** 2)
        self.scale = FULL_SCALE * 10 ** (imp.level_dbfs / 20) / np.sqrt(power) if power > 0 else 1.0
        gain = np.full(rx.shape[1], self.scale)
        if imp.clip_start >= 0:
            gain[imp.clip_start:imp.clip_start + imp.clip_len] *= 10 ** (imp.clip_gain_db / 20)
        v = rx * gain[None, :]
        if imp.quantize:
            re = np.floor(v.real + 0.5)
            im = np.floor(v.imag + 0.5)
            over = (re > 32767) | (re < -32768) | (im > 32767) | (im < -32768)
            self.nclip = int(np.count_nonzero(over))
            re = np.clip(re, -32768, 32767)
            im = np.clip(im, -32768, 32767)
            self.samples = np.stack([re, im], axis=-1).astype(np.int16)
            self.rx = re + 1j * im
        else:
            self.samples = None
            self.rx = v
        return self

    # export

    def save(self, folder):
        """Case folder: scenario, samples per lane as hex words, transmitted symbols."""
        os.makedirs(folder, exist_ok=True)
        with open(os.path.join(folder, "scenario.json"), "w") as f:
            f.write(self.scen.to_json())
        np.save(os.path.join(folder, "samples.npy"), self.samples)
        num = self.num
        with open(os.path.join(folder, "case.txt"), "w") as f:
            f.write("fft_log2 %d\nscs %d\nn_prb %d\nslots %d\nplacement %d\nsamples %d\n" % (
                num.fft_log2, num.scs, num.n_prb, self.scen.nslots, self.scen.lead, self.samples.shape[1]))
        for a in range(4):
            words = (self.samples[a, :, 1].astype(np.int64) & 0xFFFF) << 16 | (self.samples[a, :, 0].astype(np.int64) & 0xFFFF)
            np.savetxt(os.path.join(folder, "rx%d.hex" % a), words, fmt="%08x")
        arrays = {}
        for j, sent in enumerate(self.data):
            for sym, (x, mask) in sent.items():
                arrays["job%d_sym%d" % (j, sym)] = x
                arrays["job%d_mask%d" % (j, sym)] = mask
        np.savez(os.path.join(folder, "sent.npz"), **arrays)


def load(folder):
    """Scenario, received samples (complex) and the transmitted data of a case folder."""
    with open(os.path.join(folder, "scenario.json")) as f:
        scen = Scenario.from_json(f.read())
    s = np.load(os.path.join(folder, "samples.npy")).astype(float)
    rx = s[..., 0] + 1j * s[..., 1]
    sent_npz = np.load(os.path.join(folder, "sent.npz"))
    data = []
    for j, tx in enumerate(scen.jobs):
        sent = {}
        for sym in tx.job.data_symbols():
            sent[sym] = (sent_npz["job%d_sym%d" % (j, sym)], sent_npz["job%d_mask%d" % (j, sym)])
        data.append(sent)
    return scen, rx, data
