#include <algorithm>

#include "fi_model.h"
#include "fi_wave.h"

namespace fim {

namespace {

int64_t mag_bits(int64_t v) { return v >= 0 ? v : ~v; }

int msb(uint64_t v) {
  int n = -1;
  while (v) {
    n++;
    v >>= 1;
  }
  return n;
}

}  // namespace

// cp ml estimate of one announced symbol from the output vectors, drift left to the caller
Estimate cpml_estimate(const std::vector<Vector>& out, const TlEvent& e, int w, uint32_t rho,
                       uint32_t gate) {
  Estimate est;
  est.sym = e.sym;
  est.slot = e.slot;
  int n = 1 << e.log2;
  int l = e.cp;
  std::vector<int64_t> pr(l + 2 * w), pi(l + 2 * w), en(l + 2 * w);
  for (int k = 0; k < l + 2 * w; k++) {
    uint32_t m = e.start - (uint32_t)w + (uint32_t)k;
    int64_t sr = 0, si = 0, ee = 0;
    for (int a = 0; a < 4; a++) {
      const Cplx16& x = out[m].s[a];
      const Cplx16& y = out[m + n].s[a];
      sr += (int64_t)x.re * y.re + (int64_t)x.im * y.im;
      si += (int64_t)x.im * y.re - (int64_t)x.re * y.im;
      ee += (int64_t)x.re * x.re + (int64_t)x.im * x.im + (int64_t)y.re * y.re +
            (int64_t)y.im * y.im;
    }
    pr[k] = (sr + (1 << 11)) >> 12;
    pi[k] = (si + (1 << 11)) >> 12;
    en[k] = (ee + (1 << 12)) >> 13;
  }
  int64_t best = 0;
  int best_d = 0;
  uint32_t best_mag = 0, best_ang = 0;
  int best_sh = 0;
  int64_t best_phi = 0, best_gr = 0, best_gi = 0;
  for (int d = -w; d <= w; d++) {
    int64_t gr = 0, gi = 0, phi = 0;
    for (int k = 0; k < l; k++) {
      gr += pr[d + w + k];
      gi += pi[d + w + k];
      phi += en[d + w + k];
    }
    uint64_t u = (uint64_t)(mag_bits(gr) | mag_bits(gi));
    int sh = u ? std::max(0, msb(u) - 15) : 0;
    uint32_t mg, ang;
    cordic_vector(gr >> sh, gi >> sh, 18, 16, 16, mg, ang);
    int64_t j = ((int64_t)mg << sh) - (int64_t)(((uint64_t)rho * (uint64_t)phi) >> 16);
    if (d == -w || j > best) {
      best = j;
      best_d = d;
      best_mag = mg;
      best_ang = ang;
      best_sh = sh;
      best_phi = phi;
      best_gr = gr;
      best_gi = gi;
    }
  }
  est.time = best_d;
  est.cfo = (uint32_t)(-(int64_t)best_ang) & 0xffff;
  int64_t mm = (int64_t)best_mag << best_sh;
  if (best_phi == 0) est.metric = 0;
  else if (mm >= best_phi) est.metric = 0xffff;
  else est.metric = (uint32_t)((mm << 16) / best_phi);
  est.gate = est.metric >= gate;
  est.gamma_re = best_gr;
  est.gamma_im = best_gi;
  return est;
}

void Front::reset(const TopConfig& c) {
  TopConfig keep = c;
  *this = Front();
  cfg = keep;
}

// flush: the loop state goes, the base word and the record history stay
void Front::flush() {
  Front keep = *this;
  *this = Front();
  cfg = keep.cfg;
  base = keep.base;
  loops_records = keep.loops_records;
}

// a new placement keeps the frequency state, clears the timing state and advances the epoch
void Front::place() {
  epoch = (epoch + 1) & 3;
  t = 0;
  r_acc = 0;
  s = 0;
  slips_total = 0;
  inserts_total = 0;
  table.clear();
  slots.clear();
  for (int& d : drops) d = 0;
  late = 0;
  acquired = false;
}

TlEvent Front::next_event(bool first_event, uint32_t start, int sym, int slot) {
  TlEvent e;
  int h = cfg.log2 - 8;
  int c = cp_of(cfg.scs, sym);
  e.start = start;
  e.cp = c << (h + 1);
  e.log2 = cfg.log2;
  e.scs = cfg.scs;
  e.sym = sym;
  e.slot = slot;
  e.backoff = cfg.backoff;
  e.n_prb = cfg.n_prb;
  e.epoch = epoch;
  bool afc = cfg.loop_en & 1;
  bool tim = (cfg.loop_en >> 1) & 1;
  if (sym == 0 && fn_next_valid) {
    fn = fn_next;
    fn_next_valid = false;
  }

  // propagation
  int slip = 0;
  if (!first_event) {
    if (afc) f += i_acc;
    if (tim) t += r_acc;
  }

  // numerology change: the loop state moves to the units of the new spacing and sample rate
  if (!first_event && prev_log2 >= 0 && (cfg.log2 != prev_log2 || cfg.scs != prev_scs)) {
    int du = (cfg.log2 + cfg.scs) - (prev_log2 + prev_scs);
    int dl = cfg.log2 - prev_log2;
    if (!cfg.scs && prev_scs) {
      f <<= 1;
      i_acc <<= 2;
    } else if (cfg.scs && !prev_scs) {
      f = (uint32_t)((int32_t)f >> 1);
      i_acc = (uint32_t)((int32_t)i_acc >> 2);
    }
    t = rescale((int32_t)(t - (uint32_t)s * 65536u), du);
    r_acc = rescale((int32_t)r_acc, dl);
    s = 0;
    table.clear();
    slots.clear();
    base = rescale((int32_t)base, -du);
    int32_t rf = rounded_f();
    fn = (uint32_t)rf << h;
    fn_next_valid = false;
    conv_word = base + (uint32_t)rf;
    conv_pending = true;
  }

  // slips
  if (!first_event) {
    if (tim) {
      int32_t dt = (int32_t)(t - (uint32_t)s * 65536u);
      if (dt >= 65536) {
        s++;
        slip = 1;
        slips_total++;
      } else if (dt <= -65536) {
        s--;
        slip = -1;
        inserts_total++;
      }
    }
  }
  e.slip = slip;
  uint32_t fp = f;

  // slot reference and residual phase
  int32_t d = (int32_t)(f - fn);
  if (sym == 0 || first_event) {
    tref = t;
    a_acc = 0;
  } else {
    a_acc += (uint32_t)(dp * (256 + 2 * c_prev));
  }
  int64_t aw_term = ((int64_t)d * ((int64_t)2 * c * (1 << h) - cfg.backoff)) >> h;
  uint32_t aw = a_acc + (uint32_t)aw_term;
  uint32_t stp = cfg.carrier_step;
  if (first_event) c_end = 0;
  c_acc = c_end + stp * ((uint32_t)c << (h + 1)) + stp * (uint32_t)slip;
  c_end = c_acc + stp * (1u << cfg.log2);
  e.cpe = ((c_acc - aw + (1u << 15)) >> 16) & 0xffff;
  int64_t num = (int64_t)cfg.backoff * 65536 + (int64_t)(int32_t)tref - (int64_t)s * 65536 +
                (int64_t(1) << (h + 3));
  e.ramp = (uint32_t)(num >> (h + 4)) & 0xfffff;
  dp = d;
  c_prev = c;
  prev_log2 = cfg.log2;
  prev_scs = cfg.scs;

  // symbol table of the latest slot and the one before
  if (!slots.empty() && slots.back().slot != slot) {
    int latest = slots.back().slot;
    table.erase(std::remove_if(table.begin(), table.end(),
                               [&](const EventRec& r) { return r.slot != latest; }),
                table.end());
    slots.erase(slots.begin(), slots.end() - 1);
  }
  int64_t weighted = 0;
  if (slots.empty() || slots.back().slot != slot) {
    slots.push_back({slot, fn, tref, fp, cfg.scs});
  } else {
    const EventRec& prev = table.back();
    weighted = prev.h + (int64_t)(128 + prev.c) * (int32_t)(prev.fp - slots.back().fr);
  }
  table.push_back({sym, slot, s, fp, weighted, c});

  // nco word at the end of the slot
  if (sym == 13) {
    int32_t rf = rounded_f();
    issued = base + (uint32_t)rf;
    fn_next = (uint32_t)rf << h;
    fn_next_valid = true;
    nco_pending = true;
    uint32_t counts = (uint32_t)drops[0] | ((uint32_t)drops[1] << 8) | ((uint32_t)drops[2] << 16) |
                      ((uint32_t)late << 24);
    loops_records.push_back({issued, f, t - (uint32_t)s * 65536u, (uint32_t)(uint16_t)slips_total |
                             ((uint32_t)(uint16_t)inserts_total << 16), i_acc, r_acc, counts,
                             (uint32_t)slot});
  }
  return e;
}

const Front::EventRec* Front::find(int sym, int slot) const {
  for (const EventRec& r : table)
    if (r.sym == sym && r.slot == slot) return &r;
  return nullptr;
}

const Front::SlotRec* Front::find_slot(int slot) const {
  for (const SlotRec& r : slots)
    if (r.slot == slot) return &r;
  return nullptr;
}

void Front::dropped(int kind) { drops[kind] = std::min(255, drops[kind] + 1); }

void Front::apply(const Estimate& est) {
  bool afc = cfg.loop_en & 1;
  bool tim = (cfg.loop_en >> 1) & 1;

  // metric and gate 0 is a late estimate, or one that looks the same: never looked up
  if (est.metric == 0 && !est.gate) {
    late = std::min(255, late + 1);
    return;
  }
  const EventRec* rec = find(est.sym, est.slot);
  if (rec && est.epoch != epoch) {
    stale++;
    stale_gated += est.gate;
  }
  if (!rec || est.epoch != epoch) {
    dropped(0);
    return;
  }
  if (!est.gate || (!afc && !tim)) return;
  uint32_t fs = find_slot(est.slot)->fs;
  int32_t cfo = sext(est.cfo, 16);
  if (afc) {
    if (!acquired) {
      int64_t v = (int64_t)(int32_t)fs + (int64_t)cfo * 256;
      int64_t k = -((v + (1 << 23)) >> 24);
      f = (uint32_t)(v + k * (int64_t(1) << 24));
      i_acc = 0;
      acquired = true;
    } else {
      int64_t e = (int64_t)cfo * 256 - (int64_t)(int32_t)(f - fs);
      f += (uint32_t)shift_term(e, cfg.afc_gain & 31);
      i_acc += (uint32_t)shift_term(e, (cfg.afc_gain >> 8) & 31);
    }
  }
  if (tim) {
    int64_t e = (int64_t)est.time * 65536 - (int64_t)(int32_t)(t - (uint32_t)rec->s * 65536u);
    t += (uint32_t)shift_term(e, cfg.tim_gain & 31);
    r_acc += (uint32_t)shift_term(e, (cfg.tim_gain >> 8) & 31);
  }
}

// length-weighted mean of Fp over the symbols from r1 up to r2, both records of one slot
uint32_t Front::span_mean(const EventRec& r1, const EventRec& r2) const {
  const SlotRec* sr = find_slot(r2.slot);
  int d = r2.sym - r1.sym;
  int x = 0;
  if (sr->scs) {
    x = r1.sym == 0 ? 2 : 0;
  } else {
    for (int l = r1.sym; l < r2.sym; l++) x += (l == 0 || l == 7);
  }
  int64_t wd = 137 * d + x;
  int64_t rw = ((int64_t(1) << 24) + wd) / (2 * wd);
  int64_t v = r2.h - r1.h;
  uint32_t m = (uint32_t)((v * rw + (int64_t(1) << 22)) >> 23);
  return sr->fr + m;
}

// pilot cfo of fi_ls, a residual against the mean frequency in force between its two symbols
void Front::apply_pilot(int32_t cfo, int first, int sym, int slot, int in_epoch) {
  const EventRec* rec = find(sym, slot);
  const EventRec* rec1 = find(first, slot);
  if (!rec || !rec1 || in_epoch != epoch || first >= sym) {
    dropped(1);
    return;
  }
  if (!(cfg.loop_en & 1)) return;
  int64_t e = (int64_t)cfo * 256 - (int64_t)(int32_t)(f - span_mean(*rec1, *rec));
  pilot_errors.push_back({slot, first, sym, e, (int64_t)cfo * 256 - (int64_t)(int32_t)(f - rec->fp)});
  f += (uint32_t)shift_term(e, cfg.afc_gain & 31);
  i_acc += (uint32_t)shift_term(e, (cfg.afc_gain >> 8) & 31);
}

// first-path timing of a trs symbol, a residual against the slot reference
void Front::apply_fpt(int32_t timing, int sym, int slot, int in_epoch) {
  if (!find(sym, slot) || in_epoch != epoch) {
    dropped(2);
    return;
  }
  if (!((cfg.loop_en >> 1) & 1)) return;
  int64_t e = (int64_t)timing * 256 - (int64_t)(int32_t)(t - find_slot(slot)->ts);
  t += (uint32_t)shift_term(e, cfg.tim_gain & 31);
  r_acc += (uint32_t)shift_term(e, (cfg.tim_gain >> 8) & 31);
}

int64_t Front::shift_term(int64_t e, int sh) { return sh >= 31 ? 0 : e >> sh; }

uint32_t Front::rescale(int32_t v, int k) {
  return k >= 0 ? (uint32_t)v << k : (uint32_t)(v >> -k);
}

int32_t Front::rounded_f() const {
  int h = cfg.log2 - 8;
  int64_t v = (int32_t)f;
  return (int32_t)(h ? (v + (int64_t(1) << (h - 1))) >> h : v);
}

int Front::drift(const Estimate& est, int command) {
  // a slip moves the content one sample earlier, an insert one later
  pos = sext((uint32_t)(pos - command), 8);
  if (!est.gate) return 0;
  int d = (int)clamp(est.time - pos, -1, 1);
  pos = sext((uint32_t)(pos + d), 8);
  sco = (int32_t)sext((uint32_t)(sco + ((d * 16384 - (int64_t)sco) >> 6)), 16);
  return d;
}

}  // namespace fim
