#!/usr/bin/env python3
"""Quick self-check of the double-precision model."""

import contextlib
import io
import os
import sys
import time
import traceback

import numpy as np
import py3gpp
from py3gpp.configs.nrCarrierConfig import nrCarrierConfig
from scipy.special import j0

import accuracy
import channel
import kernels
import desc
import equalizer
import metrics
import points
import receiver
import synth
import sync
import tables
import timeinterp
from numerology import Numerology

BUILD = os.environ.get("PYMODEL_BUILD", "build/pymodel")
results = []


def report(name, ok):
    ok = bool(ok)
    results.append((name, ok))
    print("%s %s" % ("PASS" if ok else "FAIL", name), flush=True)


def check(fn):
    """Run one group of checks; an exception is a failure."""
    start = time.time()
    try:
        fn()
    except Exception:
        traceback.print_exc()
        report("%s ran to the end" % fn.__name__, False)
    print("  %s: %.1f s" % (fn.__name__, time.time() - start), flush=True)


def sequences():
    tables.check_model_sequences(report)
    rng = np.random.default_rng(5)
    from py3gpp.nrSymbolModulate import nrSymbolModulate
    for qm, name in ((2, "QPSK"), (4, "16QAM"), (6, "64QAM"), (8, "256QAM")):
        bits = rng.integers(0, 2, (300, qm))
        report("QAM %s against nrSymbolModulate" % name,
               np.allclose(synth.qam(bits, qm), nrSymbolModulate(bits.reshape(-1), name.lower() if qm == 2 else name)))


def committed_tables():
    tables.check_gold(report)
    tables.check_ssb_search(report)


def numerology():
    ok = True
    for mu in (0, 1):
        for log2 in range(8, 13):
            num = Numerology(log2, mu, 10)
            tc_per_sample = 480e3 * 4096 / num.fs
            for sym in range(14):
                # 16 kappa more at l = 0 and l = 7 * 2^mu of every half subframe
                long_cp = sym == 0 or sym == 7 * 2 ** mu
                ncp = 144 * 64 * 2.0 ** -mu + (16 * 64 if long_cp else 0)
                ok &= num.cp(sym) == ncp / tc_per_sample
            ok &= num.slot_len == 15 * num.n_fft
    report("CP lengths and slot length against TS 38.211 clause 5.3.1", ok)


def modulator():
    for scs, log2, nrb in ((0, 8, 15), (1, 10, 48), (1, 12, 270)):
        num = Numerology(log2, scs, nrb)
        rng = np.random.default_rng(1)
        step = 123456789
        w = synth.Waveform(synth.Scenario(num=num, nslots=1, imp=synth.Impairments(carrier_step=step)))
        w.grid[0] = rng.standard_normal((14, num.n_sc)) + 1j * rng.standard_normal((14, num.n_sc))
        mine = w.modulate()[0]
        car = nrCarrierConfig(NSizeGrid=nrb, SubcarrierSpacing=15 * (1 + scs))
        ref, _ = py3gpp.nrOFDMModulate(carrier=car, grid=w.grid[0].T.copy(), SampleRate=int(num.fs),
                                       CarrierFrequency=step * num.fs / 2 ** 32)
        err = np.max(np.abs(mine - ref * np.sqrt(num.n_fft))) if len(ref) == len(mine) else np.inf
        report("OFDM slot with carrier phase against nrOFDMModulate, %d kHz, N = %d" % (15 << scs, num.n_fft),
               err < 1e-9)


def round_trip():
    """Receiver pages return the transmitted grid for identity channels."""
    for scs, log2, nrb, backoff, step in ((0, 9, 24, 0, 0), (1, 12, 273, 7, 987654321), (0, 10, 52, 3, 5)):
        num = Numerology(log2, scs, nrb)
        rng = np.random.default_rng(2)
        scen = synth.Scenario(num=num, nslots=2, lead=50, tail=50,
                              imp=synth.Impairments(carrier_step=step, quantize=False))
        w = synth.Waveform(scen)
        w.grid[:] = rng.standard_normal(w.grid.shape) + 1j * rng.standard_normal(w.grid.shape)
        w.build()
        rx = receiver.Receiver(num, w.rx / w.scale,
                               receiver.RxSettings(placement=50, backoff=backoff, carrier_step=step))
        err = max(np.max(np.abs(rx.page(s, l) - w.grid[:, 14 * s + l])) for s in range(2) for l in range(14))
        report("pages equal the grid, %d kHz, N = %d, backoff %d, carrier step" % (15 << scs, num.n_fft, backoff),
               err < 1e-9)


def ssb():
    num = Numerology(9, 1, 24)
    b = synth.SsbSpec(slot=0, first_sym=2, sc0=12, n_id1=77, n_id2=2, i_ssb=3, n_hf=1, l_max=4)
    scen = synth.Scenario(num=num, nslots=1, ssbs=[b], imp=synth.Impairments(quantize=False))
    w = synth.Waveform(scen).build()
    rx = receiver.Receiver(num, w.rx / w.scale, receiver.RxSettings())
    blk = np.array([rx.page(0, 2 + s)[0, 12:12 + 240] for s in range(4)])
    cell = 3 * 77 + 2
    pss_k = np.array(py3gpp.nrPSSIndices()) % 240
    sss_k = np.array(py3gpp.nrSSSIndices()) % 240
    ok = np.allclose(blk[0, pss_k], py3gpp.nrPSS(2)) and np.allclose(blk[2, sss_k], py3gpp.nrSSS(cell))
    ref = py3gpp.nrPBCHDMRS(cell, 3 + 4)
    idx, sym = py3gpp.nrPBCHDMRSIndices(cell, style="python")
    ok &= np.allclose(blk[list(sym), list(idx)], ref)
    report("SSB in the waveform: PSS, SSS and PBCH DMRS at py3gpp positions", ok)


def fading():
    fs = 30.72e6
    ok = True
    for ds in (100e-9, 300e-9):
        p = channel.exponential_profile(ds, fs)
        n = np.arange(len(p))
        m = np.sum(n * p)
        ok &= abs(np.sqrt(np.sum(p * (n - m) ** 2)) / fs / ds - 1) < 1e-3
    report("exponential profile rms delay spread", ok)
    rng = np.random.default_rng(3)
    f = channel.Fading(4000, 1, [1.0], 100.0, 1e3, rng)
    g = f.gains(np.arange(0, 12) * 1e-3)[:, 0, 0, :]
    ac = np.real(np.mean(np.conj(g[:, :1]) * g, axis=0)) / np.mean(np.abs(g[:, 0]) ** 2)
    report("Jakes autocorrelation follows J0", np.max(np.abs(ac - j0(2 * np.pi * 100 * np.arange(12) * 1e-3))) < 0.08)


def impairments():
    rng = np.random.default_rng(12)
    n = 4096
    spec = np.zeros((1, n), complex)
    k = np.arange(-1600, 1600)
    spec[0, k % n] = rng.standard_normal(len(k)) + 1j * rng.standard_normal(len(k))
    x = np.fft.ifft(spec, axis=1)
    frac = 0.37
    want = np.fft.ifft(spec * np.exp(-2j * np.pi * np.fft.fftfreq(n) * n * frac / n), axis=1)
    got = channel.resample(x, 1.0, -frac)
    inner = slice(200, n - 200)
    err = 10 * np.log10(np.sum(np.abs(got[0, inner] - want[0, inner]) ** 2) / np.sum(np.abs(want[0, inner]) ** 2))
    report("fractional delay by the resampler (%.1f dB)" % err, err < -45)

    num = Numerology(9, 1, 34)
    job = desc.dmrs_type1(1, 1 << 2, 0x3FF8, 0, 34)
    scen = synth.Scenario(num=num, nslots=1, lead=100, tail=100, jobs=[synth.TxJob(job.words(), 4, 3)],
                          chan=synth.ChannelSpec("flat"),
                          imp=synth.Impairments(snr_db=30, cfo_hz=0.21 * num.scs_hz, delay=5.0, sco_ppm=20.0,
                                                clip_start=3000, clip_len=200, clip_gain_db=20.0))
    w = synth.Waveform(scen).build()
    # symbols 0 and 1 carry nothing
    est = [sync.cpml(w.rx, 100 + num.sym_start(l), num.cp(l), num.n_fft, 8) for l in range(2, 13)]
    ok = all(d in (5, 6) for d, _, _, _ in est) and abs(np.mean([c for _, c, _, _ in est]) - 0.21) < 0.01
    report("CFO, timing offset and SCO in the waveform are seen by the CP estimator", ok)
    report("clipping burst saturates samples (%d)" % w.nclip, w.nclip > 50)
    inside = np.abs(w.samples[:, 3000:3200]).max() == 32768 or np.abs(w.samples[:, 3000:3200]).max() >= 32767
    report("clipped samples lie in the burst", inside and np.abs(w.samples[:, :2900]).max() < 32767)


def cp_ml():
    rng = np.random.default_rng(4)
    n, cp = 256, 18
    body = rng.standard_normal((4, 3 * n)) + 1j * rng.standard_normal((4, 3 * n))
    x = np.concatenate([body[:, n - cp:n], body[:, :n], body[:, n:]], axis=1)
    x = np.concatenate([np.zeros((4, 10)), x], axis=1) * np.exp(2j * np.pi * 0.23 * np.arange(x.shape[1] + 10) / n)
    x += 0.03 * (rng.standard_normal(x.shape) + 1j * rng.standard_normal(x.shape))
    d, cfo, metric, _ = sync.cpml(x, 8, cp, n, 4)
    report("CP ML timing and fractional CFO at high SNR", d == 2 and abs(cfo - 0.23) < 2e-3 and metric > 0.9)
    e = sync.cfo_trials(n, cp, 4, 10, 0.1, 600, rng)
    ratio = 10 * np.log10(np.mean(e ** 2) / sync.crb(10, 4 * cp))
    report("CFO variance at 10 dB within 1 dB of the bound (%.2f dB)" % ratio, abs(ratio) < 1.0)


def static_case(job, delay, snr=None, qm=6):
    num = Numerology(10, 1, 68)
    scen = synth.Scenario(num=num, nslots=1, lead=points.LEAD, tail=points.LEAD, jobs=[synth.TxJob(job.words(), qm, 9)],
                          chan=synth.ChannelSpec("flat"), imp=synth.Impairments(snr_db=snr, delay=delay, quantize=False))
    w = synth.Waveform(scen).build()
    rx = receiver.Receiver(num, w.rx / w.scale, receiver.RxSettings(placement=points.LEAD))
    return num, w, rx


def estimates():
    """Every pattern and kernel reproduces a static channel with a delay."""
    cases = []
    for rank in (1, 2, 3, 4):
        cases.append(("type 1 rank %d" % rank, desc.dmrs_type1(rank, 1 << 3 | 1 << 9, 0x3FF0 & ~(1 << 3 | 1 << 9), 4, 40)))
        cases.append(("type 2 rank %d" % rank, desc.dmrs_type2(rank, 1 << 2, 0x3FF8, 0, 60, bundle=1)))
    j = desc.dmrs_type1(2, 0b1100, 0x3FF0, 3, 30)
    j.double = 1
    j.layers[1] = desc.Layer(0, 0, 1)
    j.layers[0] = desc.Layer(0, 0, 0)
    cases.append(("type 1 double symbol, time cover", j))
    pd = desc.Job(jtype=desc.JOB_PDCCH, rs_mask=1, data_mask=1, pair=0, spacing=4, offset=1, gstep=0, ngroup=1,
                  fcc=0, nodata=1, rank=1, prb_start=10, prb_count=24, bundle=1, pscale=64, refoff=-7)
    cases.append(("PDCCH comb 4", pd))
    for name, job in cases:
        for i in range(4):
            for g in range(3):
                job.cinit[i][g] = (0x2468ACE + 977 * i + 31 * g) & 0x7FFFFFFF
        job.refoff = job.refoff or 5
        num, w, rx = static_case(job, 3)
        # a set designed for a very high SNR interpolates without smoothing
        rx.est.loaded = {"A": kernels.raised_cosine_set(0.5),
                         "B": kernels.wiener_set(300e-9, 30e3, job.span, 90.0)}
        pages = [rx.job_pages(job, s) for s in job.rs_estimates()[0]]
        # the first case converges from zero, the others start near the answer
        if name != cases[0][0]:
            rx.est.sigma = 3.0 / num.n_fft * (1 + 1e-3)
        for _ in range(18 if name == cases[0][0] else 8):
            rx.est.estimate(job, 0, pages)
        slope = rx.est.sigma
        report("%s: mean-delay slope converges to the delay (%.2e)" % (name, slope * num.n_fft / 3 - 1),
               abs(slope * num.n_fft / 3 - 1) < 1e-5)
        k = num.bin_of(np.arange(12 * job.prb_start, 12 * job.prb_start + job.n_sc))
        nn = np.arange(4)
        mix = np.exp(-2j * np.pi * np.outer(nn, nn) / 4)[:, :job.eff_rank] / np.sqrt(job.eff_rank)
        true = mix[None] * np.exp(-2j * np.pi * 3 * k / num.n_fft)[:, None, None]
        errors = []
        for kernel in range(6):
            job.kernel = kernel
            rx.est.sigma = slope
            entry = rx.est.estimate(job, 0, pages)
            errors.append(np.max(np.abs(entry.rows[:, :, :job.eff_rank] - true)))
        # a Wiener set interpolates a constant only to a few 1e-3
        report("%s: every kernel reproduces a delayed static channel (error %.1e, Wiener set %.1e)"
               % (name, max(errors[:5]), errors[5]), max(errors[:5]) < 1e-4 and errors[5] < 5e-3)


def covariance():
    """The residual covariance is an unbiased noise estimate on both routes."""
    for name, job in (("type 1 rank 1, smoothed", desc.dmrs_type1(1, 1 << 2, 0x3FF8, 0, 68, kernel=2)),
                      ("type 1 rank 2, leave one out", desc.dmrs_type1(2, 1 << 2, 0x3FF8, 0, 68, kernel=2)),
                      ("type 2 rank 1, smoothed", desc.dmrs_type2(1, 1 << 2, 0x3FF8, 0, 68, kernel=1))):
        vals = []
        for seed in range(3):
            job.cinit[0] = [11 + seed, 12, 13]
            num, w, rx = static_case(job, 0, snr=10)
            e = rx.est.estimate(job, 0, [rx.job_pages(job, 2)])
            vals.append(np.mean(np.real(np.diagonal(e.cov, axis1=1, axis2=2))))
        ratio = 10 * np.log10(np.mean(vals) / 0.1)
        report("%s: covariance diagonal against the noise (%.2f dB)" % (name, ratio), abs(ratio) < 0.5)


def time_weights():
    rs = [2, 7, 11]
    cases = [(desc.TIME_HOLD, 0, 0, [0]), (desc.TIME_HOLD, 0, 8, [1]), (desc.TIME_LINEAR, 0, 5, [0, 1]),
             (desc.TIME_LINEAR, 0, 7, [1]), (desc.TIME_LINEAR, 0, 13, [2]), (desc.TIME_LINEAR, 0, 0, [0]),
             (desc.TIME_LINEAR, 1, 13, [1, 2]), (desc.TIME_LINEAR, 1, 5, [0]), (desc.TIME_LINEAR, 1, 0, [0]),
             (desc.TIME_WIENER, 0, 5, [0, 1, 2]), (desc.TIME_WIENER, 1, 8, [0, 1]), (desc.TIME_WIENER, 1, 1, [0])]
    ok = all(timeinterp.entry_list(rs, l, m, x) == want for m, x, l, want in cases)
    report("entry lists of the time modes", ok)
    _, w1 = timeinterp.weights(rs, 5, desc.TIME_LINEAR, 0)
    _, w2 = timeinterp.weights(rs, 13, desc.TIME_LINEAR, 1)
    report("linear weights for interpolation and extrapolation",
           np.allclose(w1, [0.4, 0.6]) and np.allclose(w2, [-0.5, 1.5]))
    num = Numerology(10, 1, 68)
    ws = timeinterp.jakes_wiener_set(rs, num, 10.0, 1e6, 0)
    report("Jakes-Wiener weights at low Doppler and high SNR reproduce a constant",
           np.allclose(ws.sum(axis=1), 1, atol=1e-3))


def equalizers():
    rng = np.random.default_rng(6)
    n = 4000
    for rank in (1, 2, 3, 4):
        h = (rng.standard_normal((n, 4, rank)) + 1j * rng.standard_normal((n, 4, rank))) / np.sqrt(2 * rank)
        x = (rng.choice([-1, 1], (n, rank)) + 1j * rng.choice([-1, 1], (n, rank))) / np.sqrt(2)
        noise = 0.05
        y = np.einsum('nal,nl->na', h, x) + np.sqrt(noise / 2) * (rng.standard_normal((n, 4)) + 1j * rng.standard_normal((n, 4)))
        r = np.repeat((noise * np.eye(4))[None], n, 0)
        single = [(i, -1) for i in range(n)]
        xm, sm, ill_m = equalizer.equalize(y, h, r, desc.EQ_IRC, single)
        xz, sz, ill_z = equalizer.equalize(np.einsum('nal,nl->na', h, x), h, r, desc.EQ_ZF, single)
        mse_meas = np.mean((np.abs(xm - x) ** 2 * sm)[~ill_m])
        # a clamped pivot perturbs every layer of its element, so flagged elements are skipped
        fine = ~np.any(ill_z, axis=1)
        exact = np.max(np.abs(xz - x)[fine]) < 1e-9 and np.mean(fine) > 0.99
        report("rank %d: ZF without noise is exact, MMSE SINR matches its error (%.2f dB)"
               % (rank, 10 * np.log10(mse_meas)), exact and abs(10 * np.log10(mse_meas)) < 0.3)
        paired = [(i, i + 1) for i in range(0, n, 2)]
        hh = h.copy()
        hh[1::2] = hh[0::2]
        xa, sa, _ = equalizer.equalize(y, hh, r, desc.EQ_MMSE, single)
        xb, sb, _ = equalizer.equalize(y, hh, r, desc.EQ_MMSE, paired)
        if rank >= 3:
            report("rank %d: pair solve equals per-element solve on equal channels" % rank,
                   np.allclose(xa, xb) and np.allclose(sa, sb))


def end_to_end():
    num = points.sweep_numerology()
    for rank in (1, 4):
        scen = points.scenario(num, rank, None, 0.0, 1, fading="flat", qm=8, nslots=1)
        w = synth.Waveform(scen).build()
        rx = receiver.Receiver(num, w.rx, points.rx_settings(scen, None, 0.0, scen.jobs[0].job))
        _, outs = rx.run_job(scen.jobs[0].job)
        evm = metrics.evm_db(outs, w.data[0])
        report("rank %d 256QAM EVM floor of the double model at -12 dBFS (%.1f dB)" % (rank, evm), evm < -70)
    # estimation losses on a flat channel with white noise, MMSE-IRC against MMSE
    for rank in (1, 2, 3, 4):
        scen = points.scenario(num, rank, 10.0, 0.0, 2, fading="flat", nslots=1)
        w = synth.Waveform(scen).build()
        loss = {}
        for mode in (desc.EQ_IRC, desc.EQ_MMSE):
            rx = receiver.Receiver(num, w.rx, points.rx_settings(scen, 10.0, 0.0, scen.jobs[0].job))
            _, outs = rx.run_job(points.variant(scen.jobs[0].job, eqmode=mode))
            loss[mode] = 10 + 10 * np.log10(4 / rank) - metrics.slot_sinr_db(outs, w.data[0])
        report("rank %d at 10 dB, flat channel: loss %.2f dB with IRC, %.2f dB without" % (rank, loss[0], loss[1]),
               0 < loss[1] < 2.5 and -0.3 < loss[0] - loss[1] < 1.5)


def quiet(fn, *args):
    """Failures of a comparison command, with its report kept out of the log."""
    with contextlib.redirect_stdout(io.StringIO()):
        return fn(*args)


def hooks():
    folder = os.path.join(BUILD, "hook_case")
    os.makedirs(folder, exist_ok=True)
    accuracy.export_case(folder, "sinr:2,15,975,4,linear")
    scen, rx_samples, data = synth.load(folder)
    settings = points.rx_settings(scen, 15.0, 975.0, scen.jobs[0].job)
    rx = receiver.Receiver(scen.num, rx_samples, settings)
    lines = []
    for slot, tx in enumerate(scen.jobs):
        _, outs = rx.run_job(tx.job)
        lines.append("job %d %d" % (slot, (slot + 5) % 16))
        lines += metrics.beat_lines(outs, (slot + 5) % 16)
    good = os.path.join(folder, "beats_good.txt")
    with open(good, "w") as f:
        f.write("\n".join(lines) + "\n")
    report("bit-true hook accepts the double model's own beats", quiet(accuracy.compare_eq, folder, good) == 0)
    rng = np.random.default_rng(8)
    noisy = []
    for line in lines:
        p = line.split()
        if p[0] != "job" and rng.random() < 0.3:
            p[0] = "%016x" % (int(p[0], 16) ^ 0x2000)
        noisy.append(" ".join(p))
    bad = os.path.join(folder, "beats_noisy.txt")
    with open(bad, "w") as f:
        f.write("\n".join(noisy) + "\n")
    report("bit-true hook rejects beats with a loss", quiet(accuracy.compare_eq, folder, bad) > 0)
    with open(bad, "w") as f:
        f.write("\n".join(lines[:-50]) + "\n")
    report("bit-true hook rejects missing beats", quiet(accuracy.compare_eq, folder, bad) > 0)
    errs = sync.cfo_trials(256, 18, 4, 10, 0.1, 300, rng)
    est = os.path.join(folder, "cfo.txt")
    with open(est, "w") as f:
        f.write("".join("256 18 10 %.9f\n" % e for e in errs))
    ok = quiet(accuracy.compare_crb, est) == 0
    with open(est, "w") as f:
        f.write("".join("256 18 10 %.9f\n" % (2 * e) for e in errs))
    report("CRB hook passes the double estimator and rejects a 6 dB worse one", ok and quiet(accuracy.compare_crb, est) > 0)


def descriptors():
    rng = np.random.default_rng(9)
    ok = True
    for _ in range(50):
        w = [int(v) for v in rng.integers(0, 1 << 32, 24, dtype=np.int64)]
        j = desc.Job.from_words(w)
        j2 = desc.Job.from_words(j.words())
        ok &= j2.words() == j.words()
    report("descriptor fields survive a round trip through the words", ok)


def main():
    start = time.time()
    for fn in (descriptors, sequences, committed_tables, numerology, modulator, round_trip, ssb, fading, impairments, cp_ml,
               estimates, covariance, time_weights, equalizers, end_to_end, hooks):
        check(fn)
    failed = sum(1 for _, ok in results if not ok)
    print("elapsed %.0f s" % (time.time() - start))
    print("pymodel: %d passed, %d failed" % (len(results) - failed, failed))
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
