#!/usr/bin/env python3
"""Accuracy sweeps of the double-precision model and comparisons with the
bit-true model's outputs."""

import argparse
import json
import multiprocessing
import os
import shutil
import subprocess
import sys
import time

import numpy as np

import chest
import desc
import metrics
import points
import receiver
import synth
import sync

SNRS = (-5, 0, 5, 10, 15, 20, 25, 30)
RANKS = (1, 2, 3, 4)
DOPPLERS = (10.0, 975.0)
SEEDS = (1, 2, 3)
FULL_SEEDS = (1,)
CRB_SNRS = tuple(range(0, 21, 2))
CRB_CASES = ((256, 18, 4000), (4096, 288, 1000))
LOSS_LIMIT_DB = 0.25
EVM_LIMIT_DB = -40.0
CRB_LIMIT_DB = 3.0


def variants(rank):
    out = {"linear": {}, "wiener": {"tmode": desc.TIME_WIENER}}
    if rank >= 3:
        out["perre"] = {"perre": 1}
    return out


def run_point(args):
    """Every receiver variant on one waveform: rows of per-slot figures."""
    rank, snr, doppler, seed = args
    num = points.sweep_numerology()
    scen = points.scenario(num, rank, snr, doppler, seed)
    wave = synth.Waveform(scen).build()
    rows = []
    for name, fields in variants(rank).items():
        settings = points.rx_settings(scen, snr, doppler, scen.jobs[0].job)
        rx = receiver.Receiver(num, wave.rx, settings)
        for slot, tx in enumerate(scen.jobs):
            job = points.variant(tx.job, **fields)
            _, outs = rx.run_job(job)
            if slot < points.WARMUP_SLOTS:
                continue
            rows.append({"rank": rank, "snr": snr, "doppler": doppler, "seed": seed, "variant": name,
                         "slot": slot, "sinr": metrics.slot_sinr_db(outs, wave.data[slot]),
                         "reported": metrics.reported_sinr_db(outs)})
    return rows


def mean_of(rows, **keys):
    vals = [r["sinr"] for r in rows if all(r[k] == v for k, v in keys.items())]
    return float(np.mean(vals)) if vals else float("nan")


def sweep_sinr(out, jobs):
    work = [(r, s, d, seed) for r in RANKS for s in SNRS for d in DOPPLERS for seed in SEEDS]
    with multiprocessing.Pool(jobs) as pool:
        rows = [row for part in pool.map(run_point, work) for row in part]
    with open(os.path.join(out, "sinr.json"), "w") as f:
        json.dump(rows, f, indent=0)
    lines = []
    for name in ("linear", "wiener"):
        for d in DOPPLERS:
            lines.append("slot-average SINR (dB), time %s, Doppler %g Hz" % (name, d))
            lines.append("snr   " + " ".join("rank%d " % r for r in RANKS))
            for s in SNRS:
                lines.append("%4d  " % s + " ".join("%6.2f" % mean_of(rows, variant=name, doppler=d, snr=s, rank=r)
                                                   for r in RANKS))
            lines.append("")
    for d in DOPPLERS:
        lines.append("pairing loss (dB, per element minus per pair), time linear, Doppler %g Hz" % d)
        lines.append("snr   rank3  rank4")
        for s in SNRS:
            loss = [mean_of(rows, variant="perre", doppler=d, snr=s, rank=r)
                    - mean_of(rows, variant="linear", doppler=d, snr=s, rank=r) for r in (3, 4)]
            lines.append("%4d  %6.2f %6.2f" % (s, loss[0], loss[1]))
        lines.append("")
    return lines


def run_evm(args):
    num, rank = args
    scen = points.scenario(num, rank, None, 0.0, 1, fading="flat", qm=points.QM_EVM, nslots=1)
    wave = synth.Waveform(scen).build()
    rx = receiver.Receiver(num, wave.rx, points.rx_settings(scen, None, 0.0, scen.jobs[0].job))
    _, outs = rx.run_job(scen.jobs[0].job)
    return num.n_fft, rank, metrics.evm_db(outs, wave.data[0]), wave.nclip


def sweep_evm(out, jobs):
    work = [(n, r) for n in (points.sweep_numerology(), points.full_numerology()) for r in RANKS]
    with multiprocessing.Pool(jobs) as pool:
        res = pool.map(run_evm, work)
    lines = ["EVM of 256QAM, static flat channel, no noise, -12 dBFS (dB)", "fft   " + " ".join("rank%d " % r for r in RANKS)]
    for n in sorted({r[0] for r in res}):
        lines.append("%4d  " % n + " ".join("%6.1f" % r[2] for r in res if r[0] == n))
    lines.append("clipped samples: %d" % sum(r[3] for r in res))
    lines.append("")
    with open(os.path.join(out, "evm.json"), "w") as f:
        json.dump(res, f)
    return lines


def run_crb(args):
    n_fft, cp, trials, snr, source = args
    rng = np.random.default_rng(1000 * snr + n_fft)
    occupied = 12 * 273 * n_fft // 4096
    e = sync.cfo_trials(n_fft, cp, 4, snr, 0.1, trials, rng, source, occupied)
    return n_fft, snr, source, float(np.mean(e ** 2)), float(np.mean(e))


def sweep_crb(out, jobs):
    work = [(n, cp, t, s, "gaussian") for n, cp, t in CRB_CASES for s in CRB_SNRS]
    work += [(4096, 288, 300, s, "ofdm") for s in (0, 10, 20)]
    with multiprocessing.Pool(jobs) as pool:
        res = pool.map(run_crb, work)
    lines = ["fractional CFO at the known timing, four antennas: variance against the bound"]
    lines.append("fft  source    snr   bound        variance     ratio (dB)")
    for n_fft, snr, source, var, bias in res:
        cp = dict((c[0], c[1]) for c in CRB_CASES)[n_fft]
        bound = sync.crb(10 ** (snr / 10), 4 * cp)
        lines.append("%4d %-9s %3d   %.3e    %.3e    %6.2f" % (n_fft, source, snr, bound, var, 10 * np.log10(var / bound)))
    lines.append("")
    with open(os.path.join(out, "crb.json"), "w") as f:
        json.dump(res, f)
    return lines


# hooks for the bit-true model

def export_case(folder, point):
    """A case folder for the bit-true model, with the double model's figures.

    point is 'sinr:rank,snr,doppler,seed,variant' or 'evm:rank,fft_log2'."""
    kind, values = point.split(":")
    values = values.split(",")
    if kind == "sinr":
        rank, snr, doppler, seed, name = int(values[0]), float(values[1]), float(values[2]), int(values[3]), values[4]
        num = carrier(int(values[5]) if len(values) > 5 else 10)
        scen = points.scenario(num, rank, snr, doppler, seed)
        # variants combine with '+', perre+wiener for example
        fields = {}
        for part in name.split("+"):
            fields.update(variants(rank)[part])
        warmup = points.WARMUP_SLOTS
    else:
        rank, log2 = int(values[0]), int(values[1])
        num = points.full_numerology() if log2 == 12 else points.sweep_numerology()
        scen = points.scenario(num, rank, None, 0.0, 1, fading="flat", qm=points.QM_EVM, nslots=1)
        snr, doppler, fields, warmup = None, 0.0, {}, 0
    wave = synth.Waveform(scen).build()
    wave.save(folder)
    write_jobs(folder, point, wave, snr, doppler, fields, warmup)


def write_jobs(folder, point, wave, snr, doppler, fields, warmup):
    """Descriptors, coefficient writes and the double model's figures of one receiver variant."""
    scen = wave.scen
    settings = points.rx_settings(scen, snr, doppler, scen.jobs[0].job)
    rx = receiver.Receiver(scen.num, wave.rx, settings)
    figures = []
    with open(os.path.join(folder, "descriptors.txt"), "w") as f:
        for slot, tx in enumerate(scen.jobs):
            job = points.variant(tx.job, **fields)
            f.write(" ".join("%08x" % w for w in job.words()) + "\n")
            _, outs = rx.run_job(job)
            figures.append({"slot": slot, "sinr": metrics.slot_sinr_db(outs, wave.data[slot]),
                            "evm": metrics.evm_db(outs, wave.data[slot]),
                            "reported": metrics.reported_sinr_db(outs)})
    with open(os.path.join(folder, "coef.txt"), "w") as f:
        for addr, data in coefficient_writes(settings):
            f.write("%03x %04x\n" % (addr, data & 0xFFFF))
    with open(os.path.join(folder, "double.json"), "w") as f:
        json.dump({"point": point, "placement": scen.lead, "warmup_slots": warmup, "slots": figures}, f, indent=1)


def coefficient_writes(settings):
    """COEF window writes of the loaded sets (Q2.14) and the time Wiener sets (Q5.10)."""
    import kernels
    writes = []
    for s, key in enumerate(("A", "B")):
        taps = settings.loaded_sets[key]
        for mu in range(24):
            for t in range(4):
                writes.append((256 * s + 4 * mu + t, int(np.clip(round(taps[mu, t] * 2 ** 14), -32768, 32767))))
        for c, offset in enumerate((0.25, 1 / 8, 1 / 12)):
            for r in range(3):
                f = kernels.bias_factor(desc.KERN_SET_A + s, (r + 1) / 4, [-offset, offset], taps)
                writes.append((256 * s + 128 + 3 * c + r, int(min(65535, round(2 ** 14 / np.sqrt(f))))))
    for tset, w in settings.wiener.items():
        for l in range(14):
            for p in range(4):
                writes.append((2048 + 64 * tset + 4 * l + p, int(np.clip(round(w[l, p] * 1024), -32768, 32767))))
    return writes


def ratio_db(sig, err):
    if sig <= 0:
        return -float("inf")
    return 10 * np.log10(sig / err) if err > 0 else float("inf")


def slot_losses(folder, beats_path, scen=None, data=None):
    """Double and bit-true SINR of every slot of a case, from an m_eq beat dump."""
    if scen is None:
        scen, _, data = synth.load(folder)
    with open(os.path.join(folder, "double.json")) as f:
        double = json.load(f)
    with open(beats_path) as f:
        beats, tag_map = metrics.parse_beats(f.readlines())
    by_job = metrics.beats_by_job(beats, tag_map)
    rows = []
    for slot, fig in enumerate(double["slots"]):
        job = scen.jobs[slot].job
        sig, err, missing = metrics.beats_measured(by_job.get(slot, {}), data[slot], job.prb_start)
        bit = float(ratio_db(sig, err))
        loss = fig["sinr"] - bit
        counted = slot >= double["warmup_slots"]
        # a bit-true figure above the double one by more than the limit fails as well
        ok = (not counted) or (abs(loss) <= LOSS_LIMIT_DB and missing == 0)
        rows.append({"slot": slot, "double": fig["sinr"], "bit": bit, "loss": loss, "missing": int(missing),
                     "counted": counted, "ok": bool(ok)})
    return rows


def compare_eq(folder, beats_path):
    """Slot-average SINR of the bit-true beats against the double model's."""
    failures = 0
    for r in slot_losses(folder, beats_path):
        failures += not r["ok"]
        print("slot %d  double %.2f dB  bit-true %.2f dB  loss %.2f dB  missing %d%s  %s" % (
            r["slot"], r["double"], r["bit"], r["loss"], r["missing"], "" if r["counted"] else " (warm-up)",
            "ok" if r["ok"] else "FAIL"))
    return failures


def carrier(fft_log2):
    return points.full_numerology() if fft_log2 == 12 else points.sweep_numerology()


def run_loss(args):
    """Every receiver variant of one waveform on the bit-true model: counted slot rows,
    or a row with the error that stopped a variant."""
    log2, rank, snr, doppler, seed, out, replay = args
    base = {"fft_log2": log2, "rank": rank, "snr": snr, "doppler": doppler, "seed": seed}
    rows = []
    try:
        scen = points.scenario(carrier(log2), rank, snr, doppler, seed)
        wave = synth.Waveform(scen).build()
    except Exception as err:
        return [dict(base, variant=name, error="%s: %s" % (type(err).__name__, err)) for name in variants(rank)]
    for name, fields in variants(rank).items():
        point = "sinr:%d,%g,%g,%d,%s,%d" % (rank, snr, doppler, seed, name, log2)
        folder = os.path.join(out, "cases", point[5:].replace(",", "_"))
        keep = False
        try:
            wave.save(folder)
            write_jobs(folder, point, wave, snr, doppler, fields, points.WARMUP_SLOTS)
            beats = os.path.join(folder, "beats.txt")
            proc = subprocess.run([replay, folder, beats], capture_output=True, text=True, timeout=600)
            if proc.returncode != 0:
                raise RuntimeError((proc.stderr or proc.stdout).strip() or "replay exit %d" % proc.returncode)
            for r in slot_losses(folder, beats, scen, wave.data):
                if r["counted"]:
                    rows.append(dict(base, variant=name, **r))
                    keep = keep or not r["ok"]
        except Exception as err:
            rows.append(dict(base, variant=name, error="%s: %s" % (type(err).__name__, err)))
            keep = True
        # folders of failing variants stay for compare-eq by hand
        if not keep:
            shutil.rmtree(folder, ignore_errors=True)
    return rows


def loss_line(sel, expected):
    """One point of the loss table and whether it passes."""
    good = [x for x in sel if "error" not in x]
    errors = [x["error"] for x in sel if "error" in x]
    ok = not errors and len(good) == expected and all(x["ok"] for x in good)
    missing = sum(x["missing"] for x in good)
    if good:
        dbl = float(np.mean([x["double"] for x in good]))
        bit = float(np.mean([x["bit"] for x in good]))
        worst = max((x["loss"] for x in good), key=abs)
        figures = "%7.2f  %7.2f  %6.2f  %6.2f" % (dbl, bit, dbl - bit, worst)
    else:
        figures = "%7s  %7s  %6s  %6s" % ("-", "-", "-", "-")
    if ok:
        result = "ok"
    elif errors:
        result = "FAIL " + errors[0][:120]
    elif len(good) != expected:
        result = "FAIL %d of %d slots" % (len(good), expected)
    else:
        result = "FAIL" + (" (%d elements missing)" % missing if missing else "")
    return figures + "  " + result, ok


def sweep_loss(out, jobs, replay, seeds, full_seeds):
    if not os.access(replay, os.X_OK):
        raise SystemExit("loss: no bit-true replay program at %s" % replay)
    shutil.rmtree(os.path.join(out, "cases"), ignore_errors=True)
    carriers = [(12, full_seeds), (10, seeds)]
    work = [(log2, r, s, d, seed, out, replay) for log2, chosen in carriers for r in sorted(RANKS, reverse=True)
            for s in SNRS for d in DOPPLERS for seed in chosen]
    with multiprocessing.Pool(jobs) as pool:
        rows = [row for part in pool.imap_unordered(run_loss, work) for row in part]
    with open(os.path.join(out, "loss.json"), "w") as f:
        json.dump(rows, f, indent=0)

    counted = points.SLOTS - points.WARMUP_SLOTS
    lines = []
    passed = failed = 0
    for log2, chosen in sorted(carriers, key=lambda c: c[0]):
        if not chosen:
            continue
        num = carrier(log2)
        for name in ("linear", "wiener", "perre"):
            lines.append("implementation loss (dB), N = %d, %d PRBs, time %s%s, seeds %s" % (
                num.n_fft, num.n_prb, "Wiener" if name == "wiener" else "linear",
                ", per element" if name == "perre" else "", " ".join(str(x) for x in chosen)))
            lines.append("doppler  rank  snr   double  bit-true   loss   worst  result")
            for d in DOPPLERS:
                for r in RANKS:
                    if name not in variants(r):
                        continue
                    for s in SNRS:
                        key = (log2, name, d, r, s)
                        sel = [x for x in rows if (x["fft_log2"], x["variant"], x["doppler"], x["rank"], x["snr"]) == key]
                        text, ok = loss_line(sel, len(chosen) * counted)
                        passed += ok
                        failed += not ok
                        lines.append("%6g  %4d  %4d  %s" % (d, r, s, text))
            lines.append("")
    lines.append("limit %.2f dB on every counted slot, %d counted slots a seed" % (LOSS_LIMIT_DB, counted))
    lines.append("loss: %d passed, %d failed" % (passed, failed))
    return lines, failed


def read_stages(path):
    """Pages {(slot, symbol): [antenna, subcarrier]} and RS estimate rows
    {(job, index): [subcarrier, antenna, layer]} of a replay stage dump."""
    pages = {}
    rows = {}
    with open(path) as f:
        for line in f:
            p = line.split()
            if p[0] == "page":
                slot, sym, ant, ex = (int(v) for v in p[1:5])
                v = np.array(p[5:], float).reshape(-1, 2) @ [1, 1j] * 2.0 ** ex
                pages.setdefault((slot, sym), np.zeros((4, len(v)), complex))[ant] = v
            else:
                job, index, _, layer, ant, ex = (int(v) for v in p[1:7])
                v = np.array(p[7:], float).reshape(-1, 2) @ [1, 1j] * 2.0 ** ex
                rows.setdefault((job, index), np.zeros((len(v), 4, 4), complex))[:, ant, layer] = v
    return pages, rows


def fitted(ref, got):
    """got scaled onto ref by one least-squares factor, and the relative error in dB."""
    c = np.vdot(got, ref) / np.vdot(got, got)
    err = np.sum(np.abs(c * got - ref) ** 2) / np.sum(np.abs(ref) ** 2)
    return c * got, 10 * np.log10(err)


def compare_stages(folder, stages_path):
    """Slot SINR of the double receiver with the bit-true pages, then also with the bit-true
    RS estimates, against the double and bit-true figures of the case."""
    scen, samples, data = synth.load(folder)
    with open(os.path.join(folder, "double.json")) as f:
        double = json.load(f)
    rank, snr, doppler, _, name = double["point"].split(":")[1].split(",")[:5]
    fields = {}
    for part in name.split("+"):
        fields.update(variants(int(rank))[part])
    settings = points.rx_settings(scen, float(snr), float(doppler), scen.jobs[0].job)
    pages, rows = read_stages(stages_path)
    page_err = []
    for key, bit in pages.items():
        ref = receiver.Receiver(scen.num, samples, settings).page(*key)
        pages[key], e = fitted(ref, bit)
        page_err.append(e)

    class Substituted(chest.Estimator):
        def estimate(self, job, index, job_pages):
            ent = super().estimate(job, index, job_pages)
            bit, e = fitted(ent.rows, rows[(job.slot, index)])
            row_err.append(e)
            if use_rows:
                ent.rows = bit
            return ent

    row_err = []
    figures = []
    for use_rows in (False, True):
        rx = receiver.Receiver(scen.num, samples, settings)
        rx._pages.update(pages)
        rx.est = Substituted(settings.loaded_sets)
        figures.append([metrics.slot_sinr_db(rx.run_job(points.variant(tx.job, **fields))[1], data[slot])
                        for slot, tx in enumerate(scen.jobs)])
    print("pages: relative error %.1f dB (worst page %.1f dB)" % (np.mean(page_err), max(page_err)))
    print("rs estimates: relative error %.1f dB (worst %.1f dB)" % (np.mean(row_err), max(row_err)))
    for slot, fig in enumerate(double["slots"]):
        print("slot %d  double %.3f  bit-true pages %.3f  and estimates %.3f dB" % (
            slot, fig["sinr"], figures[0][slot], figures[1][slot]))
    return 0


def compare_evm(folder, beats_path):
    scen, _, data = synth.load(folder)
    with open(beats_path) as f:
        beats, tag_map = metrics.parse_beats(f.readlines())
    by_job = metrics.beats_by_job(beats, tag_map)
    failures = 0
    for j, tx in enumerate(scen.jobs):
        sig, err, missing = metrics.beats_measured(by_job.get(j, {}), data[j], tx.job.prb_start)
        evm = -ratio_db(sig, err)
        ok = evm <= EVM_LIMIT_DB and missing == 0
        failures += not ok
        print("job %d  EVM %.2f dB  missing %d  %s" % (j, evm, missing, "ok" if ok else "FAIL"))
    return failures


def compare_crb(path):
    """Lines 'n_fft cp snr_db error' (error in subcarrier spacings, estimate
    minus truth) from the bit-true estimator, against the bound."""
    groups = {}
    with open(path) as f:
        for line in f:
            line = line.split("#")[0].split()
            if not line:
                continue
            n_fft, cp, snr = int(line[0]), int(line[1]), float(line[2])
            groups.setdefault((n_fft, cp, snr), []).append(float(line[3]))
    failures = 0
    for (n_fft, cp, snr), errs in sorted(groups.items()):
        e = np.array(errs)
        ratio = 10 * np.log10(np.mean(e ** 2) / sync.crb(10 ** (snr / 10), 4 * cp))
        ok = ratio <= CRB_LIMIT_DB and len(e) >= 100
        failures += not ok
        print("fft %d  snr %g dB  trials %d  variance / bound %.2f dB  %s" % (n_fft, snr, len(e), ratio,
                                                                              "ok" if ok else "FAIL"))
    return failures


def main():
    p = argparse.ArgumentParser()
    p.add_argument("what", choices=["all", "sinr", "evm", "crb", "loss", "export", "compare-eq", "compare-evm",
                                     "compare-crb", "stages"])
    p.add_argument("--out", default="build/pymodel/accuracy")
    p.add_argument("--jobs", type=int, default=os.cpu_count())
    p.add_argument("--case", help="case folder (export, compare-eq, compare-evm)")
    p.add_argument("--beats", help="m_eq beat dump of the bit-true model")
    p.add_argument("--estimates", help="CFO errors of the bit-true estimator")
    p.add_argument("--stages", help="page and estimate dump of the bit-true replay (stages)")
    p.add_argument("--replay", default="build/top/replay", help="bit-true replay program (loss)")
    p.add_argument("--seeds", type=int, nargs="*", default=list(SEEDS), help="waveform seeds at N = 1024 (loss)")
    p.add_argument("--full-seeds", type=int, nargs="*", default=list(FULL_SEEDS),
                   help="waveform seeds at N = 4096 (loss)")
    p.add_argument("--point", default="sinr:2,10,975,1,linear",
                   help="sinr:rank,snr,doppler,seed,variant[,fft_log2] or evm:rank,fft_log2")
    a = p.parse_args()
    if a.what == "export":
        export_case(a.case, a.point)
        return 0
    if a.what == "compare-eq":
        return 1 if compare_eq(a.case, a.beats) else 0
    if a.what == "compare-evm":
        return 1 if compare_evm(a.case, a.beats) else 0
    if a.what == "compare-crb":
        return 1 if compare_crb(a.estimates) else 0
    if a.what == "stages":
        return compare_stages(a.case, a.stages)
    os.makedirs(a.out, exist_ok=True)
    lines = []
    start = time.time()
    if a.what == "loss":
        lines, failed = sweep_loss(a.out, a.jobs, a.replay, tuple(a.seeds), tuple(a.full_seeds))
        lines.append("elapsed %.0f s" % (time.time() - start))
        text = "\n".join(lines) + "\n"
        with open(os.path.join(a.out, "summary_loss.txt"), "w") as f:
            f.write(text)
        print(text)
        return 1 if failed else 0
    if a.what in ("all", "evm"):
        lines += sweep_evm(a.out, a.jobs)
    if a.what in ("all", "crb"):
        lines += sweep_crb(a.out, a.jobs)
    if a.what in ("all", "sinr"):
        lines += sweep_sinr(a.out, a.jobs)
    lines.append("elapsed %.0f s" % (time.time() - start))
    text = "\n".join(lines) + "\n"
    with open(os.path.join(a.out, "summary_%s.txt" % a.what), "w") as f:
        f.write(text)
    print(text)
    return 0


if __name__ == "__main__":
    sys.exit(main())
