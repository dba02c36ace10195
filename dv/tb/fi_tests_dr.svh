// directed cases of the design review, each against the model

// a PDSCH decided late in its own slot is committed under a HOLD job
class fi_test_hold_late extends fi_test_pdsch;
  function new(vif_t vif, string name);
    super.new(vif, name);
  endfunction

  virtual function void configure();
    fi_desc d;
    nslots = 3;
    d = pdsch(1, 1, 0, 14'h0004, 0, 17);
    d.slot = 0;
    jobs.push_back(d);
    qm.push_back(4);
    late_flag.push_back(0);
    d = new;
    d.make_hold(14'h3fff);
    d.slot = 1;
    jobs.push_back(d);
    qm.push_back(2);
    late_flag.push_back(0);
    d = pdsch(1, 2, 0, 14'h0004, 0, 17);
    d.slot = 1;
    jobs.push_back(d);
    qm.push_back(6);
    late_flag.push_back(1);
    d = pdsch(1, 1, 0, 14'h0008, 2, 10);
    d.slot = 2;
    jobs.push_back(d);
    qm.push_back(4);
    late_flag.push_back(1);
    super.configure();
  endfunction

  task automatic actions();
    int tag;
    // slot 1 has started: the held job is taken, a job of slot 0 is late
    at_sample(window_start(1, 6));
    commit_job(jobs[2], CAUSE_NONE, tag);
    commit_job(jobs[0], CAUSE_LATE, tag);
    env.cycles(rng.range(100, 2000));
    fw.wr(R_HOLD_RELEASE, 32'(acc_tags[1]));
    // slot 2 without a HOLD is refused once its first symbol started
    at_sample(window_start(2, 1));
    commit_job(jobs[3], CAUSE_LATE, tag);
    expect_reg(R_ERR_STATUS, 32'd1 << ERR_COMMIT_LATE, 32'd1 << ERR_COMMIT_LATE, "COMMIT_LATE");
  endtask
endclass

// commits one cycle before, in and after the start of the page they need
class fi_test_commit_race extends fi_test_pdsch;
  int offsets[8] = '{-6, -4, -2, -1, 0, 1, 2, 4};

  function new(vif_t vif, string name);
    super.new(vif, name);
  endfunction

  virtual function void configure();
    nslots = 9;
    for (int sl = 1; sl < 9; sl++) begin
      fi_desc d = pdsch(1, 1, 0, 14'h0004, 0, 17);
      d.slot   = 16'(sl);
      d.eqmode = `FI_EQ_MMSE;
      jobs.push_back(d);
      qm.push_back(4);
      late_flag.push_back(1);
    end
    super.configure();
  endfunction

  task automatic actions();
    int accepted = 0;
    int refused = 0;
    foreach (jobs[j]) begin
      bit [1:0] resp;
      bit [31:0] v;
      int sl = int'(jobs[j].slot);
      // the descriptor is staged early so that only the commit write meets the page start
      at_sample(window_start(sl, 0) - 200);
      fw.stage(jobs[j]);
      at_sample(window_start(sl, 0) + offsets[j%8]);
      repeat (rng.range(0, 2)) @(posedge vif.aclk);
      fw.axil.write(R_COMMIT, 32'd0, resp);
      fw.rd(R_COMMIT, v);
      if (resp == RESP_OKAY) begin
        acc_jobs.push_back(jobs[j]);
        acc_tags.push_back(int'(v[3:0]));
        acc_outcome.push_back(OUT_DONE);
        accepted++;
      end else begin
        fi_log::check(v[20:16] == CAUSE_LATE, $sformatf(
                      "race commit refused with cause %0d", v[20:16]));
        refused++;
      end
    end
    fi_log::info($sformatf(
                 "%0d commits accepted and %0d refused around page starts", accepted, refused));
  endtask

  // no page or entry leaks: only the page of a window that the stopped samples left open may
  // still be busy
  task run();
    bit [31:0] v;
    super.run();
    fw.rd(R_PAGE_FREE, v);
    fi_log::check($countones(v[17:0]) >= 17, $sformatf("PAGE_FREE %05h after the traffic", v));
    expect_reg(R_STATE, {13'd0, 3'd6, 16'd0}, 32'h00070000, "STATE free entries");
    expect_reg(R_RESOURCES, 0, 32'hffffffff, "RESOURCES after the traffic");
  endtask
endclass

// flush while m_eq is held off, then a new placement and job
class fi_test_flush_holdoff extends fi_test_pdsch;
  int replace_slot = 2;

  function new(vif_t vif, string name);
    super.new(vif, name);
  endfunction

  virtual function void configure();
    nslots = 4;
    for (int sl = 0; sl < 4; sl++) begin
      fi_desc d = pdsch(1, 2, 0, 14'h0004, 0, 17);
      d.slot = 16'(sl);
      jobs.push_back(d);
      qm.push_back(6);
      late_flag.push_back(sl == 3);
    end
    super.configure();
  endfunction

  task automatic actions();
    bit [1:0] resp;
    int tag;
    longint place;
    env.eq.hold = 1;
    at_sample(window_start(1, 8));
    fw.axil.write(R_CTRL, 32'd1, resp);
    fi_log::check(resp == RESP_OKAY, "flush write refused");
    env.cycles(rng.range(50, 500));
    fi_log::check(vif.rx_tready == 4'd0, "s_rx taken while the flush waits for m_eq");
    fi_log::check(!vif.awready && !vif.arready, "axi4-lite taken while flushing");
    env.eq.hold = 0;
    foreach (acc_outcome[j]) acc_outcome[j] = OUT_FLUSHED;

    // new placement on slot 3 and one new job
    place = window_start(3, 0) + backoff - (1 << log2) / 128 * 11;
    fw.wr(R_PLACE_INDEX, 32'(place));
    fw.wr(R_PLACE_POS, {16'd3, 16'd0});
    fw.wr(R_PLACE_CMD, 32'd1);
    commit_job(jobs[3], CAUSE_NONE, tag);
    expect_reg(R_EVT_STATUS, 32'd1 << EVT_FLUSH_DONE, 32'd1 << EVT_FLUSH_DONE, "FLUSH_DONE");
  endtask

  // the model sees only what follows the flush
  virtual task automatic model_setup();
    super.model_setup();
    fm_top_place(int'(window_start(3, 0) + backoff - (1 << log2) / 128 * 11), 0, 3);
  endtask

  task run();
    super.run();
    fi_log::check(sb.aborted > 0, "no aborted packet closed the flushed job");
  endtask
endclass

// m_eq held off long enough that the ring overflows across an RS symbol
class fi_test_page_overflow extends fi_test_pdsch;
  function new(vif_t vif, string name);
    super.new(vif, name);
  endfunction

  virtual function void configure();
    nslots = 3;
    for (int sl = 0; sl < 3; sl++) begin
      fi_desc d = pdsch(1, 1, 0, 14'h0204, 0, 17);
      d.slot  = 16'(sl);
      d.tmode = `FI_TIME_LINEAR;
      jobs.push_back(d);
      qm.push_back(4);
    end
    super.configure();
  endfunction

  task automatic actions();
    env.eq.hold = 1;
    at_sample(window_start(2, 3));
    env.eq.hold = 0;
  endtask

  task run();
    bit [31:0] v;
    super.run();
    fi_log::check(drop_count > 0, "the ring never overflowed");
    fw.rd(R_CNT_PAGE_DROP, v);
    fi_log::check(v == 32'(drop_count), $sformatf(
                  "CNT_PAGE_DROP %0d, %0d drop records", v, drop_count));
    expect_reg(R_ERR_STATUS, 32'd1 << ERR_PAGE_DROP, 32'd1 << ERR_PAGE_DROP, "PAGE_DROP");
  endtask
endclass

// a smaller carrier armed under traffic, queued jobs that no longer fit are retired
class fi_test_numerology extends fi_test_pdsch;
  function new(vif_t vif, string name);
    super.new(vif, name);
  endfunction

  virtual function void configure();
    nslots = 4;
    for (int sl = 0; sl < 4; sl++) begin
      fi_desc d = pdsch(1, 1, 0, 14'h0004, 0, 12);
      d.slot = 16'(sl);
      jobs.push_back(d);
      qm.push_back(4);
      if (sl >= 2) begin
        d = pdsch(1, 1, 0, 14'h0004, 0, 17);
        d.slot = 16'(sl);
        jobs.push_back(d);
        qm.push_back(4);
      end
    end
    super.configure();
  endfunction

  task automatic actions();
    bit [1:0] resp;
    at_sample(window_start(1, 4));
    fw.wr(R_SH_NUMER, fw.numer(scs, log2, 12));
    fw.wr(R_SH_BACKOFF, 32'd5);
    fw.arm(resp);
    fi_log::check(resp == RESP_OKAY, "arm under traffic refused");
    foreach (acc_jobs[j])
      if (acc_jobs[j].slot >= 2 && acc_jobs[j].prb_count > 12) acc_outcome[j] = OUT_UNFIT;
  endtask

  virtual task automatic model_setup();
    super.model_setup();
    fm_top_cfg_at(2, 12, 5, int'(carrier_step), clip_thr);
  endtask

  task run();
    super.run();
    expect_reg(R_CNT_RETIRED, 32'd2, 32'hffffffff, "CNT_RETIRED");
    expect_reg(R_ACT_NUMER, fw.numer(scs, log2, 12), 32'h01ff00f1, "ACT_NUMER");
    fi_log::check(fm_top_nunfit() == 2, "model retires a different number of jobs");
  endtask
endclass

// arms before, in and after the boundary decision, and an inconsistent arm
class fi_test_arm_boundary extends fi_test_pdsch;
  function new(vif_t vif, string name);
    super.new(vif, name);
  endfunction

  virtual function void configure();
    nslots = 4;
    for (int sl = 0; sl < 4; sl++) begin
      fi_desc d = pdsch(1, 1, 0, 14'h0004, 0, 12);
      d.slot = 16'(sl);
      jobs.push_back(d);
      qm.push_back(4);
    end
    super.configure();
  endfunction

  task automatic actions();
    bit [ 1:0] resp;
    bit [31:0] v;
    // well ahead of the boundary: applies from slot 2
    at_sample(window_start(1, 3));
    fw.wr(R_SH_BACKOFF, 32'd6);
    fw.arm(resp);
    fi_log::check(resp == RESP_OKAY, "arm refused");
    fw.rd(R_STATE, v);
    fi_log::check(v[3], "STATE.ARMED not set while waiting for the boundary");
    fw.wr(R_SH_BACKOFF, 32'd1);
    // the same set again around the decision of slot 2, wherever it lands
    at_sample(window_start(2, 12) - 8 + rng.range(0, 16));
    fw.wr(R_SH_BACKOFF, 32'd6);
    fw.arm(resp);
    fi_log::check(resp == RESP_OKAY, "arm around the boundary refused");
    // inconsistent: backoff beyond the cyclic prefix
    fw.wr(R_SH_BACKOFF, 32'd200);
    fw.arm(resp);
    fi_log::check(resp == RESP_SLVERR, "inconsistent arm taken");
    fw.wr(R_SH_BACKOFF, 32'd6);
    at_sample(window_start(3, 5));
    expect_reg(16'h0144, 32'd6, 32'hff, "ACT_BACKOFF");
    fw.rd(R_STATE, v);
    fi_log::check(!v[3], "STATE.ARMED still set two boundaries later");
  endtask

  virtual task automatic model_setup();
    super.model_setup();
    fm_top_cfg_at(2, n_prb, 6, int'(carrier_step), clip_thr);
  endtask
endclass

// a test restarted by reset in the middle of its traffic
class fi_test_reset_jobs extends fi_test_pdsch;
  function new(vif_t vif, string name);
    super.new(vif, name);
  endfunction

  virtual function void configure();
    nslots = 2;
    for (int sl = 0; sl < 2; sl++) begin
      fi_desc d = pdsch(1, 2, 0, 14'h0004, 0, 17);
      d.slot = 16'(sl);
      jobs.push_back(d);
      qm.push_back(6);
    end
    super.configure();
  endfunction

  task run();
    int len;
    build_wave(len);
    env.rx.wave_len = len;
    setup_dut();
    env.rx.run_to(window_start(1, rng.range(0, 13)), 20 * len);
    repeat (rng.range(0, 3)) @(posedge vif.aclk);
    env.rx.stop();
    vif.aresetn <= 1'b0;
    env.cycles(rng.range(1, 10));
    env.eq.clear();
    env.meas.clear();
    env.rx.reset_counts();
    acc_jobs.delete();
    acc_tags.delete();
    acc_outcome.delete();
    fw.forget_staging();
    // the whole scenario again from the first sample
    super.run();
  endtask
endclass

// a timing drift chosen so that a slip or insert falls on the first sample of a DMRS symbol's CP
class fi_test_slip_dmrs extends fi_test_pdsch;
  function new(vif_t vif, string name);
    super.new(vif, name);
  endfunction

  virtual function void configure();
    nslots = 4;
    check_front = 1;
    loop_en = 2;
    loop_gain = {16'h1f01, 16'h1f1f};
    snr = 25.0;
    fading = 0;
    for (int sl = 0; sl < 4; sl++) begin
      fi_desc d = pdsch(1, 1, 0, 14'h0004, 0, 17);
      d.slot   = 16'(sl);
      d.eqmode = `FI_EQ_MMSE;
      jobs.push_back(d);
      qm.push_back(4);
    end
    super.configure();
  endfunction

  task run();
    int len;
    bit found = 0;
    // the model picks the drift before the block sees any sample
    for (int k = 0; k < 40 && !found; k++) begin
      sco_ppm = (k % 2 ? -1.0 : 1.0) * (80.0 + 10.0 * (k / 2));
      delay   = 0.3 + 0.05 * k;
      build_wave(len);
      model_setup();
      foreach (jobs[j]) begin
        for (int n = 0; n < 24; n++) fm_top_desc(n, int'(jobs[j].word(n)));
        fm_top_commit(j);
      end
      fi_model_run(len);
      for (int sl = 1; sl < nslots; sl++) if (fm_top_slip_at(sl, 2) != 0) found = 1;
    end
    fi_log::check(found, "no drift in the list slips at a DMRS symbol");
    fi_log::info($sformatf("drift of %.0f ppm, delay %.2f samples", sco_ppm, delay));
    super.run();
  endtask
endclass

// flush while the timeline and both loops run on live samples, then a new placement
class fi_test_flush_front extends fi_test_pdsch;
  function new(vif_t vif, string name);
    super.new(vif, name);
  endfunction

  virtual function void configure();
    nslots  = 4;
    loop_en = 3;
    cfo_hz  = 3000.0;
    delay   = 0.7;
    for (int sl = 0; sl < 4; sl++) begin
      fi_desc d = pdsch(1, 1, 0, 14'h0004, 0, 17);
      d.slot = 16'(sl);
      jobs.push_back(d);
      qm.push_back(4);
      late_flag.push_back(1);
    end
    super.configure();
  endfunction

  task automatic actions();
    bit [1:0] resp;
    bit [31:0] v;
    bit [31:0] pos;
    int flush_cycles = 0;
    at_sample(window_start(1, rng.range(0, 13)) + rng.range(0, 200));
    fork
      begin
        // cycles with s_rx held off from the write on
        int n = 0;
        while (vif.rx_tready != 4'd0 && n < 200) begin
          @(posedge vif.aclk);
          n++;
        end
        while (vif.rx_tready == 4'd0 && flush_cycles < 10000) begin
          @(posedge vif.aclk);
          flush_cycles++;
        end
      end
      begin
        fw.axil.write(R_CTRL, 32'd1, resp);
      end
    join
    fi_log::check(resp == RESP_OKAY, "flush write refused");
    fi_log::check(flush_cycles >= 4 && flush_cycles < 10000, $sformatf(
                  "s_rx held off for %0d cycles by the flush", flush_cycles));
    fw.rd(R_STATE, v);
    fi_log::check(!v[0] && !v[1], $sformatf("STATE %08h after the flush", v));
    expect_reg(R_EVT_STATUS, 32'd1 << EVT_FLUSH_DONE, 32'd1 << EVT_FLUSH_DONE, "FLUSH_DONE");
    expect_reg(R_SH_LOOP_EN, 32'd3, 32'h3, "SH_LOOP_EN kept through the flush");
    // the timeline runs again from a new placement
    fw.wr(R_PLACE_INDEX, 32'(window_start(3, 0) + backoff - (1 << log2) / 128 * 11));
    fw.wr(R_PLACE_POS, {16'd3, 16'd0});
    fw.wr(R_PLACE_CMD, 32'd1);
    at_sample(window_start(3, 6));
    fw.rd(R_TL_POS, pos);
    fi_log::check(pos[4] && pos[31:16] == 16'd3 && pos[3:0] >= 4'd5, $sformatf(
                  "TL_POS %08h after the new placement", pos));
  endtask

  task run();
    int len;
    build_wave(len);
    env.rx.wave_len = len;
    setup_dut();
    actions_done = 0;
    fork
      begin
        actions();
        actions_done = 1;
      end
    join_none
    env.rx.run_to(len, 20 * len + 10000);
    wait (actions_done);
    expect_reg(R_CNT_LANE_ERR, 0, 32'hffffffff, "CNT_LANE_ERR");
  endtask
endclass

// m_meas held off through two slots of jobs: the queue keeps serving and the records that
// leave are whole, the others are counted as dropped
class fi_test_meas_hold extends fi_test_pdsch;
  localparam int JobsPerSlot = 12;

  function new(vif_t vif, string name);
    super.new(vif, name);
  endfunction

  virtual function void configure();
    nslots = 3;
    ready_pct = 80;
    for (int sl = 0; sl < 2; sl++)
    for (int k = 0; k < JobsPerSlot; k++) begin
      bit [13:0] rs = sl == 0 ? 14'h0004 : 14'h0100;
      fi_desc d = new;
      d.make_pdsch(1, 1, 0, rs, rs << 1 | rs << 2 | rs << 3, (3 * k) % 9, 8);
      d.slot = 16'(sl);
      jobs.push_back(d);
      qm.push_back(4);
      late_flag.push_back(sl == 1);
    end
    super.configure();
  endfunction

  // slot 1 jobs take the tags that the slot 0 jobs free
  task automatic actions();
    bit [31:0] q;
    int tag;
    foreach (jobs[j]) begin
      if (!late_flag[j]) continue;
      do begin
        env.cycles(100);
        fw.rd(R_QUEUE, q);
      end while (q[4:0] >= 16 && env.rx.beat[0] < window_start(1, 7));
      commit_job(jobs[j], CAUSE_NONE, tag);
    end
    at_sample(window_start(2, 0));
    env.meas.hold = 0;
  endtask

  // meas_trickle: m_meas takes one word in every 3000 cycles instead of none
  task automatic trickle();
    while (env.meas.hold) begin
      env.cycles(3000);
      if (!env.meas.hold) break;
      env.meas.hold = 0;
      @(posedge vif.aclk);
      env.meas.hold = 1;
    end
  endtask

  task run();
    int len;
    int expected = 0;
    bit [31:0] drops;
    bit [31:0] err;
    fi_record recs[$];
    fi_record rs[$];
    fi_record eqs[$];
    fi_record jobrecs[$];
    fi_record loops[$];
    bit eq_used[int];
    build_wave(len);
    env.rx.wave_len = len;
    env.eq.ready_pct = ready_pct;
    env.meas.hold = 1;
    setup_dut();
    expect_reg(R_MEAS_LIMIT, 32'd4096, 32'hffffffff, "MEAS_LIMIT");
    actions_done = 0;
    fork
      begin
        actions();
        actions_done = 1;
      end
    join_none
    if (name == "meas_trickle") begin
      fork
        trickle();
      join_none
    end
    env.rx.run_to(len, 20 * len + 10000);
    wait (actions_done);
    drain();
    model_run(len);
    fi_log::check(acc_jobs.size() == 2 * JobsPerSlot, $sformatf(
                  "%0d of %0d jobs accepted", acc_jobs.size(), 2 * JobsPerSlot));
    sb.compare(env.eq);

    // records the model expects: one JOB, the RS records and the EQ record of every job, and
    // one LOOPS record a slot
    foreach (acc_jobs[j]) begin
      int k = model_index(j);
      expected += 1 + fm_top_nest_of(k) + (fm_top_eq_summary(k, 0) > 0 ? 1 : 0);
    end
    expected += fm_top_nloops();
    recs = env.meas.records;
    fi_rec_check::take(env.meas, `FI_REC_RS, rs);
    fi_rec_check::take(env.meas, `FI_REC_EQ, eqs);
    fi_rec_check::take(env.meas, `FI_REC_JOB, jobrecs);
    fi_rec_check::take(env.meas, `FI_REC_LOOPS, loops);
    fi_log::check(env.meas.records.size() == 0, $sformatf(
                  "%0d records of other types", env.meas.records.size()));
    fw.rd(R_CNT_MEAS_DROP, drops);
    fi_log::info($sformatf(
                 "%0d records expected, %0d received (%0d RS, %0d EQ, %0d JOB, %0d LOOPS), %0d dropped",
                 expected,
                 recs.size(),
                 rs.size(),
                 eqs.size(),
                 jobrecs.size(),
                 loops.size(),
                 drops
                 ));
    fi_log::check(int'(drops) + recs.size() == expected, $sformatf(
                  "CNT_MEAS_DROP %0d with %0d of %0d records received", drops, recs.size(), expected
                  ));
    fi_log::check(drops > 0, "no record dropped with m_meas held off");
    fw.rd(R_ERR_STATUS, err);
    fi_log::check(err[ERR_MEAS_DROP], "ERR_STATUS.MEAS_DROP not set");

    // each received record is one the model predicts
    foreach (rs[i]) begin
      bit found = 0;
      foreach (acc_jobs[j]) begin
        int k = model_index(j);
        for (int e = 0; e < fm_top_nest_of(k) && !found; e++) begin
          if (rs[i].word.size() != 6 || rs[i].word[0] != 32'(fm_top_rs_record(k, e, 0)) ||
              rs[i].word[1][15:0] != 16'(fm_top_rs_record(k, e, 1)))
            continue;
          found = 1;
          for (int w = 2; w < 6; w++)
          fi_log::check(rs[i].word[w] == 32'(fm_top_rs_record(k, e, w)), $sformatf(
                        "RS record of tag %0d slot %0d word %0d: %08h, model %08h",
                        acc_tags[j],
                        rs[i].word[1][15:0],
                        w,
                        rs[i].word[w],
                        fm_top_rs_record(
                            k, e, w
                        )
                        ));
        end
      end
      fi_log::check(found, $sformatf("RS record %08h %08h not expected", rs[i].word[0], rs[i].word[1]));
    end
    foreach (eqs[i]) begin
      bit found = 0;
      foreach (acc_jobs[j]) begin
        int k = model_index(j);
        bit same = eqs[i].word.size() == 5 && eqs[i].tag() == acc_tags[j];
        if (found || eq_used.exists(j) || !same) continue;
        for (int w = 1; w < 5; w++)
        same &= (w < 4 ? eqs[i].word[w] : {16'd0, eqs[i].word[w][15:0]}) ==
            32'(fm_top_eq_summary(k, w - 1));
        if (same) begin
          eq_used[j] = 1;
          found = 1;
        end
      end
      fi_log::check(found, $sformatf("EQ record of tag %0d matches no job", eqs[i].tag()));
    end
    foreach (jobrecs[i]) begin
      bit known = 0;
      foreach (acc_tags[j])
        if (acc_tags[j] == jobrecs[i].tag() && int'(jobrecs[i].word[1][15:0]) == int'(acc_jobs[j].slot))
          known = 1;
      fi_log::check(known && fi_rec_check::is_job(jobrecs[i], jobrecs[i].tag(), `FI_JOB_PDSCH,
                                                  OUT_DONE), $sformatf(
                    "JOB record %08h %08h", jobrecs[i].word[0], jobrecs[i].word[1]));
    end
  endtask
endclass

// flush in the cycle of a page start, a slot boundary or a slip: rounds of placement and flush,
// each flush swept across the predicted cycle, then the front end against the model
class fi_test_flush_at extends fi_test_pdsch;
  localparam int Rounds = 8;
  int slot_len;
  int latency = 0;
  int write_lag = 4;
  int hits = 0;
  longint accept[$];
  int act_at[$];
  int act_kind[$];  // 0 placement, 1 flush, 2 base word after a flush
  int act_index[$];
  int act_slot[$];
  int flush_slots[$];
  longint rises[$];
  int aimed_vector[$];
  int aimed_after[$];

  function new(vif_t vif, string name);
    super.new(vif, name);
  endfunction

  virtual function void configure();
    nslots = name == "flush_boundary" ? 2 * Rounds + 3 : Rounds + 3;
    loop_en = 3;
    cfo_hz = 2000.0;
    delay = 2.6;
    snr = 25.0;
    fading = 0;
    // the grid is filled by PDSCH that is never committed, so that the CP estimates are gated
    for (int sl = 0; sl < nslots; sl++) begin
      fi_desc d = pdsch(1, 1, 0, 14'h0004, 0, 17);
      d.slot = 16'(sl);
      jobs.push_back(d);
      qm.push_back(4);
      late_flag.push_back(1);
    end
    super.configure();
  endfunction

  // lane 0 acceptance cycle of every beat
  task automatic record_beats();
    forever begin
      @(posedge vif.aclk);
      if (vif.aresetn && vif.rx_tvalid[0] && vif.rx_tready[0]) accept.push_back(longint'(vif.cycle));
    end
  endtask

  // the model with the placements and flushes so far, over the vectors given
  task automatic model_history(int vectors, int flush_at = -1, int word_at = -1);
    model_setup();
    foreach (act_at[i])
      case (act_kind[i])
        0: fm_top_place_at(act_at[i], act_index[i], 0, act_slot[i]);
        1: fm_top_flush_at(act_at[i]);
        default: fm_top_base_word_at(act_at[i]);
      endcase
    if (flush_at >= 0) fm_top_flush_at(flush_at);
    if (word_at >= 0) fm_top_base_word_at(word_at);
    fi_model_run(vectors);
  endtask

  function int event_index(int slot, int sym);
    for (int k = fm_top_nevents() - 1; k >= 0; k--)
      if (fm_top_event(k, 2) == slot && fm_top_event(k, 1) == sym) return k;
    return -1;
  endfunction

  // cycles from the trigger vector of the boundary event to tl_boundary, seen on irq_event
  task automatic calibrate();
    int k;
    int n;
    longint seen;
    fw.wr(R_EVT_ENABLE, 32'd1 << EVT_BOUNDARY);
    while (!vif.irq_event) @(posedge vif.aclk);
    seen = longint'(vif.cycle);
    fw.wr(R_EVT_ENABLE, 32'd0);
    fw.wr(R_EVT_STATUS, 32'h7ff);
    model_history(env.rx.wave_len);
    k = event_index(0, 12);
    n = fm_top_input_of(fm_top_event(k, 0));
    latency = int'(seen - 2 - accept[n]);
    fi_log::info($sformatf("boundary event %0d cycles after its trigger vector", latency));
  endtask

  // input vector of the instant aimed at and the cycles after its acceptance
  task automatic pick_target(int round, int slot, output int vector, output int after);
    int k;
    model_history(env.rx.wave_len);
    case (name)
      "flush_page": begin
        k = event_index(slot, 2 + round % 10);
        vector = fm_top_input_of(fm_top_event(k, 0));
        after = 1;
      end
      "flush_boundary": begin
        k = event_index(slot, 12);
        vector = fm_top_input_of(fm_top_event(k, 0));
        after = latency;
      end
      default: begin
        k = event_index(slot, 0);
        while (k >= 0 && k < fm_top_nevents() && fm_top_event(k, 3) == 0) k++;
        // the first round has no slip left after the loop settled, so it aims at a page start
        if (k < 0 || k >= fm_top_nevents()) begin
          fi_log::check(round == 0, $sformatf("no slip after the placement on slot %0d", slot));
          k = event_index(slot, 4);
          vector = fm_top_input_of(fm_top_event(k, 0));
          after = 1;
        end else if (round % 2 == 0) begin
          vector = fm_top_input_of(fm_top_event(k - 1, 0));
          after  = latency;
        end else begin
          vector = fm_top_input_of(fm_top_event(k, 0));
          after  = 1;
        end
      end
    endcase
  endtask

  task automatic flush_round(int round, int slot, output int next_slot);
    int vector;
    int after;
    int offset = round % 8 - 3;
    int rise_beats = 0;
    int held = 0;
    int total;
    int chosen = -1;
    int chosen_word = -1;
    longint call_cycle;
    longint rise = -1;
    longint target;
    bit [1:0] resp;
    bit [31:0] v;
    bit [31:0] slips;
    bit [31:0] phase;
    pick_target(round, slot, vector, after);
    fi_log::info($sformatf(
                 "round %0d: slot %0d, vector %0d aimed at, %0d taken", round, slot, vector, accept.size()));
    at_sample(vector - 2);
    while (accept.size() < vector - 2) @(posedge vif.aclk);
    target = accept[vector-3] + 9 + after;
    while (longint'(vif.cycle) + write_lag < target + offset) @(posedge vif.aclk);
    call_cycle = longint'(vif.cycle);
    fork
      fw.axil.write(R_CTRL, 32'd1, resp);
      begin
        // samples pause from the flush on, so that the state after it can be read
        while (vif.rx_tready[0] && longint'(vif.cycle) < call_cycle + 100) @(posedge vif.aclk);
        rise = longint'(vif.cycle);
        rise_beats = accept.size();
        env.rx.limit = env.rx.beat[0] + 1;
        while (!vif.rx_tready[0] && held < 10000) begin
          fi_log::check(!vif.awready && !vif.wready && !vif.arready, "axi4-lite ready while flushing");
          @(posedge vif.aclk);
          held++;
        end
      end
    join
    fi_log::check(resp == RESP_OKAY && rise >= 0 && held >= 4 && held < 10000, $sformatf(
                  "flush write resp %0d, s_rx held off %0d cycles", resp, held));
    if (round == 0) write_lag = int'(rise - call_cycle);

    rises.push_back(rise);
    aimed_vector.push_back(vector);
    aimed_after.push_back(after);
    flush_slots.push_back(slot);

    // state after the flush
    env.cycles(40);
    fw.rd(R_STATE, v);
    fi_log::check(!v[0] && !v[1], $sformatf("STATE %08h after the flush", v));
    expect_reg(R_TL_POS, 0, 32'h10, "TL_POS running bit after the flush");
    expect_reg(R_EVT_STATUS, 32'd1 << EVT_FLUSH_DONE, 32'd1 << EVT_FLUSH_DONE, "FLUSH_DONE");
    expect_reg(R_AFC_WORD, nco_word, 32'hffffffff, "AFC_WORD after the flush");
    expect_reg(R_SH_LOOP_EN, 32'd3, 32'h3, "SH_LOOP_EN kept through the flush");
    fw.wr(R_EVT_STATUS, 32'h7ff);
    fw.rd(R_SLIP_COUNT, slips);
    fw.rd(R_NCO_PHASE, phase);
    total = accept.size();
    expect_reg(R_SV_INDEX, 32'(total - 1) - 32'(slips[15:0]) + 32'(slips[31:16]), 32'hffffffff,
               "SV_INDEX against the samples, slips and inserts");

    // the commands that the flush discarded are the block's choice within a cycle or two, and
    // every beat accepted after the flush is rotated with the base word
    for (int word_at = rise_beats; word_at <= rise_beats && chosen < 0; word_at++)
      for (int at = rise_beats - 3; at <= rise_beats && chosen < 0; at++) begin
        model_history(total, at, word_at);
        if (32'(fm_top_reg(2)) == slips && 32'(fm_top_reg(1)) == phase) begin
          chosen = at;
          chosen_word = word_at;
        end
      end
    if (chosen < 0) begin
      fi_log::error($sformatf(
                    "SLIP_COUNT %08h NCO_PHASE %08h after the flush match no flush point of the model",
                    slips,
                    phase
                    ));
      for (int at = rise_beats - 3; at <= rise_beats; at++) begin
        model_history(total, at, rise_beats + 1);
        fi_log::info($sformatf(
                     "model with the flush after vector %0d: SLIP_COUNT %08h NCO_PHASE %08h AFC %08h",
                     at,
                     fm_top_reg(2),
                     fm_top_reg(1),
                     fm_top_reg(0)
                     ));
      end
    end
    fi_log::info($sformatf(
                 "round %0d: flush after vector %0d, base word from vector %0d (%0d taken at its rise), SLIP_COUNT %08h, placement at %0d",
                 round,
                 chosen,
                 chosen_word,
                 rise_beats,
                 slips,
                 lead + (slot + (name == "flush_boundary" ? 2 : 1)) * slot_len - int'(slips[15:0]) +
                     int'(slips[31:16])
                 ));
    act_at.push_back(chosen < 0 ? rise_beats : chosen);
    act_kind.push_back(1);
    act_index.push_back(0);
    act_slot.push_back(0);
    act_at.push_back(chosen < 0 ? rise_beats : chosen_word);
    act_kind.push_back(2);
    act_index.push_back(0);
    act_slot.push_back(0);

    // a new placement on the waveform's own symbol 0
    next_slot = slot + (name == "flush_boundary" ? 2 : 1);
    act_at.push_back(total);
    act_kind.push_back(0);
    act_index.push_back(lead + next_slot * slot_len - int'(slips[15:0]) + int'(slips[31:16]));
    act_slot.push_back(next_slot);
    fw.wr(R_PLACE_INDEX, 32'(act_index[act_index.size()-1]));
    fw.wr(R_PLACE_POS, {16'(next_slot), 16'd0});
    fw.wr(R_PLACE_CMD, 32'd1);
    env.rx.limit = env.rx.wave_len;
  endtask

  task automatic actions();
    int slot = 1;
    calibrate();
    for (int round = 0; round < Rounds; round++) flush_round(round, slot, slot);
  endtask

  // LOOPS records matched by slot, a record of a slot whose boundary was flushed may be missing
  task automatic compare_loops();
    fi_record recs[$];
    int found[int];
    fi_rec_check::take(env.meas, `FI_REC_LOOPS, recs);
    foreach (recs[i]) begin
      int sl = int'(recs[i].word[0][31:16]);
      int k = -1;
      for (int m = 0; m < fm_top_nloops(); m++) if (fm_top_loops_word(m, 8) == sl) k = m;
      if (k < 0) begin
        fi_log::error($sformatf("LOOPS record of slot %0d not in the model", sl));
        continue;
      end
      found[k] = 1;
      for (int w = 1; w < 8 && w < recs[i].word.size(); w++)
      fi_log::check(recs[i].word[w] == 32'(fm_top_loops_word(k, w)), $sformatf(
                    "LOOPS record of slot %0d word %0d: %08h, model %08h",
                    sl,
                    w,
                    recs[i].word[w],
                    fm_top_loops_word(
                        k, w
                    )
                    ));
    end
    for (int m = 0; m < fm_top_nloops(); m++) begin
      bit flushed = 0;
      foreach (flush_slots[i]) if (flush_slots[i] == fm_top_loops_word(m, 8)) flushed = 1;
      if (!found.exists(m) && !flushed)
        fi_log::error($sformatf("no LOOPS record of slot %0d", fm_top_loops_word(m, 8)));
    end
  endtask

  task run();
    int len;
    slot_len = (1 << log2) * 14 + (1 << log2) / 128 * (9 * 14 + 2);
    build_wave(len);
    env.rx.wave_len = len;
    fw.axil.max_delay = 0;
    setup_dut();
    fork
      record_beats();
    join_none
    actions_done = 0;
    fork
      begin
        actions();
        actions_done = 1;
      end
    join_none
    env.rx.run_to(len, 40 * len + 10000);
    wait (actions_done);
    env.cycles(2000);

    model_history(len);
    expect_reg(R_CNT_LANE_ERR, 0, 32'hffffffff, "CNT_LANE_ERR");
    expect_reg(R_SV_INDEX, 32'(fm_top_reg(8) - 1), 32'hffffffff, "SV_INDEX");
    expect_reg(R_AFC_WORD, 32'(fm_top_reg(0)), 32'hffffffff, "AFC_WORD");
    expect_reg(R_NCO_PHASE, 32'(fm_top_reg(1)), 32'hffffffff, "NCO_PHASE");
    expect_reg(R_SLIP_COUNT, 32'(fm_top_reg(2)), 32'hffffffff, "SLIP_COUNT");
    expect_reg(R_TIM_ERR, 32'(fm_top_reg(3)), 32'h0000ffff, "TIM_ERR");
    expect_reg(R_EST_POS, 32'(fm_top_reg(4)), 32'hffff000f, "EST_POS");
    expect_reg(R_EST_TIMING, 32'(fm_top_reg(5)), 32'hffff00ff, "EST_TIMING");
    expect_reg(R_EST_METRIC, 32'(fm_top_reg(6)), 32'h0007ffff, "EST_METRIC");
    expect_reg(R_CPML_SCO, 32'(fm_top_reg(7)), 32'h0000ffff, "CPML_SCO");
    compare_loops();

    // where each flush fell against its instant
    foreach (rises[r]) begin
      longint target = accept[aimed_vector[r]] + aimed_after[r];
      fi_log::info($sformatf(
                   "round %0d: flush %0d cycles from the %s of slot %0d",
                   r,
                   rises[r] - target,
                   name.substr(6, name.len() - 1),
                   flush_slots[r]
                   ));
      if (rises[r] == target) hits++;
    end
    fi_log::info($sformatf("%0d of %0d flushes in the cycle aimed at", hits, Rounds));
    fi_log::check(hits > 0, "no flush fell in the cycle aimed at");
  endtask
endclass

// a clipping burst through a flush in traffic: the vectors that leave while flush is high are in
// no count, window or search, and clip counts, power windows and the search start again with the
// first vector after it
class fi_test_flush_clip extends fi_test_pdsch;
  localparam int PauseBefore = 9000;
  localparam int FlushAt = 9600;
  localparam int PauseAfter = 11400;
  localparam int SearchAt = 12100;
  localparam int Window = 700;
  longint accept[$];
  int rise_beats = -1;
  int quiet = 0;
  int quiet_first = -1;
  int restart = -1;
  int search_at = -1;

  function new(vif_t vif, string name);
    super.new(vif, name);
  endfunction

  virtual function void configure();
    fi_ssb_burst b = new;
    log2 = 9;
    n_prb = 24;
    nslots = 3;
    pwr_log2win = 8;
    clip_thr = 3;
    snr = 25.0;
    // slot 0 is committed, slots 1 and 2 only fill the grid around the SSB
    for (int sl = 0; sl < 3; sl++) begin
      fi_desc d = pdsch(1, 2, 0, 14'h0004, 0, 24);
      d.slot = 16'(sl);
      if (sl == 1) d.data_mask &= ~16'h0f00;
      jobs.push_back(d);
      qm.push_back(6);
      late_flag.push_back(sl > 0);
    end
    clip_start = 5300;
    clip_len = 6000;
    clip_gain_db = 20.0;
    b.slot = 1;
    b.first = 8;
    b.sc0 = rng.range(0, 12 * n_prb - 240);
    b.nid1 = rng.range(0, 335);
    b.nid2 = rng.range(0, 2);
    b.i_ssb = rng.range(0, 3);
    bursts.push_back(b);
    ssb_mix = 32'(longint'($itor(b.sc0 + 120 - 6 * n_prb) / $itor(1 << log2) * 4294967296.0));
    super.configure();
  endfunction

  task automatic record_beats();
    forever begin
      @(posedge vif.aclk);
      if (vif.aresetn && vif.rx_tvalid[0] && vif.rx_tready[0]) accept.push_back(longint'(vif.cycle));
    end
  endtask

  // s_rx is closed exactly while flush is high, so the vectors on sv in those cycles are the
  // ones the flush covers
  task automatic watch_flush();
    bit flushing = 0;
    bit after = 0;
    forever begin
      @(posedge vif.aclk);
      if (!vif.aresetn) continue;
      if (vif.rx_tready == 4'd0) begin
        if (!flushing) rise_beats = accept.size();
        flushing = 1;
        if (vif.sv_valid) begin
          if (quiet == 0) quiet_first = int'(vif.sv_index);
          quiet++;
        end
      end else begin
        if (flushing) after = 1;
        flushing = 0;
        if (after && vif.sv_valid) begin
          restart = int'(vif.sv_index);
          after = 0;
        end
      end
    end
  endtask

  task automatic model_upto(int vectors, bit with_jobs);
    model_setup();
    if (with_jobs)
      foreach (acc_jobs[j]) begin
        for (int n = 0; n < 24; n++) fm_top_desc(n, int'(acc_jobs[j].word(n)));
        fm_top_commit(acc_tags[j]);
      end
    if (rise_beats >= 0) begin
      fm_top_flush_at(rise_beats);
      fm_top_flush_quiet(quiet == 0 ? restart : quiet_first, restart);
    end
    if (search_at >= 0) fm_top_search(search_at, Window, int'(ssb_mix));
    fi_model_run(vectors);
  endtask

  task automatic compare_ingress(string when, int vectors);
    bit [31:0] v;
    int clipped = 0;
    expect_reg(R_SV_INDEX, 32'(fm_top_reg(8) - 1), 32'hffffffff, {when, " SV_INDEX"});
    expect_reg(R_NCO_PHASE, 32'(fm_top_reg(1)), 32'hffffffff, {when, " NCO_PHASE"});
    for (int a = 0; a < 4; a++) begin
      expect_reg(16'(R_PWR0 + 4 * a), 32'(fm_top_reg(11 + a)), 32'hffffffff, $sformatf(
                 "%s PWR%0d", when, a));
      expect_reg(16'(R_CLIP0 + 4 * a), 32'(fm_top_reg(15 + a)), 32'h0000ffff, $sformatf(
                 "%s CLIP%0d", when, a));
      clipped += fm_top_reg(15 + a);
    end
    fi_log::info($sformatf("%s: %0d vectors, %0d clipped samples counted", when, vectors, clipped));
    fi_log::check(clipped > 0, $sformatf("%s: the model counts no clipped sample", when));
  endtask

  task automatic pause_at(int vectors);
    env.rx.run_to(vectors, 40 * vectors);
    env.cycles(60);
  endtask

  task run();
    int len;
    int waited = 0;
    bit [1:0] resp;
    bit [31:0] v;
    bit [31:0] q;
    fi_record recs[$];
    build_wave(len);
    env.rx.wave_len = len;
    env.eq.ready_pct = ready_pct;
    setup_dut();
    fork
      record_beats();
      watch_flush();
    join_none

    // counts and power before the flush, with the slot 0 job finished
    pause_at(PauseBefore);
    model_upto(PauseBefore, 0);
    compare_ingress("before the flush", PauseBefore);
    do begin
      env.cycles(200);
      waited += 200;
      fw.rd(R_QUEUE, q);
    end while (q[4:0] != 0 && waited < 200000);
    fi_log::check(q[4:0] == 0, "slot 0 job still queued before the flush");

    // flush while the samples flow
    fork
      pause_at(PauseAfter);
      begin
        at_sample(FlushAt);
        fw.axil.write(R_CTRL, 32'd1, resp);
        fi_log::check(resp == RESP_OKAY, "flush write refused");
      end
    join
    fi_log::check(rise_beats >= 0 && restart >= 0, "flush or the first vector after it not seen");
    fi_log::check(quiet > 0, "no vector left fi_ingress while flush was high");
    fi_log::check(quiet == 0 || 32'(restart - quiet_first) == 32'(quiet), $sformatf(
                  "%0d vectors during the flush from index %0d, first after it %0d",
                  quiet, quiet_first, restart));
    fi_log::info($sformatf(
                 "flush after %0d vectors taken, %0d vectors left during it, index %0d first after it",
                 rise_beats, quiet, restart));
    fw.rd(R_STATE, v);
    fi_log::check(!v[0], "STATE.FLUSHING after the flush");
    model_upto(PauseAfter, 0);
    compare_ingress("after the flush", PauseAfter);

    // search over the SSB of slot 1 at the pace the correlator takes. The pace drops 350
    // decimated samples before the start, so that no window of the search reaches back to a
    // sample the correlator dropped while the samples came faster.
    env.rx.pace = 11264.0 / $itor(1 << log2) + 0.5;
    pause_at(SearchAt);
    fw.wr(R_SRCH_WINDOW, 32'(Window));
    fw.wr(R_CTRL, 32'd2);
    search_at = SearchAt;
    pause_at(SearchAt + 2 * Window + 100);
    waited = 0;
    do begin
      env.cycles(200);
      waited += 200;
      fw.rd(R_SRCH_STATUS, v);
    end while (!v[1] && waited < 100000);
    fi_log::check(v[1], "search did not finish");
    env.cycles(200);

    // the model over the whole run, job included
    model_upto(SearchAt + 2 * Window + 100, 1);
    compare_ingress("after the search", SearchAt + 2 * Window + 100);
    fi_log::check(fm_top_search_done() != 0, "the model search did not finish");
    for (int k = 0; k < 8; k++) begin
      expect_reg(16'(R_PEAK0_LO + 8 * k), 32'(fm_top_peak(k, 0)), 32'hffffffff, $sformatf(
                 "PEAK%0d_LO", k));
      expect_reg(16'(R_PEAK0_LO + 8 * k + 4), 32'(fm_top_peak(k, 1)), 32'hffffffff, $sformatf(
                 "PEAK%0d_HI", k));
    end
    fi_log::check((fm_top_peak(0, 1) & 32'h43) == (32'h40 | bursts[0].nid2),
                  "the model's best peak is not the PSS of the burst");
    fi_rec_check::take(env.meas, `FI_REC_SEARCH, recs);
    fi_log::check(recs.size() == 1 && recs[0].word.size() == 7, $sformatf(
                  "%0d SEARCH records", recs.size()));
    if (recs.size() == 1 && recs[0].word.size() == 7) begin
      fi_log::check(!recs[0].word[0][20], "search overrun");
      for (int w = 1; w < 7; w++)
      fi_log::check(recs[0].word[w] == 32'(fm_top_peak((w - 1) / 2, (w - 1) % 2)), $sformatf(
                    "SEARCH record word %0d: %08h, model %08h",
                    w,
                    recs[0].word[w],
                    fm_top_peak(
                        (w - 1) / 2, (w - 1) % 2
                    )
                    ));
    end
    fi_log::info($sformatf("%0d m_eq beats expected", sb.total_expected()));
    fi_log::check(sb.total_expected() > 0, "the model expects no m_eq output");
    check_rs_records();
    sb.compare(env.eq);
    check_job_records();
  endtask
endclass

// a job of slot 3 with its RS in symbol 7, and the timeline placed again in the middle of symbol
// 6 with that symbol one slot later: the page of the old (3, 7) starts after the placement and
// belongs to no job, so the job is served from the pages of the new placement
class fi_test_replace_jobs extends fi_test_pdsch;
  longint accept[$];
  int replace_vector = -1;
  int replace_index;

  function new(vif_t vif, string name);
    super.new(vif, name);
  endfunction

  virtual function void configure();
    nslots = 6;
    for (int sl = 0; sl < nslots; sl++) begin
      fi_desc d = pdsch(1, 1, 0, 14'h0080, 0, 17);
      d.slot = 16'(sl);
      if (sl == 3) d.data_mask = 16'h3f00;
      jobs.push_back(d);
      qm.push_back(4);
      late_flag.push_back(sl != 3);
    end
    super.configure();
    // the new slot 3 is the waveform's slot 4, which carries the DMRS of the job
    jobs[4].cinit = jobs[3].cinit;
  endfunction

  task automatic record_beats();
    forever begin
      @(posedge vif.aclk);
      if (vif.aresetn && vif.rx_tvalid[0] && vif.rx_tready[0]) accept.push_back(longint'(vif.cycle));
    end
  endtask

  task automatic actions();
    int n;
    at_sample(symbol_start(3, 6) + (1 << log2) / 128 * 9 + (1 << log2) / 2);
    replace_index = int'(symbol_start(4, 6));
    fw.wr(R_PLACE_INDEX, 32'(replace_index));
    fw.wr(R_PLACE_POS, {16'd3, 16'd6});
    fw.wr(R_PLACE_CMD, 32'd1);
    n = 0;
    while (n < accept.size() && accept[n] < longint'(vif.cycle)) n++;
    replace_vector = n;
    fi_log::info($sformatf("placed again after %0d vectors, (3, 6) at index %0d", replace_vector,
                           replace_index));
  endtask

  virtual task automatic model_setup();
    super.model_setup();
    if (replace_vector >= 0) fm_top_place_at(replace_vector, replace_index, 6, 3);
  endtask

  task run();
    fork
      record_beats();
    join_none
    super.run();
    fi_log::info($sformatf("%0d pages of the old placement started after it", fm_top_stale_pages()));
    fi_log::check(fm_top_stale_pages() > 0, "no page of the old placement started after the new one");
  endtask
endclass
