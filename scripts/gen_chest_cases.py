#!/usr/bin/env python3
"""Writes the channel-estimation unit test cases and their expected results.

Each case is one job of one to four RS estimates on synthetic pages (pilots
through a multipath channel with noise). The expected rows, covariance
records and interpolated reads come from the bit-true model in
dv/unit/chest, never from the RTL. The script also checks the model's
accuracy against the synthetic truth and prints one line per check.
"""

import argparse
import math
import os
import sys
import zlib

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "dv", "unit", "chest"))
import chest_model as cm  # noqa: E402

SCS = 30e3
TIME_HOLD = 0
TIME_LINEAR = 1
TIME_WIENER = 2

# idle cycles of the fi_ls front end at each boundary between two streamed items, and the same
# when an item's front end is shorter than the measurements of the item before it
IDLE_PER_BOUNDARY = 64
IDLE_SHORT_ITEMS = 480

# Largest delay spread (Q8.8) on a flat channel without noise. QPSK pilots through one complex
# gain give the same LS product on every pilot, because the page rounding is symmetric, so the
# units are equal and the spread must be exactly zero.
FLAT_SPREAD_LIMIT = 0

# Largest Doppler (Hz) on a static channel without noise. The rounding of the kept units leaves
# rho a little below one, which reads as up to about 30 Hz at the symbol distances used here.
STATIC_DOPPLER_LIMIT = 50


def pattern_word(pair, spacing, offset, gstep, ngroup, double, fcc, nodata):
    return (pair | spacing << 1 | offset << 4 | gstep << 7 | ngroup << 9 |
            double << 11 | fcc << 12 | nodata << 13)


def ports_word(layers):
    word = len(layers)
    for l, (group, fcc, tcc) in enumerate(layers):
        word |= (group | fcc << 2 | tcc << 3) << (8 + 4 * l)
    return word


def prb_word(start, count, bundle):
    return start | count << 9 | bundle << 18


def scale_word(pscale, refoff):
    return pscale | (refoff & 0x1fff) << 16


def header_word(slot, symbol, exps, tref=0, fft_log2=12, scs=1):
    word = slot | symbol << 16 | scs << 20 | fft_log2 << 21
    for a, e in enumerate(exps):
        word |= (e & 0x3f) << (29 + 6 * a)
    word |= 1 << 53
    word |= (tref & 0x3ff) << 54
    return word


def tiset_word(symbol, entries, syms, mode, wset, extrap, prb):
    word = symbol | len(entries) << 4
    for p, (e, s) in enumerate(zip(entries, syms)):
        word |= e << (7 + 3 * p)
        word |= s << (19 + 4 * p)
    word |= mode << 35 | wset << 37 | extrap << 38 | prb << 39
    return word


def entry_list(mode, extrap, rs_syms, symbol):
    """positions in rs_syms of the entries used by data symbol l"""
    before = [i for i, r in enumerate(rs_syms) if r <= symbol]
    if mode == TIME_HOLD:
        return [before[-1]] if before else [0]
    if mode == TIME_LINEAR:
        if not extrap:
            lower = [i for i, r in enumerate(rs_syms) if r < symbol]
            upper = [i for i, r in enumerate(rs_syms) if r > symbol]
            if lower and upper:
                return [lower[-1], upper[0]]
            if lower:
                return [lower[-1]]
            return [upper[0]]
        if len(before) >= 2:
            return before[-2:]
        return [before[-1]] if before else [0]
    if not extrap:
        return list(range(len(rs_syms)))
    return before if before else [0]


class Channel:
    """tapped delay line with an exponential profile, per layer and antenna"""

    def __init__(self, rng, delay_spread, taps=12, doppler=0.0):
        self.delays = np.sort(rng.exponential(delay_spread, size=taps))
        self.delays -= self.delays[0]
        power = np.exp(-self.delays / max(delay_spread, 1e-12))
        power /= power.sum()
        self.gain = (rng.standard_normal((cm.NLAYER, cm.NANT, taps)) +
                     1j * rng.standard_normal((cm.NLAYER, cm.NANT, taps))) * np.sqrt(power / 2)
        self.doppler = doppler
        self.angle = rng.uniform(0, 2 * np.pi, size=taps)

    def response(self, subcarriers, time=0.0):
        freq = subcarriers * SCS
        rot = np.exp(1j * 2 * np.pi * self.doppler * np.cos(self.angle) * time)
        steer = np.exp(-1j * 2 * np.pi * np.outer(self.delays, freq))
        return np.einsum("lat,t,tk->lak", self.gain, rot, steer)


def pilot_field(job, h, est, s, y):
    """adds the job's pilots through the channel h to y, returns the pilot positions"""
    pat = cm.Pattern(job["pattern"], job["ports"])
    beta = job["pscale"] / 64.0
    first = 12 * job["prb_start"]
    mask = np.zeros(y.shape[1], dtype=bool)
    start = ((job["prb_start"] - job["refoff"]) * pat.pilots_per_prb) & 0xffff
    cinit = job["cinit1"][est] if s else job["cinit"][est]
    for g in range(pat.ngroup):
        bits = cm.gold_bits(cinit[g], start, pat.pilots_per_prb * job["prb_count"])
        count = 0
        for i in range(12 * job["prb_count"]):
            if pat.element(i) != g:
                continue
            c0, c1 = bits[count]
            kprime = (start + count) & 1 if pat.lf == 2 else 0
            count += 1
            mask[first + i] = True
            r = ((1 - 2 * c0) + 1j * (1 - 2 * c1)) / np.sqrt(2)
            for l in range(cm.NLAYER):
                if not pat.layer_on[l] or pat.layer_group[l] != g:
                    continue
                w = -1 if pat.negate(l, kprime, s) else 1
                y[:, first + i] += h[l, :, first + i] * beta * w * r
    return mask


def rs_page(rng, job, channel, est, symbol, s, noise_var, n_prb_carrier):
    """received RS symbol over the whole carrier, antennas by subcarriers"""
    nsc = 12 * n_prb_carrier
    time = symbol * (1 / SCS) * (1 + 288 / 4096)
    h = channel.response(np.arange(nsc) - nsc / 2, time)
    y = np.zeros((cm.NANT, nsc), dtype=complex)
    first = 12 * job["prb_start"]
    pilot_field(job, h, est, s, y)
    # data elsewhere keeps the page's level realistic
    data = (rng.standard_normal(y.shape) + 1j * rng.standard_normal(y.shape)) * np.sqrt(0.5)
    mask = np.ones(nsc, dtype=bool)
    mask[first:first + 12 * job["prb_count"]] = False
    y[:, mask] = data[:, mask]
    y += (rng.standard_normal(y.shape) + 1j * rng.standard_normal(y.shape)) * np.sqrt(noise_var / 2)
    return y, h


def quantize(y, level_bits, exp_spread):
    exps = []
    words = []
    for a in range(cm.NANT):
        peak = np.max(np.abs(np.concatenate([y[a].real, y[a].imag])))
        e = int(math.ceil(math.log2(peak / 2.0**level_bits)))
        e += a if exp_spread else 0
        e = max(-31, min(31, e))
        exps.append(e)
        scaled = y[a] / 2.0**e
        re = np.clip(np.round(scaled.real), -32768, 32767).astype(int)
        im = np.clip(np.round(scaled.imag), -32768, 32767).astype(int)
        words.append(list(zip(re.tolist(), im.tolist())))
    per_sc = [[words[a][k] for a in range(cm.NANT)] for k in range(len(words[0]))]
    return per_sc, exps


def word128(values):
    word = 0
    for a, (re, im) in enumerate(values):
        word |= (re & 0xffff) << (32 * a) | (im & 0xffff) << (32 * a + 16)
    return word


def row_word(row):
    word = 0
    for k, (re, im) in enumerate(row):
        word |= (re & 0xffff) << (32 * k) | (im & 0xffff) << (32 * k + 16)
    return word


def raised_cosine_set(beta=0.25):
    """four-tap raised-cosine interpolator per mu24, Q2.14, taps at -1 .. 2"""
    table = []
    for mu24 in range(24):
        mu = mu24 / 24.0
        raw = []
        for tap in range(4):
            d = (tap - 1) - mu
            if abs(d) < 1e-12:
                value = 1.0
            else:
                denom = 1 - (2 * beta * d) ** 2
                value = np.sinc(d) * (np.cos(np.pi * beta * d) / denom if abs(denom) > 1e-9 else np.pi / 4)
            raw.append(value)
        total = sum(raw)
        table += [int(round(v / total * 16384)) for v in raw]
    return table


def wiener_weights(rng, rs_syms, doppler, snr_db, extrap):
    """Jakes time weights per data symbol and list position, Q5.10"""
    from scipy.special import j0
    tsym = (1 / SCS) * (1 + 288 / 4096)
    table = [[0] * 4 for _ in range(14)]
    for l in range(14):
        pos = entry_list(TIME_WIENER, extrap, rs_syms, l)
        syms = [rs_syms[p] for p in pos]
        corr = np.array([[j0(2 * np.pi * doppler * (a - b) * tsym) for b in syms] for a in syms])
        corr += np.eye(len(syms)) * 10 ** (-snr_db / 10)
        target = np.array([j0(2 * np.pi * doppler * (l - a) * tsym) for a in syms])
        weights = np.linalg.solve(corr, target)
        for i, w in enumerate(weights):
            table[l][i] = int(max(-32768, min(32767, round(w * 1024))))
    return table


class CaseWriter:
    def __init__(self, path):
        self.handle = open(path, "w")

    def line(self, text):
        self.handle.write(text + "\n")

    def close(self):
        self.handle.close()


def run_case(writer, rng, name, spec, checks):
    """synthesize, model and write one case"""
    writer.line("case %s" % name)
    if spec.get("flat") is not None:
        writer.line("flat %d" % spec["flat"])
    if spec.get("static") is not None:
        writer.line("static %d" % spec["static"])
    pat_word = spec["pattern"]
    pat = cm.Pattern(pat_word, spec["ports"])
    n_prb_carrier = spec.get("carrier", 64)
    job = dict(pattern=pat_word, ports=spec["ports"], pscale=spec.get("pscale", 64),
               refoff=spec.get("refoff", 0), prb_start=spec["prb_start"],
               prb_count=spec["prb_count"],
               cinit=[[int(rng.integers(0, 2**31)) for _ in range(3)] for _ in range(4)])
    # the second symbol of a pair gets its own c_init, as the symbol number is part of it
    # drawn from a stream of their own so that the other cases keep their data
    second = np.random.default_rng(zlib.crc32(name.encode()))
    job["cinit1"] = [[int(second.integers(0, 2**31)) for _ in range(3)] for _ in range(4)]
    if not pat.double or spec.get("same_cinit"):
        job["cinit1"] = job["cinit"]
    channel = Channel(rng, spec.get("delay_spread", 300e-9), doppler=spec.get("doppler", 0.0))
    snr = spec.get("snr", 20.0)
    noise_var = 10 ** (-snr / 10)
    rs_syms = spec["rs"]
    kernel = spec.get("kernel", cm.KERN_LINEAR)
    loaded_sets = None
    loaded_scales = None
    if "rc_set" in spec:
        table = raised_cosine_set()
        loaded_sets = [table, table]
        scales = []
        for delta in (1, 2, 3):
            for ratio in range(3):
                scales.append(cm.bias_scale(None, delta, ratio, loaded=table))
        loaded_scales = [scales, scales]
        for s in range(2):
            for k, v in enumerate(table):
                writer.line("coef %03x %08x" % (256 * s + k, v & 0xffff))
            for k, v in enumerate(scales):
                writer.line("coef %03x %08x" % (256 * s + 128 + k, v))
    tmodes = spec.get("tmodes", [])
    wiener = None
    if any(m[0] == TIME_WIENER for m in tmodes):
        wiener = [wiener_weights(rng, rs_syms, spec.get("doppler", 100.0), snr, ext)
                  for ext in (0, 1)]
        if spec.get("zero_wiener"):
            wiener = [[[0] * 4 for _ in range(14)] for _ in (0, 1)]
        for s in range(2):
            for l in range(14):
                for p in range(4):
                    writer.line("coef %03x %08x" % (0x800 + 64 * s + 4 * l + p, wiener[s][l][p] & 0xffff))

    state = cm.LsState()
    meas_state = cm.MeasState()
    prb = prb_word(spec["prb_start"], spec["prb_count"], spec.get("bundle", 1))
    entries = []
    page = 0
    for est, symbol in enumerate(rs_syms):
        syms = [symbol, symbol + 1] if pat.double else [symbol]
        pages_sc = []
        headers = []
        truth = None
        page_ids = []
        for s, sym in enumerate(syms):
            y, h = rs_page(rng, job, channel, est, sym, s, noise_var, n_prb_carrier)
            y *= 2.0 ** spec.get("gains", [spec.get("gain_log2", 0)] * len(rs_syms))[est]
            if truth is None:
                truth = h
            level = spec.get("levels", [spec.get("level", 13)] * len(rs_syms))[est]
            words, exps = quantize(y, level, spec.get("exp_spread", False))
            tref = spec.get("tref", [0] * 8)[est]
            hdr = header_word(spec.get("slot", 7), sym, exps, tref=tref, fft_log2=spec.get("fft_log2", 12),
                              scs=spec.get("scs", 1))
            writer.line("page %d %d" % (page, len(words)))
            for w in words:
                writer.line("%032x" % word128(w))
            writer.line("hdr %d %016x" % (page, hdr))
            first = 12 * spec["prb_start"]
            pages_sc.append(words[first:first + 12 * spec["prb_count"]])
            headers.append(hdr)
            page_ids.append(page)
            page += 1
        entry = spec.get("entries", [0, 1, 2, 3])[est]
        item = dict(tag=spec.get("tag", 5), entry=entry, page0=page_ids[0],
                    page1=page_ids[-1], sym=symbol, rsidx=est,
                    type=spec.get("type", 0), pattern=pat_word, ports=spec["ports"], prb=prb,
                    scale=scale_word(job["pscale"], job["refoff"]),
                    kernel=spec.get("kernels", [kernel] * len(rs_syms))[est],
                    cinit=job["cinit"][est], cinit1=job["cinit1"][est])
        front = cm.ls_symbol(item, pages_sc, headers, state)
        trs = item["type"] == cm.JOB_TRS
        frows = None if trs else cm.finterp_symbol(front, loaded_sets, loaded_scales)
        resid = cm.resid_symbol(front, frows)
        writer.line("lswi %077x" % cm.encode_lswi(item))
        exp_word = 0
        for l in range(cm.NLAYER):
            exp_word |= (front["row_exp"] & 0x3f) << (6 * l)
        if frows:
            for i, row in enumerate(frows["rows"]):
                writer.line("row %03x %06x %0128x" % (front["first_sc"] + i, exp_word, row_word(row)))
        for b, rec in enumerate(resid["cov"]):
            writer.line("cov %02x %070x" % (b, rec))
        meas = cm.meas_symbol(front, resid, meas_state)
        writer.line("rsrec " + " ".join("%08x" % w for w in meas["words"]))
        if meas["cfo"] is not None:
            writer.line("pilcfo %04x" % (meas["cfo"] & 0xffff))
        if meas["fpt"] is not None:
            writer.line("fpt %04x" % (meas["fpt"] & 0xffff))
        writer.line("done %x %x" % (item["tag"], entry))
        if spec.get("flat") is not None:
            mean = cm.to_signed(meas["words"][4] & 0xffff, 16)
            spread = cm.to_signed(meas["words"][4] >> 16, 16)
            ok = 0 <= spread <= spec["flat"] and (meas["fpt"] is None or meas["fpt"] == mean - spread)
            text = "mean delay %d, spread %d, limit %d" % (mean, spread, spec["flat"])
            if meas["fpt"] is not None:
                text += ", first-path timing %d" % meas["fpt"]
            checks.append(("%s_est%d_flat" % (name, est), ok, text))
        if spec.get("static") is not None and meas["cfo"] is not None:
            doppler = meas["words"][5] >> 16
            checks.append(("%s_est%d_static" % (name, est), doppler <= spec["static"],
                           "doppler %d Hz, limit %d Hz" % (doppler, spec["static"])))
        # a gain step between two RS symbols of a static channel scales the time correlation
        if spec.get("gains") is not None and meas["rho"] is not None:
            ideal = min(65535.0, 2.0 ** (16 + spec["gains"][est - 1] - spec["gains"][est]))
            ok = abs(meas["rho"] - ideal) <= max(2.0, ideal / 64)
            checks.append(("%s_est%d_rho" % (name, est), ok, "rho %d, %.1f from the gain step" %
                           (meas["rho"], ideal)))
        if spec.get("shifts") is not None and spec["shifts"][est] is not None:
            checks.append(("%s_est%d_shift" % (name, est), meas["rho_shift"] == spec["shifts"][est],
                           "ratio shift %s, intended %d" % (meas["rho_shift"], spec["shifts"][est])))
        entries.append(dict(entry=entry, symbol=symbol, rows=frows["rows"] if frows else None,
                            exps=[front["row_exp"]] * 4, cov=resid["cov"], front=front))

        # accuracy of the model against the synthetic truth
        if frows and spec.get("check_mse") is not None:
            scale = 2.0 ** front["row_exp"]
            err = 0.0
            ref = 0.0
            for i, row in enumerate(frows["rows"]):
                k = 12 * spec["prb_start"] + i
                for l in range(pat.rank):
                    for a in range(cm.NANT):
                        hr, hi = row[l * cm.NANT + a]
                        err += abs((hr + 1j * hi) * scale - truth[l, a, k]) ** 2
                        ref += abs(truth[l, a, k]) ** 2
            nmse = 10 * math.log10(err / ref)
            ok = nmse < spec["check_mse"]
            checks.append(("%s_est%d_nmse" % (name, est), ok, "nmse %.1f dB, limit %.1f dB" %
                           (nmse, spec["check_mse"])))
        if spec.get("check_noise") is not None:
            fields, rexp, nv = cm.decode_cov(resid["total"])
            estimate = nv * 2.0 ** rexp
            err_db = 10 * math.log10(estimate / noise_var)
            ok = abs(err_db) < spec["check_noise"]
            checks.append(("%s_est%d_noise" % (name, est), ok, "noise estimate %+.2f dB from truth" % err_db))

    # time interpolation reads
    for mode, extrap, wset in tmodes:
        for l in spec.get("data", []):
            pos = entry_list(mode, extrap, rs_syms, l)
            ents = [entries[p]["entry"] for p in pos]
            syms = [entries[p]["symbol"] for p in pos]
            word = tiset_word(l, ents, syms, mode, wset, extrap, prb)
            writer.line("tiset %015x" % word)
            weights = cm.time_weights(mode, extrap, len(pos), syms, l, wiener, wset)
            bundle_prbs = 1 << spec.get("bundle", 1)
            first = 12 * spec["prb_start"]
            edge = None
            if spec.get("bundle", 1):
                edge = 12 * ((spec["prb_start"] // bundle_prbs + 1) * bundle_prbs)
            bundle = 0
            first_read = True
            for i in range(12 * spec["prb_count"]):
                if spec.get("sparse") and rng.random() < 0.3 and i % 12 != 5:
                    continue
                sc = first + i
                bstart = first_read
                if not first_read and edge is not None and sc >= edge:
                    bstart = True
                    bundle += 1
                    edge += 12 * bundle_prbs
                first_read = False
                rows = [entries[p]["rows"][i] for p in pos]
                exps = [entries[p]["exps"] for p in pos]
                h, out_exp = cm.tinterp_row(rows, exps, weights[:len(pos)])
                cov = cm.cov_mean([entries[p]["cov"][bundle] for p in pos], weights[:len(pos)])
                exp_word = 0
                for layer in range(cm.NLAYER):
                    exp_word |= (out_exp[layer] & 0x3f) << (6 * layer)
                writer.line("tird %03x %d %06x %0128x %070x" % (sc, int(bstart), exp_word, row_word(h), cov))
            writer.line("tidone")
    writer.line("end")


def run_stream_case(writer, rng, name, spec):
    """several jobs on one RS symbol of one page, sent to fi_ls back to back"""
    writer.line("case %s" % name)
    writer.line("stream %d" % spec["idle_bound"])
    n_prb_carrier = spec["carrier"]
    nsc = 12 * n_prb_carrier
    symbol = spec["symbol"]
    channel = Channel(rng, spec.get("delay_spread", 300e-9))
    noise_var = 10 ** (-spec.get("snr", 20.0) / 10)
    time = symbol * (1 / SCS) * (1 + 288 / 4096)
    h = channel.response(np.arange(nsc) - nsc / 2, time)
    jobs = []
    for js in spec["jobs"]:
        job = dict(js, pscale=js.get("pscale", 64), refoff=0,
                   cinit=[[int(rng.integers(0, 2**31)) for _ in range(3)]])
        job["cinit1"] = job["cinit"]
        jobs.append(job)

    # every job's pilots on its own subcarriers, data on the rest
    y = (rng.standard_normal((cm.NANT, nsc)) + 1j * rng.standard_normal((cm.NANT, nsc))) * np.sqrt(0.5)
    pilots = np.zeros((cm.NANT, nsc), dtype=complex)
    taken = np.zeros(nsc, dtype=bool)
    for job in jobs:
        mask = pilot_field(job, h, 0, 0, pilots)
        assert not np.any(taken & mask), "pilots of two jobs overlap"
        taken |= mask
    y[:, taken] = pilots[:, taken]
    y += (rng.standard_normal(y.shape) + 1j * rng.standard_normal(y.shape)) * np.sqrt(noise_var / 2)
    words, exps = quantize(y, 13, False)
    hdr = header_word(7, symbol, exps)
    writer.line("page 0 %d" % len(words))
    for w in words:
        writer.line("%032x" % word128(w))
    writer.line("hdr 0 %016x" % hdr)

    state = cm.LsState()
    meas_state = cm.MeasState()
    for job in jobs:
        first = 12 * job["prb_start"]
        pages_sc = [words[first:first + 12 * job["prb_count"]]]
        item = dict(tag=job["tag"], entry=job["entry"], page0=0, page1=0, sym=symbol, rsidx=0,
                    type=job["type"], pattern=job["pattern"], ports=job["ports"],
                    prb=prb_word(job["prb_start"], job["prb_count"], job["bundle"]),
                    scale=scale_word(job["pscale"], job["refoff"]), kernel=job["kernel"],
                    cinit=job["cinit"][0], cinit1=job["cinit1"][0])
        front = cm.ls_symbol(item, pages_sc, [hdr], state)
        trs = item["type"] == cm.JOB_TRS
        frows = None if trs else cm.finterp_symbol(front)
        resid = cm.resid_symbol(front, frows)
        writer.line("lswi %077x" % cm.encode_lswi(item))
        exp_word = 0
        for l in range(cm.NLAYER):
            exp_word |= (front["row_exp"] & 0x3f) << (6 * l)
        if frows:
            for i, row in enumerate(frows["rows"]):
                writer.line("row %03x %06x %0128x" % (front["first_sc"] + i, exp_word, row_word(row)))
        for b, rec in enumerate(resid["cov"]):
            writer.line("cov %02x %070x" % (b, rec))
        meas = cm.meas_symbol(front, resid, meas_state)
        writer.line("rsrec " + " ".join("%08x" % w for w in meas["words"]))
        if meas["cfo"] is not None:
            writer.line("pilcfo %04x" % (meas["cfo"] & 0xffff))
        if meas["fpt"] is not None:
            writer.line("fpt %04x" % (meas["fpt"] & 0xffff))
        writer.line("done %x %x" % (item["tag"], item["entry"]))
    writer.line("end")


T1 = dict(pair=0, spacing=2, offset=0, gstep=1, ngroup=2, fcc=1)
T2 = dict(pair=1, spacing=6, offset=0, gstep=2, ngroup=3, fcc=1)


def pat(base, double=0, nodata=0b11, **changes):
    fields = dict(base)
    fields.update(changes)
    return pattern_word(fields["pair"], fields["spacing"], fields["offset"], fields["gstep"],
                        fields["ngroup"], double, fields["fcc"], nodata)


def cases():
    result = []
    result.append(("type1_rank1_linear", dict(
        pattern=pat(T1), ports=ports_word([(0, 0, 0)]), prb_start=10, prb_count=12, refoff=-10,
        rs=[2], kernel=cm.KERN_LINEAR, bundle=1, tmodes=[(TIME_HOLD, 0, 0)], data=[3, 9],
        check_mse=-14.0, snr=20.0)))
    result.append(("type1_rank2_cubic", dict(
        pattern=pat(T1), ports=ports_word([(0, 0, 0), (0, 1, 0)]), prb_start=3, prb_count=11,
        rs=[2], kernel=cm.KERN_CUBIC, bundle=1, tmodes=[(TIME_HOLD, 0, 0)], data=[4],
        check_mse=-14.0)))
    result.append(("type1_rank4_parabolic_cinit", dict(
        pattern=pat(T1), ports=ports_word([(0, 0, 0), (0, 1, 0), (1, 0, 0), (1, 1, 0)]),
        prb_start=0, prb_count=16, rs=[3], kernel=cm.KERN_PARABOLIC, bundle=2, check_mse=-12.0)))
    result.append(("type1_rank3_second_mixed", dict(
        pattern=pat(T1), ports=ports_word([(0, 0, 0), (0, 1, 0), (1, 0, 0)]), prb_start=5,
        prb_count=9, rs=[2], kernel=cm.KERN_SECOND, bundle=1, pscale=91, check_mse=-12.0)))
    result.append(("type2_rank3_cubic", dict(
        pattern=pat(T2, nodata=0b111), ports=ports_word([(0, 0, 0), (1, 0, 0), (2, 0, 0)]),
        prb_start=7, prb_count=10, rs=[2], kernel=cm.KERN_CUBIC, bundle=2, exp_spread=True,
        check_mse=-12.0)))
    result.append(("type2_rank4_double", dict(
        pattern=pat(T2, double=1, nodata=0b111),
        ports=ports_word([(0, 0, 0), (0, 1, 0), (0, 0, 1), (0, 1, 1)]), prb_start=2, prb_count=8,
        rs=[2], kernel=cm.KERN_LINEAR, bundle=1, check_mse=-10.0)))
    result.append(("type1_rank2_double_smooth", dict(
        pattern=pat(T1, double=1), ports=ports_word([(0, 0, 0), (1, 0, 0)]), prb_start=4,
        prb_count=8, rs=[2, 11], kernel=cm.KERN_CUBIC, bundle=0, tref=[0, 3],
        tmodes=[(TIME_LINEAR, 0, 0), (TIME_LINEAR, 1, 0)], data=[5, 9, 13], check_mse=-12.0)))
    result.append(("pdcch_coreset0_prb100", dict(
        pattern=pat(dict(pair=0, spacing=4, offset=1, gstep=0, ngroup=1, fcc=0), nodata=1),
        ports=ports_word([(0, 0, 0)]), prb_start=100, prb_count=12, refoff=100, carrier=120,
        rs=[0], kernel=cm.KERN_LINEAR, bundle=1, type=1, snr=10.0, check_noise=1.0,
        check_mse=-10.0, tmodes=[(TIME_HOLD, 0, 0)], data=[1])))
    result.append(("trs_single_port", dict(
        pattern=pat(dict(pair=0, spacing=4, offset=2, gstep=0, ngroup=1, fcc=0), nodata=1),
        ports=ports_word([(0, 0, 0)]), prb_start=0, prb_count=20, rs=[4, 8], kernel=0, bundle=0,
        type=2, snr=10.0, check_noise=1.0)))
    result.append(("single_port_10db_noise", dict(
        pattern=pat(dict(pair=0, spacing=4, offset=0, gstep=0, ngroup=1, fcc=0), nodata=1),
        ports=ports_word([(0, 0, 0)]), prb_start=0, prb_count=48, rs=[1], kernel=cm.KERN_CUBIC,
        bundle=0, type=1, snr=10.0, check_noise=1.0)))
    result.append(("loaded_set_a", dict(
        pattern=pat(T1), ports=ports_word([(0, 0, 0), (1, 0, 0)]), prb_start=1, prb_count=10,
        rs=[2], kernel=cm.KERN_SET_A, rc_set=True, bundle=1, check_mse=-12.0)))
    result.append(("loaded_set_b_type2", dict(
        pattern=pat(T2, nodata=0b111), ports=ports_word([(0, 0, 0), (1, 1 & 0, 0)]),
        prb_start=0, prb_count=6, rs=[2], kernel=cm.KERN_SET_B, rc_set=True, bundle=1)))
    result.append(("edges_one_prb", dict(
        pattern=pat(T1), ports=ports_word([(1, 0, 0)]), prb_start=31, prb_count=1, rs=[2],
        kernel=cm.KERN_CUBIC, bundle=1, tmodes=[(TIME_HOLD, 0, 0)], data=[3])))
    result.append(("time_modes_four_rs", dict(
        pattern=pat(T1), ports=ports_word([(0, 0, 0), (1, 0, 0)]), prb_start=6, prb_count=6,
        rs=[2, 5, 8, 11], entries=[4, 1, 5, 0], kernel=cm.KERN_LINEAR, bundle=1, doppler=300.0,
        tref=[0, 0, 2, 2],
        tmodes=[(TIME_HOLD, 0, 0), (TIME_LINEAR, 0, 0), (TIME_LINEAR, 1, 0),
                (TIME_WIENER, 0, 0), (TIME_WIENER, 1, 1)],
        data=[0, 3, 4, 9, 12, 13], sparse=True)))
    result.append(("full_carrier_273", dict(
        pattern=pat(T1), ports=ports_word([(0, 0, 0), (0, 1, 0), (1, 0, 0), (1, 1, 0)]),
        prb_start=0, prb_count=273, carrier=273, rs=[2], kernel=cm.KERN_CUBIC, bundle=1,
        check_mse=-12.0)))
    # estimate gain of every smaller fft size
    for fft_log2 in (8, 9, 10, 11):
        result.append(("type1_rank2_cubic_fft%d" % fft_log2, dict(
            pattern=pat(T1), ports=ports_word([(0, 0, 0), (0, 1, 0)]), prb_start=3, prb_count=11,
            rs=[2], kernel=cm.KERN_CUBIC, bundle=1, fft_log2=fft_log2, tmodes=[(TIME_HOLD, 0, 0)],
            data=[4], check_mse=-14.0)))
    result.append(("type1_rank4_double_tcc", dict(
        pattern=pat(T1, double=1, nodata=0b11),
        ports=ports_word([(0, 0, 0), (0, 1, 0), (0, 0, 1), (0, 1, 1)]), prb_start=20, prb_count=10,
        rs=[2], kernel=cm.KERN_CUBIC, bundle=2, exp_spread=True, check_mse=-10.0)))
    result.append(("type1_rank2_double_tcc_smooth", dict(
        pattern=pat(T1, double=1), ports=ports_word([(0, 0, 0), (0, 0, 1)]), prb_start=9,
        prb_count=7, rs=[2], kernel=cm.KERN_PARABOLIC, bundle=1, pscale=91, check_mse=-10.0)))
    result.append(("type2_rank3_double_no_tcc", dict(
        pattern=pat(T2, double=1, nodata=0b111),
        ports=ports_word([(0, 0, 0), (1, 0, 0), (2, 1, 0)]), prb_start=3, prb_count=9,
        rs=[2, 9], kernel=cm.KERN_SECOND, bundle=0, tref=[0, 1],
        tmodes=[(TIME_LINEAR, 1, 0)], data=[4, 12], check_mse=-10.0)))
    return result


def table_cases():
    """patterns, kernels and symbol distances that reach every entry of the chest tables
    that a legal descriptor can select"""
    result = []

    # residual scales and taps: double-symbol patterns with one and three layers in a group
    three = [(0, 0, 0), (1, 0, 0), (1, 1, 0), (1, 0, 1)]
    comb6 = dict(pair=0, spacing=6, offset=0, gstep=3, ngroup=2, fcc=1)
    result.append(("comb6_fcc_cubic_bundles", dict(
        pattern=pat(comb6, double=1), ports=ports_word(three), prb_start=0, prb_count=6,
        carrier=8, rs=[2, 9], kernels=[cm.KERN_CUBIC, cm.KERN_LINEAR], bundle=2)))
    result.append(("comb6_fcc_parabolic_edge", dict(
        pattern=pat(dict(comb6, offset=5, gstep=0, ngroup=1), double=1, nodata=0b1),
        ports=ports_word([(0, 0, 0), (0, 1, 0), (0, 0, 1)]), prb_start=3, prb_count=4,
        carrier=8, rs=[2, 9], kernels=[cm.KERN_PARABOLIC, cm.KERN_SECOND], bundle=0)))
    result.append(("comb2_fcc_double_kernels", dict(
        pattern=pat(T1, double=1), ports=ports_word(three), prb_start=1, prb_count=5,
        carrier=8, rs=[2, 9], kernels=[cm.KERN_SECOND, cm.KERN_PARABOLIC], bundle=0)))
    pair4 = dict(pair=1, spacing=4, offset=0, gstep=2, ngroup=2, fcc=1)
    result.append(("pair4_double_cubic_linear", dict(
        pattern=pat(pair4, double=1, nodata=0b1), ports=ports_word(three), prb_start=0,
        prb_count=2, carrier=8, rs=[2, 9], kernels=[cm.KERN_CUBIC, cm.KERN_LINEAR], bundle=0)))
    result.append(("pair4_double_parabolic_second", dict(
        pattern=pat(pair4, double=1, nodata=0b1), ports=ports_word(three), prb_start=5,
        prb_count=2, carrier=8, rs=[2, 9], kernels=[cm.KERN_PARABOLIC, cm.KERN_SECOND], bundle=0)))
    result.append(("pair4_single_kernels", dict(
        pattern=pat(dict(pair4, offset=2, gstep=0, ngroup=1), nodata=0), ports=ports_word([(0, 0, 0)]),
        prb_start=2, prb_count=1, carrier=8, rs=[1, 4, 7, 10],
        kernels=[cm.KERN_LINEAR, cm.KERN_SECOND, cm.KERN_CUBIC, cm.KERN_PARABOLIC], bundle=0)))
    result.append(("pair6_double_linear_cubic", dict(
        pattern=pat(T2, double=1, nodata=0b111), ports=ports_word(three), prb_start=1,
        prb_count=3, carrier=8, rs=[2, 9], kernels=[cm.KERN_LINEAR, cm.KERN_CUBIC], bundle=0)))
    result.append(("pair6_double_parabolic_second", dict(
        pattern=pat(T2, double=1, nodata=0b111), ports=ports_word(three), prb_start=4,
        prb_count=3, carrier=8, rs=[2, 9], kernels=[cm.KERN_PARABOLIC, cm.KERN_SECOND], bundle=0)))
    result.append(("pair6_single_kernels", dict(
        pattern=pat(T2, nodata=0b1), ports=ports_word([(2, 0, 0)]), prb_start=3, prb_count=2,
        carrier=8, rs=[1, 4, 7, 10],
        kernels=[cm.KERN_LINEAR, cm.KERN_SECOND, cm.KERN_CUBIC, cm.KERN_PARABOLIC], bundle=0)))

    result.append(("pair2_double_kernels", dict(
        pattern=pat(dict(pair=1, spacing=2, offset=0, gstep=0, ngroup=1, fcc=1), double=1, nodata=0),
        ports=ports_word([(0, 0, 0), (0, 1, 0), (0, 0, 1)]), prb_start=2, prb_count=3,
        carrier=8, rs=[2, 9], kernels=[cm.KERN_CUBIC, cm.KERN_SECOND], bundle=0)))
    result.append(("comb4_double_loaded_sets", dict(
        pattern=pat(dict(pair=0, spacing=4, offset=1, gstep=0, ngroup=1, fcc=0), double=1, nodata=0b1),
        ports=ports_word([(0, 0, 0)]), prb_start=1, prb_count=3, carrier=8, rs=[2, 9],
        kernel=cm.KERN_SET_A, kernels=[cm.KERN_SET_A, cm.KERN_SET_B], rc_set=True, bundle=0)))

    # one unit in the segment: held estimate, no lag-1 or neighbour correlation
    result.append(("comb6_fcc_one_unit", dict(
        pattern=pat(dict(comb6, gstep=0, ngroup=1), nodata=0b1), ports=ports_word([(0, 0, 0)]),
        prb_start=5, prb_count=1, carrier=8, rs=[2, 5], kernel=cm.KERN_CUBIC, bundle=0,
        tmodes=[(TIME_LINEAR, 0, 0)], data=[0, 3, 8])))

    # page exponents at both ends of their range
    for name, gain in (("exponent_high", 42), ("exponent_low", -40)):
        result.append((name, dict(
            pattern=pat(T1), ports=ports_word([(0, 0, 0), (1, 0, 0)]), prb_start=2, prb_count=2,
            carrier=8, rs=[2], kernel=cm.KERN_CUBIC, bundle=0, gain_log2=gain,
            tmodes=[(TIME_HOLD, 0, 0)], data=[5])))

    # a loaded wiener set of zero weights
    result.append(("wiener_zero_weights", dict(
        pattern=pat(T1), ports=ports_word([(0, 0, 0)]), prb_start=1, prb_count=2, carrier=8,
        rs=[2, 11], kernel=cm.KERN_LINEAR, bundle=1, zero_wiener=True,
        tmodes=[(TIME_WIENER, 0, 0), (TIME_WIENER, 1, 1)], data=[0, 6, 13])))

    # comb without cover codes, one PRB: extrapolation at both ends of every offset
    for spacing, offset, kernels in ((4, 0, [cm.KERN_LINEAR, cm.KERN_SECOND]),
                                     (4, 3, [cm.KERN_CUBIC, cm.KERN_PARABOLIC]),
                                     (6, 0, [cm.KERN_CUBIC, cm.KERN_LINEAR]),
                                     (6, 5, [cm.KERN_SECOND, cm.KERN_PARABOLIC])):
        comb = dict(pair=0, spacing=spacing, offset=offset, gstep=0, ngroup=1, fcc=0)
        result.append(("comb%d_offset%d_double" % (spacing, offset), dict(
            pattern=pat(comb, double=1, nodata=0b1), ports=ports_word([(0, 0, 0)]),
            prb_start=spacing, prb_count=1, carrier=8, rs=[2, 9], kernels=kernels, bundle=0)))

    # pilot CFO and Doppler at every symbol distance of both spacings, time interpolation over
    # every distance, and the delay scales of units of 2 and 12 subcarriers
    comb2 = dict(pair=0, spacing=2, offset=1, gstep=0, ngroup=1, fcc=0)
    comb6_single = dict(comb6, gstep=0, ngroup=1)
    spans = [(comb2, [(0, 0, 0)]), (comb6_single, [(0, 0, 0)])]
    distances = [(0, [0, 13]), (0, [0, 12, 13]), (0, [0, 11, 13]), (0, [0, 10, 13]), (0, [0, 9, 13]),
                 (0, [0, 8, 13]), (0, [0, 7, 13]), (1, [0, 2, 13]), (1, [0, 6]), (1, [0, 12, 13]),
                 (1, [0, 13])]
    for number, (scs, rs) in enumerate(distances):
        comb, layers = spans[number % 2]
        data = sorted(set([l for l in range(14) if l not in rs][::3]) | {13})
        result.append(("distance_scs%d_%s" % (scs, "_".join(str(r) for r in rs)), dict(
            pattern=pat(comb, nodata=0b1), ports=ports_word(layers), prb_start=1, prb_count=4,
            carrier=8, rs=rs, kernel=cm.KERN_LINEAR, bundle=0, scs=scs,
            tmodes=[(TIME_HOLD, 0, 0), (TIME_LINEAR, 0, 0), (TIME_LINEAR, 1, 0)], data=data)))

    # flat static channel without noise at N = 256: no delay spread, first-path timing at the
    # mean delay and no Doppler
    flat = dict(delay_spread=0.0, snr=math.inf, fft_log2=8, carrier=20, flat=FLAT_SPREAD_LIMIT,
                static=STATIC_DOPPLER_LIMIT)
    trs = pat(dict(pair=0, spacing=4, offset=0, gstep=0, ngroup=1, fcc=0), nodata=1)
    for name, pattern, start, count, bundle, kind, rs in (
            ("flat_type2_15prb", pat(T2, nodata=0b111), 0, 15, 4, 0, [2]),
            ("flat_type1_3prb", pat(T1), 4, 3, 3, 0, [2]),
            ("flat_type1_one_prb", pat(T1), 9, 1, 4, 0, [2]),
            ("flat_type2_one_prb", pat(T2, nodata=0b111), 9, 1, 4, 0, [2]),
            ("flat_trs_8prb", trs, 0, 8, 0, 2, [4, 8]),
            ("flat_trs_17prb", trs, 3, 17, 0, 2, [4, 8])):
        result.append((name, dict(
            flat, pattern=pattern, ports=ports_word([(0, 0, 0)]), prb_start=start,
            prb_count=count, rs=rs, kernel=cm.KERN_LINEAR if kind == 0 else 0, bundle=bundle,
            type=kind)))

    # RS symbols whose pages have different exponents. The input level sets the exponent of a
    # page without changing the channel, and a gain changes both.
    one_prb = dict(flat, pattern=pat(T1), ports=ports_word([(0, 0, 0)]), prb_start=9, prb_count=1,
                   kernel=cm.KERN_LINEAR, bundle=1)
    result.append(("flat_exponent_steps", dict(
        one_prb, rs=[2, 9, 12], levels=[12, 13, 11], gains=[0, 0, 0])))
    # A gain step can leave the antennas of a page with different exponents, and the rounding of
    # the alignment then makes the units differ, so these cases do not check the spread.
    gain_step = dict(one_prb, rs=[1, 4, 7, 10], static=None, flat=None)
    result.append(("exponent_gap_half", dict(
        gain_step, rs=[1, 4, 7], levels=[13, 15, 13], gains=[0, 1, 2])))
    # ratio shifts at both sides of the saturation and zero bounds, and beyond 64 bits
    result.append(("exponent_gap_bounds_high", dict(
        gain_step, gains=[0, -17, 1, -17], shifts=[None, 33, -1, 34])))
    result.append(("exponent_gap_bounds_low", dict(
        gain_step, gains=[0, 33, 0, 34], shifts=[None, -17, 49, -18])))
    result.append(("exponent_gap_extreme", dict(
        gain_step, rs=[1, 4, 7], gains=[-19, 41, -19], shifts=[None, -44, 76])))
    return result


def stream_cases():
    """jobs streamed through fi_ls, with the idle cycles between them bounded"""
    pdsch = dict(pattern=pat(T1, nodata=0b1, ngroup=1), ports=ports_word([(0, 0, 0), (0, 1, 0)]), prb_start=0,
                 prb_count=273, bundle=1, kernel=cm.KERN_CUBIC, type=0, tag=3, entry=0)
    pdcch = dict(pattern=pat(dict(pair=0, spacing=4, offset=1, gstep=0, ngroup=1, fcc=0), nodata=1),
                 ports=ports_word([(0, 0, 0)]), prb_start=0, prb_count=270, bundle=1,
                 kernel=cm.KERN_LINEAR, type=1, tag=4, entry=1)
    trs = dict(pattern=pat(dict(pair=0, spacing=4, offset=3, gstep=0, ngroup=1, fcc=0), nodata=1),
               ports=ports_word([(0, 0, 0)]), prb_start=0, prb_count=273, bundle=0, kernel=0,
               type=2, tag=5, entry=2)
    short = [dict(pdcch, prb_start=6 * k, prb_count=6, tag=6 + k, entry=3 + k) for k in range(3)]
    # one PRB per job and every power scale that a descriptor may carry
    scales = [dict(pdcch, prb_start=k, prb_count=1, tag=k % 16, entry=k % 6, pscale=k + 1)
              for k in range(255)]
    return [("stream_pdsch_pdcch_trs_273", dict(carrier=273, symbol=2, jobs=[pdsch, pdcch, trs],
                                                idle_bound=IDLE_PER_BOUNDARY)),
            ("stream_pdcch_6prb", dict(carrier=273, symbol=1, jobs=short,
                                       idle_bound=IDLE_SHORT_ITEMS)),
            ("stream_power_scales", dict(carrier=273, symbol=3, jobs=scales,
                                         idle_bound=IDLE_SHORT_ITEMS))]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True, help="case file to write")
    parser.add_argument("--only", default=None, help="comma-separated case names")
    args = parser.parse_args()
    rng = np.random.default_rng(20240611)
    writer = CaseWriter(args.out)
    checks = []
    only = args.only.split(",") if args.only else None
    for name, spec in cases():
        if only and name not in only:
            continue
        run_case(writer, rng, name, spec, checks)
    for name, spec in stream_cases():
        if only and name not in only:
            continue
        run_stream_case(writer, rng, name, spec)
    # a stream of its own per case, so that adding one leaves the others unchanged
    for name, spec in table_cases():
        if only and name not in only:
            continue
        run_case(writer, np.random.default_rng(zlib.crc32(name.encode())), name, spec, checks)
    writer.close()
    for name, ok, text in checks:
        print("TEST model_%s %s (%s)" % (name, "PASS" if ok else "FAIL", text))
    return 0


if __name__ == "__main__":
    sys.exit(main())
