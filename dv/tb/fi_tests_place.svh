// timeline placed again while samples flow, with jobs on the first symbols of every placement
class fi_test_place extends fi_test_pdsch;
  int round = -1;
  int rounds;
  real paces[$];

  // placements after the first of a round: the symbol the GO falls in (waveform symbols
  // counted from slot 0), the samples of that symbol before the GO, the placed symbol and the
  // offset of its DMRS from it
  int go_symbol[$];
  int go_offset[$];
  int place_flat[$];
  int dmrs_offset[$];
  int place_slot[$];
  int job_tag[$];

  // placements off the waveform's symbol grid, by sample index: no jobs and no checks of their
  // symbols
  int go_index[$];
  longint place_index[$];
  bit on_grid[$];
  int go_reads[$];
  longint commit_cycle[$];
  int cp_hits;

  // slot numbers of placement k start at label_step * (k + 1), and a GO still pending after
  // pending_cycles with the samples stopped fails
  int label_step = 20;
  int pending_cycles = 20000;
  bit stop_on_stall = 0;

  int paused_at;
  bit [31:0] tl_values[$];
  bit [31:0] est_values[$];
  bit [31:0] metric_values[$];

  // model steps in order: 0 GO, 1 pause, 2 TL_POS read, 3 take, 4 TL_STOP, 5 arm
  int step_kind[$];
  int step_at[$];
  int step_arg0[$];
  int step_arg1[$];
  int step_arg2[$];

  function new(vif_t vif, string name);
    super.new(vif, name);
  endfunction

  function int cp_samples(int sym);
    int units = sym == 0 || (!scs && sym == 7) ? (scs ? 11 : 10) : 9;
    return (1 << log2) / 128 * units;
  endfunction

  function longint flat_start(int f);
    return symbol_start(f / 14, f % 14);
  endfunction

  function longint flat_mid(int f);
    return window_start(f / 14, f % 14) + (1 << log2) / 2;
  endfunction

  // jobs drawn at random as in place_random, or the fixed PDSCH and PDCCH pair
  virtual function bit drawn();
    return name == "place_random";
  endfunction

  virtual function int wave_slots();
    return place_flat[place_flat.size()-1] / 14 + 2;
  endfunction

  // the waveform holds a rank 1 or 2 PDSCH in every slot so that every CP estimate is gated.
  // Its DMRS lies at or after the first symbol of the placement in that slot.
  virtual function void configure();
    fi_desc d;
    int v;
    longint first_go;
    if (round < 0 || place_flat.size() == 0) return;
    jobs.delete();
    qm.delete();
    late_flag.delete();
    coef_addr.delete();
    coef_data.delete();
    log2 = 8;
    n_prb = 17;
    backoff = 3;
    loop_en = 1;
    if ($value$plusargs("loop_en=%d", v)) loop_en = v;
    check_front = 1;
    snr = 20.0;
    fading = 1;
    cfo_hz = 1500.0;
    place_sym = 0;
    nslots = wave_slots();
    first_go = on_grid[0] ? flat_start(go_symbol[0]) + go_offset[0] : longint'(go_index[0]);
    for (int sl = 0; sl < nslots; sl++) begin
      int k = -1;
      int rs = 2;
      int rank = 1;
      foreach (go_symbol[i]) if (on_grid[i] && place_flat[i] / 14 == sl) k = i;
      if (k >= 0) begin
        rs = place_flat[k] % 14 + dmrs_offset[k];
        rank = !drawn() ? 2 : 1 + int'(rng.range(0, 1));
      end
      d = pdsch(1, rank, 0, 14'(1 << rs), 0, k >= 0 && !drawn() ? 11 : 17);
      d.slot = 16'(sl);

      // A placement ends no job, so the job of slot 0 reads only the pages that start before the
      // first GO, and a slot whose jobs go on a placement gets none on the first timeline.
      if (sl == 0 && k < 0)
        for (int l = 0; l < 14; l++) if (window_start(0, l) >= first_go) d.data_mask[l] = 0;
      jobs.push_back(d);
      qm.push_back(4);
      late_flag.push_back(sl != 0 || k >= 0);
      // the fixed cases add a PDCCH whose DMRS lies in the first symbol of the placement
      if (k >= 0 && !drawn()) begin
        d = new;
        d.make_pdcch(14'(1 << (place_flat[k] % 14)), 11, 6);
        d.eqmode = `FI_EQ_MMSE;
        d.slot = 16'(sl);
        jobs.push_back(d);
        qm.push_back(2);
        late_flag.push_back(1);
      end
    end
    super.configure();
  endfunction

  // The GO falls 7 samples into the CP of symbol 7 of slot 3 at 12 cycles a sample, where
  // fi_fft and fi_cpml still hold the events of symbols 7 and 8. Symbol 9 is placed.
  function void plan_cr9();
    scs = 1;
    paces.push_back(12.0);
    go_symbol.push_back(3 * 14 + 7);
    go_offset.push_back(7);
    place_flat.push_back(3 * 14 + 9);
    dmrs_offset.push_back(1);
    on_grid.push_back(1);
  endfunction

  // off the grid the placed symbol number is kept in place_flat
  function void add_off_grid(int go, longint index, int sym = 0);
    go_symbol.push_back(0);
    go_offset.push_back(0);
    place_flat.push_back(sym);
    dmrs_offset.push_back(0);
    on_grid.push_back(0);
    go_index.push_back(go);
    place_index.push_back(index);
  endfunction

  function void add_on_grid(int sym, int offset, int f, int dmrs);
    go_symbol.push_back(sym);
    go_offset.push_back(offset);
    place_flat.push_back(f);
    dmrs_offset.push_back(dmrs);
    on_grid.push_back(1);
    go_index.push_back(0);
    place_index.push_back(0);
  endfunction

  // The first placement lies 600 samples in the past, its GO at the start of symbol 7 with
  // symbol 7 and later ones announced while fi_cpml still works on the old symbol 7, so that
  // four late estimates follow one on its way. The fourth placement after it reuses its epoch.
  function void plan_past();
    scs = 1;
    lead = 100;
    paces.push_back(3.0);
    add_off_grid(2022, 1422);
    add_on_grid(14 + 3, 100, 14 + 5, 1);
    add_on_grid(2 * 14 + 4, 10, 2 * 14 + 6, 1);
    add_on_grid(3 * 14 + 2, 200, 3 * 14 + 4, 1);
    add_on_grid(4 * 14 + 5, 30, 4 * 14 + 7, 1);
  endfunction

  // a placement 100,000 samples ahead, replaced 300 samples later by one at symbol 8 of slot 0
  function void plan_correct();
    scs = 1;
    log2 = 8;
    lead = 304;
    paces.push_back(3.0);
    add_off_grid(2000, 102000);
    add_on_grid(7, 2300 - int'(symbol_start(0, 7)), 8, 1);
  endfunction

  // one placement in each of slots 1 to 6, its GO in the CP or the body of a symbol with even
  // chance and uniform within it, the placed symbol two or three symbols later in that slot
  function void plan_random();
    scs = round % 2 == 0 ? 1 : 0;
    for (int k = 0; k < 6; k++) begin
      int sym = int'(rng.range(0, 8));
      int gap = int'(rng.range(2, 3));
      int cp = cp_samples(sym);
      int f = 14 * (k + 1) + sym + gap;
      go_symbol.push_back(14 * (k + 1) + sym);
      go_offset.push_back(rng.chance(50) ? int'(rng.range(0, cp - 1)) :
                          int'(rng.range(cp, cp + (1 << log2) - 1)));
      place_flat.push_back(f);
      dmrs_offset.push_back(int'(rng.range(0, 12 - f % 14 < 2 ? 12 - f % 14 : 2)));
      on_grid.push_back(1);
    end
    for (int k = 0; k < 8; k++) paces.push_back(2.9 + $itor(rng.range(0, 51)) / 10.0);
  endfunction

  function void add_step(int kind, int at, int arg0, int arg1, int arg2);
    step_kind.push_back(kind);
    step_at.push_back(at);
    step_arg0.push_back(arg0);
    step_arg1.push_back(arg1);
    step_arg2.push_back(arg2);
  endfunction

  // samples stopped and the block settled, so that the model can put the next step at an
  // exact vector
  task automatic pause_at(longint vectors);
    paused_at = int'(vectors);
    env.rx.run_to(vectors, 20 * paused_at + 10000);
    env.cycles(2000);
    add_step(1, paused_at, 0, 0, 0);
  endtask

  // From the fifth placement on a GO reuses an epoch, and the model holds it until the test
  // says where the block took it. With the samples stopped that is the paused vector.
  bit unconfirmed;
  task automatic read_tl(output bit [31:0] v);
    fw.rd(R_TL_POS, v);
    if (!v[5] && unconfirmed) begin
      add_step(3, paused_at, env.eq.beats.size(), 0, 0);
      unconfirmed = 0;
    end
    add_step(2, paused_at, env.eq.beats.size(), 1, 0);
    tl_values.push_back(v);
  endtask

  virtual task automatic before_go(int k);
  endtask

  task automatic place(int k);
    bit [31:0] v;
    int f = place_flat[k];
    int slot = label_step * (k + 1) + f / 14;
    int tag;
    int reads = 1;
    longint index = on_grid[k] ? flat_start(f) : place_index[k];
    fi_desc d;
    pause_at(on_grid[k] ? flat_start(go_symbol[k]) + go_offset[k] : longint'(go_index[k]));
    if (go_offset[k] < cp_samples(go_symbol[k] % 14)) cp_hits++;
    before_go(k);
    fw.wr(R_PLACE_INDEX, 32'(index));
    fw.wr(R_PLACE_POS, {16'(slot), 12'd0, 4'(f % 14)});
    fw.wr(R_PLACE_CMD, 32'd1);
    add_step(0, paused_at, int'(index), f % 14, slot);
    place_slot.push_back(slot);
    fi_log::info($sformatf(
                 "placement %0d: GO at index %0d, slot %0d symbol %0d at index %0d", k + 1,
                 paused_at, slot, f % 14, index));
    unconfirmed = 1;
    env.cycles(150);
    read_tl(v);
    for (int waited = 0; v[5] && waited < pending_cycles; waited += 1000) begin
      env.cycles(1000);
      read_tl(v);
      reads++;
    end
    go_reads.push_back(reads);
    if (v[5] && stop_on_stall)
      fi_log::fatal($sformatf(
                    "placement %0d: PLACE_PENDING still set %0d cycles after its GO at index %0d (TL_POS %08h)",
                    k + 1, 150 + 1000 * (reads - 1), paused_at, v));
    fi_log::check(!v[5], $sformatf(
                  "TL_POS %08h: placement %0d still pending with the block idle", v, k + 1));
    if (!on_grid[k]) begin
      est_values.push_back(0);
      metric_values.push_back(0);
      job_tag.push_back(-1);
      commit_cycle.push_back(0);
      return;
    end

    // the jobs of the placed slot that read its first symbols
    foreach (jobs[j]) begin
      if (int'(jobs[j].slot) != f / 14) continue;
      d = jobs[j].copy();
      d.slot = 16'(slot);
      for (int l = 0; l < f % 14; l++) d.data_mask[l] = 0;
      commit_job(d, CAUSE_NONE, tag);
      if (d.jtype == `FI_JOB_PDSCH) begin
        job_tag.push_back(tag);
        commit_cycle.push_back(longint'(vif.cycle));
      end
    end

    // the estimate of the placed symbol is the latest in the middle of the next window
    pause_at(flat_mid(f + 1));
    fw.rd(R_EST_POS, v);
    est_values.push_back(v);
    fw.rd(R_EST_METRIC, v);
    metric_values.push_back(v);
  endtask

  virtual task automatic model_setup();
    super.model_setup();
    foreach (step_kind[i])
      case (step_kind[i])
        0: fm_top_place_at(step_at[i], step_arg0[i], step_arg1[i], step_arg2[i]);
        1: fm_top_pause_at(step_at[i]);
        2: fm_top_read_at(step_at[i], step_arg0[i], step_arg1[i]);
        3: fm_top_take_at(step_at[i], step_arg0[i]);
        4: fm_top_stop_at(step_at[i]);
        default: fm_top_arm_at(step_at[i], step_arg0[i]);
      endcase
  endtask

  virtual function bit first_symbol_checked(int k);
    return on_grid[k];
  endfunction

  // the first symbol of every placement: its CP estimate, and its page as data on m_eq or as
  // the RS record of its DMRS
  task automatic check_first_symbols();
    foreach (place_flat[k]) begin
      int s = place_flat[k] % 14;
      int slot = place_slot[k];
      int model_est = 0;
      int beats = 0;
      int failed = 0;
      if (!first_symbol_checked(k)) continue;
      for (int e = 0; e < fm_top_nest(); e++)
        if (fm_top_est(e, 0) == s && fm_top_est(e, 1) == slot) model_est++;
      fi_log::check(model_est == 1, $sformatf(
                    "placement %0d: the model has %0d CP estimates of slot %0d symbol %0d",
                    k + 1, model_est, slot, s));
      fi_log::check((est_values[k] & 32'hffff000f) == {16'(slot), 12'd0, 4'(s)}, $sformatf(
                    "placement %0d: EST_POS %08h after symbol %0d of slot %0d, no CP estimate of it",
                    k + 1, est_values[k], s, slot));
      // a late estimate carries metric 0
      if (!drawn())
        fi_log::check(metric_values[k][18:0] != 0, $sformatf(
                      "placement %0d: EST_METRIC 0 after symbol %0d of slot %0d, its estimate late",
                      k + 1, s, slot));
      if (dmrs_offset[k] == 0 || !drawn()) begin
        bit found = 0;
        foreach (env.meas.records[r]) begin
          fi_record rec = env.meas.records[r];
          if (rec.rtype() == `FI_REC_RS && rec.word.size() == 6 && int'(rec.word[0][19:16]) == s &&
              int'(rec.word[1][15:0]) == slot)
            found = 1;
        end
        fi_log::check(found, $sformatf(
                      "placement %0d: no RS record of slot %0d symbol %0d, a DMRS symbol of its jobs",
                      k + 1, slot, s));
      end
      if (dmrs_offset[k] > 0) begin
        // a tag is reused only after its job ended, so the first packet of the tag and symbol
        // after the commit is that of the job
        foreach (env.eq.beats[b]) begin
          bit [31:0] user = env.eq.beats[b].user;
          if (env.eq.beats[b].cycle < commit_cycle[k]) continue;
          if (int'(user[21:18]) != job_tag[k] || int'(user[3:0]) != s) continue;
          beats++;
          if (user[24] || user[`FI_EQU_ABORT_LSB]) failed++;
          if (env.eq.beats[b].last) break;
        end
        fi_log::check(beats > 0 && failed == 0, $sformatf(
                      "placement %0d: slot %0d symbol %0d left m_eq with %0d beats, %0d failed",
                      k + 1, slot, s, beats, failed));
      end
    end
  endtask

  task automatic check_past_record();
    int model_word = -1;
    bit [31:0] word = 0;
    bit found = 0;
    for (int k = 0; k < fm_top_nloops() && model_word < 0; k++)
      if (fm_top_loops_word(k, 8) == place_slot[0]) model_word = fm_top_loops_word(k, 7);
    foreach (env.meas.records[r]) begin
      fi_record rec = env.meas.records[r];
      if (found || rec.rtype() != `FI_REC_LOOPS || rec.word.size() != 8) continue;
      if (int'(rec.word[0][31:16]) != place_slot[0]) continue;
      word = rec.word[7];
      found = 1;
    end
    fi_log::info($sformatf("LOOPS record of slot %0d: word 7 %08h, model %08h", place_slot[0],
                           word, model_word));
    fi_log::check(found && model_word == 32'h04000002 && word == 32'(model_word), $sformatf(
                  "LOOPS word 7 of slot %0d: %08h, model %08h, want 04000002", place_slot[0],
                  word, model_word));
  endtask

  task automatic check_round(int len);
    model_setup();
    foreach (acc_jobs[j]) begin
      for (int n = 0; n < 24; n++) fm_top_desc(n, int'(acc_jobs[j].word(n)));
      fm_top_commit(acc_tags[j]);
    end
    note_drops();
    fi_model_run(len);
    fi_log::info($sformatf("round %0d: %0d pages, %0d m_eq beats, %0d CP estimates", round,
                           fm_top_npages(), sb.total_expected(), fm_top_nest()));
    fi_log::check(sb.total_expected() > 0, "the model expects no output");

    // The last region of the first placement ended two slots before the GO of the fifth, whose
    // epoch it reuses, and none of its pages had a reader, so nothing of that epoch is left and
    // the GO must be taken at once: PLACE_PENDING reads 0 at the first read, 150 cycles on.
    if (name == "place_past")
      fi_log::check(go_reads.size() == 5 && go_reads[4] == 1, $sformatf(
                    "placement 5 reusing the epoch of the placement into the past was not taken within 150 cycles (%0d reads)",
                    go_reads.size() == 5 ? go_reads[4] : -1));

    // Nothing of the placement far ahead may reach fi_fft, and the corrected one gets every page.
    if (name == "place_correct") expect_reg(R_CNT_PAGE_DROP, 0, 32'hffffffff, "CNT_PAGE_DROP");

    // The first LOOPS record of the placement into the past counts its four late estimates and
    // the dropped estimates of old symbols 6 and 7 (design review, placement rules).
    if (name == "place_past") check_past_record();

    // before the record checks, which take the records they compare
    check_first_symbols();
    compare_front();
    check_rs_records();
    compare_pbch(env.pbch, env.meas);
    sb.compare(env.eq);
    check_job_records();
    fi_log::check(fm_top_nreads() == tl_values.size(), $sformatf(
                  "%0d TL_POS reads, model %0d", tl_values.size(), fm_top_nreads()));
    foreach (tl_values[k]) begin
      bit [31:0] want;
      bit [31:0] mask;
      if (k >= fm_top_nreads()) break;
      want = 32'(fm_top_tl_read(k, 0));
      mask = 32'(fm_top_tl_read(k, 1));
      fi_log::check((tl_values[k] & mask) == (want & mask), $sformatf(
                    "TL_POS read %0d: %08h, model %08h (mask %08h)", k, tl_values[k], want, mask));
    end
  endtask

  task automatic clear_round();
    env.rx.stop();
    env.eq.clear();
    env.pbch.clear();
    env.meas.clear();
    env.rx.reset_counts();
    acc_jobs.delete();
    acc_tags.delete();
    acc_outcome.delete();
    fw.forget_staging();
    step_kind.delete();
    step_at.delete();
    step_arg0.delete();
    step_arg1.delete();
    step_arg2.delete();
    tl_values.delete();
    est_values.delete();
    metric_values.delete();
    go_index.delete();
    place_index.delete();
    on_grid.delete();
    go_reads.delete();
    go_symbol.delete();
    go_offset.delete();
    place_flat.delete();
    dmrs_offset.delete();
    place_slot.delete();
    job_tag.delete();
    commit_cycle.delete();
    paces.delete();
    unconfirmed = 0;
    drop_count = 0;
    sb = new;
  endtask

  task automatic run_round();
    int len;
    if (name == "place_cp_cr9") plan_cr9();
    else if (name == "place_past") plan_past();
    else if (name == "place_correct") plan_correct();
    else plan_random();
    configure();
    build_wave(len);
    env.rx.wave_len = len;
    env.rx.pace = paces[0];
    env.eq.ready_pct = 100;
    paused_at = -1;
    setup_dut();
    foreach (place_flat[k]) begin
      if (k + 1 < paces.size()) env.rx.pace = paces[k+1];
      place(k);
    end
    if (paces.size() > place_flat.size() + 1) env.rx.pace = paces[place_flat.size()+1];
    env.rx.run_to(len, 20 * len + 10000);
    drain();
    check_round(len);
  endtask

  task run();
    rounds = name == "place_random" ? 4 : 1;
    for (int r = 0; r < rounds; r++) begin
      round = r;
      clear_round();
      run_round();
    end
    if (name == "place_random")
      fi_log::info($sformatf("%0d placements at random points, %0d of them in a CP", 6 * rounds,
                             cp_hits));
  endtask
endclass
