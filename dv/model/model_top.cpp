#include <algorithm>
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

  // page of an event whose vectors are all in, clip flags from the symbol's own vectors. A page
  // that starts after the timeline was placed again belongs to no job.
  size_t next_page = 0;
  auto make_pages = [&](uint32_t end, bool final_pass) {
    while (next_page < events.size()) {
      const TlEvent& e = events[next_page];
      uint32_t w0 = e.start + (uint32_t)e.cp - (uint32_t)e.backoff;
      int n = 1 << e.log2;
      uint32_t need = final_pass ? w0 + (uint32_t)n : e.start + (uint32_t)(e.cp + n);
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
        for (uint32_t i = e.start; i != e.start + (uint32_t)(e.cp + n) && i < end; i++)
          for (int a = 0; a < 4; a++)
            if (!vec[i].quiet && ((vec[i].clip >> a) & 1)) count[a]++;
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

  // the placement event is announced before the first sample after it, and events follow until
  // a TL_STOP or flush
  bool placed = false;
  bool running = false;
  bool used[4] = {false, false, false, false};  // epochs placed since reset or flush
  auto take = [&](uint32_t index, int sym, int slot) {
    front.place();
    epoch_from.push_back({front.epoch, ingress.out_index});
    placed_at.push_back({front.epoch, ingress.out_index});
    events.push_back(front.next_event(true, index, sym, slot));
    used[front.epoch] = true;
    placed = true;
    running = true;
  };
  auto place = [&]() {
    if (fw_nco) ingress.nco_now(cfg.nco_word);
    if (place_valid) take(place_index, place_sym, place_slot);
  };

  if (fw_at == 0) place();
  size_t applied = 0;
  size_t next_est = 0;
  size_t next_seen = 0, next_pilot = 0;
  uint32_t rho = 0x8000;
  int w = cfg.cpml_win;
  size_t next_action = 0;

  // A GO waits while anything of the epoch that it would reuse may still be in the block, and a
  // later GO replaces it. An epoch not placed since reset or flush has nothing left, so such a
  // GO is taken at once. Otherwise the test gives the take as the block made it.
  bool pending = false;
  FwAction held;
  size_t since_flush = 0;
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
  auto probe = [&](const FwAction& a) {
    Probe p;
    p.take = a.take;
    p.reuse = pending ? (front.epoch + 1) & 3 : -1;
    p.known = pending && known_work(p.reuse);
    p.at = ingress.out_index;
    p.eq_beats = a.eq_beats;
    p.exact = a.exact;
    p.shown = placed && !events.empty();
    if (p.shown) p.pos = (uint32_t)(events.back().sym & 15) | ((uint32_t)events.back().slot << 16);
    if (p.shown && running) p.pos |= 16u;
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
        running = false;
        pending = false;
        for (bool& u : used) u = false;
        since_flush = events.size();
        next_est = events.size();
        applied = estimates.size();
        rho = 0x8000;
      } else if (a.stop) {
        running = false;
      } else if (a.pause) {
        // with the samples paused and the block settled, fi_loops has every estimate made so far
        while (seen.empty() && applied < estimates.size()) front.apply(estimates[applied++]);
      } else if (a.read) {
        probe(a);
      } else if (a.take) {
        if (!pending) continue;
        probe(a);
        if ((int32_t)(ingress.out_index - held.index) > 0) late_takes++;
        pending = false;
        take(held.index, held.sym, held.slot);
      } else if (pending || used[(front.epoch + 1) & 3]) {
        pending = true;
        held = a;
      } else {
        take(a.index, a.sym, a.slot);
      }
    }
    serve_seen((int)vec.size());
    uint32_t raw[4];
    for (int a = 0; a < 4; a++) raw[a] = wave.sample(a, n);
    in_index.push_back(ingress.out_index);
    ingress.input(raw);
    // fi_search is held in reset while flush is high
    while (searched < vec.size()) {
      const Vector& v = vec[searched++];
      if (v.restart) search.reset(cfg.log2, cfg.scs, ssb_mix);
      if (!v.quiet) search.input(v);
      if (search_at > 0 && (int)searched == search_at) search.start(search_window);
    }
    if (vec.empty() || !placed) continue;
    uint32_t last = vec.back().index;

    // next event once the start of the last announced symbol is seen
    while (running && (int32_t)(last - events.back().start) >= 0) {
      size_t k = events.size();
      while (seen.empty() && applied < estimates.size() &&
             (size_t)estimates[applied].event + 3 <= k)
        front.apply(estimates[applied++]);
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
      TlEvent e = front.next_event(false, start, sym, slot);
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
    }

    // estimates whose window is complete
    while (next_est < events.size()) {
      const TlEvent& e = events[next_est];
      uint32_t end = e.start + (uint32_t)(e.cp + w - 1 + (1 << e.log2));
      if ((int32_t)(last - end) < 0) break;
      Estimate est = cpml_estimate(vec, e, w, rho, cfg.gate);
      est.event = (int)next_est;
      est.epoch = e.epoch;
      rho = est.metric;
      est.drift = front.drift(est, e.slip);
      estimates.push_back(est);
      next_est++;
    }
    if (!seen.empty()) make_pages(last + 1, false);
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
  make_pages(end, true);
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
    uint32_t mask = p.exact && p.shown ? 0xffff003fu : 0x30u;
    if (p.reuse >= 0 && !must) mask &= ~32u;
    tl_reads.push_back({p.pos, mask});
  }
}

}  // namespace fim
