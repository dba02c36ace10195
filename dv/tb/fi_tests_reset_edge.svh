// resets under m_eq traffic, each falling between two edges or at one, then a clean run
class fi_test_reset_edge extends fi_test_pdsch;
  int holds      [$];
  bit fall_mid   [$];
  bit held_write;

  function new(vif_t vif, string name);
    super.new(vif, name);
  endfunction

  // configure() runs in the constructor of fi_test_pdsch, before the fields of this class exist
  virtual function void configure();
    nslots = name == "reset_edge_ports" ? 2 : 3;
    n_prb = rng.range(8, 17);
    ready_pct = 100;
    env.rx.jitter_pct = 0;
    for (int sl = 0; sl < nslots; sl++) begin
      fi_desc d = pdsch(1, 2, 0, 14'h0004, 0, n_prb);
      d.slot = 16'(sl);
      jobs.push_back(d);
      qm.push_back(6);
    end
    super.configure();
  endfunction

  // reset_edge_ports: one to eight edges, both ends among them, always between edges;
  // reset_edge_one: a single edge, falling at an edge and between edges in turn
  function void plan_resets();
    int min_hold = 1;
    held_write = name == "reset_edge_ports";
    if (held_write) begin
      void'($value$plusargs("min_hold=%d", min_hold));
      holds = '{1, 8};
      repeat (4) holds.push_back(rng.range(1, 8));
      holds.shuffle();
      foreach (holds[k]) begin
        if (holds[k] < min_hold) holds[k] = min_hold;
        fall_mid.push_back(1);
      end
    end else begin
      for (int k = 0; k < 6; k++) begin
        holds.push_back(1);
        fall_mid.push_back(k % 2);
      end
    end
  endfunction

  // a point between two edges, clear of both
  function real between();
    return 0.2 + 0.1 * $itor(rng.range(0, 23));
  endfunction

  function string busy_ports();
    string s = "";
    if (vif.rx_tready != 0) s = {s, " s_rx_tready"};
    if (vif.awready) s = {s, " awready"};
    if (vif.wready) s = {s, " wready"};
    if (vif.arready) s = {s, " arready"};
    if (vif.bvalid) s = {s, " bvalid"};
    if (vif.rvalid) s = {s, " rvalid"};
    if (vif.eq_tvalid) s = {s, " m_eq_tvalid"};
    if (vif.pbch_tvalid) s = {s, " m_pbch_tvalid"};
    if (vif.meas_tvalid) s = {s, " m_meas_tvalid"};
    if (vif.irq_event) s = {s, " irq_event"};
    if (vif.irq_error) s = {s, " irq_error"};
    return s;
  endfunction

  // a write whose response is left waiting with bready low
  task automatic write_unanswered(bit [15:0] addr, bit [31:0] data);
    bit aw_done = 0;
    bit w_done = 0;
    int n = 0;
    vif.bready  <= 1'b0;
    vif.awvalid <= 1'b1;
    vif.awaddr  <= addr;
    vif.wvalid  <= 1'b1;
    vif.wdata   <= data;
    vif.wstrb   <= 4'hf;
    while (!(aw_done && w_done) && n < 100) begin
      @(posedge vif.aclk);
      n++;
      if (!aw_done && vif.awready) begin
        aw_done = 1;
        vif.awvalid <= 1'b0;
      end
      if (!w_done && vif.wready) begin
        w_done = 1;
        vif.wvalid <= 1'b0;
      end
    end
    fi_log::check(aw_done && w_done, $sformatf("write %04h not taken", addr));
    while (!vif.bvalid && n < 200) begin
      @(posedge vif.aclk);
      n++;
    end
    fi_log::check(vif.bvalid, $sformatf("write %04h not answered", addr));
  endtask

  // samples and jobs until m_eq has given the chosen number of beats
  task automatic stream(int len, int beats);
    longint from = env.eq.count;
    int n = 0;
    env.rx.limit = len;
    env.rx.start();
    while (env.eq.count - from < beats && n < 20 * len) begin
      @(posedge vif.aclk);
      n++;
    end
    fi_log::check(env.eq.count - from >= beats, $sformatf(
                  "m_eq gave %0d of %0d beats before the reset", env.eq.count - from, beats));
  endtask

  // aresetn low at exactly hold edges, from a point where m_eq offers a beat to the sink
  task automatic cut(int hold, bit mid, real rise);
    real fall = mid ? between() : 0.0;
    int  n = 0;
    bit  ready_to_cut;
    env.rx.stop();
    do begin
      @(posedge vif.aclk);
      if (mid) #(fall);
      n++;
      ready_to_cut = vif.eq_tvalid && vif.eq_tready && vif.rx_tvalid == 0;
      if (held_write) ready_to_cut = ready_to_cut && vif.bvalid && vif.irq_event;
    end while (!ready_to_cut && n < 20000);
    fi_log::check(ready_to_cut, $sformatf(
                  "no point with m_eq streaming%s to cut",
                  held_write ? ", a write response and irq_event pending" : ""
                  ));
    fi_log::info($sformatf(
                 "aresetn low %0s for %0d edges, busy:%s",
                 mid ? $sformatf(
                     "%.1f ns after an edge", fall
                 ) : "at an edge",
                 hold,
                 busy_ports()
                 ));
    vif.aresetn <= 1'b0;
    for (int e = 1; e <= hold; e++) begin
      string busy;
      @(posedge vif.aclk);
      busy = busy_ports();
      fi_log::check(busy == "", $sformatf("edge %0d of %0d in reset sees%s", e, hold, busy));
    end
    if (rise > 0.0) #(rise);
    vif.aresetn <= 1'b1;
  endtask

  // a read in the first cycle out of reset, with the response of the cut write still waiting
  task automatic first_read();
    int n = 0;
    bit stale = 0;
    vif.arvalid <= 1'b1;
    vif.araddr  <= R_ID;
    vif.rready  <= 1'b1;
    @(posedge vif.aclk);
    stale |= vif.bvalid;
    while (!vif.arready && n < 50) begin
      @(posedge vif.aclk);
      stale |= vif.bvalid;
      n++;
    end
    fi_log::check(n == 0, $sformatf("read address taken %0d cycles after reset", n));
    vif.arvalid <= 1'b0;
    n = 0;
    @(posedge vif.aclk);
    stale |= vif.bvalid;
    while (!vif.rvalid && n < 50) begin
      @(posedge vif.aclk);
      stale |= vif.bvalid;
      n++;
    end
    fi_log::check(vif.rvalid && vif.rdata == 32'h46495258 && vif.rresp == RESP_OKAY, $sformatf(
                  "first read after reset: %08h resp %0d", vif.rdata, vif.rresp));
    fi_log::check(!stale, "write response of before the reset offered after it");
    vif.rready <= 1'b0;
  endtask

  task automatic first_write(bit [31:0] data);
    int n = 0;
    vif.awvalid <= 1'b1;
    vif.awaddr  <= R_SH_BACKOFF;
    vif.wvalid  <= 1'b1;
    vif.wdata   <= data;
    vif.wstrb   <= 4'hf;
    vif.bready  <= 1'b1;
    @(posedge vif.aclk);
    while (!(vif.awready && vif.wready) && n < 50) begin
      @(posedge vif.aclk);
      n++;
    end
    fi_log::check(n == 0, $sformatf("write taken %0d cycles after reset", n));
    vif.awvalid <= 1'b0;
    vif.wvalid  <= 1'b0;
    n = 0;
    @(posedge vif.aclk);
    while (!vif.bvalid && n < 50) begin
      @(posedge vif.aclk);
      n++;
    end
    fi_log::check(vif.bvalid && vif.bresp == RESP_OKAY,
                  "first write after reset not answered OKAY");
    vif.bready <= 1'b0;
    @(posedge vif.aclk);
  endtask

  // nothing of the cut jobs leaves, every register reads its reset value
  task automatic check_clean(bit [31:0] backoff_written);
    longint seen = env.eq.count + env.pbch.count + env.meas.count;
    env.cycles(200);
    fi_log::check(env.eq.count + env.pbch.count + env.meas.count == seen,
                  "output after the reset without a job");
    foreach (fi_reg_map::regs[i]) begin
      fi_reg_def r = fi_reg_map::regs[i];
      bit [31:0] want = r.addr == R_SH_BACKOFF ? backoff_written : r.reset;
      expect_reg(r.addr, want, 32'hffffffff, r.name);
    end
  endtask

  task automatic forget_jobs();
    env.eq.clear();
    env.pbch.clear();
    env.meas.clear();
    env.rx.reset_counts();
    acc_jobs.delete();
    acc_tags.delete();
    acc_outcome.delete();
    fw.forget_staging();
  endtask

  task run();
    int len;
    plan_resets();
    build_wave(len);
    env.rx.wave_len = len;
    env.eq.ready_pct = ready_pct;
    env.pbch.ready_pct = ready_pct;
    foreach (holds[k]) begin
      bit [31:0] written = 0;
      real rise = rng.chance(50) ? between() : 0.0;
      setup_dut();
      fw.wr(R_EVT_ENABLE, 32'hffffffff);
      fw.wr(R_ERR_ENABLE, 32'hffffffff);
      stream(len, rng.range(1, 150));
      if (held_write) write_unanswered(R_SH_BACKOFF, 32'h5a);
      cut(holds[k], fall_mid[k], rise);
      if (k % 2) begin
        written = 32'h21 + k;
        first_write(written);
      end else begin
        first_read();
      end
      check_clean(written);
      forget_jobs();
    end

    // the whole scenario once more against the model
    super.run();
  endtask
endclass

// m_eq held off from its first beat for 40 symbols with three one-slot jobs queued, so the ring
// overflows, later symbols are dropped and the last job loses all of them
class fi_test_eq_holdoff_drop extends fi_test_pdsch;
  int hold_symbols = 40;

  function new(vif_t vif, string name);
    super.new(vif, name);
  endfunction

  virtual function void configure();
    log2 = 8;
    scs = 1;
    n_prb = 4;
    backoff = 0;
    nslots = 4;
    ready_pct = 100;
    commit_first = 1;
    env.rx.jitter_pct = 0;
    for (int sl = 0; sl < 3; sl++) begin
      fi_desc d = pdsch(1, 1, 0, 14'h0004, 0, n_prb);
      d.slot = 16'(sl);
      jobs.push_back(d);
      qm.push_back(4);
    end
    super.configure();
  endfunction

  task automatic actions();
    int symbol = (1 << log2) + (1 << log2) / 128 * 9;
    longint first;
    env.eq.hold = 1;
    while (!vif.eq_tvalid && env.rx.beat[0] < env.rx.wave_len) @(posedge vif.aclk);
    first = env.rx.beat[0];
    fi_log::check(vif.eq_tvalid, "no m_eq beat to hold off");
    at_sample(first + hold_symbols * symbol);
    env.eq.hold = 0;
    fi_log::info($sformatf("m_eq held off from vector %0d to %0d", first, env.rx.beat[0]));
  endtask

  task run();
    bit [31:0] v;
    int emptied = 0;
    super.run();
    fi_log::check(drop_count > 0, "the ring never overflowed");
    fw.rd(R_CNT_PAGE_DROP, v);
    fi_log::check(v == 32'(drop_count), $sformatf(
                  "CNT_PAGE_DROP %0d, %0d drop records", v, drop_count));
    foreach (acc_jobs[j]) begin
      int k = model_index(j);
      bit [13:0] data = acc_jobs[j].data_mask[13:0];
      if ((14'(fm_top_job_summary(k, 3)) & data) == data) emptied++;
    end
    fi_log::check(emptied > 0, "no job lost all its data symbols");
  endtask
endclass
