// register-level tests that need no sample traffic
class fi_reg_test extends fi_test;
  fi_fw fw;

  function new(vif_t vif, string name);
    super.new(vif, name);
    fw = new(env);
    fi_reg_map::build();
  endfunction

  task automatic expect_reg(bit [15:0] addr, bit [31:0] value, bit [31:0] mask = 32'hffffffff,
                            string what = "");
    bit [31:0] v;
    fw.rd(addr, v);
    fi_log::check((v & mask) == (value & mask), $sformatf(
                  "%s read %04h = %08h, expected %08h (mask %08h)", what, addr, v, value, mask));
  endtask

  task automatic expect_write(bit [15:0] addr, bit [31:0] data, bit [1:0] want,
                              bit [3:0] strb = 4'hf);
    bit [1:0] resp;
    fw.axil.write(addr, data, resp, strb);
    fi_log::check(resp == want, $sformatf(
                  "write %04h strb %b got bresp %0d, expected %0d", addr, strb, resp, want));
  endtask

  task automatic expect_read_resp(bit [15:0] addr, bit [1:0] want, bit [31:0] value);
    bit [ 1:0] resp;
    bit [31:0] v;
    fw.axil.read(addr, v, resp);
    fi_log::check(resp == want && v == value, $sformatf(
                  "read %04h got %08h resp %0d, expected %08h resp %0d", addr, v, resp, value, want
                  ));
  endtask

  // wait for m_meas to settle and take the records of one type
  task automatic records(int rtype, ref fi_record out[$], input int settle = 200);
    env.cycles(settle);
    fi_rec_check::take(env.meas, rtype, out);
  endtask

  task automatic start_clean();
    env.reset(8);
    env.cycles(2);
  endtask
endclass

// every register reads its documented reset value
class fi_test_reg_reset extends fi_reg_test;
  function new(vif_t vif, string name);
    super.new(vif, name);
  endfunction

  task run();
    start_clean();
    foreach (fi_reg_map::regs[i]) begin
      fi_reg_def r = fi_reg_map::regs[i];
      expect_reg(r.addr, r.reset, 32'hffffffff, r.name);
    end
    expect_reg(R_COEF0, 0, 32'hffffffff, "COEF0");
    expect_reg(16'h7ffc, 0, 32'hffffffff, "COEF4095");
    // a second reset in the middle of register traffic gives the same values
    fw.wr(R_SH_BACKOFF, 32'h11);
    fw.wr(R_EVT_ENABLE, 32'h7ff);
    fw.wr(R_DESC0 + 8, 32'h1234);
    start_clean();
    foreach (fi_reg_map::regs[i]) begin
      fi_reg_def r = fi_reg_map::regs[i];
      expect_reg(r.addr, r.reset, 32'hffffffff, r.name);
    end
  endtask
endclass

// read and write registers keep what was written, read-only ones ignore writes
class fi_test_reg_rw extends fi_reg_test;
  function new(vif_t vif, string name);
    super.new(vif, name);
  endfunction

  task run();
    bit [31:0] value[$];
    bit [31:0] v;
    start_clean();
    for (int pass = 0; pass < 3; pass++) begin
      value.delete();
      foreach (fi_reg_map::regs[i]) begin
        fi_reg_def r = fi_reg_map::regs[i];
        bit [31:0] w = pass == 0 ? r.rw_mask : pass == 1 ? 32'h0 : 32'(rng.next()) & r.rw_mask;
        value.push_back(w);
        if (r.rw_mask != 0) expect_write(r.addr, w, RESP_OKAY);
      end
      foreach (fi_reg_map::regs[i]) begin
        fi_reg_def r = fi_reg_map::regs[i];
        if (r.rw_mask != 0) expect_reg(r.addr, value[i], r.rw_mask, r.name);
      end
    end

    // shadow writes leave the active set alone
    fw.wr(R_SH_NUMER, fw.numer(0, 9, 24));
    expect_reg(R_ACT_NUMER, SH_NUMER_RESET, 32'hffffffff, "ACT_NUMER after a shadow write");

    // read-only registers ignore writes with OKAY
    expect_write(R_ID, 32'h0, RESP_OKAY);
    expect_reg(R_ID, 32'h46495258, 32'hffffffff, "ID after a write");
    expect_write(R_CAPS, 32'h0, RESP_OKAY);
    expect_reg(R_CAPS, CAPS_VALUE, 32'hffffffff, "CAPS after a write");
    expect_write(R_PAGE_FREE, 32'h0, RESP_OKAY);
    expect_reg(R_PAGE_FREE, 32'h3ffff, 32'hffffffff, "PAGE_FREE after a write");

    // the NCO word loads at once without a timeline
    fw.wr(R_NCO_LOAD, 32'h0123_4567);
    expect_reg(R_NCO_LOAD, 32'h0123_4567, 32'hffffffff, "NCO_LOAD");
    expect_reg(R_AFC_WORD, 32'h0123_4567, 32'hffffffff, "AFC_WORD after NCO_LOAD");

    // renumbering is pending until a boundary
    fw.wr(R_RENUM, 32'h0000_0abc);
    expect_reg(R_RENUM, 32'h8000_0abc, 32'h8000ffff, "RENUM");

    // the acquisition start bit reads zero
    fw.wr(R_CPML_ACQ_CFG, 32'h0000_0007);
    expect_reg(R_CPML_ACQ_CFG, 32'h7, 32'h8000000f, "CPML_ACQ_CFG");

    // a partial write is refused and changes nothing
    fw.wr(R_SH_BACKOFF, 32'h5);
    expect_write(R_SH_BACKOFF, 32'h77, RESP_SLVERR, 4'b0001);
    expect_write(R_SH_BACKOFF, 32'h77, RESP_SLVERR, 4'b1110);
    expect_reg(R_SH_BACKOFF, 32'h5, 32'hff, "SH_BACKOFF after partial writes");
    fw.rd(R_ERR_STATUS, v);
    fi_log::check(v[ERR_BUS], "ERR_STATUS.BUS not set by a partial write");
  endtask
endclass

// unmapped addresses, status bits, interrupts and the error records of the bus
class fi_test_reg_status extends fi_reg_test;
  function new(vif_t vif, string name);
    super.new(vif, name);
  endfunction

  task automatic wait_irq(bit want_error, bit level, string what);
    int n = 0;
    while ((want_error ? vif.irq_error : vif.irq_event) != level && n < 20) begin
      @(posedge vif.aclk);
      n++;
    end
    fi_log::check((want_error ? vif.irq_error : vif.irq_event) == level, what);
  endtask

  task run();
    bit [15:0] unmapped[$] = '{
        16'h000c,
        16'h0030,
        16'h005c,
        16'h0124,
        16'h0160,
        16'h019c,
        16'h0264,
        16'h02b0,
        16'h0300,
        16'h0460,
        16'h0498,
        16'h3ffc
    };
    fi_record recs[$];
    bit [31:0] v;
    int expected_bus = 0;
    start_clean();

    foreach (unmapped[i]) begin
      fi_log::check(!fi_reg_map::is_mapped(unmapped[i]), "test list holds a mapped address");
      expect_read_resp(unmapped[i], RESP_SLVERR, 32'h0);
      expect_write(unmapped[i], 32'hffffffff, RESP_SLVERR);
      expected_bus += 2;
    end
    fw.rd(R_ERR_STATUS, v);
    fi_log::check(v == (32'd1 << ERR_BUS), $sformatf("ERR_STATUS %08h after bus errors", v));
    fi_log::check(!vif.irq_error, "irq_error without an enable");

    // every bus error leaves one error record, reads then writes in issue order
    records(`FI_REC_ERROR, recs);
    fi_log::check(recs.size() == expected_bus, $sformatf(
                  "%0d BUS error records, expected %0d", recs.size(), expected_bus));
    foreach (recs[i]) begin
      bit [15:0] addr = unmapped[i/2];
      bit is_write = i % 2;
      if (i >= expected_bus) break;
      fi_log::check(fi_rec_check::is_error(recs[i], ERRREC_BUS
                    ) && recs[i].word[1][15:0] == addr && recs[i].word[1][16] == is_write,
                    $sformatf(
                    "BUS record %0d: %08h %08h, expected address %04h write %0d",
                    i,
                    recs[i].word[0],
                    recs[i].word.size() > 1 ? recs[i].word[1] : 0,
                    addr,
                    is_write
                    ));
    end

    // the enable raises irq_error, a write of one clears the bit and the interrupt
    fw.wr(R_ERR_ENABLE, 32'd1 << ERR_BUS);
    wait_irq(1, 1, "irq_error did not rise with the BUS enable");
    fw.wr(R_ERR_STATUS, 32'h0);
    fw.rd(R_ERR_STATUS, v);
    fi_log::check(v[ERR_BUS], "writing zero cleared ERR_STATUS.BUS");
    fw.wr(R_ERR_STATUS, 32'd1 << ERR_BUS);
    fw.rd(R_ERR_STATUS, v);
    fi_log::check(!v[ERR_BUS], "ERR_STATUS.BUS not cleared by a write of one");
    wait_irq(1, 0, "irq_error did not fall after the clear");

    // an event through a shadow arm without a timeline
    fw.wr(R_EVT_ENABLE, 32'd1 << EVT_SHADOW_APPLIED);
    fw.wr(R_SH_BACKOFF, 32'd3);
    expect_write(R_SH_ARM, 32'd1, RESP_OKAY);
    wait_irq(0, 1, "irq_event did not rise after the shadow set applied");
    fw.rd(R_EVT_STATUS, v);
    fi_log::check(v[EVT_SHADOW_APPLIED], "EVT_STATUS.SHADOW_APPLIED not set");
    expect_reg(16'h0144, 32'd3, 32'hff, "ACT_BACKOFF after the arm");
    fw.wr(R_EVT_ENABLE, 32'd0);
    wait_irq(0, 0, "irq_event did not fall when its enable was cleared");
    fw.wr(R_EVT_STATUS, 32'd1 << EVT_SHADOW_APPLIED);
    expect_reg(R_EVT_STATUS, 0, 32'd1 << EVT_SHADOW_APPLIED, "EVT_STATUS after clear");

    // without samples sv_index stays 0, so PLACE_INDEX 0xffff0000 is exactly 16 N behind it at
    // N = 4096 and the placement is refused
    fw.wr(R_ERR_ENABLE, 32'd1 << ERR_PLACE_PAST);
    fw.wr(R_PLACE_INDEX, 32'hffff_0000);
    expect_write(R_PLACE_CMD, 32'd1, RESP_OKAY);
    wait_irq(1, 1, "irq_error did not rise with a refused placement");
    expect_reg(R_ERR_STATUS, 32'd1 << ERR_PLACE_PAST, 32'hffffffff, "ERR_STATUS after the refusal");
    expect_reg(R_TL_POS, 0, 32'hffffffff, "TL_POS after the refusal");
    recs.delete();
    records(`FI_REC_ERROR, recs);
    fi_log::check(recs.size() == 0, $sformatf(
                  "%0d error records for a refused placement", recs.size()));
    fw.wr(R_ERR_STATUS, 32'd1 << ERR_PLACE_PAST);
    wait_irq(1, 0, "irq_error did not fall after the PLACE_PAST clear");
    fw.wr(R_ERR_ENABLE, 32'd0);
  endtask
endclass

// an access in the first cycle after reset behaves as after power-up
class fi_test_reg_first_access extends fi_reg_test;
  function new(vif_t vif, string name);
    super.new(vif, name);
  endfunction

  task automatic first_cycle_read(bit [15:0] addr, bit [31:0] want, int hold);
    int n = 0;
    vif.aresetn <= 1'b0;
    env.cycles(hold);
    vif.aresetn <= 1'b1;
    vif.arvalid <= 1'b1;
    vif.araddr  <= addr;
    vif.rready  <= 1'b1;
    @(posedge vif.aclk);
    fi_log::check(vif.aresetn, "reset not released");
    while (!vif.arready && n < 50) begin
      @(posedge vif.aclk);
      n++;
    end
    fi_log::check(n == 0, $sformatf("read address taken %0d cycles after reset", n));
    vif.arvalid <= 1'b0;
    n = 0;
    @(posedge vif.aclk);
    while (!vif.rvalid && n < 50) begin
      @(posedge vif.aclk);
      n++;
    end
    fi_log::check(vif.rvalid && vif.rdata == want && vif.rresp == RESP_OKAY, $sformatf(
                  "first read after reset of %04h: %08h resp %0d", addr, vif.rdata, vif.rresp));
    vif.rready <= 1'b0;
  endtask

  task automatic first_cycle_write(bit [15:0] addr, bit [31:0] data, int hold);
    int n = 0;
    vif.aresetn <= 1'b0;
    env.cycles(hold);
    vif.aresetn <= 1'b1;
    vif.awvalid <= 1'b1;
    vif.awaddr  <= addr;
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

  task run();
    start_clean();
    for (int k = 0; k < 4; k++) begin
      int hold = rng.range(1, 6);
      first_cycle_read(R_ID, 32'h46495258, hold);
      first_cycle_read(R_SH_NUMER, SH_NUMER_RESET, hold);
      first_cycle_write(R_SH_BACKOFF, 32'h21 + k, hold);
      env.cycles(2);
      expect_reg(R_SH_BACKOFF, 32'h21 + k, 32'hff, "SH_BACKOFF written in the first cycle");
      // a write cut by reset leaves nothing behind
      fw.wr(R_SH_LOOP_EN, 32'h3);
      start_clean();
      expect_reg(R_SH_LOOP_EN, 0, 32'hffffffff, "SH_LOOP_EN after reset");
      expect_reg(R_SH_BACKOFF, 0, 32'hffffffff, "SH_BACKOFF after reset");
    end
  endtask
endclass

// shadow arm with consistent and inconsistent sets, no timeline running
class fi_test_reg_arm extends fi_reg_test;
  function new(vif_t vif, string name);
    super.new(vif, name);
  endfunction

  function bit consistent(int scs, int fft_log2, int n_prb, int backoff, int window);
    int usable[5] = '{17, 34, 68, 136, 273};
    int cp;
    if (fft_log2 < 8 || fft_log2 > 12) return 0;
    cp = 9 * (1 << fft_log2) / 128;
    if (n_prb < 1 || n_prb > usable[fft_log2-8]) return 0;
    if (n_prb > (scs ? 273 : 270)) return 0;
    if (backoff >= cp) return 0;
    if (window < 1 || window > cp / 2) return 0;
    return 1;
  endfunction

  task run();
    bit [31:0] active_numer = SH_NUMER_RESET;
    bit [31:0] active_backoff = 0;
    bit [31:0] active_cpml = SH_CPML_RESET;
    int refused = 0;
    fi_record recs[$];
    start_clean();
    for (int k = 0; k < 60; k++) begin
      int scs = rng.range(0, 1);
      int fft_log2 = rng.chance(
          85
      ) ? rng.range(
          8, 12
      ) : (rng.chance(
          50
      ) ? rng.range(
          0, 7
      ) : rng.range(
          13, 15
      ));
      int lim = fft_log2 >= 8 && fft_log2 <= 12 ? (fft_log2 == 12 ? 273 : 17 << (fft_log2 - 8)) : 50;
      int n_prb = rng.chance(20) ? rng.range(0, 511) : rng.range(lim - 2, lim + 1);
      int cp = 9 * (1 << (fft_log2 & 15)) / 128;
      int backoff = rng.chance(70) ? rng.range(0, cp > 0 ? cp - 1 : 0) : rng.range(cp, 255);
      int window = rng.chance(
          80
      ) ? rng.range(
          1, cp / 2 > 0 ? cp / 2 : 1
      ) : (rng.chance(
          50
      ) ? 0 : rng.range(
          cp / 2 + 1, 63
      ));
      bit ok;
      bit [1:0] resp;
      bit [31:0] numer;
      bit [31:0] cpml;
      if (scs == 0 && rng.chance(30)) n_prb = rng.range(269, 273);
      if (n_prb > 511) n_prb = 511;
      if (window > 63) window = 63;
      if (backoff > 255) backoff = 255;
      ok = consistent(scs, fft_log2, n_prb, backoff, window);
      numer = {7'd0, 9'(n_prb), 8'd0, 4'(fft_log2), 3'd0, 1'(scs)};
      cpml = {16'(rng.range(0, 65535)), 10'd0, 6'(window)};
      fw.wr(R_SH_NUMER, numer);
      fw.wr(R_SH_BACKOFF, 32'(backoff));
      fw.wr(R_SH_CPML, cpml);
      fw.arm(resp);
      fi_log::check(resp == (ok ? RESP_OKAY : RESP_SLVERR), $sformatf(
                    "arm of scs %0d log2 %0d prb %0d backoff %0d window %0d: resp %0d",
                    scs,
                    fft_log2,
                    n_prb,
                    backoff,
                    window,
                    resp
                    ));
      if (ok) begin
        active_numer = numer;
        active_backoff = 32'(backoff);
        active_cpml = cpml;
      end else begin
        refused++;
      end
      env.cycles(2);
      expect_reg(R_ACT_NUMER, active_numer, 32'h01ff00f1, "ACT_NUMER");
      expect_reg(16'h0144, active_backoff, 32'hff, "ACT_BACKOFF");
      expect_reg(16'h0154, active_cpml, 32'hffff003f, "ACT_CPML");
      expect_reg(R_STATE, 0, 32'h8, "STATE.ARMED without a timeline");
    end

    // refused arms set ARM_BAD and leave ARM error records
    expect_reg(R_ERR_STATUS, refused > 0 ? (32'd1 << ERR_ARM_BAD) : 0, 32'd1 << ERR_ARM_BAD,
               "ERR_STATUS.ARM_BAD");
    records(`FI_REC_ERROR, recs);
    fi_log::check(recs.size() == refused, $sformatf(
                  "%0d error records for %0d refused arms", recs.size(), refused));
    foreach (recs[i])
      fi_log::check(fi_rec_check::is_error(recs[i], ERRREC_ARM), "not an ARM record");
  endtask
endclass

// commit causes, a full queue, then a flush that retires every job
class fi_test_reg_commit extends fi_reg_test;
  function new(vif_t vif, string name);
    super.new(vif, name);
  endfunction

  task automatic try_commit(fi_desc d, int want_cause, int want_tag, int tags_used);
    bit [1:0] resp;
    int tag;
    int cause;
    int model = d.cause(273, tags_used);
    fi_log::check(model == want_cause, $sformatf(
                  "testbench rule check gives cause %0d for %s, the test expects %0d",
                  model,
                  d.describe(),
                  want_cause
                  ));
    fw.commit(d, resp, tag, cause);
    if (want_cause == CAUSE_NONE) begin
      fi_log::check(
          resp == RESP_OKAY && tag == want_tag, $sformatf(
          "commit of %s: resp %0d tag %0d, expected OKAY tag %0d", d.describe(), resp, tag, want_tag
          ));
    end else begin
      fi_log::check(resp == RESP_SLVERR && cause == want_cause, $sformatf(
                    "commit of %s: resp %0d cause %0d, expected SLVERR cause %0d",
                    d.describe(),
                    resp,
                    cause,
                    want_cause
                    ));
    end
  endtask

  task run();
    fi_desc good = new;
    fi_desc d;
    fi_record errs[$];
    fi_record jobs[$];
    int causes[$];
    int types[$];
    bit [31:0] v;
    start_clean();
    fw.wr(R_SH_BACKOFF, 32'd7);

    good.make_pdsch(1, 2, 0, 14'h0004, 14'h3ff8, 0, 50);
    good.slot = 16'd9;
    try_commit(good, CAUSE_NONE, 0, 0);
    expect_reg(R_COMMIT, 32'h100, 32'h1f010f, "COMMIT after the first accept");
    expect_reg(R_QUEUE, {16'h0001, 16'd1}, 32'hffff001f, "QUEUE");
    expect_reg(R_JOB_STATE, 32'd1, 32'h3, "JOB_STATE of tag 0");

    // one refusal for every cause from TYPE to SSB
    d = good.copy();
    d.jtype = 3'd5;
    try_commit(d, CAUSE_TYPE, 0, 1);
    causes.push_back(CAUSE_TYPE);
    types.push_back(5);
    d = good.copy();
    d.data_mask = 0;
    try_commit(d, CAUSE_SYMBOLS, 0, 1);
    causes.push_back(CAUSE_SYMBOLS);
    types.push_back(0);
    d = good.copy();
    d.spacing = 3'd3;
    try_commit(d, CAUSE_PATTERN, 0, 1);
    causes.push_back(CAUSE_PATTERN);
    types.push_back(0);
    d = good.copy();
    d.lmap[1] = d.lmap[0];
    try_commit(d, CAUSE_PORTS, 0, 1);
    causes.push_back(CAUSE_PORTS);
    types.push_back(0);
    d = good.copy();
    d.prb_start = 9'd250;
    try_commit(d, CAUSE_PRB, 0, 1);
    causes.push_back(CAUSE_PRB);
    types.push_back(0);
    d = good.copy();
    d.bundle = 3'd5;
    try_commit(d, CAUSE_BUNDLE, 0, 1);
    causes.push_back(CAUSE_BUNDLE);
    types.push_back(0);
    d = good.copy();
    d.tmode = 2'd3;
    try_commit(d, CAUSE_MODE, 0, 1);
    causes.push_back(CAUSE_MODE);
    types.push_back(0);
    d = good.copy();
    d.pscale = 0;
    try_commit(d, CAUSE_SCALE, 0, 1);
    causes.push_back(CAUSE_SCALE);
    types.push_back(0);
    d = new;
    d.slot = 16'd9;
    d.make_ssb(2, 3100, 1, 0, 0, 0);
    try_commit(d, CAUSE_SSB, 0, 1);
    causes.push_back(CAUSE_SSB);
    types.push_back(3);

    expect_reg(R_CNT_REFUSED, 32'd9, 32'hffffffff, "CNT_REFUSED");
    expect_reg(R_ERR_STATUS, 32'd1 << ERR_COMMIT_BAD, 32'h7, "ERR_STATUS commit bits");
    expect_reg(R_QUEUE, {16'h0001, 16'd1}, 32'hffff001f, "QUEUE after refusals");

    // fill every tag, then a full refusal
    for (int t = 1; t < 16; t++) begin
      d = new;
      d.slot = 16'(10 + t);
      if (t % 3 == 0) d.make_hold(14'h0ff0);
      else if (t % 3 == 1) d.make_ssb(2, 0, t % 3, 1, 0, 0);
      else d.make_pdsch(2, 4, 0, 14'h0004, 14'h3ff8, 10, 20);
      d.slot = 16'(10 + t);
      try_commit(d, CAUSE_NONE, t, t);
    end
    expect_reg(R_QUEUE, {16'hffff, 16'd16}, 32'hffff001f, "QUEUE when full");
    try_commit(good, CAUSE_FULL, 0, 16);
    causes.push_back(CAUSE_FULL);
    types.push_back(0);
    expect_reg(R_ERR_STATUS, 32'd1 << ERR_COMMIT_FULL, 32'd1 << ERR_COMMIT_FULL, "COMMIT_FULL");
    expect_reg(R_CNT_REFUSED, 32'd10, 32'hffffffff, "CNT_REFUSED");
    fw.wr(R_CNT_REFUSED, 32'd0);
    expect_reg(R_CNT_REFUSED, 32'd0, 32'hffffffff, "CNT_REFUSED after the clear");

    records(`FI_REC_ERROR, errs);
    fi_log::check(errs.size() == causes.size(), $sformatf(
                  "%0d COMMIT error records for %0d refusals", errs.size(), causes.size()));
    foreach (errs[i]) begin
      if (i >= causes.size()) break;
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
    end

    // the flush retires all sixteen jobs and keeps the registers
    fw.flush();
    env.cycles(400);
    records(`FI_REC_JOB, jobs);
    fi_log::check(jobs.size() == 16, $sformatf("%0d job records after the flush", jobs.size()));
    for (int t = 0; t < 16; t++) begin
      int found = 0;
      foreach (jobs[i])
      if (jobs[i].tag() == t && int'(jobs[i].word[0][23:20]) == OUT_FLUSHED) found++;
      fi_log::check(found == 1, $sformatf("tag %0d has %0d FLUSHED records", t, found));
    end
    expect_reg(R_QUEUE, 0, 32'hffff001f, "QUEUE after the flush");
    expect_reg(R_JOB_STATE, 0, 32'hffffffff, "JOB_STATE after the flush");
    expect_reg(R_EVT_STATUS, 32'd1 << EVT_FLUSH_DONE, 32'd1 << EVT_FLUSH_DONE, "FLUSH_DONE");
    expect_reg(R_SH_BACKOFF, 32'd7, 32'hff, "SH_BACKOFF kept through the flush");
    expect_reg(R_CNT_RETIRED, 0, 32'hffffffff, "CNT_RETIRED counts no flushed job");
    fi_log::check(env.meas.records.size() == 0, $sformatf(
                  "%0d unexpected m_meas records", env.meas.records.size()));

    // the queue takes jobs again at the lowest tag
    try_commit(good, CAUSE_NONE, 0, 0);
    try_commit(good, CAUSE_NONE, 1, 1);
  endtask
endclass

// random descriptors against the rule check of the testbench
class fi_test_commit_fuzz extends fi_reg_test;
  function new(vif_t vif, string name);
    super.new(vif, name);
  endfunction

  function fi_desc random_good();
    fi_desc d = new;
    int kind;
    void'(d.randomize());
    kind = rng.range(0, 9);
    if (kind < 5) begin
      int dmrs_type = rng.range(1, 2);
      int nrank = rng.range(1, 4);
      bit two = rng.chance(25);
      int first = rng.range(0, 3);
      bit [13:0] rs = 14'd1 << (first + 2);
      bit [13:0] data;
      if (rng.chance(50)) rs |= 14'd1 << (first + 8);
      data = 14'h3fff & ~(two ? (rs | (rs << 1)) : rs);
      d.make_pdsch(dmrs_type, nrank, two, rs, data, 0, 1);
      // data in rs symbols where the pattern leaves room
      if (d.data_room() && rng.chance(50)) d.data_mask |= {2'b00, d.rs_mask[13:0]};
      if (two && rng.chance(50)) d.lmap[0][3] = 1;
      d.prb_start = 9'(rng.range(0, 200));
      d.prb_count = 9'(rng.range(1, 273 - d.prb_start));
      d.bundle = 3'(rng.range(0, 4));
      d.eqmode = 2'(rng.range(0, 2));
      d.kernel = 3'(rng.range(0, 5));
      d.tmode = 2'(rng.range(0, 2));
      d.extrap = rng.chance(50);
      d.perre = rng.chance(50);
      d.pscale = 8'(rng.range(1, 255));
      d.refoff = 13'(rng.range(0, 8191));
    end else if (kind == 5) begin
      d.make_pdcch(14'h0007 >> rng.range(0, 2), rng.range(0, 100), rng.range(1, 48));
    end else if (kind == 6) begin
      d.make_trs(14'h0110 << rng.range(0, 3), rng.range(0, 50), rng.range(1, 200));
    end else if (kind == 7) begin
      d.make_ssb(rng.range(0, 10), rng.range(0, 12 * 273 - 240), rng.range(0, 2), rng.chance(50),
                 rng.chance(50), rng.range(0, 335));
    end else begin
      d.make_hold(14'(rng.range(1, 16383)));
    end
    d.slot = 16'(rng.range(0, 65535));
    for (int i = 0; i < 4; i++) for (int g = 0; g < 3; g++) d.cinit[i][g] = 31'(rng.next());
    return d;
  endfunction

  // one rule broken, sometimes two
  function void mutate(fi_desc d);
    int pick = rng.range(0, 24);
    // the mask rules of SSB and HOLD words other than their own fields are left alone
    if (!d.is_rs_job() && pick >= 2 && pick <= 6) return;
    case (pick)
      0:  d.jtype = 3'(rng.range(5, 7));
      1:  d.rs_mask = 0;
      2:  d.data_mask = 0;
      3:  d.syms_extra = 32'd1 << (rng.chance(50) ? rng.range(14, 15) : rng.range(30, 31));
      4:  d.rs_mask = 16'h0555;
      5: begin
        d.dbl = 1;
        d.rs_mask = 16'h0004;
      end
      6:  d.data_mask |= d.rs_mask;
      7:  d.spacing = 3'(rng.chance(50) ? rng.range(0, 1) : 2 * rng.range(0, 3) + 1);
      8:  d.ngroup = 0;
      9:  d.gstep = 0;
      10: d.offset = 3'(rng.range(1, 7));
      11: d.nodata = 3'b111;
      12: d.fcc = 1;
      13: d.rank = 3'(rng.chance(50) ? 0 : rng.range(5, 7));
      14: d.lmap[0][1:0] = 2'(rng.range(1, 3));
      15: d.lmap[rng.range(0, 3)] = 4'(rng.range(1, 15));
      16: d.prb_count = 0;
      17: d.prb_start = 9'(273 - d.prb_count + rng.range(1, 100));
      18: d.bundle = 3'(rng.range(5, 7));
      19: d.eqmode = 2'd3;
      20: d.kernel = 3'(rng.range(6, 7));
      21: d.pscale = 0;
      22: d.kssb = 12'(rng.range(3037, 4095));
      23: d.nid2 = 2'd3;
      default: begin
        d.nid1v = 1;
        d.nid1  = 9'(rng.range(336, 511));
      end
    endcase
  endfunction

  task run();
    int used = 0;
    int accepted = 0;
    int refused = 0;
    int dataroom = 0;
    int seen[12];
    int expected_errors[$];
    fi_record errs[$];
    start_clean();
    foreach (seen[i]) seen[i] = 0;
    for (int k = 0; k < 220; k++) begin
      fi_desc d = random_good();
      int want;
      bit [1:0] resp;
      int tag;
      int cause;
      if (rng.chance(75)) mutate(d);
      if (rng.chance(15)) mutate(d);
      want = d.cause(273, used);
      fw.commit(d, resp, tag, cause);
      seen[want]++;
      if (want == CAUSE_SYMBOLS && d.dataroom_case()) dataroom++;
      if (want == CAUSE_NONE) begin
        fi_log::check(resp == RESP_OKAY && tag == used, $sformatf(
                      "commit %0d of %s: resp %0d tag %0d, expected OKAY tag %0d",
                      k,
                      d.describe(),
                      resp,
                      tag,
                      used
                      ));
        used++;
        accepted++;
      end else begin
        fi_log::check(resp == RESP_SLVERR && cause == want, $sformatf(
                      "commit %0d of %s: resp %0d cause %0d, expected cause %0d",
                      k,
                      d.describe(),
                      resp,
                      cause,
                      want
                      ));
        refused++;
        expected_errors.push_back(want);
      end
      if (used == 16 && rng.chance(30)) begin
        fw.flush();
        env.cycles(300);
        used = 0;
      end
    end
    records(`FI_REC_ERROR, errs, 300);
    fi_log::check(errs.size() == expected_errors.size(), $sformatf(
                  "%0d COMMIT records for %0d refusals", errs.size(), expected_errors.size()));
    foreach (errs[i])
      if (i < expected_errors.size())
        fi_log::check(int'(errs[i].word[1][20:16]) == expected_errors[i], $sformatf(
                      "COMMIT record %0d holds cause %0d, expected %0d",
                      i,
                      errs[i].word[1][20:16],
                      expected_errors[i]
                      ));
    for (int c = 0; c <= CAUSE_SSB; c++)
      fi_log::info($sformatf("cause %0d seen %0d times", c, seen[c]));
    fi_log::info($sformatf(
                 "%0d accepted, %0d refused, %0d data-room cases", accepted, refused, dataroom));
  endtask
endclass

// data in an rs symbol whose pattern leaves no room: the mask rule comes first in the table
class fi_test_commit_dataroom extends fi_reg_test;
  function new(vif_t vif, string name);
    super.new(vif, name);
  endfunction

  task run();
    fi_desc d = new;
    bit [1:0] resp;
    int tag;
    int cause;
    start_clean();
    d.make_pdsch(2, 3, 0, 14'h0104, 14'h3fff, 0, 20);
    d.nodata = 3'b111;
    fi_log::check(d.cause(273, 0) == CAUSE_SYMBOLS, "rule check disagrees with the test");
    fw.commit(d, resp, tag, cause);
    fi_log::check(resp == RESP_SLVERR && cause == CAUSE_SYMBOLS, $sformatf(
                  "commit with data in rs symbols without room: resp %0d cause %0d, expected %0d",
                  resp,
                  cause,
                  CAUSE_SYMBOLS
                  ));
  endtask
endclass

// a HOLD job ends at its release, a release of any other tag is refused
class fi_test_reg_hold extends fi_reg_test;
  function new(vif_t vif, string name);
    super.new(vif, name);
  endfunction

  task run();
    fi_desc h = new;
    fi_desc p = new;
    fi_record jobs[$];
    bit [1:0] resp;
    int tag;
    int cause;
    bit [31:0] v;
    start_clean();
    h.make_hold(14'h3fff);
    h.slot = 16'd40;
    fw.commit(h, resp, tag, cause);
    fi_log::check(resp == RESP_OKAY && tag == 0, "HOLD commit refused");
    p.make_pdsch(1, 1, 0, 14'h0004, 14'h3ff8, 0, 10);
    p.slot = 16'd40;
    fw.commit(p, resp, tag, cause);
    fi_log::check(resp == RESP_OKAY && tag == 1, "PDSCH commit under a HOLD refused");

    // a PDSCH tag and a free tag are no HOLD
    expect_write(R_HOLD_RELEASE, 32'd1, RESP_SLVERR);
    expect_write(R_HOLD_RELEASE, 32'd7, RESP_SLVERR);
    fw.rd(R_ERR_STATUS, v);
    fi_log::check(v[ERR_CMD], "ERR_STATUS.CMD not set by a bad release");

    expect_write(R_HOLD_RELEASE, 32'd0, RESP_OKAY);
    records(`FI_REC_JOB, jobs);
    fi_log::check(jobs.size() == 1 && fi_rec_check::is_job(jobs[0], 0, `FI_JOB_HOLD, OUT_DONE
                  ) && jobs[0].word[1][15:0] == 16'd40, $sformatf(
                  "%0d job records after the HOLD release", jobs.size()));
    expect_reg(R_QUEUE, {16'h0002, 16'd1}, 32'hffff001f, "QUEUE after the release");
    expect_reg(R_EVT_STATUS, 32'd1 << EVT_JOB_END, 32'd1 << EVT_JOB_END, "EVT_STATUS.JOB_END");
    expect_write(R_HOLD_RELEASE, 32'd0, RESP_SLVERR);
  endtask
endclass
