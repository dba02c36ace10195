"""Checks of the committed constant tables against py3gpp sequences."""

import glob
import os
import re

import numpy as np
import py3gpp

import nrseq

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", ".."))
GOLD_TABLE = "rtl/lib/fi_gold_jump_tbl.vh"
SEQ_FOLDERS = ("rtl/search", "rtl/ssb")
CHECKED = {"srch_replica", "srch_eq_ref0", "srch_eq_ref1", "srch_eq_ref2", "ssb_pss_bits", "ssb_x0_start", "ssb_x1_start"}
NOT_SEQUENCES = {"srch_rot", "srch_mix_tbl", "srch_rot_row", "srch_mix_entry"}
# a table is either one wide localparam or a function of a case over its entries
ENTRY_NAMES = {"srch_replica": "srch_replica_row", "ssb_pss_bits": "ssb_pss_bits",
               "ssb_x0_start": "ssb_x0_start", "ssb_x1_start": "ssb_x1_start"}
SSB_LANES = 16
SSB_PASSES = 7
REPLICA_N = 256
REPLICA_BITS = 3


def read_params(path):
    """localparam name -> (width, value), and function name -> {entry: value},
    of a Verilog include file; names in lower case."""
    text = open(os.path.join(ROOT, path)).read()
    out = {}
    pat = r"localparam\s*\[(\d+):0\]\s*(\w+)\s*=\s*(\d+)'([hdb])([0-9a-fA-F_]+)\s*;"
    for hi, name, _, base, digits in re.findall(pat, text):
        out[name.lower()] = (int(hi) + 1, int(digits.replace("_", ""), {"h": 16, "d": 10, "b": 2}[base]))
    for name, body in re.findall(r"function\s*\[\d+:0\]\s*(\w+)\s*;(.*?)endfunction", text, re.S):
        entries = {}
        for index, digits in re.findall(r"\d+'d(\d+)\s*:\s*\w+\s*=\s*\d+'h([0-9a-fA-F_]+)\s*;", body):
            entries[int(index)] = int(digits.replace("_", ""), 16)
        out[name.lower()] = entries
    return out


def entries(tables, name, count, width):
    """Entries 0 .. count - 1 of a table in either form."""
    value = tables[name] if name in tables else tables[ENTRY_NAMES[name]]
    if isinstance(value, dict):
        return [value.get(i, 0) for i in range(count)]
    return [field(value[1], i, width) for i in range(count)]


def field(value, index, width):
    return (value >> (index * width)) & ((1 << width) - 1)


def signed(v, width):
    return v - (1 << width) if v >> (width - 1) else v


# Gold jump matrices

def jump_matrix(taps, advance):
    """GF(2) matrix that advances a 31-bit window s[j] = x(n + j) by `advance`,
    built by squaring the one-step matrix of the recurrence."""
    step = np.zeros((31, 31), dtype=np.int64)
    for i in range(30):
        step[i, i + 1] = 1
    for t in taps:
        step[30, t] = 1
    result = np.eye(31, dtype=np.int64)
    power = step
    while advance:
        if advance & 1:
            result = power @ result % 2
        power = power @ power % 2
        advance >>= 1
    return result.astype(np.uint8)


def table_matrix(value):
    m = np.zeros((31, 31), dtype=np.uint8)
    for i in range(31):
        row = field(value, i, 31)
        for j in range(31):
            m[i, j] = row >> j & 1
    return m


def gold_from_table(params, c_init, m0, pairs):
    """Pilot bit pairs from the table's matrices, as the generator steps."""
    s1 = np.zeros(31, dtype=np.uint8)
    s1[0] = 1
    s2 = np.array([(c_init >> i) & 1 for i in range(31)], dtype=np.uint8)
    mats = [(table_matrix(params["GOLD_X1_JUMP_%d" % k][1]), table_matrix(params["GOLD_X2_JUMP_%d" % k][1]))
            for k in range(17)]
    s1 = mats[0][0] @ s1 % 2
    s2 = mats[0][1] @ s2 % 2
    for k in range(1, 17):
        if m0 >> (k - 1) & 1:
            s1 = mats[k][0] @ s1 % 2
            s2 = mats[k][1] @ s2 % 2
    out = []
    x1 = list(s1)
    x2 = list(s2)
    for _ in range(pairs):
        out += [x1[0] ^ x2[0], x1[1] ^ x2[1]]
        for _ in range(2):
            x1 = x1[1:] + [x1[3] ^ x1[0]]
            x2 = x2[1:] + [x2[3] ^ x2[2] ^ x2[1] ^ x2[0]]
    return np.array(out, dtype=int)


def check_gold(report, thorough=False):
    params = {k.upper(): v for k, v in read_params(GOLD_TABLE).items()}
    for k in range(17):
        advance = 1600 if k == 0 else 1 << k
        for name, taps in (("X1", (0, 3)), ("X2", (0, 1, 2, 3))):
            key = "GOLD_%s_JUMP_%d" % (name, k)
            ok = key in params and np.array_equal(table_matrix(params[key][1]), jump_matrix(taps, advance))
            report("gold table %s advances by %d" % (key, advance), ok)
    rng = np.random.default_rng(11)
    # long offsets are slow in nrPRBS, so the quick run keeps one of them
    cases = [(0, 0), (1, 1), (0x7FFFFFFF, 65535), (0x55AA55, 1000)]
    span = 1 << 16 if thorough else 1 << 11
    cases += [(int(rng.integers(0, 1 << 31)), int(rng.integers(0, span))) for _ in range(8)]
    for c_init, m0 in cases:
        ours = gold_from_table(params, c_init, m0, 8)
        ref = py3gpp.nrPRBS(c_init, 2 * m0 + 16).astype(int)[2 * m0:]
        report("gold table pilots c_init %#x m0 %d against nrPRBS" % (c_init, m0), np.array_equal(ours, ref))


# SSB and search tables

def pss_waveform(n_id2):
    d = py3gpp.nrPSS(n_id2).astype(float)
    k = np.arange(nrseq.SEQ_LEN) - 64
    spec = np.zeros(REPLICA_N, complex)
    spec[k % REPLICA_N] = d
    return np.fft.ifft(spec) * REPLICA_N


def check_ssb_search(report):
    seen = {}
    for folder in SEQ_FOLDERS:
        for path in sorted(glob.glob(os.path.join(ROOT, folder, "*.vh"))):
            rel = os.path.relpath(path, ROOT)
            for name, value in read_params(rel).items():
                seen[name] = value
                known = name in CHECKED or name in NOT_SEQUENCES or name in ENTRY_NAMES.values()
                if not known and any(k in name for k in ("pss", "sss", "replica", "x0", "x1")):
                    report("sequence table %s in %s has a check" % (name, rel), False)
    present = {n for n in CHECKED if n in seen or ENTRY_NAMES.get(n) in seen}
    for name in sorted(CHECKED):
        report("table %s present" % name, name in present)
    if present != CHECKED:
        return

    pss_words = entries(seen, "ssb_pss_bits", 3, nrseq.SEQ_LEN)
    ok = True
    for u in range(3):
        ref = (py3gpp.nrPSS(u) < 0).astype(int)
        got = np.array([pss_words[u] >> n & 1 for n in range(nrseq.SEQ_LEN)])
        ok &= np.array_equal(got, ref)
    report("PSS sign bits against nrPSS", ok)

    x0 = entries(seen, "ssb_x0_start", 9, nrseq.SEQ_LEN)
    x1 = entries(seen, "ssb_x1_start", SSB_PASSES, nrseq.SEQ_LEN)
    bad = 0
    for nid1 in range(336):
        q, rest = divmod(nid1, 112)
        r, lane = divmod(rest, SSB_LANES)
        for u in range(3):
            a = np.array([x0[3 * q + u] >> i & 1 for i in range(nrseq.SEQ_LEN)])
            b = np.array([x1[r] >> ((i + lane) % nrseq.SEQ_LEN) & 1 for i in range(nrseq.SEQ_LEN)])
            if not np.array_equal((1 - 2 * a) * (1 - 2 * b), py3gpp.nrSSS(3 * nid1 + u)):
                bad += 1
    report("SSS start words give nrSSS for all 1008 cells (%d wrong)" % bad, bad == 0)

    if "srch_replica" in seen:
        rows = [field(seen["srch_replica"][1], i, 6 * 8) for i in range(3 * REPLICA_N // 8)]
    else:
        rows = entries(seen, "srch_replica", 3 * REPLICA_N // 8, 6 * 8)
    q = np.zeros((3, REPLICA_N), complex)
    for u in range(3):
        for i in range(REPLICA_N):
            row = rows[(u * REPLICA_N + i) // 8]
            j = i % 8
            re = signed(field(row, 2 * j, REPLICA_BITS), REPLICA_BITS)
            im = signed(field(row, 2 * j + 1, REPLICA_BITS), REPLICA_BITS)
            q[u, i] = re + 1j * im
    for u in range(3):
        corr = []
        for v in range(3):
            p = pss_waveform(v)
            corr.append(abs(np.vdot(p, q[u])) / np.linalg.norm(p) / np.linalg.norm(q[u]))
        mirror = pss_waveform(u).conj()
        mcorr = abs(np.vdot(mirror, q[u])) / np.linalg.norm(mirror) / np.linalg.norm(q[u])
        own = corr[u]
        cross = max(c for v, c in enumerate(corr) if v != u)
        report("search replica N_ID2 %d matches nrPSS (corr %.3f, cross %.3f, mirrored %.3f)" % (u, own, cross, mcorr),
               own >= 0.95 and cross <= 0.3 and mcorr <= 0.3)
    for u in range(3):
        norm = seen["srch_eq_ref%d" % u][1]
        best = max(np.sum(np.abs(q[u, s * 64:(s + 1) * 64]) ** 2) for s in range(4))
        report("search energy reference of N_ID2 %d equals the largest segment energy of its replica (%d)" % (u, norm),
               int(round(best)) == norm)


def check_model_sequences(report):
    """The model's own sequences against py3gpp."""
    rng = np.random.default_rng(3)
    for c_init in [0, 1, 0x1234567, 0x7FFFFFFF] + [int(v) for v in rng.integers(0, 1 << 31, 4)]:
        report("model gold %#x" % c_init, np.array_equal(nrseq.gold(c_init, 600), py3gpp.nrPRBS(c_init, 600).astype(int)))
    report("model gold offset 2 x 65535",
           np.array_equal(nrseq.gold(0x2F00F1, 64, 131070), py3gpp.nrPRBS(0x2F00F1, 131134).astype(int)[131070:]))
    report("model PSS", all(np.array_equal(nrseq.pss(u), py3gpp.nrPSS(u)) for u in range(3)))
    report("model SSS all cells", all(np.array_equal(nrseq.sss(c // 3, c % 3), py3gpp.nrSSS(c)) for c in range(1008)))
    ok = True
    for cell in (0, 3, 1007):
        for ibar in range(8):
            ok &= np.allclose(nrseq.pbch_dmrs(cell, ibar), py3gpp.nrPBCHDMRS(cell, ibar))
    report("model PBCH DMRS", ok)
    ok = True
    for cell in (0, 1, 2, 3, 417):
        idx, sym = py3gpp.nrPBCHDMRSIndices(cell, style="python")
        ours = nrseq.pbch_dmrs_positions(cell)
        ok &= [(int(s), int(k)) for k, s in zip(idx, sym)] == [(s, int(k)) for s, k in ours]
    report("model PBCH DMRS positions", ok)
    ok = True
    for cell in (0, 5, 417):
        ref = np.array(py3gpp.nrPBCHIndices(cell)) if hasattr(py3gpp, "nrPBCHIndices") else None
        ours = np.array([240 * s + k for s, k in nrseq.pbch_data_positions(cell)])
        ok &= ref is not None and np.array_equal(np.sort(ref.reshape(-1)), np.sort(ours))
    report("model PBCH positions", ok)
