#include <cmath>
#include <cstdio>
#include <cstring>
#include <algorithm>

#include "fi_model.h"
#include "fi_wave.h"

fiw::Wave& fi_wave_get();

namespace {
int failures = 0;
int checks = 0;

void check(bool ok, const char* what) {
  checks++;
  if (!ok) {
    failures++;
    std::printf("FAIL %s\n", what);
  }
}

fim::Top* last_top = nullptr;
double evm_of(const fim::Top& top, const fiw::Wave& w);
int loop_slots = 1;
int dbl_case = 0;
int loop_en = 0;
double loop_cfo = 0;
double loop_delay = 0;

// equalized symbols of a noise-free PDSCH against the transmitted grid
double evm_case(int log2, int n_prb, int rank, int dmrs_type, int eqmode, int kernel, int qm,
                double snr, int fading, uint32_t carrier_step) {
  fiw::Wave& w = fi_wave_get();
  w = fiw::Wave();
  w.num.fft_log2 = log2;
  w.num.scs = 1;
  w.num.n_prb = n_prb;
  w.nslots = loop_slots;
  w.chan.cfo_hz = loop_cfo;
  w.chan.delay = loop_delay;
  w.chan.rx = 4;
  w.chan.tx = rank;
  w.chan.fading = fading;
  w.chan.snr_db = snr;
  w.chan.level_db = 12;
  w.chan.lead = 64;
  w.chan.carrier_step = carrier_step;
  w.chan.seed = 5;
  fiw::Occasion o;
  o.slot = loop_slots - 1;
  o.rs_mask = 1 << 2;
  o.data_mask = 0x3fff & ~(1 << 2);
  o.pat.pair = dmrs_type == 2;
  o.pat.spacing = dmrs_type == 2 ? 6 : 2;
  o.pat.gstep = dmrs_type == 2 ? 2 : 1;
  o.pat.ngroup = dmrs_type == 2 ? 3 : 2;
  o.pat.fcc = 1;
  o.pat.dbl = dbl_case;
  if (dbl_case) o.data_mask &= (uint16_t)~(1 << 3);
  o.rank = rank;
  int nodata = 0;
  for (int l = 0; l < rank; l++) {
    o.layer[l].group = l / 2;
    o.layer[l].fcc = l % 2;
    nodata |= 1 << (l / 2);
  }
  o.nodata_mask = nodata;
  o.prb_start = 0;
  o.prb_count = n_prb;
  o.qm = qm;
  o.seed = 9;
  for (int g = 0; g < 3; g++) {
    o.cinit[2][g] = fiw::pdsch_dmrs_cinit(0, 2, 77, 0, g);
    o.cinit[3][g] = fiw::pdsch_dmrs_cinit(0, 3, 77, 0, g);
  }
  w.occ.push_back(o);
  // earlier slots carry the same allocation so that the loops see signal throughout
  for (int sl = 0; sl + 1 < loop_slots; sl++) {
    fiw::Occasion e = o;
    e.slot = sl;
    e.seed = 100 + sl;
    w.occ.push_back(e);
  }
  w.build();

  static fim::Top top;
  top = fim::Top();
  last_top = &top;
  top.cfg.loop_en = loop_en;
  top.cfg.afc_gain = 2 | (7 << 8);
  top.cfg.tim_gain = 1 | (31 << 8);
  top.cfg.scs = 1;
  top.cfg.log2 = log2;
  top.cfg.n_prb = n_prb;
  top.cfg.backoff = 2;
  top.cfg.carrier_step = carrier_step;
  top.place_index = 64;
  uint32_t d[24] = {};
  d[0] = (uint32_t)(loop_slots - 1) << 16;
  d[1] = (dbl_case ? 0xcu : 0x4u) | ((uint32_t)o.data_mask << 16);
  d[2] = (uint32_t)o.pat.pair | (o.pat.spacing << 1) | (o.pat.gstep << 7) | (o.pat.ngroup << 9) |
         (1u << 12) | (nodata << 13) | ((uint32_t)dbl_case << 11);
  d[3] = (uint32_t)rank;
  for (int l = 0; l < rank; l++) d[3] |= (uint32_t)((l / 2) | ((l % 2) << 2)) << (8 + 4 * l);
  d[4] = (uint32_t)n_prb << 9;
  d[5] = 64;
  d[6] = (uint32_t)eqmode | ((uint32_t)kernel << 4);
  for (int g = 0; g < 3; g++) {
    d[8 + g] = o.cinit[2][g];
    d[11 + g] = o.cinit[3][g];
  }
  top.add_job(d, 3);
  top.run(w.length());
  if (loop_en) return evm_of(top, w);
  std::vector<fim::TlEvent> open = fim::timeline_open_loop(top.cfg, 64, 0, 0, (uint32_t)w.length());
  bool same = open.size() + 1 >= top.events.size() && top.events.size() > 14;
  for (size_t k = 0; same && k < std::min(open.size(), top.events.size()); k++)
    same = open[k].start == top.events[k].start && open[k].cpe == top.events[k].cpe &&
           open[k].ramp == top.events[k].ramp;
  check(same, "open-loop timeline differs from the loop model with both loops off");

  return evm_of(top, w);
}

double evm_of(const fim::Top& top, const fiw::Wave& w) {
  double err = 0, sig = 0;
  int n = 0;
  for (const fim::Packet& p : top.packets) {
    for (const fim::EqBeat& b : p.beats) {
      int sc = (b.user >> 4) & 0xfff;
      int layer = (b.user >> 16) & 3;
      int sym = b.user & 15;
      double scale = std::ldexp(1.0, (int16_t)(b.data >> 48));
      fiw::cd x((int16_t)(b.data & 0xffff) * scale, (int16_t)((b.data >> 16) & 0xffff) * scale);
      fiw::cd ref = w.grid[layer][(w.nslots - 1) * 14 + sym][sc];
      err += std::norm(x - ref);
      sig += std::norm(ref);
      n++;
    }
  }
  check(n > 0, "no equalized element");
  return n ? 10 * std::log10(err / sig) : 0;
}
// ssb detection and pbch hard decisions against the transmitted burst
void ssb_case(int log2, int n_prb, int sc0, int n_id1, int n_id2, int i_ssb, int n_hf, int lmax,
              double snr, bool known) {
  fiw::Wave& w = fi_wave_get();
  w = fiw::Wave();
  w.num.fft_log2 = log2;
  w.num.scs = 1;
  w.num.n_prb = n_prb;
  w.nslots = 1;
  w.chan.rx = 4;
  w.chan.tx = 1;
  w.chan.fading = 1;
  w.chan.snr_db = snr;
  w.chan.lead = 100;
  w.chan.seed = 11 + n_id1;
  fiw::SsbBurst b;
  b.slot = 0;
  b.first_sym = 2;
  b.sc0 = sc0;
  b.n_id1 = n_id1;
  b.n_id2 = n_id2;
  b.i_ssb = i_ssb;
  b.n_hf = n_hf;
  b.l_max = lmax;
  b.seed = 3;
  w.ssb.push_back(b);
  w.build();
  fim::Top top;
  top.cfg.log2 = log2;
  top.cfg.n_prb = n_prb;
  top.place_index = 100;
  uint32_t d[24] = {};
  d[0] = 3;
  d[1] = 2;
  d[2] = (uint32_t)sc0 | ((uint32_t)n_id2 << 12) | ((uint32_t)(lmax == 8) << 14) |
         ((uint32_t)known << 15) | ((uint32_t)n_id1 << 16);
  top.add_job(d, 5);
  top.run(w.length());
  char what[160];
  std::snprintf(what, sizeof what, "ssb N_ID %d i_ssb %d hf %d lmax %d", 3 * n_id1 + n_id2, i_ssb,
                n_hf, lmax);
  check(top.ssb.size() == 1, what);
  if (top.ssb.size() != 1) return;
  const fim::SsbResult& r = top.ssb[0];
  int want_index = lmax == 8 ? i_ssb : i_ssb % 4;
  check(r.nid1 == n_id1 && r.ssb_index == want_index && r.hf_known == (lmax == 4) &&
            (lmax == 8 || r.hf == n_hf),
        what);
  int errors = 0;
  int v = (3 * n_id1 + n_id2) % 4;
  int idx = 0;
  for (int s = 1; s <= 3; s++)
    for (int k = 0; k < 240; k++) {
      if ((s == 2 && k >= 48 && k < 192) || k % 4 == v) continue;
      fiw::cd ref = w.grid[0][2 + s][sc0 + k];
      int16_t xr = (int16_t)(r.beats[idx].data & 0xffff);
      int16_t xi = (int16_t)((r.beats[idx].data >> 16) & 0xffff);
      if ((xr > 0) != (ref.real() > 0) || (xi > 0) != (ref.imag() > 0)) errors++;
      idx++;
    }
  std::printf("%s: %d PBCH bit errors, SINR field %u\n", what, errors, r.record[5]);
  check(idx == 432 && errors == 0, what);
}
// search peak of an ssb against its true position, identity and frequency
void search_case(int log2, int n_id2, double cfo_hz, double snr, int delay) {
  fiw::Wave& w = fi_wave_get();
  w = fiw::Wave();
  w.num.fft_log2 = log2;
  w.num.scs = 1;
  w.num.n_prb = 24;
  w.nslots = 1;
  w.chan.rx = 4;
  w.chan.tx = 1;
  w.chan.fading = 1;
  w.chan.snr_db = snr;
  w.chan.cfo_hz = cfo_hz;
  w.chan.lead = 1000 + delay;
  w.chan.seed = 21;
  fiw::SsbBurst b;
  b.first_sym = 4;
  b.sc0 = 12;
  b.n_id1 = 99;
  b.n_id2 = n_id2;
  w.ssb.push_back(b);
  w.build();
  fim::Top top;
  top.cfg.log2 = log2;
  top.cfg.n_prb = 24;
  top.place_valid = false;
  // mixer to the ssb centre, subcarrier 12 + 120 of the carrier
  double f = (12 + 120 - 6 * 24) * 30000.0;
  top.ssb_mix = (uint32_t)(int64_t)std::llround(f / w.num.fs() * 4294967296.0);
  top.search_at = 1;
  top.search_window = (w.length() - 100) >> (log2 - 8);
  top.run(w.length());
  uint32_t want = (uint32_t)(w.chan.lead + w.num.sym_start(4) + w.num.cp(4));
  int hyp = (int)std::lround(cfo_hz / 10000.0) + 4;
  char what[160];
  std::snprintf(what, sizeof what, "search N=%d N_ID2 %d cfo %.0f: peak at %u (want %u) id %d hyp %d",
                1 << log2, n_id2, cfo_hz, top.search.peaks.empty() ? 0 : top.search.peaks[0].index,
                want, top.search.peaks.empty() ? -1 : top.search.peaks[0].nid2,
                top.search.peaks.empty() ? -1 : top.search.peaks[0].hyp);
  std::printf("%s\n", what);
  check(top.search.done && !top.search.peaks.empty(), what);
  if (top.search.peaks.empty()) return;
  const fim::Search::Window& p = top.search.peaks[0];
  int err = (int)(int32_t)(p.index - want);
  check(std::abs(err) <= (1 << (log2 - 8)) && p.nid2 == n_id2 && p.hyp == hyp, what);
}
// noise and one PDSCH a slot at 30 kHz, with lead samples before slot 0
void timeline_wave(int log2, int n_prb, int slots, int lead) {
  fiw::Wave& w = fi_wave_get();
  w = fiw::Wave();
  w.num.fft_log2 = log2;
  w.num.scs = 1;
  w.num.n_prb = n_prb;
  w.nslots = slots;
  w.chan.rx = 4;
  w.chan.tx = 1;
  w.chan.snr_db = 20;
  w.chan.lead = lead;
  w.chan.seed = 7;
  for (int sl = 0; sl < slots; sl++) {
    fiw::Occasion o;
    o.slot = sl;
    o.rs_mask = 1 << 2;
    o.data_mask = 0x3fff & ~(1 << 2);
    o.prb_count = n_prb;
    o.qm = 4;
    o.seed = 30 + sl;
    w.occ.push_back(o);
  }
  w.build();
}

void timeline_top(fim::Top& top, int log2, int n_prb, uint32_t place_index, int place_sym) {
  top = fim::Top();
  top.cfg.scs = 1;
  top.cfg.log2 = log2;
  top.cfg.n_prb = n_prb;
  top.place_index = place_index;
  top.place_sym = place_sym;
}

void place_at(fim::Top& top, int vectors, uint32_t index, int sym, int slot) {
  fim::FwAction a;
  a.at = vectors;
  a.index = index;
  a.sym = sym;
  a.slot = slot;
  top.actions.push_back(a);
}

const fim::Estimate* estimate_of(const fim::Top& top, int slot, int sym) {
  for (const fim::Estimate& e : top.estimates)
    if (e.slot == slot && e.sym == sym) return &e;
  return nullptr;
}

// the first event of a placement at its lead point p - (N + cp), or at once when that has passed
void lead_case(int log2, int n_prb, int lead, uint32_t place_index, int place_sym) {
  static fim::Top top;
  timeline_wave(log2, n_prb, 1, lead);
  timeline_top(top, log2, n_prb, place_index, place_sym);
  top.run(fi_wave_get().length());
  int n = 1 << log2;
  int cp = fim::cp_of(1, place_sym) * n / 128;
  int64_t lead_point = (int64_t)place_index - (n + cp);
  uint32_t want = lead_point > 0 ? (uint32_t)lead_point : 0;
  char what[160];
  std::snprintf(what, sizeof what, "N=%d symbol %d at %u: first event due at %u, want %u", n,
                place_sym, place_index, top.announced.empty() ? 0 : top.announced[0], want);
  std::printf("%s\n", what);
  check(!top.events.empty() && top.events[0].start == place_index && top.announced[0] == want &&
            top.late_estimates == 0,
        what);
}

// a placement far ahead replaced before its lead point leaves no event, and a stop drops one
void replace_case() {
  static fim::Top top;
  timeline_wave(8, 17, 1, 304);
  timeline_top(top, 8, 17, 304, 0);
  place_at(top, 2001, 102000, 0, 5);
  place_at(top, 2301, 2500, 8, 0);
  top.run(fi_wave_get().length());
  int first = -1, abandoned = 0, last_old = -1;
  for (size_t k = 0; k < top.events.size(); k++) {
    const fim::TlEvent& e = top.events[k];
    if (e.epoch == 2) abandoned++;
    if (e.epoch == 1) last_old = e.sym;
    if (e.epoch == 3 && first < 0) first = (int)k;
  }
  bool ok = top.front.epoch == 3 && abandoned == 0 && last_old == 7 && first >= 0 &&
            top.events[first].start == 2500 && top.events[first].sym == 8 &&
            top.announced[first] == 2300;
  const fim::Estimate* est = estimate_of(top, 0, 8);
  ok = ok && est && est->epoch == 3 && !est->late && top.late_unsure == 0;
  std::printf("replaced placement: epoch %d, %d events of the replaced one, first placed event "
              "due at %u\n", top.front.epoch, abandoned, first >= 0 ? top.announced[first] : 0);
  check(ok, "a placement replaced while it waits for its lead point");

  timeline_top(top, 8, 17, 304, 0);
  place_at(top, 2001, 102000, 0, 5);
  fim::FwAction stop;
  stop.at = 2101;
  stop.stop = true;
  top.actions.push_back(stop);
  top.run(fi_wave_get().length());
  abandoned = 0;
  for (const fim::TlEvent& e : top.events) abandoned += e.epoch == 2;
  check(top.front.epoch == 2 && abandoned == 0 && top.events.back().sym == 7,
        "a stop drops a placement that waits for its lead point");
}

// a GO 16 N - 1 samples in the past is taken and one 16 N in the past refused
void refusal_case(int log2, int n_prb, int slots, int lead, int go) {
  static fim::Top top;
  timeline_wave(log2, n_prb, slots, lead);
  int n = 1 << log2;
  for (int behind = 16 * n - 1; behind <= 16 * n; behind++) {
    timeline_top(top, log2, n_prb, (uint32_t)lead, 0);
    place_at(top, go, (uint32_t)(go - 1 - behind), 0, 9);
    top.run(go + 4 * n);
    bool taken = behind < 16 * n;
    bool placed = false;
    for (const fim::TlEvent& e : top.events) placed = placed || e.slot == 9;
    char what[160];
    std::snprintf(what, sizeof what, "N=%d GO %d samples behind: refused %d, epoch %d", n, behind,
                  top.refused, top.front.epoch);
    std::printf("%s\n", what);
    check(top.refused == (taken ? 0 : 1) && top.front.epoch == (taken ? 2 : 1) && placed == taken,
          what);
  }
}

// CR10 of the design review: four late estimates after a placement 600 samples in the past,
// discarded at the fi_loops input and counted in word 7 of the next LOOPS record, beside the
// estimates of old symbols 6 and 7, which reach fi_loops after the GO at paused samples
void late_count_case() {
  static fim::Top top;
  timeline_wave(8, 17, 2, 100);
  timeline_top(top, 8, 17, 100, 0);
  fim::FwAction pause;
  pause.at = 2022;
  pause.pause = true;
  top.actions.push_back(pause);
  place_at(top, 2022, 1422, 0, 20);
  top.run(fi_wave_get().length());
  int late = 0;
  for (int sym = 0; sym < 4; sym++) {
    const fim::Estimate* e = estimate_of(top, 20, sym);
    late += e && e->late && e->metric == 0 && !e->gate;
  }
  const fim::Estimate* next = estimate_of(top, 20, 4);
  uint32_t word7 = 0;
  bool record = false;
  for (const auto& r : top.front.loops_records)
    if (r[7] == 20) {
      word7 = r[6];
      record = true;
    }
  std::printf("placement into the past: %d late estimates, %d in all, %d unsure, word 7 %08x\n",
              late, top.late_estimates, top.late_unsure, word7);
  check(late == 4 && top.late_estimates == 4 && next && !next->late && top.late_unsure == 0,
        "late estimates after a placement into the past");
  check(record && (word7 >> 24) == 4 && (word7 & 0xff) == 2,
        "late and dropped estimates in word 7 of the LOOPS record");
}
}  // namespace

// the EVM floor of the specification on the bit-true model alone: 256QAM, no noise or fading,
// input 12 dB below full scale, every rank and equalizer mode up to 4096 points
int evm_floor() {
  struct Case {
    int log2, n_prb, rank, type, eqmode, kernel;
  };
  Case cases[] = {
      {8, 17, 1, 1, 0, 0},   {8, 17, 2, 1, 1, 1},  {8, 17, 3, 2, 2, 3},   {8, 17, 4, 1, 0, 2},
      {9, 34, 4, 2, 1, 0},   {10, 52, 2, 1, 2, 2}, {11, 106, 3, 1, 0, 1}, {12, 273, 4, 1, 0, 0},
      {12, 273, 1, 2, 1, 3},
  };
  double worst = -300;
  for (const Case& c : cases) {
    double evm = evm_case(c.log2, c.n_prb, c.rank, c.type, c.eqmode, c.kernel, 8, 300, 0, 0);
    char what[160];
    std::snprintf(what, sizeof what, "N=%d rank %d type %d mode %d kernel %d: EVM %.1f dB",
                  1 << c.log2, c.rank, c.type, c.eqmode, c.kernel, evm);
    std::printf("%s\n", what);
    check(evm <= -40, what);
    worst = std::max(worst, evm);
  }
  std::printf("evm_floor: worst %.1f dB, limit -40.0 dB\n", worst);
  std::printf("evm_floor: %d passed, %d failed\n", checks - failures, failures);
  return failures ? 1 : 0;
}

int main(int argc, char** argv) {
  if (argc > 1 && std::strcmp(argv[1], "floor") == 0) return evm_floor();
  lead_case(8, 17, 2000, 2000, 0);
  lead_case(8, 17, 200, 200, 0);
  lead_case(12, 24, 6000, 6000, 0);
  lead_case(12, 24, 6000, 6000 + 4448, 1);
  replace_case();
  refusal_case(8, 17, 2, 100, 5000);
  refusal_case(12, 24, 2, 100, 70000);
  late_count_case();
  search_case(8, 1, 0, 10, 0);
  search_case(9, 2, 19000, 5, 7);
  search_case(10, 0, -31000, 10, 3);
  // closed frequency and timing loops: a 0.2 SCS offset and 1.4 samples of delay are
  // tracked, and the equalized symbols of the last slot stay clean
  loop_slots = 5;
  loop_en = 3;
  loop_cfo = 0.2 * 30000;
  loop_delay = 1.4;
  double evm = evm_case(8, 17, 1, 1, 1, 0, 6, 30, 0, 0);
  double f = (int32_t)last_top->front.f / 16777216.0;
  std::printf("loops: F %.4f SCS, %d slips, EVM %.1f dB\n", f, last_top->front.s, evm);
  check(std::fabs(f - 0.2) < 0.02, "frequency loop does not settle on the offset");
  check(evm < -22, "EVM with both loops closed");
  loop_slots = 1;
  loop_en = 0;
  loop_cfo = 0;
  loop_delay = 0;
  // double-symbol DMRS, each symbol with its own c_init
  dbl_case = 1;
  evm = evm_case(8, 17, 2, 1, 1, 0, 8, 300, 0, 0);
  std::printf("double-symbol rank 2: EVM %.1f dB\n", evm);
  check(evm < -40, "double-symbol DMRS EVM");
  dbl_case = 0;
  ssb_case(8, 20, 0, 17, 1, 2, 1, 4, 12, false);
  ssb_case(9, 24, 36, 300, 2, 5, 0, 8, 10, false);
  ssb_case(10, 52, 144, 5, 0, 7, 0, 8, 15, true);
  // model arithmetic against the transmitted symbols: the EVM must reach the floor of the
  // specification without noise and follow the SNR with it
  struct Case {
    int log2, n_prb, rank, type, eqmode, kernel, qm;
    double snr;
    int fading;
    uint32_t step;
    double limit;
  };
  Case cases[] = {
      {8, 17, 1, 1, 1, 0, 8, 300, 0, 0, -40},         {8, 17, 2, 1, 0, 0, 8, 300, 0, 0, -40},
      {9, 34, 4, 1, 1, 2, 8, 300, 0, 0x1234567, -40}, {8, 17, 3, 2, 2, 3, 8, 300, 0, 0, -40},
      {8, 17, 4, 1, 2, 0, 8, 300, 0, 0, -40},         {8, 17, 4, 1, 0, 0, 8, 300, 0, 0, -40},
      {8, 17, 2, 1, 0, 1, 6, 20, 1, 0, -16},
      {10, 52, 4, 2, 0, 2, 6, 25, 0, 0x4000000, -20}, {11, 106, 4, 1, 1, 3, 6, 30, 0, 0, -25},
  };
  for (const Case& c : cases) {
    double evm = evm_case(c.log2, c.n_prb, c.rank, c.type, c.eqmode, c.kernel, c.qm, c.snr,
                          c.fading, c.step);
    char what[160];
    std::snprintf(what, sizeof what,
                  "N=%d rank %d type %d mode %d kernel %d snr %.0f: EVM %.1f dB, limit %.1f",
                  1 << c.log2, c.rank, c.type, c.eqmode, c.kernel, c.snr, evm, c.limit);
    std::printf("%s\n", what);
    check(evm <= c.limit, what);
  }
  std::printf("model: %d passed, %d failed\n", checks - failures, failures);
  return failures ? 1 : 0;
}
