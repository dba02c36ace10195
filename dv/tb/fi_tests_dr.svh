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
      fm_top_run(len);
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
