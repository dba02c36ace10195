#!/usr/bin/env python3
"""Write the fi_eq unit test cases: stimulus, bit-true expected beats and a double-precision reference."""

import math
import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))
import eq_model as m  # noqa: E402

NPAGE = 18
PAGE_DEPTH = 4096

TYPE1 = {"pair": 0, "spacing": 2, "offset": 0, "gstep": 1, "ngroup": 2}
TYPE2 = {"pair": 1, "spacing": 6, "offset": 0, "gstep": 2, "ngroup": 3}
PDCCH = {"pair": 0, "spacing": 4, "offset": 1, "gstep": 0, "ngroup": 1}


def q16(v):
    return int(max(-32768, min(32767, round(v))))


def exp_for(peak, bits=13):
    """Exponent that puts a peak magnitude near 2^bits."""
    if peak <= 0:
        return 0
    return int(math.ceil(math.log2(peak))) - bits


def pack_cov(r, nv, rng_extra=0):
    vals = [r[i, i].real for i in range(4)]
    for (i, j) in [(0, 1), (0, 2), (0, 3), (1, 2), (1, 3), (2, 3)]:
        vals += [r[i, j].real, r[i, j].imag]
    mx = max(max(abs(v) for v in vals), nv / 2.0)
    e = exp_for(mx, 14) if mx > 0 else 0
    e = max(-32, min(31, e))
    fields = [q16(v / 2.0 ** e) for v in vals]
    nvq = int(max(0, min(65535, round(nv / 2.0 ** e))))
    rec = 0
    for i, f in enumerate(fields):
        rec |= (f & 0xffff) << (16 * i)
    rec |= (e & 0x3f) << 256
    rec |= nvq << 262
    return rec


def cov_value(rec):
    diag, off, e, nv = m.unpack_cov(rec)
    r = np.zeros((4, 4), dtype=complex)
    for i in range(4):
        r[i, i] = diag[i]
    for (i, j), v in off.items():
        r[i, j] = complex(v[0], v[1])
        r[j, i] = complex(v[0], -v[1])
    return r * 2.0 ** e, nv * 2.0 ** e


class Item:
    """One work item with its page, rows and reference."""

    def __init__(self, rng, tag, page, sym, **kw):
        self.rng = rng
        self.tag = tag
        self.page = page
        self.sym = sym
        self.last = kw.get("last", 1)
        self.rank = kw.get("rank", 1)
        self.eqmode = kw.get("eqmode", 0)
        self.perre = kw.get("perre", 0)
        self.prb_start = kw.get("prb_start", 0)
        self.prb_count = kw.get("prb_count", 4)
        self.bundle = kw.get("bundle", 1)
        self.isrs = kw.get("isrs", 0)
        self.pat = kw.get("pattern", TYPE1)
        self.nodata = kw.get("nodata", 1)
        self.pvalid = kw.get("pvalid", 1)
        self.nent = kw.get("nent", 1)
        self.entfail = kw.get("entfail", 0)
        self.clip = kw.get("clip", 0)
        self.snr_db = kw.get("snr_db", 20.0)
        self.inr_db = kw.get("inr_db", None)
        self.channel = kw.get("channel", "rand")
        self.yscale = kw.get("yscale", 13)
        self.hscale = kw.get("hscale", 13)
        self.ant_spread = kw.get("ant_spread", 1)
        self.layer_spread = kw.get("layer_spread", 1)
        self.zero_cov = kw.get("zero_cov", 0)
        self.lsb_cov = kw.get("lsb_cov", 0)
        self.rms_dbfs = kw.get("rms_dbfs", None)
        self.qam = kw.get("qam", 16)
        self.level = kw.get("level", 0)
        self.seed_data = kw.get("data", None)
        self.build()

    def model_dict(self):
        return {
            "tag": self.tag, "sym": self.sym, "last": self.last, "rank": self.rank, "eqmode": self.eqmode,
            "perre": self.perre, "prb_start": self.prb_start, "prb_count": self.prb_count,
            "bundle": self.bundle, "isrs": self.isrs, "spacing": self.pat["spacing"],
            "offset": self.pat["offset"], "gstep": self.pat["gstep"], "pair": self.pat["pair"],
            "nodata": self.nodata, "pvalid": self.pvalid, "nent": self.nent, "entfail": self.entfail,
            "clip": self.clip, "ea": self.ea, "y": self.y, "rows": self.rows,
        }

    def build(self):
        rng = self.rng
        rank = self.rank
        d = self.model_dict_partial()
        self.scs = m.data_subcarriers(d)
        nv = 0.0 if self.snr_db is None else 10 ** (-self.snr_db / 10)
        # channel and noise per bundle
        self.true = {}
        bundle_h = None
        bundle_r = None
        for (sc, bstart) in self.scs:
            if bstart or bundle_h is None:
                bundle_h = self.draw_channel()
                r = nv * np.eye(4, dtype=complex)
                if self.inr_db is not None:
                    hi = (rng.standard_normal(4) + 1j * rng.standard_normal(4)) / math.sqrt(2)
                    r = r + 10 ** (self.inr_db / 10) * nv * np.outer(hi, hi.conj())
                bundle_r = r
            wiggle = 0.05 * (rng.standard_normal((4, rank)) + 1j * rng.standard_normal((4, rank)))
            hsc = bundle_h + (wiggle if self.channel == "rand" else 0)
            levels = np.arange(-int(math.sqrt(self.qam)) + 1, int(math.sqrt(self.qam)), 2)
            x = (rng.choice(levels, rank) + 1j * rng.choice(levels, rank)) / math.sqrt(2 * (self.qam - 1) / 3)
            lr = np.linalg.cholesky(bundle_r + 1e-12 * np.eye(4))
            n = lr @ ((rng.standard_normal(4) + 1j * rng.standard_normal(4)) / math.sqrt(2))
            if self.snr_db is None:
                n = np.zeros(4, dtype=complex)
            scale = 2.0 ** self.level
            self.true[sc] = (hsc * scale, x, (hsc @ x + n) * scale, bundle_r * scale * scale, nv * scale * scale)
        # page exponents and words
        peak = max(max(abs(v[2].real).max(), abs(v[2].imag).max()) for v in self.true.values())
        base = exp_for(peak, self.yscale)
        if self.rms_dbfs is not None:
            # complex rms at or below the given level under the 16-bit full scale
            rms = math.sqrt(np.mean([abs(v[2]) ** 2 for v in self.true.values()]))
            base = int(math.ceil(math.log2(rms / (2.0 ** 15 * 10 ** (self.rms_dbfs / 20)))))
            if peak / 2.0 ** base >= 32767:
                raise ValueError("page word would clip")
        self.ea = [max(-32, min(31, base + int(rng.integers(0, self.ant_spread + 1)))) for _ in range(4)]
        self.y = {}
        for sc, (hsc, x, yv, r, nvv) in self.true.items():
            self.y[sc] = [(q16(yv[a].real / 2.0 ** self.ea[a]), q16(yv[a].imag / 2.0 ** self.ea[a]))
                          for a in range(4)]
        # residuals of a noiseless estimate: one LSB step on one antenna in one of 24 pilots
        if self.lsb_cov:
            step = int(rng.integers(0, 4))
            self.lsb_r = np.zeros((4, 4), dtype=complex)
            self.lsb_r[step, step] = 2.0 ** (2 * max(self.ea)) / 24
        # rows
        hpeak = max(max(abs(v[0].real).max(), abs(v[0].imag).max()) for v in self.true.values())
        hbase = exp_for(hpeak, self.hscale)
        self.rows = {}
        cov = 0
        for sc, bstart in self.scs:
            hsc, x, yv, r, nvv = self.true[sc]
            eh = [max(-32, min(31, hbase + int(rng.integers(0, self.layer_spread + 1)))) for _ in range(4)]
            hq = [[(0, 0)] * 4 for _ in range(4)]
            for a in range(4):
                for l in range(4):
                    if l < rank:
                        hq[a][l] = (q16(hsc[a, l].real / 2.0 ** eh[l]), q16(hsc[a, l].imag / 2.0 ** eh[l]))
            # one covariance per bundle
            if bstart and self.zero_cov:
                cov = 0
            elif bstart and self.lsb_cov:
                cov = pack_cov(self.lsb_r, np.trace(self.lsb_r).real / 4)
            elif bstart:
                cov = pack_cov(r, nvv)
            self.rows[sc] = {"h": hq, "eh": eh, "cov": cov}
        self.bstarts = dict(self.scs)

    def model_dict_partial(self):
        return {"prb_start": self.prb_start, "prb_count": self.prb_count, "bundle": self.bundle,
                "isrs": self.isrs, "spacing": self.pat["spacing"], "offset": self.pat["offset"],
                "gstep": self.pat["gstep"], "pair": self.pat["pair"], "nodata": self.nodata}

    def draw_channel(self):
        rng = self.rng
        rank = self.rank
        h = (rng.standard_normal((4, rank)) + 1j * rng.standard_normal((4, rank))) / math.sqrt(2)
        if self.channel == "dup" and rank >= 2:
            h[:, 1] = h[:, 0]
        elif self.channel == "tiny" and rank >= 2:
            h[:, rank - 1] *= 1e-6
        elif self.channel == "ident":
            q, _ = np.linalg.qr(rng.standard_normal((4, 4)) + 1j * rng.standard_normal((4, 4)))
            h = q[:, :rank]
        elif self.channel == "flat":
            # well conditioned, the same over the bundle
            while np.linalg.cond(h) > 4:
                h = (rng.standard_normal((4, rank)) + 1j * rng.standard_normal((4, rank))) / math.sqrt(2)
        return h

    def wi_word(self):
        pattern = (self.pat["pair"] | (self.pat["spacing"] << 1) | (self.pat["offset"] << 4) |
                   (self.pat["gstep"] << 7) | ((self.pat["ngroup"] & 3) << 9) | (self.nodata << 13))
        ports = self.rank
        prb = self.prb_start | (self.prb_count << 9) | (self.bundle << 18)
        mode = self.eqmode | (self.perre << 2) | (1 << 8)
        ent = 0
        entsym = 0
        for e in range(self.nent):
            ent |= e << (3 * e)
            entsym |= (2 + 3 * e) << (4 * e)
        w = (self.tag | (self.page << 4) | (self.pvalid << 9) | (self.sym << 10) | (self.last << 14) |
             (self.isrs << 15) | (pattern << 16) | (ports << 32) | (prb << 56) | (mode << 77) |
             (self.nent << 89) | (ent << 92) | (entsym << 104) | (self.entfail << 120))
        tiset = (self.sym | (self.nent << 4) | (ent << 7) | (entsym << 19) | (1 << 35) | (prb << 39))
        return w, tiset

    def header(self):
        h = 0
        h |= (self.clip & 0xf) << 25
        for a in range(4):
            h |= (self.ea[a] & 0x3f) << (29 + 6 * a)
        h |= 1 << 53
        h |= self.sym << 16
        return h

    def reference(self):
        """Double-precision equalizer on the quantized inputs: per beat (x, sinr_db) or None."""
        out = []
        failed = m.item_failed(self.model_dict())
        rank = self.rank
        zf = (self.eqmode >> 1) & 1
        irc = self.eqmode == 0
        pairing = rank >= 3 and not self.perre
        vals = {}
        np.seterr(divide="ignore", invalid="ignore")
        for sc, _ in self.scs:
            yq = np.array([complex(*v) for v in self.y[sc]]) * np.array([2.0 ** e for e in self.ea])
            row = self.rows[sc]
            hq = np.array([[complex(*row["h"][a][l]) * 2.0 ** row["eh"][l] for l in range(rank)]
                           for a in range(4)])
            if row["cov"] == 0:
                rv, nvv = np.zeros((4, 4)), 0.0
            else:
                rv, nvv = cov_value(row["cov"])
            vals[sc] = (yq, hq, rv, nvv)
        i = 0
        scs = self.scs
        results = {}
        while i < len(scs):
            group = [scs[i][0]]
            if pairing and i + 1 < len(scs) and not scs[i + 1][1]:
                group.append(scs[i + 1][0])
            hs = sum(vals[s][1] for s in group) / len(group)
            rv, nvv = vals[group[0]][2], vals[group[0]][3]
            rt = rv if irc else nvv * np.eye(4)
            if np.trace(rt).real <= 0:
                results.update({s: None for s in group})
                i += len(group)
                continue
            # the page quantization bounds the noise from below, as in the design
            ri = np.linalg.inv(rt + 2.0 ** (2 * max(self.ea) - 2) * np.eye(4))
            b = hs.conj().T @ ri @ hs
            a = b if zf else b + np.eye(rank)
            try:
                ai = np.linalg.inv(a)
            except np.linalg.LinAlgError:
                results.update({s: None for s in group})
                i += len(group)
                continue
            w = ai @ hs.conj().T @ ri
            mse = np.real(np.diag(ai))
            for s in group:
                yq, hq = vals[s][0], vals[s][1]
                g = np.real(np.diag(w @ hq))
                x = (w @ yq) / g
                sinr = 1 / mse if zf else g / mse
                results[s] = (x, sinr)
            i += len(group)
        for sc, _ in scs:
            for layer in range(rank):
                if failed or results[sc] is None:
                    out.append(None)
                else:
                    x, sinr = results[sc]
                    out.append((x[layer], 10 * math.log10(max(sinr[layer], 1e-30)), self.true[sc][1][layer]))
        return out


class Case:
    def __init__(self, name, seed, **cfg):
        self.name = name
        self.rng = np.random.default_rng(seed)
        self.cfg = {"bp": 100, "rdbp": 100, "tibp": 100, "tilat": 6, "flush_at": 0, "reset_at": 0,
                    "thru": 0, "setbp": 100, "repbp": 100, "check_acc": 1, "irc_gain": 0, "evm_max": 0}
        self.cfg.update(cfg)
        self.pre = []
        self.post = []
        self.next_page = 0

    def add(self, tag, sym, post=False, **kw):
        page = self.next_page % NPAGE
        self.next_page += 1
        it = Item(self.rng, tag, page, sym, **kw)
        (self.post if post else self.pre).append(it)
        return it

    def write(self, root):
        d = root / self.name
        d.mkdir(parents=True, exist_ok=True)
        headers = [0] * NPAGE
        with open(d / "pages.txt", "w") as fp:
            for it in self.pre + self.post:
                headers[it.page] = it.header()
                for sc, words in it.y.items():
                    val = 0
                    for a in range(4):
                        val |= ((words[a][0] & 0xffff) | ((words[a][1] & 0xffff) << 16)) << (32 * a)
                    fp.write(f"{it.page * PAGE_DEPTH + sc:x} {val:032x}\n")
        with open(d / "hdr.txt", "w") as fp:
            for h in headers:
                fp.write(f"{h:016x}\n")
        for phase, items in (("pre", self.pre), ("post", self.post)):
            with open(d / f"{phase}_items.txt", "w") as fp:
                for it in items:
                    w, tiset = it.wi_word()
                    failed = 1 if m.item_failed(it.model_dict()) else 0
                    fp.write(f"{w:031x} {tiset:015x} {failed}\n")
            with open(d / f"{phase}_rows.txt", "w") as fp:
                ordinal = 0
                for it in items:
                    if m.item_failed(it.model_dict()):
                        continue
                    for sc, bstart in it.scs:
                        row = it.rows[sc]
                        hval = 0
                        for l in range(4):
                            for a in range(4):
                                re, im = row["h"][a][l]
                                hval |= ((re & 0xffff) | ((im & 0xffff) << 16)) << (32 * (l * 4 + a))
                        ev = 0
                        for l in range(4):
                            ev |= (row["eh"][l] & 0x3f) << (6 * l)
                        fp.write(f"{ordinal:x} {sc:x} {int(bstart)} {ev:06x} {hval:0128x} {row['cov']:070x}\n")
                    ordinal += 1
            beats, dones, records = m.run_items([it.model_dict() for it in items])
            with open(d / f"{phase}_exp.txt", "w") as fp:
                for (tdata, tuser, tlast) in beats:
                    fp.write(f"{tdata:016x} {tuser:08x} {tlast}\n")
            with open(d / f"{phase}_done.txt", "w") as fp:
                for t in dones:
                    fp.write(f"{t:x}\n")
            with open(d / f"{phase}_rep.txt", "w") as fp:
                for r in records:
                    fp.write(f"{r:040x}\n")
            with open(d / f"{phase}_ref.txt", "w") as fp:
                for it in items:
                    for ref in it.reference():
                        if ref is None:
                            fp.write("-\n")
                        else:
                            fp.write(f"{ref[0].real:.10e} {ref[0].imag:.10e} {ref[1]:.6f} {it.eqmode} {it.tag} "
                                     f"{ref[2].real:.10e} {ref[2].imag:.10e} {it.rank}\n")
        with open(d / "cfg.txt", "w") as fp:
            fp.write(" ".join(f"+{k}={v}" for k, v in self.cfg.items()) + "\n")


def build_cases():
    cases = []

    # ranks 1 to 4, MMSE-IRC, per element, two symbols each
    for rank in (1, 2, 3, 4):
        c = Case(f"mmse_irc_r{rank}", 10 + rank, bp=70 if rank % 2 else 100, rdbp=80, tibp=90)
        c.add(1, 3, rank=rank, perre=1, last=0, prb_start=1, prb_count=5, bundle=1, snr_db=25)
        c.add(1, 4, rank=rank, perre=1, last=1, prb_start=1, prb_count=5, bundle=1, snr_db=25)
        cases.append(c)

    # per-pair weights at ranks 3 and 4, and per element at rank 4
    c = Case("pair_r3", 21, bp=60)
    c.add(2, 5, rank=3, perre=0, prb_start=0, prb_count=6, bundle=2, snr_db=20)
    cases.append(c)
    c = Case("pair_r4", 22)
    c.add(3, 6, rank=4, perre=0, prb_start=10, prb_count=7, bundle=1, snr_db=30, last=0)
    c.add(3, 7, rank=4, perre=0, prb_start=10, prb_count=7, bundle=0, snr_db=30)
    cases.append(c)

    # MMSE without IRC and ZF
    c = Case("mmse_zf", 23, bp=50)
    c.add(4, 2, rank=2, eqmode=1, prb_start=3, prb_count=4, bundle=2, snr_db=15)
    c.add(5, 2, rank=4, eqmode=2, perre=1, prb_start=3, prb_count=4, bundle=2, snr_db=30)
    c.add(6, 3, rank=3, eqmode=2, perre=0, prb_start=0, prb_count=3, bundle=1, snr_db=25)
    cases.append(c)

    # rank-deficient and ill-conditioned channels
    c = Case("ill", 24, check_acc=0)
    c.add(7, 1, rank=2, eqmode=2, channel="dup", prb_count=2, snr_db=30)
    c.add(8, 1, rank=2, eqmode=0, channel="dup", prb_count=2, snr_db=30)
    c.add(9, 1, rank=3, eqmode=2, channel="tiny", prb_count=2, snr_db=20, perre=1)
    c.add(10, 1, rank=2, eqmode=1, channel="tiny", prb_count=2, snr_db=10)
    cases.append(c)

    # coloured interference, IRC against plain MMSE on the same data
    c = Case("irc_gain", 25, irc_gain=1)
    a = c.add(11, 5, rank=1, eqmode=0, prb_count=6, bundle=0, snr_db=20, inr_db=25)
    b = c.add(12, 5, rank=1, eqmode=1, prb_count=6, bundle=0, snr_db=20, inr_db=25)
    b.y, b.rows, b.ea, b.true = a.y, a.rows, a.ea, a.true
    cases.append(c)

    # no noise, 256QAM at -12 dBFS, a flat well-conditioned channel, and residuals that are zero but
    # for one LSB step on one antenna: R holds a single diagonal term far under the page quantization
    c = Case("quiet", 33, evm_max=-40, bp=90, check_acc=0)
    for rank in (4, 1, 2, 3):
        c.add(10 + rank, 2, rank=rank, eqmode=0, perre=0, prb_start=0, prb_count=20 if rank == 4 else 6,
              bundle=1, snr_db=None, channel="flat", qam=256, rms_dbfs=-12, lsb_cov=1, hscale=14)
    c.add(1, 2, rank=4, eqmode=1, perre=0, prb_count=4, bundle=1, snr_db=None, channel="flat", qam=256,
          rms_dbfs=-12, lsb_cov=1, hscale=14)
    c.add(2, 2, rank=4, eqmode=2, perre=1, prb_count=4, bundle=1, snr_db=None, channel="flat", qam=256,
          rms_dbfs=-12, lsb_cov=1, hscale=14)
    cases.append(c)

    # block exponents from full scale to small, spread per antenna and layer, zero covariance
    c = Case("exps", 26, bp=80)
    c.add(13, 0, rank=2, yscale=14, hscale=14, ant_spread=0, layer_spread=0, prb_count=2, last=0)
    c.add(13, 1, rank=2, level=-8, ant_spread=2, layer_spread=3, prb_count=2, last=0)
    c.add(13, 2, rank=4, level=8, yscale=10, hscale=12, ant_spread=1, layer_spread=2, prb_count=2, perre=1,
          last=0)
    c.add(13, 3, rank=3, yscale=7, hscale=7, ant_spread=0, layer_spread=0, prb_count=2, perre=1, last=0)
    c.add(13, 4, rank=1, zero_cov=1, prb_count=2, last=0)
    c.add(13, 5, rank=2, eqmode=1, zero_cov=1, prb_count=2, snr_db=40)
    cases.append(c)

    # data in DMRS symbols, bundle edges, interleaved jobs
    c = Case("dmrs", 27, bp=75, rdbp=60, tibp=70, tilat=11)
    c.add(14, 2, rank=2, isrs=1, pattern=TYPE1, nodata=1, prb_start=5, prb_count=5, bundle=1, last=0)
    c.add(15, 2, rank=3, isrs=1, pattern=TYPE2, nodata=3, prb_start=2, prb_count=3, bundle=1, perre=0,
          last=0)
    c.add(14, 3, rank=2, prb_start=5, prb_count=5, bundle=2)
    c.add(15, 3, rank=3, isrs=1, pattern=TYPE2, nodata=1, prb_start=2, prb_count=3, bundle=0, perre=0)
    c.add(0, 1, rank=1, isrs=1, pattern=PDCCH, nodata=1, prb_start=7, prb_count=3, bundle=0, clip=5)
    cases.append(c)

    # many short jobs with the record port mostly held off: the next last beat waits for the done
    c = Case("records", 34, repbp=3, bp=95)
    for tag in range(10):
        c.add(tag, 1 + tag % 4, rank=1 + tag % 2, prb_start=tag, prb_count=1, bundle=0)
    cases.append(c)

    # dropped symbol and failed entry
    c = Case("fail", 28)
    c.add(1, 5, rank=2, prb_count=2, last=0)
    c.add(1, 6, rank=2, prb_count=2, pvalid=0, last=0, clip=1)
    c.add(1, 7, rank=2, prb_count=2, nent=2, entfail=2, last=0, clip=2)
    c.add(1, 8, rank=2, prb_count=2, nent=2, entfail=4)
    cases.append(c)

    # dropped symbols wait behind m_eq held off while the ring rewrites the pages they name
    c = Case("fail_wait", 38, bp=10, churn=50)
    for sym in range(12):
        c.add(2, sym, rank=1, prb_count=6, bundle=1, pvalid=0 if sym >= 5 and sym % 2 else 1,
              clip=sym % 3, last=1 if sym == 11 else 0)
    cases.append(c)

    # flush in the middle of a packet with m_eq held off, then new work
    c = Case("flush", 29, bp=30, flush_at=400, check_acc=0)
    c.add(2, 1, rank=2, prb_count=6, last=0)
    c.add(3, 1, rank=1, prb_count=6, last=0)
    c.add(2, 2, rank=2, prb_count=6)
    c.add(4, 9, post=True, rank=2, prb_count=2)
    cases.append(c)

    # reset in the middle of traffic, work offered in the first cycle after it
    c = Case("reset", 30, bp=60, reset_at=350, check_acc=0)
    c.add(5, 1, rank=3, prb_count=6, last=0)
    c.add(5, 2, rank=3, prb_count=6)
    c.add(6, 4, post=True, rank=1, prb_count=2)
    cases.append(c)

    # rank 4 per pair over the full carrier, m_eq always ready
    c = Case("thru_r4", 31, thru=1, check_acc=0)
    c.add(7, 2, rank=4, perre=0, prb_start=0, prb_count=273, bundle=1, last=0, snr_db=30)
    c.add(7, 3, rank=4, perre=0, prb_start=0, prb_count=273, bundle=1, snr_db=30)
    cases.append(c)
    # rank 1 over the full carrier, one beat a cycle across the symbol boundary
    c = Case("thru_r1", 32, thru=1, check_acc=0)
    c.add(8, 5, rank=1, prb_start=0, prb_count=273, bundle=2, last=0, snr_db=30)
    c.add(8, 6, rank=1, prb_start=0, prb_count=273, bundle=2, snr_db=30)
    cases.append(c)
    # rank 2, and ranks 3 and 4 with weights per element, over the full carrier
    c = Case("thru_r2", 35, thru=1, check_acc=0)
    c.add(9, 5, rank=2, prb_start=0, prb_count=273, bundle=2, last=0, snr_db=30)
    c.add(9, 6, rank=2, prb_start=0, prb_count=273, bundle=2, snr_db=30)
    cases.append(c)
    c = Case("thru_r3_perre", 36, thru=1, check_acc=0)
    c.add(10, 5, rank=3, perre=1, prb_start=0, prb_count=273, bundle=1, last=0, snr_db=30)
    c.add(10, 6, rank=3, perre=1, prb_start=0, prb_count=273, bundle=1, snr_db=30)
    cases.append(c)
    c = Case("thru_r4_perre", 37, thru=1, check_acc=0)
    c.add(11, 5, rank=4, perre=1, prb_start=0, prb_count=273, bundle=1, last=0, snr_db=30)
    c.add(11, 6, rank=4, perre=1, prb_start=0, prb_count=273, bundle=1, snr_db=30)
    cases.append(c)
    return cases


def main():
    root = pathlib.Path(sys.argv[1] if len(sys.argv) > 1 else "build/eq/cases")
    names = sys.argv[2:]
    for c in build_cases():
        if names and c.name not in names:
            continue
        c.write(root)
    return 0


if __name__ == "__main__":
    sys.exit(main())
