"""Scenarios and receiver settings of the accuracy measurements."""

import numpy as np

import desc
import kernels
import receiver
import synth
import timeinterp
from numerology import Numerology

LEAD = 256
DMRS_SYMBOLS = (2, 7, 11)
DATA_SYMBOLS = range(2, 14)
QM_SWEEP = 6
QM_EVM = 8
SLOTS = 3
WARMUP_SLOTS = 1


def sweep_numerology():
    return Numerology(fft_log2=10, scs=1, n_prb=68)


def full_numerology():
    return Numerology(fft_log2=12, scs=1, n_prb=273)


def pdsch_job(num, rank, slot, kernel=desc.KERN_CUBIC, tmode=desc.TIME_LINEAR, eqmode=desc.EQ_IRC,
              perre=0, bundle=2, tset=0, extrap=0):
    rs = sum(1 << s for s in DMRS_SYMBOLS)
    data = sum(1 << s for s in DATA_SYMBOLS) & ~rs
    j = desc.dmrs_type1(rank, rs, data, 0, num.n_prb, kernel=kernel, tmode=tmode, eqmode=eqmode,
                        perre=perre, bundle=bundle, tset=tset, extrap=extrap, slot=slot)
    # c_init per RS estimate and CDM group as TS 38.211 clause 7.4.1.1.1 forms it
    n_id = 0x1A5
    for i, sym in enumerate(DMRS_SYMBOLS):
        for g in range(2):
            c = ((1 << 17) * (14 * slot + sym + 1) * (2 * n_id + 1) + 2 * n_id + g) % (1 << 31)
            j.cinit[i][g] = c
    return j


def scenario(num, rank, snr_db, doppler, seed, fading="tdl", delay_spread=300e-9, qm=QM_SWEEP,
             nslots=SLOTS, level_dbfs=-12.0, carrier_step=0):
    jobs = [synth.TxJob(pdsch_job(num, rank, s).words(), qm, 1000 * seed + s) for s in range(nslots)]
    return synth.Scenario(num=num, nslots=nslots, lead=LEAD, tail=LEAD, jobs=jobs,
                          chan=synth.ChannelSpec(fading, delay_spread, doppler, seed=seed),
                          imp=synth.Impairments(snr_db=snr_db, level_dbfs=level_dbfs, seed=seed + 7,
                                                carrier_step=carrier_step))


def estimate_snr(snr_db, job):
    """SNR of one despread unit estimate against the channel of one layer."""
    if snr_db is None:
        return 1e6
    return 10 ** (snr_db / 10) * job.beta ** 2 * job.lf * job.lt / job.eff_rank


def rx_settings(scen, snr_db, doppler, job, carrier_step=0):
    """Receiver settings with time Wiener sets designed for the scenario."""
    num = scen.num
    rs = [e[0] for e in job.rs_estimates()]
    snr_est = estimate_snr(snr_db, job)
    wiener = {0: timeinterp.jakes_wiener_set(rs, num, max(doppler, 1.0), snr_est, 0),
              1: timeinterp.jakes_wiener_set(rs, num, max(doppler, 1.0), snr_est, 1)}
    sets = {"A": kernels.raised_cosine_set(0.5),
            "B": kernels.wiener_set(300e-9, num.scs_hz, job.span, 10 * np.log10(snr_est))}
    return receiver.RxSettings(placement=scen.lead, carrier_step=carrier_step, loaded_sets=sets, wiener=wiener)


def variant(job, **fields):
    """Copy of a job with receiver-side fields changed (the waveform stays valid)."""
    j = desc.Job.from_words(job.words())
    for k, v in fields.items():
        setattr(j, k, v)
    return j


def kernels_set(name, span=4):
    """Loaded frequency sets: A raised cosine, B Wiener at 300 ns and 20 dB."""
    if name == "A":
        return kernels.raised_cosine_set(0.5)
    return kernels.wiener_set(300e-9, 30e3, span, 20.0)
