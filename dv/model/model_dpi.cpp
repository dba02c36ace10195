#include "fi_model.h"
#include "fi_wave.h"

fiw::Wave& fi_wave_get();

namespace {
fim::Ingress ingress;
int in_count = 0;
fim::Top top;
uint32_t desc[24];
}  // namespace

extern "C" {

void fm_ingress_reset(int log2win) {
  ingress.reset(log2win);
  in_count = 0;
}

void fm_ingress_nco(int word) { ingress.nco_now((uint32_t)word); }

void fm_ingress_nco_at(int index, int word) { ingress.nco_at((uint32_t)index, (uint32_t)word); }

void fm_ingress_slip_at(int index, int insert) { ingress.slip_at((uint32_t)index, insert != 0); }

void fm_ingress_window(int log2win) { ingress.log2win = log2win; }

// feed the next input vectors of the waveform, zeros past its end
void fm_ingress_run(int count) {
  fiw::Wave& w = fi_wave_get();
  for (int n = 0; n < count; n++) {
    uint32_t raw[4];
    for (int a = 0; a < 4; a++) raw[a] = w.sample(a, in_count);
    ingress.input(raw);
    in_count++;
  }
  ingress.out.clear();
}

int fm_ingress_get(int what, int ant) {
  switch (what) {
    case 0:
      return (int)ingress.phase;
    case 1:
      return (int)ingress.out_index;
    case 2:
      return (int)ingress.pwr[ant & 3];
    case 3:
      return ingress.clip_count[ant & 3];
    case 4:
      return (int)((uint32_t)ingress.slips | ((uint32_t)ingress.inserts << 16));
    case 5:
      return (int)ingress.pwr_windows;
    case 6:
      return (int)ingress.word;
    default:
      return 0;
  }
}

void fm_top_reset() { top.reset(); }

void fm_top_config(int scs, int log2, int n_prb, int backoff, int carrier_step, int nco_word,
                   int log2win) {
  top.cfg.scs = scs;
  top.cfg.log2 = log2;
  top.cfg.n_prb = n_prb;
  top.cfg.backoff = backoff;
  top.cfg.carrier_step = (uint32_t)carrier_step;
  top.cfg.nco_word = (uint32_t)nco_word;
  top.cfg.log2win = log2win;
}

void fm_top_place(int index, int sym, int slot) {
  top.place_index = (uint32_t)index;
  top.place_sym = sym;
  top.place_slot = slot;
}

void fm_top_desc(int n, int value) {
  if (n >= 0 && n < 24) desc[n] = (uint32_t)value;
}

void fm_top_commit(int tag) { top.add_job(desc, tag); }

// the latest job committed with this tag was retired by a flush before it output anything whole
void fm_top_flushed(int tag) {
  for (auto it = top.jobs.rbegin(); it != top.jobs.rend(); ++it)
    if (it->tag == tag) {
      it->flushed = true;
      break;
    }
}

void fm_top_coef(int addr, int data) { top.coefs.push_back({addr, (uint32_t)data}); }

void fm_top_run(int vectors) { top.run(vectors); }

int fm_top_npackets() { return (int)top.packets.size(); }

// tag in [3:0], symbol in [7:4], beats from bit 8
int fm_top_packet(int k) {
  if (k < 0 || k >= (int)top.packets.size()) return -1;
  const fim::Packet& p = top.packets[k];
  return (p.tag & 15) | ((p.sym & 15) << 4) | ((int)p.beats.size() << 8);
}

void fm_top_beat(int k, int b, long long* data, int* user, int* last) {
  const fim::EqBeat& e = top.packets[k].beats[b];
  *data = (long long)e.data;
  *user = (int)e.user;
  *last = e.last;
}

int fm_top_npages() { return (int)top.pages.size(); }

int fm_top_nssb() { return (int)top.ssb.size(); }

int fm_top_ssb_tag(int k) { return top.ssb_tag[k]; }

void fm_top_pbch_beat(int k, int b, long long* data, int* user, int* last) {
  const fim::EqBeat& e = top.ssb[k].beats[b];
  *data = (long long)e.data;
  *user = (int)e.user;
  *last = e.last;
}

int fm_top_ssb_record(int k, int w) { return (int)top.ssb[k].record[w & 7]; }

void fm_top_loops(int loop_en, int afc_gain, int tim_gain, int cpml_win, int gate) {
  top.cfg.loop_en = loop_en;
  top.cfg.afc_gain = (uint32_t)afc_gain;
  top.cfg.tim_gain = (uint32_t)tim_gain;
  top.cfg.cpml_win = cpml_win;
  top.cfg.gate = (uint32_t)gate & 0xffff;
}

// register values after a run: 0 AFC_WORD, 1 NCO_PHASE, 2 SLIP_COUNT, 3 TIM_ERR, 4 EST_POS,
// 5 EST_TIMING, 6 EST_METRIC, 7 CPML_SCO, 8 vectors out, 9 estimates, 10 gated estimates,
// 11 PWR0 (12..14 the other antennas), 15 CLIP0 (16..18)
int fm_top_reg(int what) {
  const fim::Front& f = top.front;
  const fim::Estimate* e = top.estimates.empty() ? nullptr : &top.estimates.back();
  switch (what) {
    case 0:
      return (int)(f.base + (uint32_t)f.rounded_f());
    case 1:
      return (int)top.ingress.phase;
    case 2:
      return (int)((uint32_t)top.ingress.slips | ((uint32_t)top.ingress.inserts << 16));
    case 3: {
      int64_t v = (int64_t)(int32_t)(f.t - (uint32_t)f.s * 65536u) >> 8;
      return (int)fim::clamp(v, -32768, 32767) & 0xffff;
    }
    case 4:
      return e ? (int)((uint32_t)(e->sym & 15) | ((uint32_t)e->slot << 16)) : 0;
    case 5:
      return e ? (int)(((uint32_t)e->time & 0xff) | (e->cfo << 16)) : 0;
    case 6:
      return e ? (int)(e->metric | ((uint32_t)e->gate << 16) | (((uint32_t)e->drift & 3) << 17)) : 0;
    case 7:
      return (int)((uint32_t)f.sco & 0xffff);
    case 8:
      return (int)top.ingress.out_index;
    case 9:
      return (int)top.estimates.size();
    case 10: {
      int n = 0;
      for (const fim::Estimate& x : top.estimates) n += x.gate;
      return n;
    }
    default:
      if (what >= 11 && what < 15) return (int)top.ingress.pwr[what - 11];
      if (what >= 15 && what < 19) return top.ingress.clip_count[what - 15];
      return 0;
  }
}

// slip (+1) or insert (-1) made at an event, with its slot and symbol
int fm_top_slip_at(int slot, int sym) {
  for (const fim::TlEvent& e : top.events)
    if (e.slot == slot && e.sym == sym) return e.slip;
  return 0;
}

void fm_top_search(int start_vectors, int window, int mix) {
  top.search_at = start_vectors;
  top.search_window = window;
  top.ssb_mix = (uint32_t)mix;
}

void fm_top_no_place() { top.place_valid = false; }

// peak word of a rank, half 0 bits 31:0 and half 1 bits 63:32
int fm_top_peak(int rank, int half) {
  uint64_t w = top.search.peak_word(rank);
  return (int)(half ? (w >> 32) : (w & 0xffffffffu));
}

int fm_top_search_done() { return top.search.done; }

// the NCO load and the placement happen after this many input vectors
void fm_top_fw_at(int vectors, int load_nco) {
  top.fw_at = vectors;
  top.fw_nco = load_nco != 0;
}

void fm_top_flush_at(int vectors) {
  fim::FwAction a;
  a.at = vectors;
  a.flush = true;
  top.actions.push_back(a);
}

// output indices of the last flush: vectors from first on left while flush was high, the one
// at restart was the first after it
void fm_top_flush_quiet(int first, int restart) {
  for (auto it = top.actions.rbegin(); it != top.actions.rend(); ++it)
    if (it->flush) {
      it->quiet = true;
      it->quiet_first = (uint32_t)first;
      it->restart = (uint32_t)restart;
      break;
    }
}

void fm_top_base_word_at(int vectors) {
  fim::FwAction a;
  a.at = vectors;
  a.base_word = true;
  top.actions.push_back(a);
}

void fm_top_place_at(int vectors, int index, int sym, int slot) {
  fim::FwAction a;
  a.at = vectors;
  a.index = (uint32_t)index;
  a.sym = sym;
  a.slot = slot;
  top.actions.push_back(a);
}

// a TL_STOP write with the samples paused after this many vectors
void fm_top_stop_at(int vectors) {
  fim::FwAction a;
  a.at = vectors;
  a.stop = true;
  top.actions.push_back(a);
}

// an arm of a set of FFT size 2^log2 for the next boundary, with the samples paused
void fm_top_arm_at(int vectors, int log2) {
  fim::FwAction a;
  a.at = vectors;
  a.arm = true;
  a.log2 = log2;
  top.actions.push_back(a);
}

// the samples paused after this many vectors and the block settled before the next step
void fm_top_pause_at(int vectors) {
  fim::FwAction a;
  a.at = vectors;
  a.pause = true;
  top.actions.push_back(a);
}

// the block took the pending placement, with this many m_eq beats out by the read that showed it
void fm_top_take_at(int vectors, int eq_beats) {
  fim::FwAction a;
  a.at = vectors;
  a.take = true;
  a.eq_beats = eq_beats;
  top.actions.push_back(a);
}

// a TL_POS read, exact when the samples were paused
void fm_top_read_at(int vectors, int eq_beats, int exact) {
  fim::FwAction a;
  a.at = vectors;
  a.read = true;
  a.eq_beats = eq_beats;
  a.exact = exact != 0;
  top.actions.push_back(a);
}

// fastest mean pace of the samples in tenths of a cycle a vector, two cycles unless given
void fm_top_pace(int tenths) { top.pace = tenths < 20 ? 20 : tenths; }

int fm_top_nreads() { return (int)top.tl_reads.size(); }

// TL_POS expected at read k: 0 the value, 1 the bits the model knows
int fm_top_tl_read(int k, int what) {
  const auto& r = top.tl_reads[k];
  return (int)(what ? r.second : r.first);
}

int fm_top_early_takes() { return top.early_takes; }

int fm_top_late_takes() { return top.late_takes; }

int fm_top_untaken() { return top.untaken; }

// placements refused for an index 16 N or more in the past
int fm_top_refused() { return top.refused; }

// 0 late estimates, 1 estimates whose lateness, or whose arrival against a placement or a
// LOOPS record, the model cannot tell
int fm_top_late(int what) { return what ? top.late_unsure : top.late_estimates; }

// an estimate (kind 0) or a pilot input (kind 1) that the block took when this many vectors had
// left fi_ingress
void fm_top_seen(int vectors, int kind) { top.seen.push_back({vectors, kind}); }

int fm_top_npilots() { return (int)top.pilots.size(); }

int fm_top_order_error() { return top.order_error; }

int fm_top_ambiguous() { return top.ambiguous; }

int fm_top_unordered() { return top.unordered; }

int fm_top_stale_pages() { return top.stale_pages; }

// estimates of an earlier placement that found a record of their symbol, all or the gated ones
int fm_top_stale(int gated) { return gated ? top.front.stale_gated : top.front.stale; }

int fm_top_npilot_errors() { return (int)top.front.pilot_errors.size(); }

// pilot cfo k taken by the frequency loop: 0 slot, 1 earlier symbol, 2 later symbol, 3 error
// against the span mean, 4 error against the later symbol's frequency (SCS x 2^-24, clamped)
int fm_top_pilot_error(int k, int what) {
  const fim::Front::PilotError& p = top.front.pilot_errors[k];
  switch (what) {
    case 0: return p.slot;
    case 1: return p.first;
    case 2: return p.sym;
    case 3: return (int)fim::clamp(p.error, INT32_MIN, INT32_MAX);
    default: return (int)fim::clamp(p.error_later, INT32_MIN, INT32_MAX);
  }
}

int fm_top_nevents() { return (int)top.events.size(); }

// event k: 0 start index, 1 symbol, 2 slot, 3 slip
int fm_top_event(int k, int what) {
  const fim::TlEvent& e = top.events[k];
  switch (what) {
    case 0: return (int)e.start;
    case 1: return e.sym;
    case 2: return e.slot;
    default: return e.slip;
  }
}

// first input vector whose target index is at or after the index, -1 past the run
int fm_top_input_of(int index) {
  for (size_t n = 0; n < top.in_index.size(); n++)
    if ((int32_t)(top.in_index[n] - (uint32_t)index) >= 0) return (int)n;
  return -1;
}

void fm_top_drop(int slot, int sym) { top.dropped.insert({slot, sym}); }

void fm_top_clip_thr(int thr) { top.cfg.clip_thr = thr; }

// a new active set from symbol 0 of the slot on, other fields as in force before
void fm_top_cfg_at(int slot, int n_prb, int backoff, int carrier_step, int clip_thr) {
  fim::TopConfig c = top.cfg;
  for (auto& x : top.cfg_at_slot)
    if (x.first < slot) c = x.second;
  c.n_prb = n_prb;
  c.backoff = backoff;
  c.carrier_step = (uint32_t)carrier_step;
  c.clip_thr = clip_thr;
  top.cfg_at_slot[slot] = c;
}

// a new spacing and FFT size from symbol 0 of the slot on, other fields as in force before
void fm_top_numer_at(int slot, int scs, int log2) {
  fim::TopConfig c = top.cfg;
  for (auto& x : top.cfg_at_slot)
    if (x.first < slot) c = x.second;
  if (top.cfg_at_slot.count(slot)) c = top.cfg_at_slot[slot];
  c.scs = scs;
  c.log2 = log2;
  top.cfg_at_slot[slot] = c;
}

int fm_top_nunfit() { return (int)top.unfit.size(); }

int fm_top_unfit(int k) { return top.unfit[k]; }

// noise variance of the first bundle of an estimate of the k-th job
int fm_top_entry_nv(int job, int est) {
  if (job < 0 || job >= (int)top.entries.size() || est < 0 || est >= (int)top.entries[job].size())
    return -1;
  const fim::Entry& e = top.entries[job][est];
  return e.cov.empty() ? -1 : (int)e.cov[0].nv;
}

// estimate est of the k-th job: 0 symbol, 1 row exponent, 2 compared with the kept units of an
// earlier rs symbol, 3 that symbol
int fm_top_entry_info(int job, int est, int what) {
  if (job < 0 || job >= (int)top.entries.size() || est < 0 || est >= (int)top.entries[job].size())
    return -1;
  const fim::Entry& e = top.entries[job][est];
  switch (what) {
    case 0:
      return e.sym;
    case 1:
      return e.exp[0];
    case 2:
      return e.cfo_valid ? 1 : 0;
    default:
      return e.cfo_first;
  }
}

int fm_top_nloops() { return (int)top.front.loops_records.size(); }

// word w (1 to 7) of the k-th loops record, 8 gives its slot
int fm_top_loops_word(int k, int w) { return (int)top.front.loops_records[k][(w - 1) % 8]; }

// estimate k: 0 symbol, 1 slot, 2 time, 3 cfo, 4 metric, 5 gate
int fm_top_est(int k, int what) {
  const fim::Estimate& e = top.estimates[k];
  switch (what) {
    case 0: return e.sym;
    case 1: return e.slot;
    case 2: return e.time;
    case 3: return (int)e.cfo;
    case 4: return (int)e.metric;
    default: return e.gate;
  }
}
int fm_top_nest() { return (int)top.estimates.size(); }

// EQ record of the k-th committed job from its beats: 0 beats, 1 failed, 2 ill, 3 mean SINR
int fm_top_eq_summary(int k, int what) {
  int64_t beats = 0, failed = 0, ill = 0, sum = 0, count = 0;
  for (const fim::Packet& p : top.packets) {
    if (p.job != k) continue;
    for (const fim::EqBeat& b : p.beats) {
      beats++;
      bool f = (b.user >> 24) & 1, i = (b.user >> 23) & 1;
      failed += f;
      ill += i;
      if (!f && !i) {
        sum += (int16_t)((b.data >> 32) & 0xffff);
        count++;
      }
    }
  }
  switch (what) {
    case 0: return (int)beats;
    case 1: return (int)failed;
    case 2: return (int)ill;
    default: return fim::eq_mean_sinr(sum, count) & 0xffff;
  }
}

// job record fields of the k-th committed job: 0 failed estimates, 1 data symbols with failed
// elements, 2 their mask, 3 mask of needed symbols that were dropped
int fm_top_job_summary(int k, int what) {
  if (k < 0 || k >= (int)top.jobs.size()) return 0;
  const fim::Job& job = top.jobs[k];
  int failed_est = 0;
  for (const fim::Entry& e : top.entries[k]) failed_est += e.failed;
  int nfail = 0, fmask = 0;
  for (const fim::Packet& p : top.packets) {
    if (p.job != k || p.beats.empty()) continue;
    if ((p.beats[0].user >> 24) & 1) {
      nfail++;
      fmask |= 1 << p.sym;
    }
  }
  int needed = job.type == 3 ? (15 << job.ssb_first) : (job.rs_mask | job.data_mask);
  int dmask = 0;
  for (int l = 0; l < 14; l++)
    if (((needed >> l) & 1) && top.dropped.count({job.slot, l})) dmask |= 1 << l;
  switch (what) {
    case 0: return failed_est;
    case 1: return nfail;
    case 2: return fmask;
    default: return dmask;
  }
}

// rs record word w of estimate est of the k-th committed job, -1 when it has none
int fm_top_rs_record(int k, int est, int w) {
  if (k < 0 || k >= (int)top.entries.size() || est < 0 || est >= (int)top.entries[k].size())
    return -1;
  const fim::Entry& e = top.entries[k][est];
  if (e.failed || e.nsc == 0) return -1;
  return (int)e.rs_record[w % 6];
}

int fm_top_nest_of(int k) {
  return (k >= 0 && k < (int)top.entries.size()) ? (int)top.entries[k].size() : 0;
}
}
