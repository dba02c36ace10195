#include <algorithm>
#include <climits>
#include <map>

#include "fi_model.h"
#include "fi_wave.h"

fiw::Wave& fi_wave_get();

namespace fim {

int cp_of(int scs, int sym) {
  int c = 9;
  if (scs && sym == 0) c = 11;
  if (!scs && (sym == 0 || sym == 7)) c = 10;
  return c;
}

// timeline with both loops disabled: F, I, T, R and S stay zero
std::vector<TlEvent> timeline_open_loop(const TopConfig& cfg, uint32_t place_index, int place_sym,
                                        int place_slot, uint32_t end_index) {
  std::vector<TlEvent> ev;
  int h = cfg.log2 - 8;
  uint32_t start = place_index;
  int sym = place_sym;
  int slot = place_slot;
  uint32_t c_acc = 0;
  bool first = true;
  while ((int32_t)(end_index - start) > 0) {
    int c = cp_of(cfg.scs, sym);
    TlEvent e;
    e.start = start;
    e.cp = c << (h + 1);
    e.log2 = cfg.log2;
    e.scs = cfg.scs;
    e.sym = sym;
    e.slot = slot;
    e.backoff = cfg.backoff;
    e.n_prb = cfg.n_prb;
    uint32_t stp = cfg.carrier_step;
    if (first) c_acc = stp * ((uint32_t)c << (h + 1));
    else c_acc += stp * ((uint32_t)(128 + c) << (h + 1));
    first = false;
    e.cpe = (uint32_t)(((uint64_t)c_acc + (1u << 15)) >> 16) & 0xffff;
    int64_t num = (int64_t)cfg.backoff * 65536 + (int64_t(1) << (h + 3));
    e.ramp = (uint32_t)(num >> (h + 4)) & 0xfffff;
    ev.push_back(e);
    start += (uint32_t)((1 << cfg.log2) + e.cp);
    if (++sym == 14) {
      sym = 0;
      slot = (slot + 1) & 0xffff;
    }
  }
  return ev;
}

namespace {

// Earliest or latest vector at which fi_loops announces an event and fi_fft and fi_cpml take
// it. The earliest bound gives an event no cycles. The latest gives it 64 cycles and an estimate
// on its way 100 cycles, as vectors at the fastest pace, except that the samples paused at a
// firmware step let the block settle at that vector.
struct Chain {
  static constexpr int64_t never = INT64_MIN / 4;
  bool slow = false;
  int64_t event_span = 0, estimate_span = 0;
  std::vector<int64_t> pauses;  // input vectors before each pause, less one
  int64_t offset = 0;           // output index less input count, for the pauses
  std::vector<int64_t> ann, fft, taken, pass, arrive;
  std::vector<bool> missed, late;
  int64_t capture_end = never;
  int64_t writer_free = never;
  int64_t reader_done = never;
  int behind = 0;  // late tickets behind the estimate of the last region read

  void clear() {
    ann.clear();
    fft.clear();
    taken.clear();
    pass.clear();
    arrive.clear();
    missed.clear();
    late.clear();
    capture_end = writer_free = reader_done = never;
    behind = 0;
  }

  // t plus span vectors in the latest bound, or a pause in between
  int64_t after(int64_t t, int64_t span) const {
    if (!slow) return t;
    for (int64_t p : pauses)
      if (p + offset >= t && p + offset < t + span) return p + offset;
    return t + span;
  }

  // event due at vector due, window start, FFT size and the first and last vector of its region
  void add(int64_t due, bool follows, int64_t window, int n, int64_t first, int64_t last) {
    size_t k = ann.size();

    // room in both queues of four, one vector after the event before it in a catch-up
    int64_t t = due;
    if (follows && k > 0) t = std::max(t, ann[k - 1] + 1);
    if (k >= 4) t = std::max({t, after(fft[k - 4], 1), after(taken[k - 4], 1)});
    int64_t a = after(t, event_span);
    ann.push_back(a);

    // fi_fft takes its head at the window start, or once the capture ends as a missed window
    int64_t ready = std::max(a, capture_end + 1);
    if (k > 0) ready = std::max(ready, fft[k - 1] + (missed[k - 1] ? 1 : 0));
    bool miss = ready > window;
    fft.push_back(miss ? ready : window);
    missed.push_back(miss);
    if (!miss) capture_end = window + n - 1;

    // The writer of fi_cpml samples a region from four cycles after the last vector of the region
    // before and three after it took the event, so the second vector on is always in time.
    int64_t take = std::max(a, writer_free);
    taken.push_back(take);
    bool is_late = first <= after(take, 1);
    late.push_back(is_late);
    if (!is_late) {
      writer_free = last;
      reader_done = last + n;
      behind = 0;
      pass.push_back(never);
      arrive.push_back(never);
      return;
    }

    // a late event goes to the reader once it has read its last region and a ticket has room
    int64_t estimate_out = after(reader_done, estimate_span);
    int64_t p = std::max(take, reader_done);
    if (slow) {
      if (p >= estimate_out) behind = 0;
      if (behind >= 3) p = std::max(p, estimate_out);
      p = after(p, 1);
    }
    behind++;
    writer_free = p;
    pass.push_back(p);
    arrive.push_back(slow ? after(std::max(p, estimate_out), 1) : p);
  }
};

}  // namespace

void Top::reset() { *this = Top(); }

void Top::add_job(const uint32_t w[24], int tag) {
  Job j;
  j.decode(w);
  j.tag = tag;
  jobs.push_back(j);
  job_log2.push_back(cfg.log2);
  job_scs.push_back(cfg.scs);
}

int Top::front_clip_thr(int slot) const {
  int thr = cfg.clip_thr;
  for (auto& c : cfg_at_slot)
    if (c.first <= slot) thr = c.second.clip_thr;
  return thr;
}

void Top::run(int vectors) {
  fiw::Wave& wave = fi_wave_get();
  ingress.reset(cfg.log2win);
  ingress.nco_now(fw_at == 0 ? cfg.nco_word : 0);
  front.reset(cfg);
  front.base = cfg.nco_word;
  estimates.clear();
  events.clear();
  in_index.clear();
  pages.clear();
  pilots.clear();
  order_error = 0;
  ambiguous = 0;
  stale_pages = 0;
  probes.clear();
  tl_reads.clear();
  early_takes = 0;
  late_takes = 0;
  untaken = 0;
  refused = 0;
  late_estimates = 0;
  late_unsure = 0;
  announced.clear();
  search.reset(cfg.log2, cfg.scs, ssb_mix);
  for (const FwAction& a : actions)
    if (a.flush && a.quiet) ingress.quiet.push_back({a.quiet_first, a.restart});
  size_t searched = 0;
  if (search_at == 0) search.start(search_window);
  const std::vector<Vector>& vec = ingress.out;

  // chest state, advanced page by page
  chest.reset();
  for (auto& c : coefs) {
    if ((c.first >> 11) & 1) chest.tcoef(c.first & 2047, c.second);
    else chest.coef(c.first & 2047, c.second);
  }
  entries.assign(jobs.size(), std::vector<Entry>());
  for (size_t j = 0; j < jobs.size(); j++) entries[j].resize(jobs[j].estimates());
  std::map<std::pair<int, int>, int> page_of;
  std::vector<bool> fits(jobs.size(), true), fit_checked(jobs.size(), false);
  unfit.clear();

  // fi_ls order: a job reserves all its entries at once, in the order its first rs page is
  // written (commit order on one page), only the oldest triggered job can reserve, and the oldest
  // reserved job with a written estimate goes first. A data symbol is taken as done when its page
  // is written and its entries are complete, which frees the entries no later symbol lists.
  std::vector<int> state(jobs.size(), 0);  // 0 waiting, 1 triggered, 2 reserved, 3 ended
  std::vector<std::vector<bool>> est_done(jobs.size()), entry_held(jobs.size());
  std::vector<uint16_t> data_done(jobs.size(), 0);
  for (size_t j = 0; j < jobs.size(); j++) {
    est_done[j].assign(jobs[j].estimates(), false);
    entry_held[j].assign(jobs[j].estimates(), false);
  }
  auto page_index = [&](int slot, int sym) -> long {
    auto it = page_of.find({slot, sym});
    return it == page_of.end() ? -1 : it->second;
  };
  std::vector<size_t> waiting, reserved;
  int free_entries = 6;

  // fi_ls drops its kept symbol when a placement starts the epoch of that symbol again, taken
  // here as between the vectors that completed the pages of two items, the later one counted
  // from the page that let it run
  std::vector<std::pair<int, uint32_t>> epoch_from, placed_at;
  uint32_t kept_at = 0;
  auto drop_kept = [&](long pi) {
    uint32_t now = pages[pi].first + (1u << pages[pi].log2);
    for (const auto& x : placed_at) {
      bool between = (int32_t)(x.second - kept_at) >= 0 && (int32_t)(x.second - now) < 0;
      if (between && x.first == chest.kept_epoch) chest.kept_valid = false;
    }
    kept_at = now;
  };

  // jobs that no longer fit the numerology of their slot, from its first event
  auto check_fit = [&](const TlEvent& e) {
    for (size_t j = 0; j < jobs.size(); j++) {
      const Job& job = jobs[j];
      if (fit_checked[j] || job.slot != e.slot) continue;
      fit_checked[j] = true;
      bool ok = true;
      if (job.type <= 2) ok = job.prb_start + job.prb_count <= e.n_prb;
      if (job.type == 3) ok = job.kssb + 240 <= 12 * e.n_prb;
      if (e.log2 != job_log2[j] || e.scs != job_scs[j]) ok = false;
      if (!ok) fits[j] = false;
    }
  };

  auto advance = [&](long pi) {
    for (size_t j = 0; j < jobs.size(); j++) {
      const Job& job = jobs[j];
      if (state[j] != 0 || job.type > 2 || job.estimates() == 0 || !fits[j] || job.flushed)
        continue;
      if (page_index(job.slot, job.rs_symbol(0)) != pi) continue;
      state[j] = 1;
      waiting.push_back(j);
    }
    bool changed = true;
    while (changed) {
      changed = false;
      while (!waiting.empty() && jobs[waiting[0]].estimates() <= free_entries) {
        size_t j = waiting[0];
        waiting.erase(waiting.begin());
        state[j] = 2;
        free_entries -= jobs[j].estimates();
        for (size_t i = 0; i < entry_held[j].size(); i++) entry_held[j][i] = true;
        reserved.push_back(j);
        changed = true;
      }
      for (size_t j : reserved) {
        if (state[j] != 2) continue;
        const Job& job = jobs[j];
        for (int i = 0; i < job.estimates(); i++) {
          if (est_done[j][i]) continue;
          int l = job.rs_symbol(i);
          long q0 = page_index(job.slot, l);
          long q1 = job.dbl ? page_index(job.slot, l + 1) : q0;
          if (q0 < 0 || q1 < 0 || q1 > pi) continue;
          const Page* p1 = job.dbl ? &pages[q1] : nullptr;
          if (pages[q0].dropped || (p1 && p1->dropped)) {
            entries[j][i].failed = true;
            entries[j][i].sym = l;
          } else {
            drop_kept(pi);
            entries[j][i] = chest.estimate(job, i, pages[q0], p1);
            const Entry& ent = entries[j][i];

            // pilot cfo and first-path timing for fi_loops, named by the symbol measured
            PilotInput in;
            in.sym = l;
            in.first = ent.cfo_first;
            in.slot = job.slot;
            in.epoch = pages[q0].epoch;
            in.cfo_valid = ent.cfo_valid;
            in.cfo = sext(ent.rs_record[5] & 0xffff, 16);
            in.fpt_valid = job.type == 2;
            int64_t md = sext(ent.rs_record[4] & 0xffff, 16);
            int64_t ds = sext(ent.rs_record[4] >> 16, 16);
            in.fpt = (int32_t)clamp(md - ds, -32768, 32767);
            if (in.cfo_valid || in.fpt_valid) pilots.push_back(in);
          }
          est_done[j][i] = true;
          changed = true;
        }
        // data symbols that can run, and the entries they release
        for (int l = 0; l < 14; l++) {
          if (!((job.data_mask >> l) & 1) || ((data_done[j] >> l) & 1)) continue;
          long q = page_index(job.slot, l);
          if (q < 0 || q > pi) continue;
          bool ready = true;
          for (int k : Chest::entry_list(job, l)) ready = ready && est_done[j][k];
          if (!ready) continue;
          data_done[j] |= (uint16_t)(1 << l);
          changed = true;
        }
        for (int i = 0; i < job.estimates(); i++) {
          if (!entry_held[j][i] || !est_done[j][i]) continue;
          bool listed = false, pending = false;
          for (int l = 0; l < 14; l++) {
            if (!((job.data_mask >> l) & 1)) continue;
            for (int k : Chest::entry_list(job, l))
              if (k == i) {
                listed = true;
                pending = pending || !((data_done[j] >> l) & 1);
              }
          }
          if (!listed || pending) continue;
          entry_held[j][i] = false;
          free_entries++;
          changed = true;
        }
        bool ended = (job.data_mask & ~data_done[j]) == 0;
        for (int k = 0; k < job.estimates(); k++) ended = ended && est_done[j][k];
        if (ended) {
          state[j] = 3;
          for (int i = 0; i < job.estimates(); i++)
            if (entry_held[j][i]) {
              entry_held[j][i] = false;
              free_entries++;
            }
          changed = true;
        }
      }
    }
  };

  // epoch of the latest event from an output index on, set by placements and flushes
  auto epoch_at = [&](uint32_t index) {
    int epoch = 0;
    for (auto& x : epoch_from)
      if ((int32_t)(index - x.second) >= 0) epoch = x.first;
    return epoch;
  };

  // A vector counts for the latest announced symbol whose start is at or before it, and only
  // while that symbol is one of the last two announced. Events are announced in order, so the
  // search stops at the first one announced after the vector.
  std::vector<uint32_t> first_after;  // first vector index after each announcement
  auto counts_for = [&](size_t k, uint32_t i) {
    if ((int32_t)(i - first_after[k]) < 0) return false;
    int later = 0;
    for (size_t m = k + 1; m < events.size(); m++) {
      if ((int32_t)(i - first_after[m]) < 0) break;
      if ((int32_t)(i - events[m].start) >= 0 || ++later == 2) return false;
    }
    return true;
  };

  // Page of an event once the last of its cp + N vectors is in, because its clip flags are final
  // only then, even where the samples stop after its FFT window. A page that starts after the
  // timeline was placed again belongs to no job.
  size_t next_page = 0;
  auto make_pages = [&](uint32_t end) {
    while (next_page < events.size()) {
      const TlEvent& e = events[next_page];
      uint32_t w0 = e.start + (uint32_t)e.cp - (uint32_t)e.backoff;
      int n = 1 << e.log2;
      uint32_t need = e.start + (uint32_t)(e.cp + n);
      if ((int32_t)(end - need) < 0) break;
      if (e.epoch != epoch_at(w0)) {
        stale_pages++;
        next_page++;
        continue;
      }
      check_fit(e);
      Page p;
      p.slot = e.slot;
      p.sym = e.sym;
      p.scs = e.scs;
      p.log2 = e.log2;
      p.n_prb = e.n_prb;
      p.epoch = e.epoch;
      p.first = w0;
      int thr = front_clip_thr(e.slot);
      if (thr > 0) {
        int count[4] = {0, 0, 0, 0};
        for (uint32_t i = e.start; i != need; i++)
          for (int a = 0; a < 4; a++)
            if (!vec[i].quiet && ((vec[i].clip >> a) & 1) && counts_for(next_page, i)) count[a]++;
        for (int a = 0; a < 4; a++)
          if (count[a] >= thr) p.clip |= 1 << a;
      }
      if (dropped.count({e.slot, e.sym})) {
        p.dropped = true;
      } else {
        std::vector<Cplx16> x[4];
        for (int a = 0; a < 4; a++) {
          x[a].resize(n);
          for (int i = 0; i < n; i++) x[a][i] = vec[w0 + i].s[a];
        }
        fft_page(x, e.log2, e.ramp, e.cpe, e.n_prb, p);
      }
      page_of[{e.slot, e.sym}] = (int)pages.size();
      pages.push_back(p);
      next_page++;
      advance((long)pages.size() - 1);
    }
  };

  // timeline state: running from a placement until a stop or flush, the first event of a
  // placement held until its lead point
  bool placed = false;
  bool leading = false;
  uint32_t lead_index = 0;
  int lead_sym = 0, lead_slot = 0;
  bool used[4] = {false, false, false, false};  // epochs placed since reset or flush
  size_t since_flush = 0;
  int64_t last_take = 0;
  size_t applied = 0;
  size_t next_est = 0;
  uint32_t rho = 0x8000;
  int w = cfg.cpml_win;
  int inputs = 0;

  // fi_fft and fi_cpml bounds, restarted by a flush
  Chain early, latest;
  latest.slow = true;
  latest.event_span = (640 + pace - 1) / pace + 2;
  latest.estimate_span = (1000 + pace - 1) / pace + 2;
  for (const FwAction& a : actions)
    if (a.pause) latest.pauses.push_back(a.at - 1);

  auto sv = [&]() -> uint32_t { return vec.empty() ? 0u : vec.back().index; };
  auto rel = [&](uint32_t index) -> int64_t { return (int64_t)sv() + (int32_t)(index - sv()); };

  // fi_ctrl applies an armed set in the cycle after the boundary of symbol 13, while this model
  // switches front.cfg at the event of symbol 0
  auto active = [&]() -> TopConfig {
    if (events.size() > since_flush && events.back().sym == 13) {
      auto it = cfg_at_slot.find((events.back().slot + 1) & 0xffff);
      if (it != cfg_at_slot.end()) return it->second;
    }
    return front.cfg;
  };

  // fi_ctrl measures the distance into the past with the smaller of the active and an armed size
  bool armed = false;
  int armed_log2 = 0;
  auto too_old = [&](uint32_t index) {
    int log2 = active().log2;
    if (armed) log2 = std::min(log2, armed_log2);
    return (int32_t)(sv() - index) >= (16 << log2);
  };

  // arrival of a late estimate at fi_loops, earliest and latest
  auto arrival = [&](size_t q, bool upper) {
    if (upper) return latest.late[q] ? latest.arrive[q] : early.arrive[q];
    return early.late[q] ? early.arrive[q] : latest.arrive[q];
  };
  auto may_be_late = [&](size_t q) { return early.late[q] || latest.late[q]; };

  auto announce = [&](const TlEvent& e, uint32_t due, bool follows) {
    if (e.slip) ingress.slip_at(e.start, e.slip < 0);
    if (front.conv_pending) {
      ingress.nco_at(e.start, front.conv_word);
      front.conv_pending = false;
    }
    if (front.nco_pending) {
      ingress.nco_at(e.start + (uint32_t)((1 << e.log2) + e.cp), front.issued);
      front.nco_pending = false;
    }
    events.push_back(e);
    announced.push_back(due);
    first_after.push_back(ingress.out_index);
    if (e.sym == 13) armed = false;
    int n = 1 << e.log2;
    int64_t start = rel(e.start);
    int64_t offset = (int64_t)ingress.out_index - inputs;
    for (Chain* c : {&early, &latest}) {
      c->offset = offset;
      c->add(rel(due), follows, start + e.cp - e.backoff, n, start - w, start + e.cp + w - 1);
    }
  };

  // the first event of a placement is due once sv_index reaches p - (N + cp)
  auto lead_check = [&]() {
    TopConfig c = active();
    int length = (1 << c.log2) + (cp_of(c.scs, lead_sym) << (c.log2 - 7));
    uint32_t lead = lead_index - (uint32_t)length;
    uint32_t now = sv();
    if ((int32_t)(now - lead) < 0) return;
    leading = false;
    front.cfg = c;
    w = c.cpml_win;
    announce(front.next_event(true, lead_index, lead_sym, lead_slot), now, false);
  };

  // Without the block's order of inputs, a late estimate is counted before a placement or a
  // record when it surely reached fi_loops before, and one that may have come on either side
  // cannot be told.
  auto count_late_before = [&](int64_t from) {
    size_t through = applied;
    for (size_t j = applied; j < estimates.size(); j++) {
      size_t q = (size_t)estimates[j].event - since_flush;
      if (estimates[j].late && arrival(q, true) < from) through = j + 1;
    }
    while (applied < through) front.apply(estimates[applied++]);
  };
  auto late_near = [&](int64_t from, int64_t to) {
    for (size_t q = 0; q < early.late.size(); q++)
      if (may_be_late(q) && arrival(q, false) <= to && arrival(q, true) >= from &&
          arrival(q, true) > last_take)
        late_unsure++;
  };

  auto take = [&](uint32_t index, int sym, int slot) {
    if (seen.empty()) {
      count_late_before(rel(sv()) + 1);
      late_near(rel(sv()) + 1, rel(sv()));
    }
    front.place();
    epoch_from.push_back({front.epoch, ingress.out_index});
    placed_at.push_back({front.epoch, ingress.out_index});
    used[front.epoch] = true;
    placed = true;
    leading = true;
    lead_index = index;
    lead_sym = sym;
    lead_slot = slot;
    last_take = rel(sv());
    lead_check();
  };
  auto place = [&]() {
    if (fw_nco) ingress.nco_now(cfg.nco_word);
    if (!place_valid) return;
    if (too_old(place_index)) refused++;
    else take(place_index, place_sym, place_slot);
  };

  if (fw_at == 0) place();
  size_t next_seen = 0, next_pilot = 0;
  size_t next_action = 0;

  // A GO waits while anything of the epoch that it would reuse may still be in the block, and a
  // later GO replaces it. An epoch not placed since reset or flush has nothing left, so such a
  // GO is taken at once. Otherwise the test gives the take as the block made it.
  bool pending = false;
  FwAction held;
  auto known_work = [&](int epoch) {
    uint32_t now = ingress.out_index;
    for (size_t k = since_flush; k < events.size(); k++) {
      const TlEvent& e = events[k];
      if (e.epoch != epoch) continue;
      uint32_t w0 = e.start + (uint32_t)e.cp - (uint32_t)e.backoff;
      uint32_t est_end = e.start + (uint32_t)(e.cp + w - 1 + (1 << e.log2));
      bool fft_open = (int32_t)(now - (w0 + (1u << e.log2))) < 0;
      if (fft_open || (int32_t)(now - est_end) <= 0) return true;
    }
    return false;
  };

  // TL_POS keeps the latest event after a stop, across a flush and while a placement waits for
  // its lead point
  auto probe = [&](const FwAction& a) {
    Probe p;
    p.take = a.take;
    p.reuse = pending ? (front.epoch + 1) & 3 : -1;
    p.known = pending && known_work(p.reuse);
    p.at = ingress.out_index;
    p.eq_beats = a.eq_beats;
    p.exact = a.exact;
    p.shown = !events.empty();
    if (p.shown) p.pos = (uint32_t)(events.back().sym & 15) | ((uint32_t)events.back().slot << 16);
    if (placed) p.pos |= 16u;
    if (pending) p.pos |= 32u;
    probes.push_back(p);
  };

  // estimates and pilot inputs in the order the block took them, where the test gives it
  auto serve_seen = [&](int n) {
    while (next_seen < seen.size() && seen[next_seen].first <= n) {
      int kind = seen[next_seen].second;
      if (kind == 0 || kind == 3) {
        // an estimate whose pulse came with a pilot input can be ordered only when it changes
        // no loop state
        if (applied >= estimates.size()) {
          order_error++;
        } else {
          const Estimate& est = estimates[applied++];
          if (kind == 3 && est.gate && (cfg.loop_en & 3)) ambiguous++;
          front.apply(est);
        }
      } else if (next_pilot < pilots.size()) {
        const PilotInput& in = pilots[next_pilot++];
        if (in.cfo_valid) front.apply_pilot(in.cfo, in.first, in.sym, in.slot, in.epoch);
        if (in.fpt_valid) front.apply_fpt(in.fpt, in.sym, in.slot, in.epoch);
      } else {
        order_error++;
      }
      next_seen++;
    }
  };

  for (int n = 0; n < vectors; n++) {
    if (fw_at > 0 && n == fw_at) place();

    // flushes and placements of the test, before this vector
    while (next_action < actions.size() && actions[next_action].at <= n) {
      const FwAction& a = actions[next_action++];
      if (a.base_word) {
        ingress.nco_now(front.base);
      } else if (a.flush) {
        ingress.flush(!a.quiet);
        front.flush();
        epoch_from.push_back({0, ingress.out_index});
        placed = false;
        leading = false;
        pending = false;
        for (bool& u : used) u = false;
        since_flush = events.size();
        next_est = events.size();
        applied = estimates.size();
        early.clear();
        latest.clear();
        rho = 0x8000;
      } else if (a.pause) {
        // with the samples paused and the block settled, fi_loops has every estimate made so far
        while (seen.empty() && applied < estimates.size()) front.apply(estimates[applied++]);
      } else if (a.read) {
        probe(a);
      } else if (a.stop) {
        placed = false;
        leading = false;
      } else if (a.arm) {
        armed = true;
        armed_log2 = a.log2;
      } else if (a.take) {
        if (!pending) continue;
        probe(a);
        pending = false;
        if (too_old(held.index)) {
          refused++;
          continue;
        }
        // a take read while the samples ran gives no vector for the catch-up
        bool paused = false;
        for (const FwAction& x : actions) paused = paused || (x.pause && x.at == a.at);
        if ((int32_t)(ingress.out_index - held.index) > 0 && !paused) late_takes++;
        take(held.index, held.sym, held.slot);
      } else if (pending || used[(front.epoch + 1) & 3]) {
        pending = true;
        held = a;
      } else if (too_old(a.index)) {
        refused++;
      } else {
        take(a.index, a.sym, a.slot);
      }
    }
    serve_seen((int)vec.size());
    uint32_t raw[4];
    for (int a = 0; a < 4; a++) raw[a] = wave.sample(a, n);
    in_index.push_back(ingress.out_index);
    ingress.input(raw);
    inputs++;
    // fi_search is held in reset while flush is high
    while (searched < vec.size()) {
      const Vector& v = vec[searched++];
      if (v.restart) search.reset(cfg.log2, cfg.scs, ssb_mix);
      if (!v.quiet) search.input(v);
      if (search_at > 0 && (int)searched == search_at) search.start(search_window);
    }
    if (vec.empty()) continue;
    uint32_t last = vec.back().index;
    if (placed && leading) lead_check();

    // next event once the start of the last announced symbol is seen
    while (placed && !leading && (int32_t)(last - events.back().start) >= 0) {
      size_t k = events.size();
      if (seen.empty()) {
        count_late_before(rel(last));
        while (applied < estimates.size() && (size_t)estimates[applied].event + 3 <= k)
          front.apply(estimates[applied++]);
      }
      const TlEvent& p = events.back();
      int sym = p.sym + 1, slot = p.slot;
      if (sym == 14) {
        sym = 0;
        slot = (slot + 1) & 0xffff;
      }
      uint32_t start = p.start + (uint32_t)((1 << p.log2) + p.cp);
      if (sym == 0) {
        auto it = cfg_at_slot.find(slot);
        if (it != cfg_at_slot.end()) {
          TopConfig c = it->second;
          front.cfg = c;
          w = c.cpml_win;
        }
      }
      announce(front.next_event(false, start, sym, slot), last, true);

      // the late count of a LOOPS record
      if (seen.empty() && sym == 13) late_near(rel(last), latest.ann.back());
    }

    // estimates whose window is complete, late ones once fi_cpml has passed them on
    while (next_est < events.size()) {
      const TlEvent& e = events[next_est];
      size_t q = next_est - since_flush;
      bool late = early.late[q];
      uint32_t end = e.start + (uint32_t)(e.cp + w - 1 + (1 << e.log2));
      int64_t ready = late ? early.pass[q] : rel(end);
      if ((int64_t)last < ready) break;
      Estimate est;
      if (late) {
        est.sym = e.sym;
        est.slot = e.slot;
        est.late = true;
        late_estimates++;
      } else {
        est = cpml_estimate(vec, e, w, rho, cfg.gate);
        rho = est.metric;
      }
      if (early.late[q] != latest.late[q]) late_unsure++;
      est.event = (int)next_est;
      est.epoch = e.epoch;
      est.drift = front.drift(est, e.slip);
      estimates.push_back(est);
      next_est++;
    }
    if (!seen.empty()) make_pages(last + 1);
  }
  uint32_t end = vec.empty() ? 0 : vec.back().index + 1;
  if (pending) untaken++;
  ingress.finish();
  serve_seen(INT32_MAX);

  // estimates that arrive after the last event still update the loops
  if (seen.empty())
    while (applied < estimates.size()) front.apply(estimates[applied++]);

  // pilot inputs reach the loops only through the order that the test recorded
  unordered = 0;
  if (seen.empty() && (cfg.loop_en & 3)) unordered = (int)pilots.size();
  make_pages(end);
  for (size_t k = 0; k < events.size(); k++) check_fit(events[k]);
  for (size_t j = 0; j < jobs.size(); j++)
    if (!fits[j]) unfit.push_back(jobs[j].tag);

  // ssb jobs
  ssb.clear();
  ssb_tag.clear();
  for (size_t j = 0; j < jobs.size(); j++) {
    const Job& job = jobs[j];
    if (job.type != 3 || !fits[j] || job.flushed) continue;
    const Page* pg[4];
    bool all = true;
    for (int s = 0; s < 4; s++) {
      auto it = page_of.find({job.slot, job.ssb_first + s});
      if (it == page_of.end() || pages[it->second].dropped) {
        all = false;
        break;
      }
      pg[s] = &pages[it->second];
    }
    if (!all) continue;
    ssb.push_back(ssb_job(job, pg));
    ssb_tag.push_back(job.tag);
  }

  // data symbols
  packets.clear();
  for (size_t j = 0; j < jobs.size(); j++) {
    const Job& job = jobs[j];
    if (job.type > 1 || !fits[j] || job.flushed) continue;

    // fi_eq gets work only from a reserved job, so a job whose first RS page never came waits
    if (job.estimates() > 0 && state[j] < 2) continue;
    for (int l = 0; l < 14; l++) {
      if (!((job.data_mask >> l) & 1)) continue;
      auto it = page_of.find({job.slot, l});
      if (it == page_of.end()) continue;
      std::vector<int> list = Chest::entry_list(job, l);
      std::vector<const Entry*> ents;
      bool failed = pages[it->second].dropped;
      // an entry whose RS symbol never had a page was never made
      for (int k : list) {
        ents.push_back(&entries[j][k]);
        failed = failed || entries[j][k].failed || !est_done[j][k];
      }
      bool isrs = (job.rs_mask >> l) & 1;
      Packet pk;
      pk.job = (int)j;
      pk.tag = job.tag;
      pk.sym = l;
      pk.page = it->second;
      if (failed) {
        pk.beats = equalize(job, l, true, &pages[it->second], true, nullptr, isrs);
      } else {
        TiOut ti = chest.interpolate(job, l, ents);
        pk.beats = equalize(job, l, true, &pages[it->second], false, &ti, isrs);
      }
      packets.push_back(pk);
    }
  }

  // Elements of the reused epoch's data symbols that had not left m_eq. fi_eq holds at most its
  // queue of 256 elements and what it has in flight, so beyond 512 one of their pages must
  // still have had its fi_eq reader.
  for (const Probe& p : probes) {
    bool must = p.known;
    if (p.reuse >= 0 && !must) {
      int64_t left = -(int64_t)p.eq_beats;
      for (const Packet& pk : packets) {
        const Page& pg = pages[pk.page];
        if (pg.epoch != p.reuse || pg.dropped || (int32_t)(pg.first - p.at) >= 0) continue;
        left += (int64_t)pk.beats.size() / std::max(1, jobs[pk.job].rank);
      }
      must = left > 512;
    }
    if (p.take) {
      if (must) early_takes++;
      continue;
    }
    uint32_t mask = p.exact && (p.shown || (p.pos & 16u)) ? 0xffff003fu : 0x30u;
    if (p.reuse >= 0 && !must) mask &= ~32u;
    tl_reads.push_back({p.pos, mask});
  }
}

}  // namespace fim
