"""Bit-true model of fi_eq, written from doc/numerics_eq.rst."""

import math

FLOOR_R_SHIFT = 14
FLOOR_A_SHIFT = 12
QFLOOR_EXP = -2
QFLOOR_TOP = 30
QFLOOR_SHIFT_MAX = 16
GAIN_FLOOR_EXP = -10
R_ZERO_EXP = -64
SINR_MIN = -32768
DB_SCALE = 49321
LOG2_SEGMENTS = 32
LOG2_FRAC = 12
EXP_MAX = 32767
EXP_MIN = -32768

S_W = 34
X_W = 32


# integer helpers

def rshr(x, s):
    if s <= 0:
        return x << (-s)
    return (x + (1 << (s - 1))) >> s


def sat(x, w):
    hi = (1 << (w - 1)) - 1
    lo = -(1 << (w - 1))
    return hi if x > hi else lo if x < lo else x


def mag_bits(v):
    return v if v >= 0 else ~v


def lrs(values, w):
    """Leading redundant sign bits common to every value of width w."""
    acc = 0
    for v in values:
        acc |= mag_bits(v)
    return (w - 1) - acc.bit_length()


def norm_round(values, w):
    """Block normalize to 16 bits with rounding, returns (mantissas, exponent delta)."""
    n = lrs(values, w)
    out = [sat(rshr(v << n, w - 16), 16) for v in values]
    return out, (w - 16) - n


def norm_trunc(values, w):
    """Block normalize to 16 bits by truncation, returns (mantissas, exponent delta)."""
    n = lrs(values, w)
    out = [(v << n) >> (w - 16) for v in values]
    return out, (w - 16) - n


def unsigned_norm(v):
    """Top 16 bits of a positive value, returns (mantissa in [2^15, 2^16), bit length)."""
    bl = v.bit_length()
    if bl >= 16:
        return v >> (bl - 16), bl
    return v << (16 - bl), bl


def cmul(a, b):
    return (a[0] * b[0] - a[1] * b[1], a[0] * b[1] + a[1] * b[0])


def cmulc(a, b):
    """a times conj(b)."""
    return (a[0] * b[0] + a[1] * b[1], a[1] * b[0] - a[0] * b[1])


# fi_recip

def _seed(i):
    return ((((1 << 20) // (512 + 2 * i + 1)) + 1) // 2) & 0x3ff


_SEEDS = [_seed(i) for i in range(256)]


def recip(x):
    y0 = _SEEDS[(x >> 7) & 0xff]
    pt = (x * y0) >> 8
    e = ((1 << 18) - pt) & ((1 << 19) - 1)
    y1 = (y0 * e) & ((1 << 29) - 1)
    ys = ((y1 + (1 << 11)) & ((1 << 29) - 1)) >> 12
    return 1 << 15 if ys > (1 << 15) else ys & 0xffff


# log2 of a mantissa

LOG2_TABLE = [int(math.floor(math.log2(1 + i / LOG2_SEGMENTS) * (1 << LOG2_FRAC) + 0.5))
              for i in range(LOG2_SEGMENTS + 1)]


def log2_mant(m):
    """log2(m / 2^15) in Q0.12 for m in [2^15, 2^16)."""
    idx = (m >> 10) & 0x1f
    frac = m & 0x3ff
    lo = LOG2_TABLE[idx]
    hi = LOG2_TABLE[idx + 1]
    return lo + rshr((hi - lo) * frac, 10)


# hermitian 4x4 LDL with pivot floor, the same core for R and A

def ldl_core(diag, off, floor):
    """diag[4] int16, off[(i,j)] i>j complex int16, floor in Q16.16.

    Returns pivot reciprocals (mantissa, exponent), clamp flags and the
    inverse unit lower factor X in Q10.22.
    """
    s = {}
    for i in range(4):
        s[(i, i)] = (diag[i] << 16, 0)
        for j in range(i):
            s[(i, j)] = (off[(i, j)][0] << 16, off[(i, j)][1] << 16)
    x = {}
    for i in range(4):
        for j in range(i):
            x[(i, j)] = (0, 0)
    rmant = [0] * 4
    rexp = [0] * 4
    clamp = [0] * 4
    for k in range(4):
        p = s[(k, k)][0]
        clamp[k] = 1 if p < floor else 0
        pu = floor if p < floor else p
        pn, bl = unsigned_norm(pu)
        rmant[k] = recip(pn)
        rexp[k] = 2 - bl
        if k == 3:
            break
        # operands of column k
        op = {}
        for i in range(k + 1, 4):
            m, d = norm_trunc(list(s[(i, k)]), S_W)
            op[i] = ((m[0], m[1]), d - 16)
        lcol = {}
        for i in range(k + 1, 4):
            (m, e) = op[i]
            lre = sat(rshr(m[0] * rmant[k], 15), 16)
            lim = sat(rshr(m[1] * rmant[k], 15), 16)
            lcol[i] = ((lre, lim), e + rexp[k] + 15)
        # schur update
        for i in range(k + 1, 4):
            for j in range(k + 1, i + 1):
                (lm, le) = lcol[i]
                (om, oe) = op[j]
                pr = cmulc(lm, om)
                sh = le + oe + 16
                pre = sat(rshr(pr[0], -sh), S_W)
                pim = sat(rshr(pr[1], -sh), S_W)
                if i == j:
                    s[(i, i)] = (sat(s[(i, i)][0] - pre, S_W), 0)
                else:
                    s[(i, j)] = (sat(s[(i, j)][0] - pre, S_W), sat(s[(i, j)][1] - pim, S_W))
        # inverse factor update
        xop = {}
        for j in range(k):
            m, d = norm_trunc(list(x[(k, j)]), X_W)
            xop[j] = ((m[0], m[1]), d - 22)
        for i in range(k + 1, 4):
            (lm, le) = lcol[i]
            sh = le + 22
            x[(i, k)] = (sat(-sat(rshr(lm[0], -sh), X_W), X_W), sat(-sat(rshr(lm[1], -sh), X_W), X_W))
            for j in range(k):
                (xm, xe) = xop[j]
                pr = cmul(lm, xm)
                sh2 = le + xe + 22
                pre = sat(rshr(pr[0], -sh2), X_W)
                pim = sat(rshr(pr[1], -sh2), X_W)
                x[(i, j)] = (sat(x[(i, j)][0] - pre, X_W), sat(x[(i, j)][1] - pim, X_W))
    return rmant, rexp, clamp, x


# bundle factors

OFF_ORDER = [(1, 0), (2, 0), (3, 0), (2, 1), (3, 1), (3, 2)]


def unpack_cov(rec):
    f = []
    for i in range(16):
        v = (rec >> (16 * i)) & 0xffff
        f.append(v - 65536 if v >= 32768 else v)
    e = (rec >> 256) & 0x3f
    e = e - 64 if e >= 32 else e
    nv = (rec >> 262) & 0xffff
    diag = f[0:4]
    # record holds R01 R02 R03 R12 R13 R23 as upper terms, the core takes the lower ones
    upper = [(0, 1), (0, 2), (0, 3), (1, 2), (1, 3), (2, 3)]
    off = {}
    for n, (i, j) in enumerate(upper):
        re, im = f[4 + 2 * n], f[5 + 2 * n]
        off[(j, i)] = (re, -im)
    return diag, off, e, nv


def bundle_factors(rec, irc, ey):
    diag, off, e, nv = unpack_cov(rec)
    if irc:
        d = [max(v, 0) for v in diag]
        o = off
    else:
        d = [nv] * 4
        o = {key: (0, 0) for key in off}
    if sum(d) == 0:
        rd = [1 << 14] * 4
        ro = {key: (0, 0) for key in off}
        er = R_ZERO_EXP
    else:
        vals = d + [c for key in OFF_ORDER for c in o[key]]
        m, delta = norm_round(vals, 17)
        rd = m[0:4]
        ro = {}
        for n, key in enumerate(OFF_ORDER):
            ro[key] = (m[4 + 2 * n], m[5 + 2 * n])
        er = e + delta
    # quantization floor 2^(2 ey - 2) in core units, an R under it is shifted to a floor of 2^30
    fe = 2 * ey + QFLOOR_EXP + 16 - er
    if fe > QFLOOR_TOP:
        sh = min(fe - QFLOOR_TOP, QFLOOR_SHIFT_MAX)
        rd = [rshr(v, sh) for v in rd]
        ro = {key: (rshr(v[0], sh), rshr(v[1], sh)) for key, v in ro.items()}
        er = 2 * ey + QFLOOR_EXP + 16 - QFLOOR_TOP
        fe = QFLOOR_TOP
    qfloor = 1 << fe if fe >= 0 else 1
    floor = max(sum(rd) << (16 - FLOOR_R_SHIFT), qfloor)
    rmant, rexp, _, x = ldl_core(rd, ro, floor)
    # scaled inverse factor T = 2^s X and weights m = r 2^c
    srow = [r >> 1 for r in rexp]
    crow = [r & 1 for r in rexp]
    smax = max(srow)
    vals = []
    rows = []
    for k in range(4):
        shift = min(smax - srow[k], 32)
        row = {}
        row[k] = (rshr(1 << 22, shift), 0)
        for j in range(k):
            row[j] = (rshr(x[(k, j)][0], shift), rshr(x[(k, j)][1], shift))
        rows.append(row)
    for k in range(4):
        vals.append(rows[k][k][0])
    for key in OFF_ORDER:
        vals += [rows[key[0]][key[1]][0], rows[key[0]][key[1]][1]]
    m, delta = norm_round(vals, 32)
    t = {}
    for k in range(4):
        t[(k, k)] = (m[k], 0)
    for n, key in enumerate(OFF_ORDER):
        t[key] = (m[4 + 2 * n], m[5 + 2 * n])
    et = -22 + smax + delta
    return {"t": t, "et": et, "r": rmant, "c": crow, "er": er}


# per solve

def solve(h, eh, fac, rank, zf):
    """h[a][l] complex int16 aligned, eh its exponent. Returns the weights and MSE."""
    t = fac["t"]
    et = fac["et"]
    # whitening G = T H
    g = {}
    for k in range(4):
        for l in range(4):
            acc = (0, 0)
            for j in range(k + 1):
                pr = cmul(t[(k, j)], h[j][l])
                acc = (acc[0] + pr[0], acc[1] + pr[1])
            g[(k, l)] = acc
    vals = [c for k in range(4) for l in range(4) for c in g[(k, l)]]
    m, delta = norm_round(vals, 36)
    gm = {}
    n = 0
    for k in range(4):
        for l in range(4):
            gm[(k, l)] = (m[n], m[n + 1])
            n += 2
    eg = et + delta
    # P = M G
    pm = {}
    for k in range(4):
        sh = 16 - fac["c"][k]
        for l in range(4):
            pm[(k, l)] = (sat(rshr(gm[(k, l)][0] * fac["r"][k], sh), 16),
                          sat(rshr(gm[(k, l)][1] * fac["r"][k], sh), 16))
    # gram B = G^H P, lower triangle
    b = {}
    for l in range(4):
        for j in range(l + 1):
            acc = (0, 0)
            for k in range(4):
                pr = cmulc(pm[(k, j)], gm[(k, l)])
                # conj(G_kl) P_kj, entry (l, j)
                acc = (acc[0] + pr[0], acc[1] + pr[1])
            b[(l, j)] = acc
    eb = 2 * eh - fac["er"] + 2 * eg + 16
    # loading and normalization of A
    act = [l < rank for l in range(4)]
    bvals = []
    for l in range(4):
        for j in range(l + 1):
            if act[l] and act[j]:
                bvals.append(b[(l, j)][0])
                if l != j:
                    bvals.append(b[(l, j)][1])
    acc = 0
    for v in bvals:
        acc |= mag_bits(v)
    bb = acc.bit_length()
    if zf:
        top = bb
    else:
        top = max(bb, -eb + 1)
    sh = top + 1 - 15
    lam = 0
    if not zf and -eb - sh >= 0:
        lam = 1 << (-eb - sh)
    ad = []
    ao = {}
    for l in range(4):
        if act[l]:
            ad.append(sat(rshr(b[(l, l)][0], sh) + lam, 16))
        else:
            ad.append(1 << 14)
    for key in OFF_ORDER:
        l, j = key
        if act[l] and act[j]:
            ao[key] = (sat(rshr(b[key][0], sh), 16), sat(rshr(b[key][1], sh), 16))
        else:
            ao[key] = (0, 0)
    ea = eb + sh
    trace = sum(ad[l] for l in range(4) if act[l])
    floor = max(trace << (16 - FLOOR_A_SHIFT), 1)
    amant, aexp, clamp, x = ldl_core(ad, ao, floor)
    # Q = P^H T
    q = {}
    for l in range(4):
        for j in range(4):
            acc = (0, 0)
            for k in range(j, 4):
                pr = cmulc(t[(k, j)], pm[(k, l)])
                acc = (acc[0] + pr[0], acc[1] + pr[1])
            q[(l, j)] = acc
    vals = [c for l in range(4) for j in range(4) for c in q[(l, j)]]
    m, delta = norm_round(vals, 36)
    eq = eh - fac["er"] + eg + 16 + et + delta
    qm = {}
    n = 0
    for l in range(4):
        for j in range(4):
            qm[(l, j)] = (m[n], m[n + 1])
            n += 2
    # N with its unit diagonal in one block
    vals = [1 << 22]
    for key in OFF_ORDER:
        vals += [x[key][0], x[key][1]]
    m, ndelta = norm_round(vals, X_W)
    one_n = m[0]
    nm = {}
    for n2, key in enumerate(OFF_ORDER):
        nm[key] = (m[1 + 2 * n2], m[2 + 2 * n2])
    en = -22 + ndelta
    # T1 = N Q, rows normalized
    t1 = {}
    t1e = [0] * 4
    for l in range(4):
        row = []
        for j in range(4):
            acc = (qm[(l, j)][0] * one_n, qm[(l, j)][1] * one_n)
            for i in range(l):
                pr = cmul(nm[(l, i)], qm[(i, j)])
                acc = (acc[0] + pr[0], acc[1] + pr[1])
            row.append(acc)
        vals = [c for v in row for c in v]
        m, d = norm_round(vals, 36)
        for j in range(4):
            t1[(l, j)] = (m[2 * j], m[2 * j + 1])
        t1e[l] = d
    # U = E^-1 T1
    u = {}
    ue = [0] * 4
    for l in range(4):
        for j in range(4):
            u[(l, j)] = (sat(rshr(t1[(l, j)][0] * amant[l], 15), 16),
                         sat(rshr(t1[(l, j)][1] * amant[l], 15), 16))
        ue[l] = t1e[l] + aexp[l] + 15
    # W = N^H U
    w = {}
    we = [0] * 4
    for i in range(4):
        ks = [k for k in range(i, 4) if act[k]] or [i]
        emax = max(ue[k] for k in ks)
        row = []
        for j in range(4):
            acc = [0, 0]
            for k in ks:
                if k == i:
                    pr = (u[(k, j)][0] * one_n, u[(k, j)][1] * one_n)
                else:
                    pr = cmulc(u[(k, j)], nm[(k, i)])
                shift = min(emax - ue[k], 40)
                acc[0] += rshr(pr[0], shift)
                acc[1] += rshr(pr[1], shift)
            row.append(acc)
        vals = [c for v in row for c in v]
        m, d = norm_round(vals, 36)
        for j in range(4):
            w[(i, j)] = (m[2 * j], m[2 * j + 1])
        we[i] = 2 * en + emax + d + eq
    # MSE diag(A^-1) = sum_k |N_ki|^2 / e_k
    vexp = [0] * 4
    vmant = [0] * 4
    for i in range(4):
        terms = [(amant[i] << 16, aexp[i] - 16)]
        for k in range(i + 1, 4):
            if not act[k]:
                continue
            sq = nm[(k, i)][0] ** 2 + nm[(k, i)][1] ** 2
            if sq == 0:
                continue
            sm, sbl = unsigned_norm(sq)
            # sq = sm * 2^(sbl-16), value of |N|^2 = sq * 2^(2 en)
            terms.append((sm * amant[k], sbl - 16 + 2 * en + aexp[k]))
        emax = max(e for (_, e) in terms)
        total = 0
        for (mv, e) in terms:
            total += rshr(mv, min(emax - e, 40))
        vmant[i] = total
        vexp[i] = emax
    return {"w": w, "we": we, "ea": ea, "v": vmant, "ve": vexp, "clamp": clamp, "rank": rank}


def element_out(sol, y, ey, h, eh, zf):
    """One element: y[a] complex aligned, h[a][l] the element's own aligned H."""
    out = []
    for i in range(sol["rank"]):
        xr = xi = 0
        gs = 0
        for a in range(4):
            wv = sol["w"][(i, a)]
            pr = cmul(wv, y[a])
            xr += pr[0]
            xi += pr[1]
            gs += wv[0] * h[a][i][0] - wv[1] * h[a][i][1]
        eW = sol["we"][i] - sol["ea"]
        # gain and its floor
        under = False
        if gs <= 0:
            under = True
        else:
            ng = lrs([gs], 36)
            gn = (gs << ng) >> 19
            ge = 19 - ng + eW + eh
            if ge <= GAIN_FLOOR_EXP - 16:
                under = True
        if under:
            gn = 1 << 15
            ge = GAIN_FLOOR_EXP - 15
        rg = recip(gn)
        xm, dx = norm_trunc([xr, xi], 36)
        ore = sat(rshr(xm[0] * rg, 15), 16)
        oim = sat(rshr(xm[1] * rg, 15), 16)
        oexp = sat(dx + eW + ey - ge - 15, 16)
        # sinr
        vn, bv = unsigned_norm(sol["v"][i])
        lv = log2_mant(vn)
        mse_int = bv - 1 + sol["ve"][i] - sol["ea"]
        if zf:
            l2 = -((mse_int << LOG2_FRAC) + lv)
            ill = sol["clamp"][i] or under
        else:
            lg = log2_mant(gn)
            l2 = ((ge + 15) << LOG2_FRAC) + lg - ((mse_int << LOG2_FRAC) + lv)
            ill = under
        db = sat(rshr(l2 * DB_SCALE, LOG2_FRAC + 14 - 8), 16)
        if ill:
            db = SINR_MIN
        out.append({"i": ore, "q": oim, "exp": oexp, "sinr": db, "ill": 1 if ill else 0})
    return out


# element inputs

def align_y(yw, ea):
    ey = max(ea)
    out = []
    for a in range(4):
        sh = min(ey - ea[a], 16)
        out.append((rshr(yw[a][0], sh), rshr(yw[a][1], sh)))
    return out, ey


def align_h(hw, eh, rank):
    """hw[a][l] raw row, eh[l] per-layer exponents."""
    e = max(eh[l] for l in range(rank))
    out = [[(0, 0)] * 4 for _ in range(4)]
    for l in range(rank):
        sh = min(e - eh[l], 16)
        for a in range(4):
            out[a][l] = (rshr(hw[a][l][0], sh), rshr(hw[a][l][1], sh))
    return out, e


def pair_mean(h1, e1, h2, e2):
    e = max(e1, e2)
    s1 = min(e - e1, 16)
    s2 = min(e - e2, 16)
    out = [[None] * 4 for _ in range(4)]
    for a in range(4):
        for l in range(4):
            out[a][l] = (rshr(rshr(h1[a][l][0], s1) + rshr(h2[a][l][0], s2), 1),
                         rshr(rshr(h1[a][l][1], s1) + rshr(h2[a][l][1], s2), 1))
    return out, e


# work items

def data_subcarriers(item):
    """Data subcarriers of a work item in ascending order, with bundle-start flags."""
    start, count, bundle = item["prb_start"], item["prb_count"], item["bundle"]
    spacing = item["spacing"]
    out = []
    prev_bundle = None
    for prb in range(start, start + count):
        for k in range(12):
            sc = 12 * prb + k
            if item["isrs"]:
                p = sc % spacing
                hit = False
                for g in range(3):
                    if (item["nodata"] >> g) & 1:
                        pos = item["offset"] + g * item["gstep"]
                        if p == pos or (item["pair"] and p == pos + 1):
                            hit = True
                if hit:
                    continue
            bid = 0 if bundle == 0 else prb >> bundle
            out.append((sc, bid != prev_bundle))
            prev_bundle = bid
    return out


def item_failed(item):
    if not item["pvalid"]:
        return True
    return any((item["entfail"] >> e) & 1 for e in range(item["nent"]))


def run_items(items):
    """items: dicts with wi fields, header exps and clip, y[sc], rows[sc]. Returns beats, done tags, records."""
    beats = []
    dones = []
    records = []
    stats = {}
    for item in items:
        rank = min(max(item["rank"], 1), 4)
        zf = (item["eqmode"] >> 1) & 1
        irc = item["eqmode"] == 0
        pairing = rank >= 3 and not item["perre"]
        failed = item_failed(item)
        clip = 1 if (item["pvalid"] and item["clip"]) else 0
        scs = data_subcarriers(item)
        outs = {}
        if not failed:
            # align
            elems = []
            for (sc, bstart) in scs:
                y, ey = align_y(item["y"][sc], item["ea"])
                row = item["rows"][sc]
                h, eh = align_h(row["h"], row["eh"], rank)
                elems.append({"sc": sc, "bstart": bstart, "y": y, "ey": ey, "h": h, "eh": eh, "cov": row["cov"]})
            fac = None
            n = len(elems)
            i = 0
            while i < n:
                e = elems[i]
                group = [e]
                if pairing and i + 1 < n and not elems[i + 1]["bstart"]:
                    group.append(elems[i + 1])
                if e["bstart"]:
                    fac = bundle_factors(e["cov"], irc, e["ey"])
                if len(group) == 2:
                    hs, ehs = pair_mean(group[0]["h"], group[0]["eh"], group[1]["h"], group[1]["eh"])
                else:
                    hs, ehs = e["h"], e["eh"]
                sol = solve(hs, ehs, fac, rank, zf)
                for g in group:
                    outs[g["sc"]] = element_out(sol, g["y"], g["ey"], g["h"], g["eh"], zf)
                i += len(group)
        for idx, (sc, _) in enumerate(scs):
            sym_last = idx == len(scs) - 1
            for layer in range(rank):
                if failed:
                    o = {"i": 0, "q": 0, "exp": 0, "sinr": SINR_MIN, "ill": 0}
                else:
                    o = outs[sc][layer]
                tdata = ((o["i"] & 0xffff) | ((o["q"] & 0xffff) << 16) | ((o["sinr"] & 0xffff) << 32) |
                         ((o["exp"] & 0xffff) << 48))
                tuser = (item["sym"] | (sc << 4) | (layer << 16) | (item["tag"] << 18) | (clip << 22) |
                         (o["ill"] << 23) | ((1 if failed else 0) << 24))
                last_layer = layer == rank - 1
                tlast = 1 if (last_layer and sym_last) else 0
                job_last = last_layer and sym_last and item["last"]
                beats.append((tdata, tuser, tlast))
                st = stats.setdefault(item["tag"], [0, 0, 0, 0])
                st[0] += 1
                if failed:
                    st[1] += 1
                elif o["ill"]:
                    st[2] += 1
                else:
                    st[3] += o["sinr"]
                if last_layer and sym_last:
                    dones.append(item["tag"])
                if job_last:
                    records.append(eq_record(item["tag"], st))
                    del stats[item["tag"]]
    return beats, dones, records


def eq_record(tag, st):
    beats, fails, ills, total = st
    count = beats - fails - ills
    if count == 0:
        mean = SINR_MIN
    else:
        k = lrs([total], 40)
        sm = (total << k) >> 24
        cm, b = unsigned_norm(count)
        rc = recip(cm)
        mean = sat(rshr(sm * rc, k + b - 10), 16)
    words = [0x06 | (5 << 8) | (tag << 12), beats, fails, ills, mean & 0xffff]
    rec = 0
    for i, w in enumerate(words):
        rec |= (w & 0xffffffff) << (32 * i)
    return rec
