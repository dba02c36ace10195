"""Bit-true reference of the front-end numerics (fi_ingress derotator, fi_cpml
estimator), written from the front-end numerics document."""

import math

import numpy as np

NANT = 4


def floor_shift(value, shift):
    return value >> shift


def round_shift(value, shift):
    if shift == 0:
        return value
    return (value + (1 << (shift - 1))) >> shift


def wrap(value, bits):
    value &= (1 << bits) - 1
    if value >> (bits - 1):
        value -= 1 << bits
    return value


def clamp(value, low, high):
    return max(low, min(high, value))


def cp_class(scs, sym):
    if scs == 1:
        return 11 if sym == 0 else 9
    return 10 if sym in (0, 7) else 9


def cp_length(scs, log2n, sym):
    return cp_class(scs, sym) << (log2n - 7)


# ingress derotator

SIN_TABLE = [round(32767 * math.sin(2 * math.pi * k / 1024)) for k in range(257)]


def nco_sincos(phase):
    q_phase = (phase + (1 << 21)) & 0xFFFFFFFF
    t = q_phase >> 22
    quadrant = t >> 8
    k = t & 0xFF
    f = (q_phase & ((1 << 22) - 1)) - (1 << 21)
    f16 = f >> 6
    d = (f16 * 51472 + (1 << 16)) >> 17
    s_k = SIN_TABLE[k]
    s_c = SIN_TABLE[256 - k]
    if quadrant == 0:
        sa, ca = s_k, s_c
    elif quadrant == 1:
        sa, ca = s_c, -s_k
    elif quadrant == 2:
        sa, ca = -s_k, -s_c
    else:
        sa, ca = -s_c, s_k
    sn = clamp(sa + ((d * ca + (1 << 21)) >> 22), -32767, 32767)
    cs = clamp(ca - ((d * sa + (1 << 21)) >> 22), -32767, 32767)
    return cs, sn


def derotate(x_re, x_im, phase):
    cs, sn = nco_sincos(phase)
    y_re = (x_re * cs + x_im * sn + (1 << 14)) >> 15
    y_im = (x_im * cs - x_re * sn + (1 << 14)) >> 15
    return clamp(y_re, -32768, 32767), clamp(y_im, -32768, 32767)


# shared cordic, vectoring mode, W = 18, ITER = 16, ANGLE_W = 16

CORDIC_W = 18
CORDIC_ITER = 16
CORDIC_GUARD = 5
CORDIC_XW = CORDIC_W + 2 + CORDIC_GUARD
CORDIC_ZW = 16 + CORDIC_GUARD
CORDIC_GAIN_W = CORDIC_W + 1


def _cordic_tables():
    atan = []
    for i in range(CORDIC_ITER):
        a32 = round(math.atan(2.0**-i) / (2 * math.pi) * 2**32)
        atan.append((a32 + (1 << (31 - CORDIC_ZW))) >> (32 - CORDIC_ZW))
    gain = 1.0
    for i in range(CORDIC_ITER):
        gain *= math.sqrt(1.0 + 2.0 ** (-2 * i))
    inv32 = min(round(2**32 / gain), 2**32 - 1)
    inv = (inv32 + (1 << (31 - CORDIC_GAIN_W))) >> (32 - CORDIC_GAIN_W)
    return atan, inv


CORDIC_ATAN, CORDIC_INV_GAIN = _cordic_tables()


def cordic_vector(x, y):
    x_ext = x << CORDIC_GUARD
    y_ext = y << CORDIC_GUARD
    if x < 0:
        x_ext, y_ext = -x_ext, -y_ext
        z = wrap(1 << (CORDIC_ZW - 1), CORDIC_ZW)
    else:
        z = 0
    for i in range(CORDIC_ITER):
        if y_ext < 0:
            x_ext, y_ext, z = x_ext - (y_ext >> i), y_ext + (x_ext >> i), z - CORDIC_ATAN[i]
        else:
            x_ext, y_ext, z = x_ext + (y_ext >> i), y_ext - (x_ext >> i), z + CORDIC_ATAN[i]
        x_ext = wrap(x_ext, CORDIC_XW)
        y_ext = wrap(y_ext, CORDIC_XW)
        z = wrap(z, CORDIC_ZW)
    drop = CORDIC_GUARD + CORDIC_GAIN_W
    mag = (x_ext * CORDIC_INV_GAIN + (1 << (drop - 1))) >> drop
    mag = min(mag, (1 << CORDIC_W) - 1)
    angle = ((z + (1 << (CORDIC_GUARD - 1))) >> CORDIC_GUARD) & 0xFFFF
    return mag, angle


# cp ml estimator


def msb(value):
    return value.bit_length() - 1


class Cpml:
    """Sequence state of fi_cpml: rho, drift position, sco, acquisition sum."""

    def __init__(self, gate=0xE666, acq_log2n=None):
        """acq_log2n set means one acquisition started before the first
        symbol, over 2^acq_log2n estimates."""
        self.gate = gate
        self.acq_active = acq_log2n is not None
        self.acq_log2n = acq_log2n or 0
        self.rho = 0x8000
        self.pos = 0
        self.sco = 0
        self.acq_re = 0
        self.acq_im = 0
        self.acq_energy = 0
        self.acq_count = 0

    def estimate(self, vectors, start, cp, log2n, win, late=False, slip=0):
        """vectors maps sample index to a list of four (re, im); slip is +1 for
        a slip and -1 for an insert commanded at this symbol; returns the
        estimate fields and the acquisition output, if any."""
        n = 1 << log2n
        self.pos -= slip
        if late:
            time = 0
            cfo = 0
            metric = 0
            gate = 0
            drift = 0
            best_re = 0
            best_im = 0
            best_phi = 0
        else:
            base = start - win
            count = cp + 2 * win
            p_re = []
            p_im = []
            e = []
            for j in range(count):
                m = base + j
                acc_re = 0
                acc_im = 0
                acc_e = 0
                for a in range(NANT):
                    ar, ai = vectors[m][a]
                    br, bi = vectors[m + n][a]
                    acc_re += ar * br + ai * bi
                    acc_im += ai * br - ar * bi
                    acc_e += ar * ar + ai * ai + br * br + bi * bi
                p_re.append((acc_re + (1 << 11)) >> 12)
                p_im.append((acc_im + (1 << 11)) >> 12)
                e.append((acc_e + (1 << 12)) >> 13)
            best = None
            g_re = sum(p_re[0:cp])
            g_im = sum(p_im[0:cp])
            phi = sum(e[0:cp])
            for index in range(2 * win + 1):
                if index > 0:
                    j = index + cp - 1
                    g_re += p_re[j] - p_re[j - cp]
                    g_im += p_im[j] - p_im[j - cp]
                    phi += e[j] - e[j - cp]
                u = (g_re ^ (g_re >> 31)) | (g_im ^ (g_im >> 31))
                u &= (1 << 31) - 1
                shift = max(0, msb(u) - 15) if u else 0
                mag, angle = cordic_vector(g_re >> shift, g_im >> shift)
                big_m = mag << shift
                value = big_m - ((self.rho * phi) >> 16)
                if best is None or value > best[0]:
                    best = (value, index - win, angle, big_m, phi, g_re, g_im)
            _, time, angle, big_m, phi, best_re, best_im = best
            best_phi = phi
            cfo = (-angle) & 0xFFFF
            if phi == 0:
                metric = 0
            elif big_m >= phi:
                metric = 0xFFFF
            else:
                metric = (big_m << 16) // phi
            gate = 1 if metric >= self.gate else 0
            if gate:
                drift = clamp(time - self.pos, -1, 1)
                self.pos += drift
                self.sco = wrap(self.sco + ((drift * (1 << 14) - self.sco) >> 6), 16)
            else:
                drift = 0
            self.rho = metric
        acq = None
        if self.acq_active:
            self.acq_re += best_re
            self.acq_im += best_im
            self.acq_energy += best_phi
            self.acq_count += 1
            if self.acq_count == 1 << self.acq_log2n:
                shift = self.acq_log2n
                acq = (self.acq_re >> shift, self.acq_im >> shift, self.acq_energy >> shift, self.acq_count)
                self.acq_active = False
        return (time, cfo, metric, gate, drift, self.sco), acq


# stimulus


def ofdm_stream_drift(rng, scs, log2n, first_sym, delays, snr_db, cfo, level_dbfs, pre, slips):
    """Like ofdm_stream, but symbol l arrives delays[l] samples late, and the
    slips (+1) and inserts (-1) commanded at each symbol start are applied the
    way fi_ingress applies them. Returns the output vectors (nvec, 4) as complex
    ints and the nominal symbol starts, which the slips do not move."""
    n = 1 << log2n
    starts = []
    position = pre
    sym = first_sym
    pieces = []
    for delay in delays:
        cp = cp_length(scs, log2n, sym % 14)
        starts.append((position, cp, sym % 14))
        body = (rng.standard_normal((n, NANT)) + 1j * rng.standard_normal((n, NANT))) / math.sqrt(2)
        pieces.append((position + delay, np.concatenate([body[n - cp :], body])))
        position += n + cp
        sym += 1
    total = position + max(delays) + 2 * n
    signal = np.zeros((total, NANT), complex)
    for at, samples in pieces:
        signal[at : at + samples.shape[0]] += samples
    t = np.arange(total)[:, None]
    signal = signal * np.exp(2j * math.pi * cfo * t / n)
    noise_var = 10 ** (-snr_db / 10)
    signal = signal + (rng.standard_normal(signal.shape) + 1j * rng.standard_normal(signal.shape)) * math.sqrt(noise_var / 2)
    scale = 32767 * 10 ** (level_dbfs / 20) / math.sqrt(1 + noise_var)
    re = np.clip(np.round(signal.real * scale), -32768, 32767).astype(np.int64)
    im = np.clip(np.round(signal.imag * scale), -32768, 32767).astype(np.int64)

    # slips drop the input sample at the target index, inserts repeat the last output
    commands = {starts[l][0]: slips[l] for l in range(len(starts)) if slips[l]}
    out_re = []
    out_im = []
    target = 0
    for k in range(total):
        command = commands.pop(target, 0)
        if command < 0:
            out_re.append(out_re[-1])
            out_im.append(out_im[-1])
            target += 1
        if command > 0:
            continue
        out_re.append(re[k])
        out_im.append(im[k])
        target += 1
    return np.array(out_re[: total - 2]), np.array(out_im[: total - 2]), starts


def ofdm_stream(rng, scs, log2n, first_sym, nsym, snr_db, cfo, delay, level_dbfs, pre=0):
    """Complex Gaussian OFDM-like symbols with cyclic prefixes on four antennas,
    delayed by delay samples, rotated by cfo subcarriers and with AWGN at
    snr_db, quantized to 16 bits at level_dbfs per antenna. Returns the sample
    array (nsamp, 4) of complex ints and the nominal symbol starts."""
    n = 1 << log2n
    starts = []
    pieces = []
    position = pre
    sym = first_sym
    for _ in range(nsym):
        cp = cp_length(scs, log2n, sym % 14)
        starts.append((position, cp, sym % 14))
        body = (rng.standard_normal((n, NANT)) + 1j * rng.standard_normal((n, NANT))) / math.sqrt(2)
        pieces.append(np.concatenate([body[n - cp :], body]))
        position += n + cp
        sym += 1
    signal = np.concatenate(pieces)
    signal = np.concatenate([np.zeros((pre + max(delay, 0), NANT)), signal, np.zeros((n, NANT))])
    if delay < 0:
        signal = signal[-delay:]
    total = signal.shape[0]
    t = np.arange(total)[:, None]
    signal = signal * np.exp(2j * math.pi * cfo * t / n)
    noise_var = 10 ** (-snr_db / 10)
    noise = (rng.standard_normal(signal.shape) + 1j * rng.standard_normal(signal.shape)) * math.sqrt(noise_var / 2)
    signal = signal + noise
    scale = 32767 * 10 ** (level_dbfs / 20) / math.sqrt(1 + noise_var)
    re = np.clip(np.round(signal.real * scale), -32768, 32767).astype(np.int64)
    im = np.clip(np.round(signal.imag * scale), -32768, 32767).astype(np.int64)
    return re, im, starts


# fi_loops

MASK32 = 0xFFFFFFFF
LAST_SYM = 13
DROP_MAX = 255
METRIC_REAL = 0xF000
EPOCH_MASK = 3
SUM_BITS = 44
RECIP_SHIFT = 23


def span_recip(distance, extra):
    span = 137 * distance + extra
    return (2 * (1 << RECIP_SHIFT) + span) // (2 * span)


def s32(value):
    return wrap(value & MASK32, 32)


def rescale(value, amount):
    return s32(value << amount) if amount >= 0 else value >> -amount


def loop_term(error, shift):
    return 0 if shift == 31 else error >> shift


class LoopsConfig:
    def __init__(self, scs=1, log2n=8, n_prb=20, backoff=4, afc_gain=0x1F1F, tim_gain=0x1F1F, loop_en=0, step=0):
        self.scs = scs
        self.log2n = log2n
        self.n_prb = n_prb
        self.backoff = backoff
        self.afc_gain = afc_gain
        self.tim_gain = tim_gain
        self.loop_en = loop_en
        self.step = step


class Reporter:
    """Holding registers of the fi_loops report port: one output register,
    one waiting loop record and one waiting acquisition record."""

    def __init__(self):
        self.ready = True
        self.out = None
        self.loop_hold = None
        self.acq_hold = None
        self.delivered = []
        self.dropped = 0

    def offer(self, record, loop):
        if self.ready:
            self.delivered.append(record)
        elif self.out is None:
            self.out = record
        elif loop and self.loop_hold is None:
            self.loop_hold = record
        elif not loop and self.acq_hold is None:
            self.acq_hold = record
        else:
            self.dropped += 1

    def set_ready(self, ready):
        self.ready = ready
        if ready:
            for record in (self.out, self.loop_hold, self.acq_hold):
                if record is not None:
                    self.delivered.append(record)
            self.out = self.loop_hold = self.acq_hold = None


class Loops:
    """Sequence state of fi_loops: timeline, frequency and timing loops, the
    symbol table, NCO and slip commands and the report records."""

    def __init__(self, cfg):
        self.cfg = cfg
        self.rep = Reporter()
        self.base = 0
        self.base_new = 0
        self.reset()

    def reset(self, keep_base=False):
        base = self.base if keep_base else 0
        self.running = False
        self.epoch = 0
        self.first = False
        self.freq = 0
        self.freq_int = 0
        self.time = 0
        self.time_int = 0
        self.net_slip = 0
        self.slips = 0
        self.inserts = 0
        self.base = base
        self.base_pend = False
        self.base_fresh = False
        self.conv = False
        self.fn_cur = 0
        self.fn_next = 0
        self.fn_switch = False
        self.acq_done = False
        self.clear_table()
        self.drops = [0, 0, 0]
        self.late = 0
        self.renum_pend = False
        self.renum_slot = 0
        self.place_at = (0, 0, 0)
        self.ann = None
        self.time_ref = 0
        self.phase_res = 0
        self.delta_prev = 0
        self.carrier = 0
        self.carrier_end = 0
        self.nco_word = 0
        if not keep_base:
            self.h = 0
        self.rep.out = self.rep.loop_hold = self.rep.acq_hold = None

    # symbol table: the slot of the latest event and the slot before it
    def clear_table(self):
        self.slots = [None, None]
        self.cur = 0
        self.last_record = None

    def record(self, sym, slot, c, scs):
        current = self.slots[self.cur]
        if current is not None and current["slot"] == slot:
            target = self.cur
            last_sum, last_freq, last_c = current["last"]
            weighted = wrap(last_sum + (128 + last_c) * s32(last_freq - current["fr"]), SUM_BITS)
        else:
            target = self.cur if current is None else 1 - self.cur
            self.slots[target] = {"slot": slot, "syms": {}, "fr": self.freq, "scs": scs}
            weighted = 0
        entry = self.slots[target]
        entry["fn"] = self.fn_cur
        entry["tref"] = self.time_ref
        entry["syms"][sym] = (self.net_slip & 0xFFFF, self.freq, weighted)
        entry["last"] = (weighted, self.freq, c)
        self.cur = target
        self.last_record = (self.net_slip & 0xFFFF, self.fn_cur, self.freq, self.time_ref)

    def lookup(self, kind, sym, slot, epoch, first=None):
        for entry in self.slots:
            if entry is not None and entry["slot"] == slot:
                usable = epoch == self.epoch and sym in entry["syms"]
                if first is not None:
                    usable = usable and first < sym and first in entry["syms"]
                if usable:
                    slip, freq, weighted = entry["syms"][sym]
                    if first is not None:
                        freq = self.span_mean(entry, first, sym)
                    return slip, entry["fn"], freq, entry["tref"]
                break
        self.drops[kind] = min(DROP_MAX, self.drops[kind] + 1)
        return None

    # length-weighted mean of Fp over the symbols first .. sym - 1 of one slot
    @staticmethod
    def span_mean(entry, first, sym):
        if entry["scs"]:
            extra = 2 if first == 0 else 0
        else:
            extra = (1 if first == 0 else 0) + (1 if first <= 7 < sym else 0)
        recip = span_recip(sym - first, extra)
        diff = wrap(entry["syms"][sym][2] - entry["syms"][first][2], SUM_BITS)
        mean = ((diff * recip + (1 << (RECIP_SHIFT - 1))) >> RECIP_SHIFT) & MASK32
        return s32(entry["fr"] + mean)

    # helpers
    def shift_h(self):
        return self.h

    def rounded(self, h):
        half = 0 if h == 0 else 1 << (h - 1)
        return s32(self.freq + half) >> h

    def time_dev(self):
        return s32(self.time - s32((self.net_slip & 0xFFFF) << 16))

    def afc_word(self):
        return (self.base + self.rounded(self.shift_h())) & MASK32

    def tim_err(self):
        dev = self.time_dev()
        if dev < -(1 << 23):
            return 0x8000
        if dev >= (1 << 23):
            return 0x7FFF
        return (dev >> 8) & 0xFFFF

    # commands
    def place(self, index, sym, slot):
        self.running = True
        self.first = True
        self.time = 0
        self.time_int = 0
        self.net_slip = 0
        self.slips = 0
        self.inserts = 0
        self.acq_done = False
        self.clear_table()
        self.epoch = (self.epoch + 1) & EPOCH_MASK
        self.drops = [0, 0, 0]
        self.late = 0
        self.renum_pend = False
        self.base_fresh = False
        self.conv = False
        self.place_at = (index & MASK32, sym, slot)

    def stop(self):
        self.running = False

    def renum(self, slot):
        self.renum_pend = True
        self.renum_slot = slot

    def fw_nco(self, word):
        """Returns the immediate NCO word issued, or None."""
        self.base_new = word
        if self.running:
            self.base_pend = True
            return None
        self.base = word
        self.freq = 0
        self.freq_int = 0
        self.fn_cur = 0
        self.fn_next = 0
        self.fn_switch = False
        self.nco_word = word
        return word

    def flush(self):
        """Returns the base word issued at once when the flush ends."""
        self.reset(keep_base=True)
        self.nco_word = self.base
        return self.base

    # one symbol event; abort drops it after its propagation and slip steps
    def event(self, abort=False):
        cfg = self.cfg
        first = self.first
        afc = cfg.loop_en & 1
        tim = (cfg.loop_en >> 1) & 1
        if first:
            start, sym, slot = self.place_at
            wraps = False
        else:
            ann = self.ann
            wraps = ann["sym"] == LAST_SYM
            sym = 0 if wraps else ann["sym"] + 1
            if wraps:
                slot = self.renum_slot if self.renum_pend else (ann["slot"] + 1) & 0xFFFF
            else:
                slot = ann["slot"]
            start = (ann["start"] + ann["len"]) & MASK32
        scs = cfg.scs
        log2n = cfg.log2n
        h = log2n - 8
        self.h = h
        c = cp_class(scs, sym)
        cp = c << (log2n - 7)
        if not first and wraps:
            self.renum_pend = False
        if not first and afc:
            self.freq = s32(self.freq + self.freq_int)
        if not first and tim:
            self.time = s32(self.time + self.time_int)
        if not first and wraps and self.fn_switch:
            self.fn_cur = self.fn_next
            self.fn_switch = False
        self.first = False

        # numerology change: the loop state moves to the new units
        if not first and (scs != self.ann["scs"] or log2n != self.ann["log2n"]):
            old_scs = self.ann["scs"]
            old_log2 = self.ann["log2n"]
            if not scs and old_scs:
                self.freq = s32(self.freq << 1)
                self.freq_int = s32(self.freq_int << 2)
            elif scs and not old_scs:
                self.freq >>= 1
                self.freq_int >>= 2
            rate = (log2n + scs) - (old_log2 + old_scs)
            self.time = rescale(self.time_dev(), rate)
            self.time_int = rescale(self.time_int, log2n - old_log2)
            self.net_slip = 0
            self.clear_table()
            self.conv = True
            if not self.base_fresh:
                self.base = rescale(s32(self.base), -rate) & MASK32
            rounded = self.rounded(h)
            self.fn_cur = s32(rounded << h)
            self.fn_switch = False
            self.nco_word = (self.base + rounded) & MASK32

        # slip or insert at the cp start
        adjust = 0
        if tim and not first:
            dev = self.time_dev()
            if dev >= 65536:
                self.net_slip += 1
                self.slips = (self.slips + 1) & 0xFFFF
                adjust = 1
            elif dev <= -65536:
                self.net_slip -= 1
                self.inserts = (self.inserts + 1) & 0xFFFF
                adjust = -1
        self.net_slip = wrap(self.net_slip & 0xFFFF, 16)
        delta = s32(self.freq - self.fn_cur)
        if abort:
            return None

        # phases
        if first or sym == 0:
            self.time_ref = self.time
            self.phase_res = 0
        else:
            self.phase_res = (self.phase_res + self.delta_prev * (256 + 2 * self.ann["class"])) & MASK32
        backoff = cfg.backoff
        window = (self.phase_res + ((delta * ((2 * c << h) - backoff)) >> h)) & MASK32
        step = cfg.step
        step_shifted = (step << (h + 1)) & MASK32
        carrier = 0 if first else self.carrier_end
        carrier = (carrier + step_shifted * c + adjust * step) & MASK32
        self.carrier = carrier
        cpe = (((carrier - window + 32768) & MASK32) >> 16) & 0xFFFF
        ramp_sum = ((backoff << 16) + self.time_ref - ((self.net_slip & 0xFFFF) << 16) + (1 << (h + 3))) & MASK32
        ramp = (ramp_sum >> (h + 4)) & 0xFFFFF
        self.carrier_end = (carrier + (step << log2n)) & MASK32

        out = {
            "start": start,
            "cp": cp,
            "log2n": log2n,
            "scs": scs,
            "sym": sym,
            "slot": slot,
            "ramp": ramp,
            "cpe": cpe,
            "backoff": backoff,
            "n_prb": cfg.n_prb,
            "boundary": 0,
            "slip": adjust,
            "nco": None,
            "epoch": self.epoch,
        }
        self.ann = {"start": start, "len": (1 << log2n) + cp, "sym": sym, "slot": slot, "class": c, "scs": scs, "log2n": log2n}
        self.delta_prev = delta
        self.record(sym, slot, c, scs)
        self.base_fresh = False
        if self.conv:
            out["nco"] = (self.nco_word, start)
            self.conv = False
        if sym == LAST_SYM:
            out["boundary"] = 1
            rounded = self.rounded(h)
            word = self.base_new if self.base_pend else (self.base + rounded) & MASK32
            record = [
                0x03 | (8 << 8) | (slot << 16),
                word,
                self.freq & MASK32,
                self.time_dev() & MASK32,
                self.slips | (self.inserts << 16),
                self.freq_int & MASK32,
                self.time_int & MASK32,
                self.drops[0] | (self.drops[1] << 8) | (self.drops[2] << 16) | (self.late << 24),
            ]
            self.fn_switch = True
            if self.base_pend:
                self.base = self.base_new
                self.base_pend = False
                self.base_fresh = True
                self.freq = 0
                self.freq_int = 0
                self.fn_next = 0
            else:
                self.fn_next = s32(rounded << h)
            self.nco_word = word
            out["nco"] = (word, (start + (1 << log2n) + cp) & MASK32)
            self.rep.offer(record, loop=True)
        return out

    # loop inputs, each against the state in force for its symbol; a late estimate (metric and
    # gate 0) is counted at the port and never looked up
    def estimate(self, sym, slot, time, cfo, gate, epoch, metric=METRIC_REAL):
        if metric == 0 and not gate:
            self.late = min(DROP_MAX, self.late + 1)
            return
        afc = self.cfg.loop_en & 1
        tim = (self.cfg.loop_en >> 1) & 1
        found = self.lookup(0, sym, slot, epoch)
        if found is None or not gate:
            return
        slip_then, fn_then, _, _ = found
        cfo = wrap(cfo & 0xFFFF, 16)
        time = wrap(time & 0xFF, 8)
        if afc:
            if not self.acq_done:
                value = s32(fn_then + cfo * 256)
                self.freq = s32(value - s32((s32(value + (1 << 23)) >> 24) << 24))
                self.freq_int = 0
                self.acq_done = True
            else:
                error = s32(cfo * 256 - s32(self.freq - fn_then))
                self.freq = s32(self.freq + loop_term(error, self.cfg.afc_gain & 31))
                self.freq_int = s32(self.freq_int + loop_term(error, (self.cfg.afc_gain >> 8) & 31))
        if tim:
            error = s32((time << 16) - s32(self.time - s32(slip_then << 16)))
            self.time = s32(self.time + loop_term(error, self.cfg.tim_gain & 31))
            self.time_int = s32(self.time_int + loop_term(error, (self.cfg.tim_gain >> 8) & 31))

    # an input that finds two of its kind queued is discarded at the port
    def full_drop(self, kind):
        self.drops[kind] = min(DROP_MAX, self.drops[kind] + 1)

    def pilot_cfo(self, value, sym, slot, first, epoch):
        found = self.lookup(1, sym, slot, epoch, first)
        if found is not None and self.cfg.loop_en & 1:
            freq_then = found[2]
            error = s32(wrap(value & 0xFFFF, 16) * 256 - s32(self.freq - freq_then))
            self.freq = s32(self.freq + loop_term(error, self.cfg.afc_gain & 31))
            self.freq_int = s32(self.freq_int + loop_term(error, (self.cfg.afc_gain >> 8) & 31))

    def first_path(self, value, sym, slot, epoch):
        found = self.lookup(2, sym, slot, epoch)
        if found is not None and (self.cfg.loop_en >> 1) & 1:
            tref_then = found[3]
            error = s32(wrap(value & 0xFFFF, 16) * 256 - s32(self.time - tref_then))
            self.time = s32(self.time + loop_term(error, self.cfg.tim_gain & 31))
            self.time_int = s32(self.time_int + loop_term(error, (self.cfg.tim_gain >> 8) & 31))

    def acquisition(self, re, im, energy, count):
        record = [0x07 | (4 << 8) | (count << 16), re & MASK32, im & MASK32, energy & MASK32, 0, 0, 0, 0]
        self.rep.offer(record, loop=False)
