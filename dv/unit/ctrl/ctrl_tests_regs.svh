// register map tests

typedef struct {
  bit [15:0] addr;
  bit [31:0] reset;
  bit [31:0] mask;
} reg_entry_t;

function automatic void reg_table(ref reg_entry_t regs[$]);
  bit [31:0] caps = (24 << 24) | (4 << 19) | (4 << 16) | (6 << 13) | (16 << 8) | 18;
  bit [31:0] numer = 1 | (12 << 4) | (273 << 16);
  regs.delete();
  // read-write registers: reset value and writable bits
  regs.push_back('{R_EVT_ENABLE, 0, 32'h7ff});
  regs.push_back('{R_ERR_ENABLE, 0, 32'hfff});
  regs.push_back('{R_SH_NUMER, numer, 32'h01ff00f1});
  regs.push_back('{R_SH_NUMER + 4, 0, 32'hff});
  regs.push_back('{R_SH_NUMER + 8, 0, 32'hffffffff});
  regs.push_back('{R_SH_NUMER + 12, 0, 32'h3});
  regs.push_back('{R_SH_NUMER + 16, 0, 32'hffffffff});
  regs.push_back('{R_SH_NUMER + 20, 32'he6660008, 32'hffff003f});
  regs.push_back('{R_SH_NUMER + 24, 32'h000a0000, 32'h001f0fff});
  regs.push_back('{R_SH_NUMER + 28, 0, 32'hffffffff});
  regs.push_back('{R_PLACE_INDEX, 0, 32'hffffffff});
  regs.push_back('{R_PLACE_POS, 0, 32'hffff000f});
  regs.push_back('{R_NCO_LOAD, 0, 32'hffffffff});
  regs.push_back('{R_SRCH_WINDOW, 0, 32'h00ffffff});
  regs.push_back('{R_CPML_ACQ_CFG, 4, 32'hf});
  regs.push_back('{R_MEAS_LIMIT, 4096, 32'hffff});
  for (int i = 0; i < DESC_WORDS; i++) regs.push_back('{R_DESC0 + 4 * i, 0, 32'hffffffff});
endfunction

function automatic void ro_table(ref reg_entry_t regs[$]);
  bit [31:0] caps = (24 << 24) | (4 << 19) | (4 << 16) | (6 << 13) | (16 << 8) | 18;
  bit [31:0] numer = 1 | (12 << 4) | (273 << 16);
  regs.delete();
  regs.push_back('{R_ID, 32'h46495258, 0});
  regs.push_back('{R_VERSION, 32'h00010000, 0});
  regs.push_back('{R_CAPS, caps, 0});
  regs.push_back('{R_STATE, (18 << 24) | (6 << 16) | (1 << 5) | (1 << 4), 0});
  regs.push_back('{R_EVT_STATUS, 0, 0});
  regs.push_back('{R_ERR_STATUS, 0, 0});
  for (int i = 0; i < 5; i++) regs.push_back('{R_CNT_MEAS_DROP + 4 * i, 0, 0});
  regs.push_back('{R_SLIP_COUNT, 0, 0});
  regs.push_back('{R_NCO_PHASE, 0, 0});
  regs.push_back('{R_SH_ARM, 0, 0});
  regs.push_back('{R_ACT_NUMER, numer, 0});
  regs.push_back('{R_ACT_NUMER + 4, 0, 0});
  regs.push_back('{R_ACT_NUMER + 8, 0, 0});
  regs.push_back('{R_ACT_NUMER + 12, 0, 0});
  regs.push_back('{R_ACT_NUMER + 16, 0, 0});
  regs.push_back('{R_ACT_NUMER + 20, 32'he6660008, 0});
  regs.push_back('{R_ACT_NUMER + 24, 32'h000a0000, 0});
  regs.push_back('{R_ACT_NUMER + 28, 0, 0});
  regs.push_back('{R_TL_POS, 0, 0});
  regs.push_back('{R_SV_INDEX, 0, 0});
  regs.push_back('{R_SRCH_STATUS, 0, 0});
  for (int i = 0; i < 16; i++) regs.push_back('{R_PEAK0 + 4 * i, 0, 0});
  for (int i = 0; i < 9; i++) regs.push_back('{R_EST_POS + 4 * i, (i == 4) ? 4 : 0, 0});
  for (int i = 0; i < 8; i++) regs.push_back('{R_PWR0 + 4 * i, 0, 0});
  for (int i = 0; i < 4; i++) regs.push_back('{R_AFC_WORD + 4 * i, 0, 0});
  regs.push_back('{R_COMMIT, 0, 0});
  regs.push_back('{R_QUEUE, 0, 0});
  regs.push_back('{R_JOB_STATE, 0, 0});
  regs.push_back('{R_HOLD_RELEASE, 0, 0});
  regs.push_back('{R_RESOURCES, 0, 0});
  regs.push_back('{R_PAGE_FREE, 32'h3ffff, 0});
  regs.push_back('{R_CTRL, 0, 0});
  regs.push_back('{R_PLACE_CMD, 0, 0});
  regs.push_back('{R_RENUM, 0, 0});
  regs.push_back('{R_COEF, 0, 0});
  regs.push_back('{R_COEF + 16'h3ffc, 0, 0});
endfunction

task automatic t_reset_values();
  reg_entry_t regs[$];
  reg_table(regs);
  foreach (regs[i]) expect_read(regs[i].addr, regs[i].reset, "reset value");
  ro_table(regs);
  foreach (regs[i]) expect_read(regs[i].addr, regs[i].reset, "reset value");
endtask

task automatic t_read_write();
  reg_entry_t regs[$];
  bit [31:0] values[$];
  bit [31:0] data;
  bit [1:0] resp;
  reg_table(regs);
  foreach (regs[i]) begin
    values.push_back($urandom());
    bus.write(regs[i].addr, values[i], resp);
    score.check(resp == OKAY, $sformatf("write 0x%04h response", regs[i].addr));
  end
  foreach (regs[i]) expect_read(regs[i].addr, values[i] & regs[i].mask, "read back");

  // read-only registers ignore writes (skip the command and counter addresses)
  ro_table(regs);
  foreach (regs[i]) begin
    if (regs[i].addr == R_CTRL || regs[i].addr == R_PLACE_CMD || regs[i].addr == R_RENUM ||
        regs[i].addr == R_COMMIT || regs[i].addr == R_HOLD_RELEASE ||
        regs[i].addr == R_SH_ARM || regs[i].addr == R_EVT_STATUS ||
        regs[i].addr == R_ERR_STATUS || regs[i].addr >= R_COEF ||
        (regs[i].addr >= R_CNT_MEAS_DROP && regs[i].addr <= R_CNT_RETIRED))
      continue;
    bus.write(regs[i].addr, $urandom(), resp);
    score.check(resp == OKAY, $sformatf("write to read-only 0x%04h response", regs[i].addr));
  end
  reset();
  ro_table(regs);
  foreach (regs[i]) begin
    if (regs[i].addr >= R_COEF || regs[i].addr == R_CTRL) continue;
    expect_read(regs[i].addr, regs[i].reset, "read-only after writes");
  end
endtask

task automatic t_status_and_irq();
  bit [31:0] data;
  reset();

  // an event sets its bit, the enable raises the interrupt a cycle later
  @(negedge vif.aclk);
  vif.pwr_valid = 1;
  @(negedge vif.aclk);
  vif.pwr_valid = 0;
  expect_read(R_EVT_STATUS, 1 << 7, "pwr event");
  score.check(vif.irq_event == 0, "no interrupt without enable");
  bus.wr(R_EVT_ENABLE, 1 << 7);
  wait_cycles(2);
  score.check(vif.irq_event == 1, "irq_event with enable");
  bus.wr(R_EVT_STATUS, 1 << 7);
  wait_cycles(2);
  expect_read(R_EVT_STATUS, 0, "cleared by one");
  score.check(vif.irq_event == 0, "irq_event drops after clear");

  // a set in the cycle the clear executes wins
  bus.fast = 1;
  @(negedge vif.aclk);
  vif.pwr_valid = 1;
  @(negedge vif.aclk);
  vif.pwr_valid = 0;
  fork
    bus.wr(R_EVT_STATUS, 1 << 7);
    begin
      // handshake in the first cycle, execution in the next
      @(negedge vif.aclk);
      vif.pwr_valid = 1;
      @(negedge vif.aclk);
      vif.pwr_valid = 0;
    end
  join
  bus.fast = 0;
  expect_read(R_EVT_STATUS, 1 << 7, "set beats clear in one cycle");
  bus.wr(R_EVT_STATUS, 32'hffffffff);
  expect_read(R_EVT_STATUS, 0, "clear after race");

  // error side
  @(negedge vif.aclk);
  vif.lane_err = 1;
  @(negedge vif.aclk);
  vif.lane_err = 0;
  expect_read(R_ERR_STATUS, 1 << 6, "lane error status");
  bus.wr(R_ERR_ENABLE, 1 << 6);
  wait_cycles(2);
  score.check(vif.irq_error == 1, "irq_error with enable");
  bus.wr(R_ERR_STATUS, 1 << 6);
  wait_cycles(2);
  score.check(vif.irq_error == 0, "irq_error after clear");
  bus.wr(R_ERR_ENABLE, 0);
  bus.wr(R_EVT_ENABLE, 0);
endtask

task automatic t_counters();
  reset();
  repeat (3) begin
    @(negedge vif.aclk);
    vif.lane_err = 1;
    @(negedge vif.aclk);
    vif.lane_err = 0;
  end
  expect_read(R_CNT_LANE_ERR, 3, "lane error count");
  // a clear together with an event reads 1
  bus.fast = 1;
  fork
    bus.wr(R_CNT_LANE_ERR, 0);
    begin
      @(negedge vif.aclk);
      vif.lane_err = 1;
      @(negedge vif.aclk);
      vif.lane_err = 0;
    end
  join
  bus.fast = 0;
  expect_read(R_CNT_LANE_ERR, 1, "clear with event reads 1");
  bus.wr(R_CNT_LANE_ERR, 0);
  expect_read(R_CNT_LANE_ERR, 0, "clear");
  @(negedge vif.aclk);
  vif.page_drop_valid = 1;
  vif.page_drop_slot  = 7;
  vif.page_drop_sym   = 3;
  @(negedge vif.aclk);
  vif.page_drop_valid = 0;
  expect_read(R_CNT_PAGE_DROP, 1, "page drop count");
  expect_read(R_ERR_STATUS, 1 << 4, "page drop status", 1 << 4);
endtask

task automatic t_bus_errors();
  bit [31:0] data;
  bit [1:0] resp;
  bit [15:0] holes[$] = '{
      16'h000C,
      16'h0030,
      16'h005C,
      16'h0124,
      16'h0160,
      16'h01C8,
      16'h0264,
      16'h02B0,
      16'h0460,
      16'h0498,
      16'h3FFC,
      16'h8000,
      16'hFFFC
  };
  reset();
  foreach (holes[i]) begin
    bus.read(holes[i], data, resp);
    score.check(resp == SLVERR && data == 0, $sformatf("unmapped read 0x%04h", holes[i]));
    bus.write(holes[i], 32'h12345678, resp);
    score.check(resp == SLVERR, $sformatf("unmapped write 0x%04h", holes[i]));
  end
  // partial write has no effect
  bus.write(R_PLACE_INDEX, 32'hdeadbeef, resp, 4'b0011);
  score.check(resp == SLVERR, "partial write refused");
  expect_read(R_PLACE_INDEX, 0, "partial write has no effect");
  expect_read(R_ERR_STATUS, 1 << 9, "bus error status");
  // address bits [1:0] are ignored
  bus.wr(R_PLACE_INDEX + 2, 32'h0badcafe);
  expect_read(R_PLACE_INDEX + 1, 32'h0badcafe, "low address bits ignored");
endtask

task automatic t_commands();
  bit saw_place;
  bit saw_coef;
  bit [11:0] coef_addr;
  bit [31:0] coef_data;
  reset();
  bus.wr(R_PLACE_INDEX, 32'h00012345);
  bus.wr(R_PLACE_POS, (16'h0021 << 16) | 5);
  fork
    bus.wr(R_PLACE_CMD, 1);
    begin
      saw_place = 0;
      repeat (30) begin
        @(negedge vif.aclk);
        if (vif.place_valid) begin
          saw_place = (vif.place_index == 32'h00012345) && (vif.place_slot == 16'h21) &&
              (vif.place_sym == 5);
        end
      end
    end
  join
  score.check(saw_place, "place_valid with index, slot and symbol");
  fork
    bus.wr(R_COEF + 4 * 2049, 32'h00abcdef);
    begin
      saw_coef = 0;
      repeat (30) begin
        @(negedge vif.aclk);
        if (vif.coef_valid) begin
          saw_coef  = 1;
          coef_addr = vif.coef_addr;
          coef_data = vif.coef_data;
        end
      end
    end
  join
  score.check(saw_coef && coef_addr == 2049 && coef_data == 32'h00abcdef, "coefficient write");
  bus.wr(R_RENUM, 40);
  expect_read(R_RENUM, (1 << 31) | 40, "renum pending");
  models.announce(9, 13);
  expect_read(R_RENUM, 40, "renum pending cleared at boundary");
  bus.wr(R_CTRL, 2);
  @(negedge vif.aclk);
  vif.srch_done = 1;
  @(negedge vif.aclk);
  vif.srch_done = 0;
  expect_read(R_SRCH_STATUS, 2, "search done sticky");
  bus.wr(R_CTRL, 2);
  expect_read(R_SRCH_STATUS, 0, "search start clears done");
endtask

task automatic t_readback();
  reset();
  @(negedge vif.aclk);
  vif.est_valid = 1;
  vif.est = 0;
  vif.est[`FI_EST_SYM_LSB+:4] = 6;
  vif.est[`FI_EST_SLOT_LSB+:16] = 16'h1234;
  vif.est[`FI_EST_TIME_LSB+:8] = 8'hfd;
  vif.est[`FI_EST_CFO_LSB+:16] = 16'h8001;
  vif.est[`FI_EST_METRIC_LSB+:16] = 16'hf000;
  vif.est[`FI_EST_GATE_LSB] = 1;
  vif.est[`FI_EST_DRIFT_LSB+:2] = 2'b11;
  vif.pil_cfo_valid = 1;
  vif.pil_cfo = 16'h0102;
  vif.fpt_valid = 1;
  vif.fpt_timing = 16'hff80;
  vif.srch_peaks = 0;
  vif.srch_peaks[63:0] = 64'h8000_0049_0001_2345;
  vif.srch_peaks[511:448] = 64'h1000_0000_0009_8765;
  vif.pwr[95:64] = 32'h00c0ffee;
  vif.clip_count[31:16] = 16'd77;
  @(negedge vif.aclk);
  vif.est_valid = 0;
  vif.pil_cfo_valid = 0;
  vif.fpt_valid = 0;
  vif.est = 0;
  expect_read(R_EST_POS, (16'h1234 << 16) | 6, "estimate position");
  expect_read(R_EST_TIMING, (16'h8001 << 16) | 8'hfd, "estimate timing and cfo");
  expect_read(R_EST_METRIC, (2'b11 << 17) | (1 << 16) | 16'hf000, "estimate metric");
  expect_read(R_PIL_CFO, 16'h0102, "pilot cfo");
  expect_read(R_FPT_TIMING, 16'hff80, "first path");
  expect_read(R_PEAK0, 32'h0001_2345, "peak 0 low");
  expect_read(R_PEAK0 + 4, 32'h8000_0049, "peak 0 high");
  expect_read(R_PEAK0 + 56, 32'h0009_8765, "peak 7 low");
  expect_read(R_CLIP0 + 4, 77, "clip count antenna 1");
  expect_read(R_EVT_STATUS, (1 << 8) | (1 << 9), "estimate and pilot events");

  // power is taken only with its strobe
  expect_read(R_PWR0 + 8, 0, "power without its strobe");
  @(negedge vif.aclk);
  vif.pwr_valid = 1;
  @(negedge vif.aclk);
  vif.pwr_valid = 0;
  vif.pwr = 0;
  expect_read(R_PWR0 + 8, 32'h00c0ffee, "power antenna 2");
  expect_read(R_PWR0, 0, "power antenna 0");
  reset();
  expect_read(R_PWR0 + 8, 0, "power after reset");
endtask
