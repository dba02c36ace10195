// firmware step of a random slot plan, run at a sample index of lane 0
localparam int STEP_COMMIT = 0;
localparam int STEP_RELEASE = 1;
localparam int STEP_ARM = 2;
localparam int STEP_FLUSH = 3;

class fi_step;
  longint at;
  int kind;
  int job;
endclass

// several slots of randomly mixed jobs at a small FFT size, with random backpressure, against
// the model beat for beat and record for record
class fi_test_random extends fi_test_pdsch;
  fi_rand_chan chan;
  fi_rand_job plan[$];
  fi_step steps[$];
  int ahead;
  bit polling;
  bit pressing;
  bit calm;

  // numerology change
  int change_slot;
  int new_n_prb;
  int new_backoff;
  bit armed;

  // flush and new placement
  int flush_slot;
  int replace_slot;
  longint flush_at;
  bit flushed;
  fi_desc pre_jobs[$];
  int pre_tags[$];
  int pre_done[$];
  fi_beat pre_beats[$];
  fi_record pre_records[$];

  // plan index of the HOLD of each held slot, and the block's tag of every planned job
  int hold_tag[int];
  int planned_tag[$];
  int refused_late;
  int refused_full;
  int refused_unfit;

  // order in which fi_loops took estimates and pilot inputs
  longint left[$];
  int seen_vector[$];
  int seen_kind[$];

  function new(vif_t vif, string name);
    super.new(vif, name);
  endfunction

  virtual function void configure();
  endfunction

  function bit is_variant(string v);
    return name == {"random_", v};
  endfunction

  // numerology and channel of the seed
  bit open_loop;
  function void plan_numerology();
    int usable[5] = '{17, 34, 68, 136, 273};
    log2 = rng.chance(60) ? 8 : 9;
    scs = log2 == 9 && rng.chance(30) ? 0 : 1;
    n_prb = rng.range(log2 == 8 ? 8 : 20, usable[log2-8]);
    nslots = log2 == 8 ? rng.range(5, 8) : rng.range(4, 5);
    backoff = rng.range(0, 6);
    lead = rng.range(300, 900);
    ahead = rng.range(1, 2);

    open_loop = is_variant("flush");
    chan = new;
    chan.scs_hz = scs ? 30000.0 : 15000.0;
    chan.fft_log2 = log2;
    chan.span = nslots * ((1 << log2) * 14 + (1 << log2) / 128 * (9 * 14 + 2));
    if (!chan.randomize() with {
          cfo_kind inside {[CFO_NONE : CFO_COARSE]};
          local::open_loop -> loop_en == 0;
          !local::scs -> cfo_kind != CFO_COARSE;
        })
      fi_log::error("channel scenario could not be solved");
    fading = chan.fading;
    snr = $itor(chan.snr_db);
    delay_spread = $itor(chan.spread_ns);
    doppler = $itor(chan.doppler_hz);
    cfo_hz = chan.cfo_hz;
    sco_ppm = chan.sco_ppm;
    delay = chan.delay;
    nco_word = chan.nco_word;
    loop_en = chan.loop_en;
    carrier_step = rng.chance(30) ? chan.carrier_step : 0;
    clip_thr = chan.clip_thr;
    if (chan.clip) begin
      clip_start = lead + chan.clip_at;
      clip_len = chan.clip_len;
      clip_gain_db = $itor(chan.clip_gain_db);
    end
    narrow_channel();
  endfunction

  // plusargs that take one impairment out of a failing seed
  function void narrow_channel();
    int v;
    if ($value$plusargs("clip=%d", v) && v == 0) begin
      clip_start = -1;
      clip_thr   = 0;
    end
    if ($value$plusargs("loop_en=%d", v)) loop_en = v;
    if ($value$plusargs("fading=%d", v)) fading = v;
    if ($value$plusargs("sco=%d", v) && v == 0) sco_ppm = 0.0;
    if ($value$plusargs("cfo=%d", v) && v == 0) begin
      cfo_hz   = 0.0;
      nco_word = 0;
    end
  endfunction

  // loaded frequency sets (cubic and parabolic shapes) and time weights for both Wiener sets
  function void plan_coefficients();
    for (int mu = 0; mu < 24; mu++) begin
      real x = $itor(mu) / 24.0;
      real a[4] = '{
          -x * x * x / 6.0 + x * x / 2.0 - x / 3.0,
          x * x * x / 2.0 - x * x - x / 2.0 + 1.0,
          -x * x * x / 2.0 + x * x / 2.0 + x,
          x * x * x / 6.0 - x / 6.0
      };
      real b[4] = '{
          0.5 * x * x - 0.5 * x,
          -0.5 * x * x - 0.5 * x + 1.0,
          -0.5 * x * x + 1.5 * x,
          0.5 * x * x - 0.5 * x
      };
      for (int t = 0; t < 4; t++) begin
        coef_addr.push_back(4 * mu + t);
        coef_data.push_back($rtoi(a[t] * 16384.0 + (a[t] < 0 ? -0.5 : 0.5)) & 16'hffff);
        coef_addr.push_back(256 + 4 * mu + t);
        coef_data.push_back($rtoi(b[t] * 16384.0 + (b[t] < 0 ? -0.5 : 0.5)) & 16'hffff);
      end
    end
    for (int set = 0; set < 2; set++)
    for (int k = 0; k < 9; k++) begin
      coef_addr.push_back(256 * set + 128 + k);
      coef_data.push_back(16384 + 1024 * k + 512 * set);
    end
    for (int set = 0; set < 2; set++)
    for (int l = 0; l < 14; l++)
    for (int pos = 0; pos < 4; pos++) begin
      coef_addr.push_back(2048 + 64 * set + 4 * l + pos);
      coef_data.push_back(set == 0 ? (pos == 0 ? 640 : 128) : (pos < 2 ? 512 : 0));
    end
  endfunction

  // one job of a slot; the test draws the cover dimensions and the class solves the rest, with
  // kernel, PRB count and equalizer mode taken in turn so that their crosses fill evenly
  int draws;
  function fi_rand_job draw_job(int kind, int sl, int when, int carrier, int room);
    fi_rand_job j = new;
    bit plain = $test$plusargs("plain");
    int rank = kind == 0 ? rng.range(1, 4) : 1;
    int mode = (draws + int'(seed)) % 3;
    int kern = (draws + int'(seed)) % 6;
    int size = (draws / 6 + int'(seed)) % 4;
    int tm = rng.range(0, 2);
    bit ex = rng.chance(40);
    bit two = kind == 0 && rng.chance(25) && !$test$plusargs("single");
    int bund = rng.range(0, 4);
    int side = rng.range(0, 3);
    int count = size == 0 ? 1 : size == 1 ? 2 : size == 2 ? rng.range(3, 7) : rng.range(8, carrier);
    int start = side == 0 ? 0 : side == 1 ? carrier - count : rng.range(0, carrier - count);
    bit ok;
    draws++;
    if (side == 3) count = carrier;
    if (side == 3) start = 0;
    if (!j.randomize() with {
          kind == local::kind;
          slot == sl;
          commit_at == when;
        })
      fi_log::error("job could not be solved");
    j.desc.n_prb = carrier;
    ok = j.desc.randomize() with {
      jtype == local::kind;
      slot == sl;
      local::kind <= 2 -> rank == local::rank && eqmode == mode && kernel == kern &&
          tmode == tm && extrap == ex && dbl == two && bundle == bund && prb_start == start &&
          prb_count == local::count;
      nid1v -> nid1 == j.cell_nid1;
      local::kind <= 2 -> $countones(est_mask) <= room;
      local::plain && local::kind == 0 -> fcc && offset == 0 &&
          ((!pat && spacing == 2 && gstep == 1 && ngroup == 2) ||
           (pat && spacing == 6 && gstep == 2 && ngroup == 3));
      local::plain && local::kind == 1 -> spacing == 4 && offset == 1 && ngroup == 1;
      local::plain && local::kind == 2 -> spacing == 4 && ngroup == 1;
    };
    if (!ok)
      ok = j.desc.randomize() with {
        jtype == local::kind;
        slot == sl;
        nid1v -> nid1 == j.cell_nid1;
        local::kind <= 2 -> $countones(est_mask) <= room;
      };
    if (!ok) fi_log::error($sformatf("descriptor of kind %0d could not be solved", kind));
    j.committed = j.desc.to_desc();
    return j;
  endfunction

  function void add_job(fi_rand_job j);
    plan.push_back(j);
    jobs.push_back(j.committed);
    qm.push_back(j.qm);
    late_flag.push_back(j.commit_at != COMMIT_EARLY);
    if (j.kind == 3) begin
      fi_ssb_burst b = new;
      b.slot  = j.slot;
      b.first = int'(j.committed.ssb_first);
      b.sc0   = int'(j.committed.kssb);
      b.nid1  = j.cell_nid1;
      b.nid2  = int'(j.committed.nid2);
      b.lmax  = j.committed.lmax8 ? 8 : 4;
      b.i_ssb = j.ssb_index % b.lmax;
      b.n_hf  = j.half_frame;
      bursts.push_back(b);
    end
  endfunction

  function void add_step(longint at, int kind, int job);
    fi_step s = new;
    s.at   = at;
    s.kind = kind;
    s.job  = job;
    steps.push_back(s);
  endfunction

  // The estimates of two neighbouring slots are kept within the six entries, because a job that
  // waits for entries is reserved when fi_eq is done with older data symbols. That depends on m_eq
  // backpressure, and the model cannot predict the fi_ls order that follows.
  function void plan_slots();
    int used_before = 0;
    for (int sl = 0; sl < nslots; sl++) begin
      int used = 0;
      int carrier = change_slot > 0 && sl >= change_slot && rng.chance(80) ? new_n_prb : n_prb;
      bit held = sl >= 1 && sl < nslots - 1 && rng.chance(hold_pct);
      bit ssb = 0;
      int count = rng.range(1, max_jobs);
      fi_rand_job late[$];
      if (flushed_slot(sl)) continue;
      if (held) begin
        fi_rand_job h = draw_job(4, sl, sl < 2 ? COMMIT_EARLY : COMMIT_AHEAD, carrier, 0);
        h.desc.rs_mask = 14'h3fff;
        h.committed.rs_mask = 16'h3fff;
        add_job(h);
        hold_tag[sl] = plan.size() - 1;
      end
      for (int k = 0; k < count; k++) begin
        int roll = rng.range(0, 99);
        int kind = roll < 50 ? 0 : roll < 70 ? 1 : roll < 80 ? 2 : roll < 90 ? 3 : 4;
        int when = sl < 2 ? COMMIT_EARLY : COMMIT_AHEAD;
        fi_rand_job j;
        if (kind == 3 && (ssb || carrier < 20)) kind = 0;
        if (kind == 3) ssb = 1;
        if (held && kind <= 2) when = COMMIT_HELD;
        if (kind <= 2 && used_before + used >= 6) continue;
        j = draw_job(kind, sl, when, carrier, 6 - used_before - used);
        if (kind <= 2) used += j.committed.estimates();
        if (when == COMMIT_HELD) late.push_back(j);
        else add_job(j);
      end
      used_before = used;

      // held jobs go in by first RS symbol, so that the block triggers them in page order
      late.sort(x) with (x.committed.first_symbols() & -x.committed.first_symbols());
      foreach (late[i]) add_job(late[i]);
    end
  endfunction

  function bit flushed_slot(int sl);
    return flush_slot > 0 && sl > flush_slot && sl < replace_slot;
  endfunction

  function void plan_steps();
    foreach (plan[j]) begin
      fi_rand_job p = plan[j];
      int sl = p.slot;
      case (p.commit_at)
        COMMIT_AHEAD: begin
          // jobs after a flush are committed once the timeline is placed again
          if (flush_slot > 0 && sl >= replace_slot) add_step(flush_at + 1, STEP_COMMIT, j);
          else
            add_step(window_start(sl - ahead, rng.range(0, 10)) + rng.range(0, 100), STEP_COMMIT,
                     j);
        end
        COMMIT_HELD:
        add_step(window_start(sl, rng.range(1, 6)) + rng.range(0, 100), STEP_COMMIT, j);
        default: ;
      endcase
      if (p.kind == 4)
        add_step(window_start(
                 sl, hold_tag.exists(sl) && hold_tag[sl] == j ? rng.range(8, 13) : rng.range(2, 13)
                 ), STEP_RELEASE, j);
    end
    if (change_slot > 0) add_step(window_start(change_slot - 1, rng.range(2, 10)), STEP_ARM, 0);
    if (flush_slot > 0) add_step(flush_at, STEP_FLUSH, 0);
    steps.sort(s) with (s.at);
  endfunction

  // the seed's whole plan; +max_jobs and +hold_pct narrow a failing seed down
  int max_jobs = 5;
  int hold_pct = 25;
  function void plan_test();
    void'($value$plusargs("max_jobs=%d", max_jobs));
    void'($value$plusargs("hold_pct=%d", hold_pct));
    check_front  = 1;
    check_settle = 0;
    plan_numerology();
    if (is_variant("numerology")) begin
      change_slot = rng.range(2, nslots - 1);
      new_n_prb   = rng.range(8, n_prb - 1);
      new_backoff = rng.range(0, 6);
    end
    if (is_variant("flush")) begin
      nslots = log2 == 8 ? 7 : 5;
      flush_slot = rng.range(1, 2);
      replace_slot = flush_slot + 2;
      flush_at = window_start(flush_slot, rng.range(0, 12)) + rng.range(0, 200);
    end
    plan_coefficients();
    plan_slots();
    plan_steps();
    fi_log::info($sformatf(
                 "N %0d scs %0d prb %0d slots %0d backoff %0d lead %0d, %s",
                 1 << log2,
                 scs,
                 n_prb,
                 nslots,
                 backoff,
                 lead,
                 chan.describe()
                 ));
    foreach (plan[j])
    fi_log::info($sformatf(
                 "job %0d commit %0d qm %0d: %s eq %0d k %0d t %0d x %0d b %0d",
                 j,
                 plan[j].commit_at,
                 plan[j].qm,
                 jobs[j].describe(),
                 jobs[j].eqmode,
                 jobs[j].kernel,
                 jobs[j].tmode,
                 jobs[j].extrap,
                 jobs[j].bundle
                 ));
    if (change_slot > 0)
      fi_log::info(
          $sformatf(
          "carrier of %0d PRBs, backoff %0d from slot %0d", new_n_prb, new_backoff, change_slot));
    if (flush_slot > 0)
      fi_log::info($sformatf("flush in slot %0d, placement on slot %0d", flush_slot, replace_slot));
  endfunction

  // carrier against which a job of a slot is checked when it starts
  function int carrier_of(int sl);
    return change_slot > 0 && sl >= change_slot ? new_n_prb : n_prb;
  endfunction

  function bit fits(fi_desc d, int carrier);
    if (d.is_rs_job()) return int'(d.prb_start) + int'(d.prb_count) <= carrier;
    if (d.jtype == `FI_JOB_SSB) return int'(d.kssb) + 240 <= 12 * carrier;
    return 1;
  endfunction

  // commit of a planned job; FULL waits and tries again, LATE and PRB are accepted where the
  // plan makes them possible
  task automatic commit_planned(int j);
    fi_desc d = jobs[j];
    int tries = 0;
    forever begin
      bit [1:0] resp;
      bit [31:0] q;
      bit [31:0] pos;
      int tag;
      int cause;
      fw.rd(R_QUEUE, q);
      if (q[4:0] >= 16 && !rng.chance(30) && tries < 200) begin
        env.cycles(rng.range(100, 400));
        tries++;
        continue;
      end
      fw.commit(d, resp, tag, cause);
      if (resp == RESP_OKAY) begin
        int outcome = OUT_DONE;
        fi_log::check(d.cause(n_prb, 0) == CAUSE_NONE, $sformatf(
                      "job %0d accepted against the rule check: %s", j, d.describe()));
        if (d.jtype == `FI_JOB_HOLD) outcome = -1;
        else if (!fits(d, carrier_of(int'(d.slot)))) outcome = OUT_UNFIT;
        acc_jobs.push_back(d);
        acc_tags.push_back(tag);
        acc_outcome.push_back(outcome);
        planned_tag[j] = tag;
        return;
      end
      fi_log::check(resp == RESP_SLVERR, $sformatf("commit of job %0d: bresp %0d", j, resp));
      if (cause == CAUSE_FULL && tries < 200) begin
        refused_full++;
        env.cycles(rng.range(100, 400));
        tries++;
        continue;
      end
      if (cause == CAUSE_LATE) begin
        fw.rd(R_TL_POS, pos);
        fi_log::check(pos[31:16] >= d.slot, $sformatf(
                      "job %0d of slot %0d refused late at TL_POS %08h", j, d.slot, pos));
        if (plan[j].commit_at == COMMIT_HELD && hold_tag.exists(plan[j].slot))
          fi_log::check(planned_tag[hold_tag[plan[j].slot]] < 0, $sformatf(
                        "job %0d refused late under the HOLD of its slot", j));
        refused_late++;
        return;
      end
      if (cause == CAUSE_PRB && armed && !fits(d, new_n_prb)) begin
        refused_unfit++;
        return;
      end
      fi_log::error($sformatf("commit of job %0d refused with cause %0d: %s", j, cause, d.describe()
                    ));
      return;
    end
  endtask

  // the block's tags of the planned jobs, for the steps that name them
  task automatic release_hold(int j);
    bit [1:0] resp;
    if (planned_tag[j] < 0) return;
    fw.axil.write(R_HOLD_RELEASE, 32'(planned_tag[j]), resp);
    fi_log::check(resp == RESP_OKAY, $sformatf("release of HOLD job %0d refused", j));
  endtask

  task automatic arm_change();
    bit [1:0] resp;
    fw.wr(R_SH_NUMER, fw.numer(scs, log2, new_n_prb));
    fw.wr(R_SH_BACKOFF, 32'(new_backoff));
    fw.arm(resp);
    fi_log::check(resp == RESP_OKAY, "arm of the new carrier refused");
    armed = 1;
  endtask

  // flush under traffic, then a new placement two slots on
  // the outputs are released a while after the flush write, because the flush waits for m_eq
  // and m_pbch and a read during it is not answered before it ends
  task automatic flush_and_replace();
    bit [31:0] q;
    bit [1:0] resp;
    int waited = 0;
    longint start;
    fw.axil.write(R_CTRL, 32'd1, resp);
    fi_log::check(resp == RESP_OKAY, "flush write refused");
    env.cycles(rng.range(50, 1500));
    calm = 1;
    env.eq.hold_until = 0;
    env.pbch.hold_until = 0;
    env.meas.hold_until = 0;
    env.backpressure(100);
    start = longint'(vif.cycle);
    env.axil.timeout = 100000;
    fw.rd(R_STATE, q);
    fw.rd(R_STATE, q);
    env.axil.timeout = 5000;
    fi_log::check(!q[0], "STATE.FLUSHING still set after the flush");
    fi_log::info($sformatf("flush over %0d cycles after the outputs were released",
                           longint'(vif.cycle) - start));
    do begin
      env.cycles(200);
      waited += 200;
      fw.rd(R_QUEUE, q);
    end while (q[4:0] != 0 && waited < 20000);
    fi_log::check(q[4:0] == 0, $sformatf("%0d tags in use after the flush", q[4:0]));
    env.cycles(3000);
    foreach (acc_jobs[j]) begin
      pre_jobs.push_back(acc_jobs[j]);
      pre_tags.push_back(acc_tags[j]);
      pre_done.push_back(0);
    end
    pre_beats   = env.eq.beats;
    pre_records = env.meas.records;
    env.eq.beats.delete();
    env.meas.records.delete();
    env.meas.arrived.delete();
    env.pbch.beats.delete();
    acc_jobs.delete();
    acc_tags.delete();
    acc_outcome.delete();
    flushed = 1;
    fw.wr(R_PLACE_INDEX, 32'(replace_index()));
    fw.wr(R_PLACE_POS, {16'(replace_slot), 16'd0});
    fw.wr(R_PLACE_CMD, 32'd1);
    calm = 0;
  endtask

  function longint replace_index();
    return window_start(replace_slot, 0) + backoff - (1 << log2) / 128 * (scs ? 11 : 10);
  endfunction

  task automatic actions();
    jobs_reset_tags();
    foreach (acc_jobs[j])
      for (int k = 0; k < jobs.size(); k++)
        if (jobs[k] == acc_jobs[j]) planned_tag[k] = acc_tags[j];
    polling  = 1;
    pressing = 1;
    fork
      record_vectors();
      observe();
      poll();
      press();
    join_none
    foreach (steps[i]) begin
      at_sample(steps[i].at);
      if (flushed && steps[i].kind <= STEP_RELEASE && jobs[steps[i].job].slot < replace_slot)
        continue;
      case (steps[i].kind)
        STEP_COMMIT: commit_planned(steps[i].job);
        STEP_RELEASE: release_hold(steps[i].job);
        STEP_ARM: arm_change();
        default: flush_and_replace();
      endcase
    end
    polling = 0;
  endtask

  // status reads for the cover points, which the bus monitor samples
  task automatic poll();
    bit [31:0] v;
    while (polling) begin
      fw.rd(R_STATE, v);
      fw.rd(R_QUEUE, v);
      fw.rd(R_JOB_STATE, v);
      fw.rd(R_RESOURCES, v);
      fw.rd(R_TL_POS, v);
      env.cycles(rng.range(300, 1500));
    end
  endtask

  function int count_kind(int kind);
    int n = 0;
    foreach (seen_kind[i]) if (seen_kind[i] == kind) n++;
    return n;
  endfunction

  task automatic record_vectors();
    forever begin
      @(posedge vif.aclk);
      if (vif.aresetn && vif.sv_valid) left.push_back(longint'(vif.cycle));
    end
  endtask

  // vectors that had left fi_ingress by the cycle of a pulse. An input of fi_loops waits for an
  // event whose trigger vector left in that cycle or earlier, and a vector is on sv about ten
  // cycles after s_rx took it, so the count of taken beats would misorder them.
  function int vectors_left(longint pulse);
    int lo = 0;
    int hi = left.size();
    while (lo < hi) begin
      int mid = (lo + hi) / 2;
      if (left[mid] <= pulse) lo = mid + 1;
      else hi = mid;
    end
    return lo;
  endfunction

  // Only the status bits read are cleared, so that a pulse of the other kind raises irq_event
  // again. An estimate that came with a pilot input in the same cycle is kind 3.
  task automatic observe();
    bit [31:0] mask = (32'd1 << EVT_EST) | (32'd1 << EVT_PILOT);
    bit [31:0] v;
    fw.wr(R_EVT_STATUS, mask);
    fw.wr(R_EVT_ENABLE, mask);
    forever begin
      longint pulse;
      int vector;
      while (!vif.irq_event) @(posedge vif.aclk);
      pulse = longint'(vif.cycle) - 2;
      fw.rd(R_EVT_STATUS, v);
      v &= mask;
      fw.wr(R_EVT_STATUS, v);
      vector = vectors_left(pulse);
      if (v[EVT_EST]) begin
        seen_vector.push_back(vector);
        seen_kind.push_back(v[EVT_PILOT] ? 3 : 0);
      end
      if (v[EVT_PILOT]) begin
        seen_vector.push_back(vector);
        seen_kind.push_back(1);
      end
      repeat (3) @(posedge vif.aclk);
    end
  endtask

  task automatic check_order();
    fi_log::info($sformatf(
                 "%0d estimates and %0d fi_ls pilot work items taken, model %0d and %0d",
                 count_kind(0) + count_kind(3),
                 count_kind(1),
                 fm_top_reg(9),
                 fm_top_npilots()
                 ));
    fi_log::check(fm_top_order_error() == 0 && fm_top_ambiguous() == 0, $sformatf(
                  "%0d gated estimates too close to a pilot input to order", fm_top_ambiguous()));
    fi_log::check(fm_top_order_error() == 0, "the block took inputs that the model had not produced");
    fi_log::check(count_kind(1) == fm_top_npilots(), "pilot work items differ from the model");
    fi_log::check(count_kind(0) + count_kind(3) == fm_top_reg(9), "estimates differ from the model");
  endtask

  // random ready levels and hold-off windows on the three outputs; m_meas is held only briefly
  // so that its record FIFO does not overflow
  task automatic press();
    while (pressing) begin
      longint now = longint'(vif.cycle);
      if (calm) begin
        env.cycles(200);
        continue;
      end
      env.eq.ready_pct   = rng.range(30, 100);
      env.pbch.ready_pct = rng.range(30, 100);
      env.meas.ready_pct = rng.range(60, 100);
      if (rng.chance(25)) env.eq.hold_until = now + rng.range(100, 3000);
      if (rng.chance(40)) env.pbch.hold_until = now + rng.range(20, 3000);
      if (rng.chance(15)) env.meas.hold_until = now + rng.range(20, 120);
      env.cycles(rng.range(1000, 5000));
    end
    env.backpressure(100);
  endtask

  virtual task automatic model_setup();
    super.model_setup();
    if (change_slot > 0)
      fm_top_cfg_at(change_slot, new_n_prb, new_backoff, int'(carrier_step), clip_thr);
    if (flushed) fm_top_place(int'(replace_index()), 0, replace_slot);
    if (loop_en & 3) foreach (seen_vector[i]) fm_top_seen(seen_vector[i], seen_kind[i]);

    // an SSB job that lost one of its symbols ends FAILED
    foreach (acc_jobs[j]) begin
      if (acc_jobs[j].jtype != `FI_JOB_SSB) continue;
      foreach (env.meas.records[i]) begin
        fi_record r = env.meas.records[i];
        if (r.rtype() == `FI_REC_JOB && r.word.size() == 3 && r.tag() == acc_tags[j] &&
            (r.word[2][29:16] & (16'hf << acc_jobs[j].ssb_first)) != 0 && acc_outcome[j] == OUT_DONE)
          acc_outcome[j] = OUT_FAILED;
      end
    end
  endtask

  task run();
    plan_test();
    pressing = 0;
    if (is_variant("reset")) reset_phase();
    super.run();
    pressing = 0;
    polling  = 0;
    // the model counts estimates and pilot inputs only while a loop takes them
    if (loop_en & 3) check_order();
    if (flush_slot > 0) check_before_flush();
    check_drops();
    expect_reg(R_CNT_LANE_ERR, 0, 32'hffffffff, "CNT_LANE_ERR");
    expect_reg(R_RESOURCES, 0, 32'hffffffff, "RESOURCES after the traffic");
    expect_reg(R_STATE, {13'd0, 3'd6, 16'd0}, 32'h00070000, "STATE free entries");
    fi_log::info($sformatf(
                 "%0d jobs accepted, %0d refused late, %0d full refusals, %0d refused for the new carrier",
                 acc_jobs.size(),
                 refused_late,
                 refused_full,
                 refused_unfit
                 ));
  endtask

  // m_meas is held off only briefly, so a record can be lost only as a PAGE_DROP error record
  // that finds the record of its code still waiting
  task automatic check_drops();
    bit [31:0] pages;
    bit [31:0] lost;
    int seen = 0;
    foreach (pre_records[i]) if (fi_rec_check::is_error(pre_records[i], ERRREC_PAGE_DROP)) seen++;
    foreach (env.meas.records[i])
      if (fi_rec_check::is_error(env.meas.records[i], ERRREC_PAGE_DROP)) seen++;
    fw.rd(R_CNT_PAGE_DROP, pages);
    fw.rd(R_CNT_MEAS_DROP, lost);
    fi_log::check(
        lost == pages - 32'(seen), $sformatf(
        "CNT_MEAS_DROP %0d with %0d page drops and %0d PAGE_DROP records", lost, pages, seen));
    if (pages > 0) fi_log::info($sformatf("%0d pages dropped", pages));
  endtask

  // traffic cut by a reset at a random point, then the whole plan again from the first sample
  task automatic reset_phase();
    int len;
    build_wave(len);
    env.rx.wave_len = len;
    setup_dut();
    env.rx.run_to(window_start(rng.range(1, 2), rng.range(0, 13)) + rng.range(0, 300), 20 * len);
    repeat (rng.range(0, 3)) @(posedge vif.aclk);
    env.rx.stop();
    vif.aresetn <= 1'b0;
    env.cycles(rng.range(1, 10));
    env.eq.clear();
    env.pbch.clear();
    env.meas.clear();
    env.rx.reset_counts();
    acc_jobs.delete();
    acc_tags.delete();
    acc_outcome.delete();
    fw.forget_staging();
    jobs_reset_tags();
  endtask

  function void jobs_reset_tags();
    planned_tag.delete();
    foreach (jobs[j]) planned_tag.push_back(-1);
  endfunction

  // m_eq before the flush: every whole packet equals the model's, and a job that ended before
  // the flush has all of them
  task automatic check_before_flush();
    int taken[int];
    int expected[int][$];
    int next_record[int];
    fi_beat pkt[$];
    fm_top_reset();
    fm_top_config(scs, log2, n_prb, backoff, int'(carrier_step), int'(nco_word), 10);
    fm_top_loops(loop_en, int'(loop_gain[15:0]), int'(loop_gain[31:16]), 8, 32'he666);
    fm_top_clip_thr(clip_thr);
    fm_top_place(lead, 0, 0);
    foreach (coef_addr[i]) fm_top_coef(coef_addr[i], coef_data[i]);
    foreach (pre_jobs[j]) begin
      if (pre_jobs[j].jtype == `FI_JOB_HOLD) continue;
      for (int n = 0; n < 24; n++) fm_top_desc(n, int'(pre_jobs[j].word(n)));
      fm_top_commit(pre_tags[j]);
    end
    foreach (pre_records[i]) begin
      fi_record r = pre_records[i];
      if (fi_rec_check::is_error(r, ERRREC_PAGE_DROP))
        fm_top_drop(int'(r.word[1][15:0]), int'(r.word[1][19:16]));
    end
    fi_model_run(env.rx.wave_len);
    for (int k = 0; k < fm_top_npackets(); k++) expected[fm_top_packet(k)&15].push_back(k);

    // one status record per job, DONE or FLUSHED, records of a reused tag in commit order
    foreach (pre_jobs[j]) begin
      int t = pre_tags[j];
      int n = 0;
      fi_record r = null;
      if (!next_record.exists(t)) next_record[t] = 0;
      foreach (pre_records[i]) begin
        if (pre_records[i].rtype() != `FI_REC_JOB || pre_records[i].tag() != t) continue;
        if (n == next_record[t]) r = pre_records[i];
        n++;
      end
      next_record[t]++;
      if (r == null) begin
        fi_log::error($sformatf("no job record for tag %0d around the flush", t));
        continue;
      end
      pre_done[j] = int'(r.word[0][23:20]) == OUT_DONE;
      fi_log::check(pre_done[j] || int'(r.word[0][23:20]) == OUT_FLUSHED, $sformatf(
                    "job record of tag %0d around the flush: %08h", t, r.word[0]));
    end

    foreach (pre_beats[i]) begin
      pkt.push_back(pre_beats[i]);
      if (!pre_beats[i].last) continue;
      if (!pre_beats[i].user[`FI_EQU_ABORT_LSB]) begin
        int tag = int'(pkt[0].user[21:18]);
        if (!taken.exists(tag)) taken[tag] = 0;
        if (!expected.exists(tag) || taken[tag] >= expected[tag].size())
          fi_log::error($sformatf("m_eq packet of tag %0d before the flush not expected", tag));
        else sb.check_packet(pkt, expected[tag][taken[tag]]);
        taken[tag]++;
      end
      pkt.delete();
    end
    foreach (pre_jobs[j]) begin
      int t = pre_tags[j];
      int got = taken.exists(t) ? taken[t] : 0;
      if (pre_done[j] && expected.exists(t))
        fi_log::check(got == expected[t].size(), $sformatf(
                      "tag %0d ended before the flush with %0d of %0d data symbols",
                      t,
                      got,
                      expected[t].size()
                      ));
    end
  endtask
endclass

// descriptors that break one commit rule each, between accepted ones, against the rule check
class fi_test_commit_random extends fi_reg_test;
  function new(vif_t vif, string name);
    super.new(vif, name);
  endfunction

  task run();
    fi_rand_desc good = new;
    fi_rand_bad bad = new;
    fi_record errs[$];
    int causes[$];
    int types[$];
    int seen[40];
    int used = 0;
    int order[$];
    start_clean();
    foreach (seen[i]) seen[i] = 0;

    // every rule once in a random order, with accepted descriptors between them
    for (int r = RULE_TYPE; r <= RULE_LAST; r++) order.push_back(r);
    for (int k = 0; k < 14; k++) order.push_back(RULE_NONE);
    for (int k = order.size() - 1; k > 0; k--) begin
      int m = rng.range(0, k);
      int swap = order[k];
      order[k] = order[m];
      order[m] = swap;
    end

    foreach (order[k]) begin
      fi_desc d;
      bit [1:0] resp;
      int tag;
      int cause;
      int want;
      int rule = order[k];
      if (rule != RULE_NONE) begin
        bad.n_prb = 273;
        if (!bad.randomize() with {rule == local::rule;}) begin
          fi_log::error($sformatf("rule %0d could not be broken alone", rule));
          continue;
        end
        d = bad.to_desc();
      end else begin
        good.n_prb = 273;
        if (!good.randomize()) begin
          fi_log::error("good descriptor could not be solved");
          continue;
        end
        d = good.to_desc();
      end
      want = used >= 16 ? CAUSE_FULL : rule_cause(rule);
      fi_log::check(d.cause(273, used) == want, $sformatf(
                    "rule %0d: the rule check gives cause %0d, expected %0d for %s",
                    rule,
                    d.cause(
                        273, used
                    ),
                    want,
                    d.describe()
                    ));
      seen[rule]++;
      fw.commit(d, resp, tag, cause);
      if (want == CAUSE_NONE) begin
        fi_log::check(resp == RESP_OKAY && tag == used, $sformatf(
                      "commit %0d of %s: bresp %0d tag %0d, expected OKAY tag %0d",
                      k,
                      d.describe(),
                      resp,
                      tag,
                      used
                      ));
        used++;
      end else begin
        fi_log::check(resp == RESP_SLVERR && cause == want, $sformatf(
                      "commit %0d breaking rule %0d: bresp %0d cause %0d, expected cause %0d (%s)",
                      k,
                      rule,
                      resp,
                      cause,
                      want,
                      d.describe()
                      ));
        causes.push_back(want);
        types.push_back(int'(d.jtype));
      end
      if (used == 16 && rng.chance(40)) begin
        fw.flush();
        env.cycles(300);
        used = 0;
      end
    end
    records(`FI_REC_ERROR, errs, 300);
    fi_log::check(errs.size() == causes.size(), $sformatf(
                  "%0d COMMIT records for %0d refusals", errs.size(), causes.size()));
    foreach (errs[i])
      if (i < causes.size())
        fi_log::check(fi_rec_check::is_error(errs[i], ERRREC_COMMIT
                      ) && int'(errs[i].word[1][20:16]) == causes[i] &&
                          int'(errs[i].word[1][26:24]) == types[i],
                      $sformatf(
                      "COMMIT record %0d: %08h %08h, expected cause %0d type %0d",
                      i,
                      errs[i].word[0],
                      errs[i].word.size() > 1 ? errs[i].word[1] : 0,
                      causes[i],
                      types[i]
                      ));
    expect_reg(R_CNT_REFUSED, 32'(causes.size()), 32'hffffffff, "CNT_REFUSED");
    for (int r = 0; r <= RULE_LAST; r++)
      if (seen[r] > 0) fi_log::info($sformatf("rule %0d broken %0d times", r, seen[r]));
  endtask
endclass

// status read while two jobs of four estimates compete for the entries and eight HOLD jobs of
// slot 1 fill the queue and keep its pages into slot 2; then flushes and resets in the quiet
// states, for the cover points that need them
class fi_test_status_cover extends fi_test_pdsch;
  bit polling;

  function new(vif_t vif, string name);
    super.new(vif, name);
  endfunction

  virtual function void configure();
    fi_desc d;
    nslots = 3;
    d = pdsch(1, 2, 0, 14'h0924, 0, 8);
    d.tmode = `FI_TIME_WIENER;
    d.tset = 1;
    jobs.push_back(d);
    qm.push_back(4);
    d = pdsch(2, 1, 0, 14'h0924, 8, 9);
    d.tmode = `FI_TIME_LINEAR;
    jobs.push_back(d);
    qm.push_back(4);
    for (int l = 0; l < 14; l++)
    for (int pos = 0; pos < 4; pos++) begin
      coef_addr.push_back(2048 + 64 + 4 * l + pos);
      coef_data.push_back(pos == 0 ? 700 : 108);
    end
    for (int k = 0; k < 8; k++) begin
      d = new;
      d.make_hold(14'h3fff);
      d.slot = 1;
      jobs.push_back(d);
      qm.push_back(2);
    end
    super.configure();
  endfunction

  task automatic poll();
    bit [31:0] v;
    while (polling) begin
      fw.rd(R_STATE, v);
      fw.rd(R_QUEUE, v);
      fw.rd(R_JOB_STATE, v);
      fw.rd(R_RESOURCES, v);
      fw.rd(R_TL_POS, v);
      env.cycles(rng.range(100, 400));
    end
  endtask

  task automatic actions();
    bit [1:0] resp;
    polling = 1;
    fork
      poll();
    join_none
    at_sample(window_start(2, 8));
    foreach (acc_jobs[j]) begin
      if (acc_jobs[j].jtype != `FI_JOB_HOLD) continue;
      fw.axil.write(R_HOLD_RELEASE, 32'(acc_tags[j]), resp);
      fi_log::check(resp == RESP_OKAY, $sformatf("release of HOLD tag %0d refused", acc_tags[j]));
    end
  endtask

  task run();
    bit [31:0] v;
    fi_record errs[$];
    bit [1:0] resp;
    super.run();
    polling = 0;

    // an error record held on m_meas for 400 cycles
    env.meas.records.delete();
    env.meas.hold = 1;
    fw.axil.read(16'h0030, v, resp);
    env.cycles(400);
    env.meas.hold = 0;
    records(`FI_REC_ERROR, errs, 200);
    fi_log::check(errs.size() == 1 && fi_rec_check::is_error(errs[0], ERRREC_BUS), $sformatf(
                  "%0d error records after an unmapped read with m_meas held", errs.size()));

    // flushes with the timeline placed, with nothing at all and with a search running
    env.cycles(2500);
    fw.flush();
    fw.flush();
    fw.wr(R_SRCH_WINDOW, 32'd4000);
    fw.wr(R_CTRL, 32'd2);
    fw.flush();

    // resets with a search running and with the timeline placed
    fw.wr(R_CTRL, 32'd2);
    env.reset(4);
    env.cycles(2);
    fw.wr(R_PLACE_INDEX, 32'd100);
    fw.wr(R_PLACE_CMD, 32'd1);
    env.reset(4);
    env.cycles(2);
    fw.rd(R_QUEUE, v);
    fi_log::check(v == 0, $sformatf("QUEUE %08h after the resets", v));
  endtask
endclass
