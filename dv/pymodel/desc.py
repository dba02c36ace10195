"""Job descriptors in the 24-word layout of the register map, and the
reference-signal geometry that follows from them."""

from dataclasses import dataclass, field

import numpy as np

DESC_WORDS = 24
JOB_PDSCH, JOB_PDCCH, JOB_TRS, JOB_SSB, JOB_HOLD = range(5)
EQ_IRC, EQ_MMSE, EQ_ZF = range(3)
KERN_LINEAR, KERN_SECOND, KERN_CUBIC, KERN_PARABOLIC, KERN_SET_A, KERN_SET_B = range(6)
TIME_HOLD, TIME_LINEAR, TIME_WIENER = range(3)


def _bits(word, lsb, width):
    return (word >> lsb) & ((1 << width) - 1)


def _signed(value, width):
    return value - (1 << width) if value >> (width - 1) else value


@dataclass
class Layer:
    group: int = 0
    fcc: int = 0
    tcc: int = 0


@dataclass
class Job:
    jtype: int = JOB_PDSCH
    slot: int = 0
    rs_mask: int = 0
    data_mask: int = 0
    pair: int = 0
    spacing: int = 2
    offset: int = 0
    gstep: int = 1
    ngroup: int = 2
    double: int = 0
    fcc: int = 1
    nodata: int = 0
    rank: int = 1
    layers: list = field(default_factory=lambda: [Layer() for _ in range(4)])
    prb_start: int = 0
    prb_count: int = 1
    bundle: int = 0
    pscale: int = 64  # Q2.6
    refoff: int = 0
    eqmode: int = EQ_IRC
    perre: int = 0
    kernel: int = KERN_LINEAR
    tmode: int = TIME_LINEAR
    tset: int = 0
    extrap: int = 0
    cinit: list = field(default_factory=lambda: [[0, 0, 0] for _ in range(4)])  # [RS symbol][group]

    # descriptor words

    def words(self):
        w = [0] * DESC_WORDS
        w[0] = self.jtype | (self.slot & 0xFFFF) << 16
        w[1] = self.rs_mask | self.data_mask << 16
        w[2] = (self.pair | self.spacing << 1 | self.offset << 4 | self.gstep << 7 | self.ngroup << 9
                | self.double << 11 | self.fcc << 12 | self.nodata << 13)
        ports = self.rank
        for i in range(4):
            lay = self.layers[i]
            ports |= (lay.group | lay.fcc << 2 | lay.tcc << 3) << (8 + 4 * i)
        w[3] = ports
        w[4] = self.prb_start | self.prb_count << 9 | self.bundle << 18
        w[5] = self.pscale | (self.refoff & 0x1FFF) << 16
        w[6] = (self.eqmode | self.perre << 2 | self.kernel << 4 | self.tmode << 8 | self.tset << 10
                | self.extrap << 11)
        for i in range(4):
            for g in range(3):
                w[8 + 3 * i + g] = self.cinit[i][g] & 0x7FFFFFFF
        return w

    @classmethod
    def from_words(cls, w):
        j = cls()
        j.jtype = _bits(w[0], 0, 3)
        j.slot = _bits(w[0], 16, 16)
        j.rs_mask = _bits(w[1], 0, 14)
        j.data_mask = _bits(w[1], 16, 14)
        j.pair = _bits(w[2], 0, 1)
        j.spacing = _bits(w[2], 1, 3)
        j.offset = _bits(w[2], 4, 3)
        j.gstep = _bits(w[2], 7, 2)
        j.ngroup = _bits(w[2], 9, 2)
        j.double = _bits(w[2], 11, 1)
        j.fcc = _bits(w[2], 12, 1)
        j.nodata = _bits(w[2], 13, 3)
        j.rank = _bits(w[3], 0, 3)
        j.layers = []
        for i in range(4):
            f = _bits(w[3], 8 + 4 * i, 4)
            j.layers.append(Layer(f & 3, f >> 2 & 1, f >> 3 & 1))
        j.prb_start = _bits(w[4], 0, 9)
        j.prb_count = _bits(w[4], 9, 9)
        j.bundle = _bits(w[4], 18, 3)
        j.pscale = _bits(w[5], 0, 8)
        j.refoff = _signed(_bits(w[5], 16, 13), 13)
        j.eqmode = _bits(w[6], 0, 2)
        j.perre = _bits(w[6], 2, 1)
        j.kernel = _bits(w[6], 4, 3)
        j.tmode = _bits(w[6], 8, 2)
        j.tset = _bits(w[6], 10, 1)
        j.extrap = _bits(w[6], 11, 1)
        j.cinit = [[w[8 + 3 * i + g] & 0x7FFFFFFF for g in range(3)] for i in range(4)]
        return j

    # symbols

    def rs_estimates(self):
        """List of estimates, each the list of its symbols (two with DOUBLE)."""
        syms = [s for s in range(14) if self.rs_mask >> s & 1]
        if not self.double:
            return [[s] for s in syms]
        return [syms[i:i + 2] for i in range(0, len(syms), 2)]

    def rs_symbol_index(self, sym):
        """Position of an RS symbol among the job's RS symbols, which selects its c_init."""
        return [s for s in range(14) if self.rs_mask >> s & 1].index(sym)

    def data_symbols(self):
        return [s for s in range(14) if self.data_mask >> s & 1]

    def is_rs(self, sym):
        return bool(self.rs_mask >> sym & 1)

    @property
    def beta(self):
        return self.pscale / 64.0

    @property
    def eff_rank(self):
        return min(max(self.rank, 1), 4)

    # pattern geometry

    @property
    def width(self):
        return 2 if self.pair else 1

    @property
    def lf(self):
        return 2 if (self.pair or self.fcc) else 1

    @property
    def lt(self):
        return 2 if self.double else 1

    @property
    def span(self):
        """Unit span D in subcarriers."""
        if self.pair:
            return self.spacing
        return 2 * self.spacing if self.fcc else self.spacing

    def group_phase(self, g):
        return self.offset + g * self.gstep

    def unit_origin(self, g):
        """Origin o_g of the units of group g in half subcarriers."""
        p = self.group_phase(g)
        if self.pair:
            return 2 * p + 1
        return 2 * p + self.spacing if self.fcc else 2 * p

    @property
    def pilots_per_prb(self):
        return (24 if self.pair else 12) // self.spacing

    @property
    def units_per_prb(self):
        return 12 // self.span

    def layers_of_group(self, g):
        return [i for i in range(self.eff_rank) if self.layers[i].group == g]

    def groups_in_use(self):
        return sorted({self.layers[i].group for i in range(self.eff_rank)})

    @property
    def n_sc(self):
        return 12 * self.prb_count

    def pilot_group(self, rel):
        """CDM group whose pilot lies on relative subcarrier rel, else -1."""
        phase = rel % self.spacing
        for g in range(self.ngroup):
            p = self.group_phase(g)
            if phase == p or (self.pair and phase == p + 1):
                return g
        return -1

    def data_mask_of_symbol(self, sym):
        """Boolean mask of the data elements over the relative subcarriers."""
        rel = np.arange(self.n_sc)
        if not self.is_rs(sym):
            return np.ones(self.n_sc, bool)
        mask = np.ones(self.n_sc, bool)
        for g in range(self.ngroup):
            if self.nodata >> g & 1:
                p = self.group_phase(g)
                hit = (rel % self.spacing) == p
                if self.pair:
                    hit |= (rel % self.spacing) == p + 1
                mask &= ~hit
        return mask

    def pilots(self, g):
        """Relative subcarriers of group g's pilots, with kprime and in-PRB order."""
        rel = np.arange(self.n_sc)
        p = self.group_phase(g)
        hit = (rel % self.spacing) == p
        if self.pair:
            hit |= (rel % self.spacing) == p + 1
        sc = rel[hit]
        if self.lf == 2:
            kprime = np.arange(len(sc)) % 2
        else:
            kprime = np.zeros(len(sc), int)
        return sc, kprime

    def first_pilot_index(self):
        return ((self.prb_start - self.refoff) * self.pilots_per_prb) % (1 << 16)

    def cover_sign(self, layer, kprime, second_symbol):
        lay = self.layers[layer]
        neg = (lay.fcc & kprime) ^ (lay.tcc if second_symbol else 0)
        return -1.0 if neg else 1.0

    def segments(self):
        """Bundle segments as (first relative subcarrier, count) over the PRB range."""
        if self.bundle == 0:
            return [(0, self.n_sc)]
        size = 1 << self.bundle
        edges = [self.prb_start]
        b = (self.prb_start // size + 1) * size
        while b < self.prb_start + self.prb_count:
            edges.append(b)
            b += size
        edges.append(self.prb_start + self.prb_count)
        return [(12 * (edges[i] - self.prb_start), 12 * (edges[i + 1] - edges[i]))
                for i in range(len(edges) - 1)]


def dmrs_type1(rank, rs_mask, data_mask, prb_start, prb_count, **kw):
    """PDSCH DMRS type 1, single symbol, ports 1000.. (groups 0, 0, 1, 1)."""
    j = Job(jtype=JOB_PDSCH, rs_mask=rs_mask, data_mask=data_mask, pair=0, spacing=2, offset=0,
            gstep=1, ngroup=2, fcc=1, prb_start=prb_start, prb_count=prb_count, rank=rank)
    layout = [(0, 0), (0, 1), (1, 0), (1, 1)]
    j.layers = [Layer(*layout[i], 0) if i < rank else Layer() for i in range(4)]
    j.nodata = 0b011
    j.pscale = 91  # sqrt(2) in Q2.6, two groups without data
    for k, v in kw.items():
        setattr(j, k, v)
    return j


def dmrs_type2(rank, rs_mask, data_mask, prb_start, prb_count, **kw):
    """PDSCH DMRS type 2, single symbol, layers on groups 0, 0, 1, 1."""
    j = Job(jtype=JOB_PDSCH, rs_mask=rs_mask, data_mask=data_mask, pair=1, spacing=6, offset=0,
            gstep=2, ngroup=3, fcc=1, prb_start=prb_start, prb_count=prb_count, rank=rank)
    layout = [(0, 0), (0, 1), (1, 0), (1, 1)]
    j.layers = [Layer(*layout[i], 0) if i < rank else Layer() for i in range(4)]
    j.nodata = 0b011
    j.pscale = 91
    for k, v in kw.items():
        setattr(j, k, v)
    return j
