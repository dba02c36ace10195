"""Figures of merit over equalized outputs, and the reader of m_eq beat dumps."""

import numpy as np

DB_SCALE = 256.0


def db(x):
    return 10 * np.log10(x)


def corrected(ref, got):
    """Signal and error energy after the least-squares gain of every layer;
    ref and got are [element, layer]."""
    sig = 0.0
    err = 0.0
    for lay in range(ref.shape[1]):
        r = ref[:, lay]
        g = got[:, lay]
        alpha = np.vdot(r, g) / np.vdot(r, r)
        sig += abs(alpha) ** 2 * np.sum(np.abs(r) ** 2)
        err += np.sum(np.abs(g - alpha * r) ** 2)
    return sig, err


def measured(outs, sent):
    """Signal and error energy of the equalized symbols against the sent ones."""
    ref = np.concatenate([sent[o.symbol][0][sent[o.symbol][1]] for o in outs])
    got = np.concatenate([o.x for o in outs])
    return corrected(ref, got)


def slot_sinr_db(outs, sent):
    sig, err = measured(outs, sent)
    return db(sig / err)


def evm_db(outs, sent):
    sig, err = measured(outs, sent)
    return db(err / sig)


def reported_sinr_db(outs):
    """Mean of the per-element SINR in dB, over layers that are not ill."""
    vals = []
    for o in outs:
        s = o.sinr[~o.ill]
        vals.append(db(s))
    v = np.concatenate(vals) if vals else np.array([])
    return float(np.mean(v)) if len(v) else float("nan")


class Beat:
    __slots__ = ("i", "q", "sinr", "exp", "sym", "sc", "layer", "tag", "clip", "ill", "failed", "aborted", "last")


def parse_beats(lines):
    """m_eq beats from text lines 'tdata tuser [tlast]' in hex. A line
    'job <index> <tag>' maps the tag of the beats that follow to a job."""
    beats = []
    tag_map = {}
    for line in lines:
        line = line.split("#")[0].strip()
        if not line:
            continue
        parts = line.split()
        if parts[0] == "job":
            tag_map[int(parts[2])] = int(parts[1])
            continue
        data = int(parts[0], 16)
        user = int(parts[1], 16)
        b = Beat()

        def s16(v):
            v &= 0xFFFF
            return v - 0x10000 if v & 0x8000 else v
        b.i = s16(data)
        b.q = s16(data >> 16)
        b.sinr = s16(data >> 32)
        b.exp = s16(data >> 48)
        b.sym = user & 0xF
        b.sc = user >> 4 & 0xFFF
        b.layer = user >> 16 & 3
        b.tag = user >> 18 & 0xF
        b.clip = user >> 22 & 1
        b.ill = user >> 23 & 1
        b.failed = user >> 24 & 1
        b.aborted = user >> 25 & 1
        b.last = int(parts[2]) if len(parts) > 2 else 0
        beats.append(b)
    return beats, tag_map


def beats_by_job(beats, tag_map):
    """Group beats per job: {job: {symbol: {(sc, layer): beat}}}. Tags without a
    'job' line map to jobs in the order in which they first appear."""
    jobs = {}
    order = {}
    for b in beats:
        if b.aborted:
            continue
        if b.tag in tag_map:
            j = tag_map[b.tag]
        else:
            if b.tag not in order:
                order[b.tag] = len(order)
            j = order[b.tag]
        jobs.setdefault(j, {}).setdefault(b.sym, {})[(b.sc, b.layer)] = b
    return jobs


def beats_measured(job_beats, sent, prb_start):
    """Signal and error energy of one job's beats as measured() forms them, and
    the count of missing or failed elements (taken as zero)."""
    refs = []
    gots = []
    missing = 0
    for sym, (x, mask) in sorted(sent.items()):
        got = job_beats.get(sym, {})
        rel = np.nonzero(mask)[0]
        out = np.zeros((len(rel), x.shape[1]), complex)
        for e, r in enumerate(rel):
            for lay in range(x.shape[1]):
                b = got.get((12 * prb_start + r, lay))
                if b is None or b.failed:
                    missing += 1
                    continue
                out[e, lay] = (b.i + 1j * b.q) * 2.0 ** b.exp
        refs.append(x[rel])
        gots.append(out)
    sig, err = corrected(np.concatenate(refs), np.concatenate(gots))
    return sig, err, missing


def beat_lines(outs, tag):
    """m_eq beats of the double model's outputs in the dump format (16-bit
    mantissas with a per-element exponent), for checking the reader."""
    lines = []
    for o in outs:
        for e in range(len(o.sc)):
            for lay in range(o.x.shape[1]):
                v = o.x[e, lay]
                big = max(abs(v.real), abs(v.imag), 1e-30)
                ex = int(np.ceil(np.log2(big / 32767)))
                i = int(np.clip(np.round(v.real / 2.0 ** ex), -32768, 32767))
                q = int(np.clip(np.round(v.imag / 2.0 ** ex), -32768, 32767))
                s = int(np.clip(np.round(db(o.sinr[e, lay]) * DB_SCALE), -32768, 32767))
                data = (i & 0xFFFF) | (q & 0xFFFF) << 16 | (s & 0xFFFF) << 32 | (ex & 0xFFFF) << 48
                user = o.symbol | int(o.sc[e]) << 4 | lay << 16 | tag << 18
                last = int(e == len(o.sc) - 1 and lay == o.x.shape[1] - 1)
                lines.append("%016x %08x %d" % (data, user, last))
    return lines
