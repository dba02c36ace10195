"""Bit-true model of fi_pilot, fi_ls, fi_finterp and fi_tinterp.

Written from doc/numerics_chest.rst. Every function works on whole symbols
with Python integers, so the model follows the arithmetic of the document
and not the cycle timing of the RTL.
"""

import math
from fractions import Fraction

NANT = 4
NLAYER = 4
NSC_MAX = 3276
CORDIC_W = 18
CORDIC_ITER = 16
CORDIC_ANGLE_W = 16


# integer helpers

def rnd(value, shift):
    if shift <= 0:
        return value
    return (value + (1 << (shift - 1))) >> shift


def sat(value, width):
    low = -(1 << (width - 1))
    high = (1 << (width - 1)) - 1
    return low if value < low else high if value > high else value


def sat_u(value, width):
    high = (1 << width) - 1
    return 0 if value < 0 else high if value > high else value


def bitlen(value):
    return value.bit_length() if value > 0 else 0


def to_signed(value, width):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


def field(word, lsb, width):
    return (word >> lsb) & ((1 << width) - 1)


def round_frac(value):
    """round half up of an exact rational"""
    return math.floor(value + Fraction(1, 2))


# constant tables

SINE = None


def phasor(index):
    """cos and sin of 2 pi index / 1024, Q1.14"""
    global SINE
    if SINE is None:
        SINE = quarter_table()
    quadrant = (index >> 8) & 3
    k = index & 255
    if quadrant == 0:
        return SINE[256 - k], SINE[k]
    if quadrant == 1:
        return -SINE[k], SINE[256 - k]
    if quadrant == 2:
        return -SINE[256 - k], -SINE[k]
    return SINE[k], -SINE[256 - k]


def quarter_table():
    table = []
    for k in range(257):
        exact = 16384.0 * math.sin(2.0 * math.pi * k / 1024.0)
        table.append(int(math.floor(exact + 0.5)))
    return table


def k_table(pscale):
    """LS scale for a power scale p (Q2.6): min(65535, round(2^20 / (sqrt(2) p)))"""
    if pscale == 0:
        return 0
    exact = 2.0**20 / (math.sqrt(2.0) * pscale)
    return min(65535, int(math.floor(exact + 0.5)))


def rt_table(index):
    """reciprocal of 1 + index / 256 in Q1.15: round(2^23 / (256 + index))"""
    return (2**24 // (256 + index) + 1) >> 1


def recip_time(distance):
    """round(2^16 / d) for the linear time weights, 0 for d = 0"""
    if distance == 0:
        return 0
    return (2**17 // distance + 1) >> 1


RECIP_D = {1: 65536, 2: 32768, 3: 21845, 4: 16384, 6: 10923, 12: 5461}


# frequency kernels

KERN_LINEAR = 0
KERN_SECOND = 1
KERN_CUBIC = 2
KERN_PARABOLIC = 3
KERN_SET_A = 4
KERN_SET_B = 5

# effective kernels used by the tap selection
EFF_HOLD = 0
EFF_LINEAR = 1
EFF_SECOND = 2
EFF_CUBIC = 3
EFF_PARABOLIC = 4
EFF_SET_A = 5
EFF_SET_B = 6


def kernel_exact(eff, x):
    """exact coefficients of an effective kernel at position x (Fraction)"""
    if eff == EFF_HOLD:
        return [Fraction(1)]
    if eff == EFF_LINEAR:
        return [1 - x, x]
    if eff == EFF_SECOND:
        return [(x - 1) * (x - 2) / 2, -x * (x - 2), x * (x - 1) / 2]
    if eff == EFF_CUBIC:
        return [-x**3 / 6 + x**2 / 2 - x / 3,
                x**3 / 2 - x**2 - x / 2 + 1,
                -x**3 / 2 + x**2 / 2 + x,
                x**3 / 6 - x / 6]
    if eff == EFF_PARABOLIC:
        alpha = Fraction(1, 2)
        return [alpha * x**2 - alpha * x,
                -alpha * x**2 + (alpha - 1) * x + 1,
                -alpha * x**2 + (alpha + 1) * x,
                alpha * x**2 - alpha * x]
    raise ValueError(eff)


def kernel_coefs(eff, x24, loaded=None):
    """Q2.14 coefficients for an effective kernel at x = x24 / 24"""
    if eff in (EFF_SET_A, EFF_SET_B):
        table = loaded[eff - EFF_SET_A]
        return [table[x24 * 4 + tap] for tap in range(4)]
    exact = kernel_exact(eff, Fraction(x24, 24))
    return [sat(round_frac(c * 16384), 16) for c in exact]


# residual bias factors for the smoothed route

DELTA24 = {1: 6, 2: 3, 3: 2}


def own_and_energy(eff4, delta24):
    """average over the two pilots of a unit of (own tap, sum of squares)"""
    result = []
    if eff4 in (EFF_CUBIC, EFF_PARABOLIC):
        right = kernel_coefs(eff4, delta24)
        left = kernel_coefs(eff4, 24 - delta24)
        pairs = [(right[1], right), (left[2], left)]
    elif eff4 == EFF_LINEAR:
        right = kernel_coefs(EFF_LINEAR, delta24)
        left = kernel_coefs(EFF_LINEAR, 24 - delta24)
        pairs = [(right[0], right), (left[1], left)]
    elif eff4 == EFF_SECOND:
        right = kernel_coefs(EFF_SECOND, delta24)
        left = kernel_coefs(EFF_SECOND, 24 - delta24)
        pairs = [(right[0], right), (left[1], left)]
    else:
        raise ValueError(eff4)
    for own, coefs in pairs:
        result.append((Fraction(own, 16384), sum(Fraction(c, 16384)**2 for c in coefs)))
    return result


def bias_scale(kernel, delta_code, ratio_code, loaded=None):
    """Q2.14 residual scale a = 1 / sqrt(f) of a kernel (loaded: its tap table)"""
    ratio = Fraction(ratio_code + 1, 4)
    if delta_code == 0:
        factor = 1 - ratio
    else:
        if loaded is not None:
            delta24 = DELTA24[delta_code]
            right = [loaded[delta24 * 4 + t] for t in range(4)]
            left = [loaded[(24 - delta24) * 4 + t] for t in range(4)]
            terms = [(Fraction(right[1], 16384), sum(Fraction(c, 16384)**2 for c in right)),
                     (Fraction(left[2], 16384), sum(Fraction(c, 16384)**2 for c in left))]
        else:
            eff = {KERN_LINEAR: EFF_LINEAR, KERN_SECOND: EFF_SECOND,
                   KERN_CUBIC: EFF_CUBIC, KERN_PARABOLIC: EFF_PARABOLIC}[kernel]
            terms = own_and_energy(eff, DELTA24[delta_code])
        factor = sum(1 - 2 * ratio * own + ratio * energy for own, energy in terms) / len(terms)
    return min(65535, int(math.floor(16384.0 / math.sqrt(float(factor)) + 0.5)))


LOO_INTERIOR = {1: 13377, 2: 18919, 4: 26755}
LOO_EDGE = {1: 11585, 2: 16384, 4: 23170}


# gold sequence

def gold_bits(cinit, start_pair, count_pairs):
    """bit pairs c(2m), c(2m+1) for m = start_pair .. start_pair + count_pairs - 1"""
    nc = 1600
    total = nc + 2 * (start_pair + count_pairs) + 31
    x1 = [0] * total
    x2 = [0] * total
    x1[0] = 1
    for i in range(31):
        x2[i] = (cinit >> i) & 1
    for n in range(total - 31):
        x1[n + 31] = (x1[n + 3] + x1[n]) & 1
        x2[n + 31] = (x2[n + 3] + x2[n + 2] + x2[n + 1] + x2[n]) & 1
    pairs = []
    for m in range(start_pair, start_pair + count_pairs):
        n0 = 2 * m
        c0 = (x1[n0 + nc] + x2[n0 + nc]) & 1
        c1 = (x1[n0 + 1 + nc] + x2[n0 + 1 + nc]) & 1
        pairs.append((c0, c1))
    return pairs


# work item and pattern decoding

LSWI = dict(tag=(0, 4), entry=(4, 3), page0=(7, 5), page1=(12, 5), sym=(17, 4),
            rsidx=(21, 2), type=(23, 3), pattern=(26, 16), ports=(42, 24),
            prb=(66, 21), scale=(87, 29), kernel=(116, 3))
JOB_TRS = 2


LSWI_CINIT = 119
LSWI_CINIT1 = 212


def decode_lswi(word):
    item = {name: field(word, lsb, width) for name, (lsb, width) in LSWI.items()}
    item["cinit"] = [field(word, LSWI_CINIT + 31 * g, 31) for g in range(3)]
    item["cinit1"] = [field(word, LSWI_CINIT1 + 31 * g, 31) for g in range(3)]
    return item


def encode_lswi(item):
    word = 0
    for name, (lsb, width) in LSWI.items():
        word |= (item[name] & ((1 << width) - 1)) << lsb
    for g in range(3):
        word |= (item["cinit"][g] & 0x7fffffff) << (LSWI_CINIT + 31 * g)
        word |= (item["cinit1"][g] & 0x7fffffff) << (LSWI_CINIT1 + 31 * g)
    return word


class Pattern:
    def __init__(self, pattern, ports):
        self.pair = field(pattern, 0, 1)
        self.spacing = field(pattern, 1, 3)
        self.offset = field(pattern, 4, 3)
        self.gstep = field(pattern, 7, 2)
        self.ngroup = field(pattern, 9, 2)
        self.double = field(pattern, 11, 1)
        self.fcc = field(pattern, 12, 1)
        self.rank = field(ports, 0, 3)
        self.layer_group = [field(ports, 8 + 4 * l, 2) for l in range(NLAYER)]
        self.layer_fcc = [field(ports, 10 + 4 * l, 1) for l in range(NLAYER)]
        self.layer_tcc = [field(ports, 11 + 4 * l, 1) for l in range(NLAYER)]
        self.layer_on = [l < self.rank for l in range(NLAYER)]
        spacing = self.spacing
        self.lf = 2 if (self.pair or self.fcc) else 1
        self.lt = 2 if self.double else 1
        self.length = self.lf * self.lt
        self.unit_span = spacing if self.pair or not self.fcc else 2 * spacing
        self.units_per_prb = 12 // self.unit_span
        self.pilots_per_prb = 24 // spacing if self.pair else 12 // spacing
        self.first = [self.offset + g * self.gstep for g in range(3)]
        if self.pair:
            self.origin = [2 * p + 1 for p in self.first]
            self.delta_code = {2: 1, 4: 2, 6: 3}[spacing]
        elif self.fcc:
            self.origin = [2 * p + spacing for p in self.first]
            self.delta_code = 1
        else:
            self.origin = [2 * p for p in self.first]
            self.delta_code = 0
        self.count = [sum(1 for l in range(NLAYER) if self.layer_on[l] and self.layer_group[l] == g)
                      for g in range(3)]
        self.used = [c > 0 for c in self.count]
        self.loo = [self.count[g] == self.length for g in range(3)]

    def element(self, index):
        """group and position in its unit of relative subcarrier index, or None"""
        phase = index % self.spacing
        for g in range(self.ngroup):
            if self.pair:
                if phase == self.first[g] or phase == self.first[g] + 1:
                    return g
            elif phase == self.first[g]:
                return g
        return None

    def negate(self, layer, kprime, symbol):
        return (self.layer_fcc[layer] & kprime) ^ (self.layer_tcc[layer] & symbol)


def bundles(prb_start, prb_count, code):
    """list of (first relative PRB, PRB count) of the segments"""
    if code == 0:
        return [(0, prb_count)]
    size = 1 << code
    result = []
    prb = prb_start
    end = prb_start + prb_count
    while prb < end:
        stop = min(end, (prb // size + 1) * size)
        result.append((prb - prb_start, stop - prb))
        prb = stop
    return result


def header_exponents(header):
    return [to_signed(field(header, 29 + 6 * a, 6), 6) for a in range(NANT)]


def estimate_gain(fft_log2):
    return max(0, fft_log2 // 2 - 3)


def header_tref(header):
    return to_signed(field(header, 54, 10), 10)


# cordic, as the shared vectoring cordic computes it

def vector(value):
    """angle, magnitude and normalization shift of a 48-bit complex sum"""
    if value[0] == 0 and value[1] == 0:
        return (0, 0, 0)
    big = max(abs(value[0]), abs(value[1]))
    norm = max(0, bitlen(big) - (CORDIC_W - 2))
    angle, mag = cordic_vector(value[0] >> norm, value[1] >> norm)
    return (angle, mag, norm)


def cordic_vector(x, y):
    width = CORDIC_W
    iters = CORDIC_ITER
    angle_w = CORDIC_ANGLE_W
    guard = (iters - 1).bit_length() + 1
    angle_guard = guard
    zw = angle_w + angle_guard
    gain_w = width + 1
    drop = guard + gain_w

    def inv_gain():
        k = 1.0
        for i in range(iters):
            k *= math.sqrt(1.0 + 2.0**(-2 * i))
        exact32 = int(math.floor((1.0 / k) * 2**32 + 0.5))
        return (exact32 + (1 << (31 - gain_w))) >> (32 - gain_w)

    def atan_value(i):
        exact32 = round(math.atan(2.0**-i) / (2 * math.pi) * 2**32)
        return ((exact32 + (1 << (31 - zw))) >> (32 - zw)) & ((1 << zw) - 1)

    negative = x < 0
    xs = (x << guard)
    ys = (y << guard)
    if negative:
        xs, ys = -xs, -ys
    z = ((1 if negative else 0) << (zw - 1))
    for i in range(iters):
        xsh = xs >> i
        ysh = ys >> i
        if ys < 0:
            xs, ys, z = xs - ysh, ys + xsh, z - atan_value(i)
        else:
            xs, ys, z = xs + ysh, ys - xsh, z + atan_value(i)
        z &= (1 << zw) - 1
    angle = ((z + (1 << (angle_guard - 1))) & ((1 << zw) - 1)) >> angle_guard
    magnitude = (xs * inv_gain() + (1 << (drop - 1))) >> drop
    return to_signed(angle, angle_w), magnitude


# fi_ls front end: alignment, LS, scale, derotation, despreading

class LsState:
    def __init__(self):
        self.valid = False
        self.slope = 0
        self.slope_tref = 0


def ls_symbol(item, pages, headers, state):
    """one work item; pages[s][index][antenna] = (I, Q) of the PRB range"""
    pat = Pattern(item["pattern"], item["ports"])
    prb_start = field(item["prb"], 0, 9)
    prb_count = field(item["prb"], 9, 9)
    bundle_code = field(item["prb"], 18, 3)
    pscale = field(item["scale"], 0, 8)
    refoff = to_signed(field(item["scale"], 16, 13), 13)
    nsc = 12 * prb_count
    first_sc = 12 * prb_start
    nsym = pat.lt

    # exponents
    exps = [header_exponents(headers[s]) for s in range(nsym)]
    top = max(max(e) for e in exps)
    shifts = [[min(top - e, 17) for e in exps[s]] for s in range(nsym)]
    gain = estimate_gain(field(headers[0], 21, 4))
    common = sat(top - gain, 6)
    row_exp = sat(common + 2, 6)
    scale = k_table(pscale)

    # slope in use, corrected for the timing reference of this page
    tref = header_tref(headers[0])
    if state.valid:
        slope = to_signed(state.slope - ((tref - state.slope_tref) << 10), 20)
    else:
        slope = 0

    # pilots
    start = ((prb_start - refoff) * pat.pilots_per_prb) & 0xffff
    pil_count = pat.pilots_per_prb * prb_count
    # the second symbol of a pair has its own c_init
    cinits = [item["cinit"], item["cinit1"]]
    gold = [[gold_bits(cinits[s][g], start, pil_count) if g < pat.ngroup else None
             for g in range(3)] for s in range(nsym)]
    taken = [0, 0, 0]

    segs = bundles(prb_start, prb_count, bundle_code)
    seg_of_prb = []
    for number, (first, count) in enumerate(segs):
        seg_of_prb += [number] * count

    acc = [[(0, 0)] * NANT for _ in range(NLAYER)]
    units = [[] for _ in range(3)]     # per group: list of (unit data per layer, seg, first, last)
    seg_units = [[0] * len(segs) for _ in range(3)]
    for g in range(3):
        for number, (first, count) in enumerate(segs):
            seg_units[g][number] = pat.units_per_prb * count
    seen = [[0] * len(segs) for _ in range(3)]
    records = []
    corr = [0, 0]
    corr2 = [0, 0]
    corr1s = [0, 0]
    power = 0
    hist = []
    layer0_group = pat.layer_group[0]
    layer0_units = []
    layer0_seg = []

    for index in range(nsc):
        seg = seg_of_prb[index // 12]
        group = pat.element(index)
        phase = (slope * index) & 0xfffff
        cos_v, sin_v = phasor(phase >> 10)
        if group is not None:
            bits = [gold[s][group][taken[group]] for s in range(nsym)]
            kprime = (start + taken[group]) & 1 if pat.lf == 2 else 0
            taken[group] += 1
        for s in range(nsym):
            if group is None:
                continue
            vals = []
            for a in range(NANT):
                yi, yq = pages[s][index][a]
                ur = rnd(yi, shifts[s][a])
                ui = rnd(yq, shifts[s][a])
                sr = 1 - 2 * bits[s][0]
                si = 1 - 2 * bits[s][1]
                zr = ur * sr + ui * si
                zi = ui * sr - ur * si
                vals.append((sat(rnd(zr * scale, 16 - gain), 16), sat(rnd(zi * scale, 16 - gain), 16)))
            dero = [(sat(rnd(vr * cos_v - vi * sin_v, 14), 16),
                     sat(rnd(vr * sin_v + vi * cos_v, 14), 16)) for vr, vi in vals]
            first_re = (kprime == 0) and s == 0
            last_re = (kprime == pat.lf - 1) and s == nsym - 1
            negs = [pat.negate(l, kprime, s) for l in range(NLAYER)]
            for l in range(NLAYER):
                if not pat.layer_on[l] or pat.layer_group[l] != group:
                    continue
                for a in range(NANT):
                    cr, ci = dero[a]
                    if negs[l]:
                        cr, ci = -cr, -ci
                    if first_re:
                        acc[l][a] = (cr, ci)
                    else:
                        acc[l][a] = (acc[l][a][0] + cr, acc[l][a][1] + ci)
            if pat.used[group] and not pat.loo[group]:
                records.append(dict(kind="RE", index=index, group=group, symbol=s,
                                    last=(s == nsym - 1), neg=negs, v=vals))
            if last_re and pat.used[group]:
                shift = {1: 0, 2: 1, 4: 2}[pat.length]
                data = [[(0, 0)] * NANT for _ in range(NLAYER)]
                for l in range(NLAYER):
                    if pat.layer_on[l] and pat.layer_group[l] == group:
                        data[l] = [(sat(rnd(acc[l][a][0], shift), 16), sat(rnd(acc[l][a][1], shift), 16))
                                   for a in range(NANT)]
                seg_first = seen[group][seg] == 0
                seen[group][seg] += 1
                seg_last = seen[group][seg] == seg_units[group][seg]
                units[group].append(dict(data=data, seg=seg, first=seg_first, last=seg_last))
                if pat.loo[group]:
                    records.append(dict(kind="UNIT", group=group, data=data,
                                        first=seg_first, last=seg_last))
                if group == layer0_group:
                    cur = data[0]
                    number = len(layer0_units)
                    if number < 1024:
                        if not seg_first:
                            for a in range(NANT):
                                corr[0] += cur[a][0] * hist[-1][a][0] + cur[a][1] * hist[-1][a][1]
                                corr[1] += cur[a][1] * hist[-1][a][0] - cur[a][0] * hist[-1][a][1]
                        # the spread's lag-1 sum takes the units of the lag-2 sum
                        if len(hist) >= 2 and layer0_seg[-2] == seg and not seg_first:
                            for a in range(NANT):
                                corr2[0] += cur[a][0] * hist[-2][a][0] + cur[a][1] * hist[-2][a][1]
                                corr2[1] += cur[a][1] * hist[-2][a][0] - cur[a][0] * hist[-2][a][1]
                                corr1s[0] += cur[a][0] * hist[-1][a][0] + cur[a][1] * hist[-1][a][1]
                                corr1s[1] += cur[a][1] * hist[-1][a][0] - cur[a][0] * hist[-1][a][1]
                    power += sum(cur[a][0] ** 2 + cur[a][1] ** 2 for a in range(NANT))
                    hist = (hist + [cur])[-2:]
                    layer0_seg.append(seg)
                    # the original-domain estimate, rotated back at the unit's last pilot
                    orig = [(sat(rnd(hr * cos_v + hi * sin_v, 14), 16), sat(rnd(hi * cos_v - hr * sin_v, 14), 16))
                            for hr, hi in cur]
                    layer0_units.append(dict(orig=orig, seg=seg, first=seg_first))
        # bundle end
        end_of_seg = (index + 1 == nsc) or (seg_of_prb[(index + 1) // 12] != seg)
        if end_of_seg:
            records.append(dict(kind="END", last=(index + 1 == nsc)))

    # mean delay update
    new_slope = slope
    residual = 0
    mag1 = vector(corr)
    mag2 = vector(corr2)
    mag1s = vector(corr1s)
    if corr[0] != 0 or corr[1] != 0:
        angle = mag1[0]
        residual = -rnd(angle * RECIP_D[pat.unit_span], 12)
        new_slope = to_signed(slope + rnd(residual, 1), 20)
    state.valid = True
    state.slope = new_slope
    state.slope_tref = tref
    measured = to_signed(slope + residual, 20)

    return dict(pattern=pat, units=units, records=records, segments=segs, nsc=nsc,
                first_sc=first_sc, row_exp=row_exp, slope=slope, common=common,
                pscale=pscale, corr=corr, power=power, mag1=mag1, mag2=mag2, mag1s=mag1s,
                layer0_units=layer0_units, measured=measured,
                prb_start=prb_start, prb_count=prb_count, kernel=item["kernel"],
                entry=item["entry"], trs=(item["type"] == JOB_TRS), tag=item["tag"],
                symbol=item["sym"], slot=field(headers[0], 0, 16),
                fft_log2=field(headers[0], 21, 4), scs=field(headers[0], 20, 1))


# fi_finterp

def tap_plan(kernel, count, mloc, mu24):
    """effective kernel, first tap (segment relative) and position x24"""
    if count == 1:
        return EFF_HOLD, 0, 0
    if mloc < 0 or mloc >= count - 1:
        first = min(max(mloc, 0), count - 2)
        return EFF_LINEAR, first, (mloc - first) * 24 + mu24
    if kernel == KERN_LINEAR or count == 2:
        return EFF_LINEAR, mloc, mu24
    if kernel == KERN_SECOND:
        first = min(mloc, count - 3)
        return EFF_SECOND, first, (mloc - first) * 24 + mu24
    if count == 3 or mloc == 0 or mloc == count - 2:
        first = min(mloc, count - 3)
        return EFF_SECOND, first, (mloc - first) * 24 + mu24
    eff = {KERN_CUBIC: EFF_CUBIC, KERN_PARABOLIC: EFF_PARABOLIC,
           KERN_SET_A: EFF_SET_A, KERN_SET_B: EFF_SET_B}[kernel]
    return eff, mloc - 1, mu24


def finterp_symbol(front, loaded_sets=None, loaded_scales=None):
    pat = front["pattern"]
    kernel = front["kernel"]
    span = pat.unit_span
    step24 = 12 // span
    segs = front["segments"]
    rows = []
    scales = [0, 0, 0]
    for g in range(3):
        if pat.used[g] and not pat.loo[g]:
            ratio_code = pat.count[g] * 4 // pat.length - 1
            if kernel >= KERN_SET_A:
                if pat.delta_code == 0:
                    scales[g] = bias_scale(KERN_LINEAR, 0, ratio_code)
                else:
                    scales[g] = loaded_scales[kernel - KERN_SET_A][(pat.delta_code - 1) * 3 + ratio_code]
            else:
                scales[g] = bias_scale(kernel, pat.delta_code, ratio_code)
    seg_unit0 = []
    total = 0
    for first, count in segs:
        seg_unit0.append(total)
        total += pat.units_per_prb * count
    for index in range(front["nsc"]):
        seg = next(n for n, (first, count) in enumerate(segs) if first * 12 <= index < (first + count) * 12)
        seg_first_unit = seg_unit0[seg]
        seg_count = pat.units_per_prb * segs[seg][1]
        cos_v, sin_v = phasor(((front["slope"] * index) & 0xfffff) >> 10)
        row = [(0, 0)] * (NLAYER * NANT)
        for l in range(NLAYER):
            if not pat.layer_on[l]:
                continue
            g = pat.layer_group[l]
            pos = 2 * index - pat.origin[g]
            m = pos // (2 * span)
            t = pos - 2 * span * m
            mu24 = t * step24
            eff, first_tap, x24 = tap_plan(kernel, seg_count, m - seg_first_unit, mu24)
            coefs = kernel_coefs(eff, x24, loaded_sets)
            for a in range(NANT):
                acc_r = 0
                acc_i = 0
                for tap, c in enumerate(coefs):
                    unit = front["units"][g][seg_first_unit + first_tap + tap]
                    hr, hi = unit["data"][l][a]
                    acc_r += c * hr
                    acc_i += c * hi
                yr = sat(rnd(acc_r, 14), 16)
                yi = sat(rnd(acc_i, 14), 16)
                row[l * NANT + a] = (sat(rnd(yr * cos_v + yi * sin_v, 14), 16),
                                     sat(rnd(yi * cos_v - yr * sin_v, 14), 16))
        rows.append(row)
    return dict(rows=rows, scales=scales)


# fi_ls residuals and covariance

def outer(acc, x):
    for i in range(NANT):
        acc[i] += x[i][0] ** 2 + x[i][1] ** 2
    pos = NANT
    for i in range(NANT):
        for j in range(i + 1, NANT):
            acc[pos] += x[i][0] * x[j][0] + x[i][1] * x[j][1]
            acc[pos + 1] += x[i][1] * x[j][0] - x[i][0] * x[j][1]
            pos += 2


def scale_sample(vec, scale):
    return [(sat(rnd(r * scale, 14), 16), sat(rnd(i * scale, 14), 16)) for r, i in vec]


def finalize(sums, count, common, pscale):
    if count == 0:
        return 0
    diag = max(sums[0:NANT])
    q1 = max(0, bitlen(diag) - 15)
    small = [sat(rnd(v, q1), 16) for v in sums]
    k = bitlen(count) - 1
    if k >= 8:
        j = (count >> (k - 8)) - 256
    else:
        j = (count << (8 - k)) - 256
    factor = rnd(pscale * pscale * rt_table(j), 15)
    prod = [v * factor for v in small]
    q2 = max(0, bitlen(max(prod[0:NANT])) - 15)
    fields = [sat(rnd(v, q2), 16) for v in prod]
    rexp = sat(2 * common - 8 - k + q1 + q2, 6)
    noise = rnd(sum(fields[0:NANT]), 2)
    rec = 0
    for f, value in enumerate(fields):
        rec |= (value & 0xffff) << (16 * f)
    rec |= (rexp & 0x3f) << 256
    rec |= (noise & 0xffff) << 262
    return rec


def resid_symbol(front, frows):
    pat = front["pattern"]
    rows = frows["rows"] if frows else None
    scales = frows["scales"] if frows else [0, 0, 0]
    length = pat.length
    a_int = LOO_INTERIOR[length]
    a_edge = LOO_EDGE[length]
    hist1 = [None] * NLAYER
    hist2 = [None] * NLAYER
    seen = [0, 0, 0]
    bundle = [0] * 16
    bundle_count = 0
    total = [0] * 16
    total_count = 0
    cov = []

    def take(vec, scale):
        nonlocal bundle_count, total_count
        x = scale_sample(vec, scale)
        outer(bundle, x)
        outer(total, x)
        bundle_count += 1
        total_count += 1

    for rec in front["records"]:
        if rec["kind"] == "RE":
            row = rows[rec["index"]]
            g = rec["group"]
            e = []
            for a in range(NANT):
                pr = 0
                pi = 0
                for l in range(NLAYER):
                    if pat.layer_on[l] and pat.layer_group[l] == g:
                        hr, hi = row[l * NANT + a]
                        if rec["neg"][l]:
                            hr, hi = -hr, -hi
                        pr += hr
                        pi += hi
                vr, vi = rec["v"][a]
                e.append((sat(vr - pr, 16), sat(vi - pi, 16)))
            take(e, scales[g])
        elif rec["kind"] == "UNIT":
            g = rec["group"]
            if rec["first"]:
                seen[g] = 0
            for l in range(NLAYER):
                if not (pat.layer_on[l] and pat.layer_group[l] == g):
                    continue
                new = rec["data"][l]
                if seen[g] >= 2:
                    r = [(sat(hist1[l][a][0] - rnd(hist2[l][a][0] + new[a][0], 1), 16),
                          sat(hist1[l][a][1] - rnd(hist2[l][a][1] + new[a][1], 1), 16)) for a in range(NANT)]
                    take(r, a_int)
                elif seen[g] == 1:
                    r = [(sat(hist1[l][a][0] - new[a][0], 16), sat(hist1[l][a][1] - new[a][1], 16))
                         for a in range(NANT)]
                    take(r, a_edge)
                if rec["last"] and seen[g] >= 1:
                    r = [(sat(new[a][0] - hist1[l][a][0], 16), sat(new[a][1] - hist1[l][a][1], 16))
                         for a in range(NANT)]
                    take(r, a_edge)
                hist2[l] = hist1[l]
                hist1[l] = new
            seen[g] += 1
        if rec["kind"] == "END":
            if bundle_count:
                cov.append(finalize(bundle, bundle_count, front["common"], front["pscale"]))
            else:
                cov.append(finalize(total, total_count, front["common"], front["pscale"]))
            bundle = [0] * 16
            bundle_count = 0
    return dict(cov=cov, total=finalize(total, total_count, front["common"], front["pscale"]))


# fi_tinterp

def time_weights(mode, extrap, nent, syms, symbol, wiener=None, wset=0):
    """Q5.10 weights of the listed entries"""
    weights = [0] * 4
    if mode == 2:
        for pos in range(nent):
            weights[pos] = wiener[wset][symbol][pos]
        return weights
    if mode == 0 or nent == 1:
        weights[0] = 1024
        return weights
    if syms[0] <= syms[1]:
        low, high = 0, 1
    else:
        low, high = 1, 0
    distance = syms[high] - syms[low]
    offset = symbol - syms[low]
    w_high = to_signed(rnd(offset * recip_time(distance), 6), 16)
    weights[high] = w_high
    weights[low] = to_signed(1024 - w_high, 16)
    return weights


def decode_cov(rec):
    fields = [to_signed(field(rec, 16 * f, 16), 16) for f in range(16)]
    return fields, to_signed(field(rec, 256, 6), 6), field(rec, 262, 16)


def cov_mean(records, weights):
    used = [rec for rec, w in zip(records, weights) if w != 0]
    if not used:
        return 0
    decoded = [decode_cov(rec) for rec in used]
    top = max(d[1] for d in decoded)
    recip = {1: 16384, 2: 8192, 3: 5461, 4: 4096}[len(used)]
    fields = []
    for f in range(16):
        total = sum(d[0][f] >> min(top - d[1], 31) for d in decoded)
        fields.append(sat(rnd(total * recip, 14), 16))
    noise_total = sum(d[2] >> min(top - d[1], 31) for d in decoded)
    noise = sat_u(rnd(noise_total * recip, 14), 16)
    rec = 0
    for f, value in enumerate(fields):
        rec |= (value & 0xffff) << (16 * f)
    rec |= (top & 0x3f) << 256
    rec |= noise << 262
    return rec


def tinterp_row(rows, exps, weights):
    """rows[e] = 16 complex links, exps[e] = per-layer exponents"""
    used = [e for e in range(len(rows)) if weights[e] != 0]
    out = [(0, 0)] * (NLAYER * NANT)
    out_exp = [0] * NLAYER
    if not used:
        return out, out_exp
    for l in range(NLAYER):
        top = max(exps[e][l] for e in used)
        out_exp[l] = top
        for a in range(NANT):
            acc_r = 0
            acc_i = 0
            for e in used:
                shift = min(top - exps[e][l], 31)
                hr, hi = rows[e][l * NANT + a]
                acc_r += (hr * weights[e]) >> shift
                acc_i += (hi * weights[e]) >> shift
            out[l * NANT + a] = (sat(rnd(acc_r, 10), 16), sat(rnd(acc_i, 10), 16))
    return out, out_exp


# measurements of fi_ls

MAX_STORED = 1024
KD = {2: 5215, 4: 2608, 6: 1738, 12: 869}


def div_sat(numerator, denominator):
    """the sequential divider: floor(n / d), 32 bits, saturated"""
    if denominator == 0:
        return 0xffffffff
    return min(0xffffffff, numerator // denominator)


def cfo_scale(distance):
    """round(2^16 * 128 / (137 d)): symbol spacing with the normal cyclic prefix"""
    return (2**24 // (137 * distance) + 1) >> 1 if distance else 0


def doppler_scale(distance, scs):
    """Hz per unit of x (Q16) at a spacing of d symbols: round(2^16 f_scs 128 / (2 pi 137 d))"""
    if distance == 0:
        return 0
    freq = 30000 if scs else 15000
    return int(math.floor(2**16 * freq * 128 / (2 * math.pi * 137 * distance) + 0.5))


class MeasState:
    def __init__(self):
        self.valid = False
        self.tag = 0
        self.slot = 0
        self.symbol = 0
        self.exp = 0
        self.units = []


def ratio_shift(top, bottom, exp_top=0, exp_bottom=0):
    """power of two of the ratio of two vectored sums"""
    return top[2] + 16 + exp_top - bottom[2] - exp_bottom


def ratio16(top, bottom, exp_top=0, exp_bottom=0):
    """|top| 2^exp_top / |bottom| 2^exp_bottom of two vectored sums, unsigned Q0.16, saturated"""
    shift = ratio_shift(top, bottom, exp_top, exp_bottom)
    if shift >= 0:
        numerator = top[1] << shift
        denominator = bottom[1]
    else:
        numerator = top[1]
        denominator = bottom[1] << -shift
    return min(65535, div_sat(numerator, denominator))


def delay_spread(front):
    """rms delay spread in samples, Q8.8, from the lag-2 and lag-1 correlations of the same units"""
    if front["mag1s"][1] == 0 or front["mag2"][1] == 0:
        return 0
    r = ratio16(front["mag2"], front["mag1s"])
    square = r * r
    numerator = max(0, (1 << 32) - square)
    denominator = 4 * square - (1 << 32)
    if denominator <= 0:
        ratio = 0xffffffff
    else:
        ratio = div_sat(numerator << 16, denominator)
    root = math.isqrt(ratio << 16)
    return sat(rnd(root * KD[front["pattern"].unit_span], 24 - front["fft_log2"]), 16)


def meas_symbol(front, resid, state):
    """RS record words and the pilot outputs of one work item"""
    count = len(front["layer0_units"])
    # rsrp: mean power of a layer-0 link
    rsrp_word = 0
    if count:
        q = div_sat(front["power"], 4 * count)
        e = max(0, bitlen(q) - 16)
        rsrp_word = (q >> e) | (sat(2 * front["common"] + 4 + e, 6) & 0x3f) << 16
    mean = sat(front["measured"] >> (12 - front["fft_log2"]), 16)
    spread = delay_spread(front)
    first_path = sat(mean - spread, 16)
    # rotation against the previous rs symbol of the same job and slot
    cfo = None
    doppler = 0
    rho = None
    rho_shift = None
    stored = min(count, MAX_STORED)
    distance = front["symbol"] - state.symbol
    if (state.valid and state.tag == front["tag"] and state.slot == front["slot"] and
            len(state.units) == stored and 0 < distance < 14):
        cross0 = [0, 0]
        cross1 = [0, 0]
        for m in range(stored):
            cur = front["layer0_units"][m]
            prev = state.units[m]["orig"]
            for a in range(NANT):
                cr, ci = cur["orig"][a]
                pr, pi = prev[a]
                cross0[0] += cr * pr + ci * pi
                cross0[1] += ci * pr - cr * pi
            if not cur["first"]:
                before = state.units[m - 1]["orig"]
                for a in range(NANT):
                    cr, ci = cur["orig"][a]
                    pr, pi = before[a]
                    cross1[0] += cr * pr + ci * pi
                    cross1[1] += ci * pr - cr * pi
        x0 = vector(cross0)
        x1 = vector(cross1)
        cfo = sat(rnd(x0[0] * cfo_scale(distance), 16), 16)
        if front["mag1"][1] != 0 and x1[1] != 0:
            # X1 pairs units of two estimates, each in the scale of its own estimate
            rho = ratio16(x1, front["mag1"], state.exp, front["common"])
            rho_shift = ratio_shift(x1, front["mag1"], state.exp, front["common"])
            u = 65536 - rho
            v = u + rnd(u * u, 18)
            x = 2 * math.isqrt(v << 16)
            doppler = min(65535, rnd(x * doppler_scale(distance, front["scs"]), 32))
    state.valid = True
    state.tag = front["tag"]
    state.slot = front["slot"]
    state.symbol = front["symbol"]
    state.exp = front["common"]
    state.units = front["layer0_units"][:MAX_STORED]
    fields, rexp, nv = decode_cov(resid["total"])
    words = [
        0x05 | 6 << 8 | (front["tag"] & 0xf) << 12 | (front["symbol"] & 0xf) << 16,
        front["slot"] | (front["entry"] & 7) << 16,
        nv | (rexp & 0x3f) << 16,
        rsrp_word,
        (mean & 0xffff) | (spread & 0xffff) << 16,
        ((cfo or 0) & 0xffff) | doppler << 16,
    ]
    return dict(words=words, cfo=cfo, fpt=first_path if front["trs"] else None,
                rho=rho, rho_shift=rho_shift)
