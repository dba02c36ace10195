// directed and random tests of fi_ctrl
class ctrl_test;
  virtual ctrl_if vif;
  Score score;
  Axil bus;
  Units models;

  function new(virtual ctrl_if vif);
    this.vif = vif;
    score = new();
    bus = new(vif);
    models = new(vif, score);
  endfunction

  task automatic reset(int cycles = 5);
    @(negedge vif.aclk);
    vif.aresetn = 0;
    bus.idle();
    models.drive_idle();
    models.clear();
    models.scs = 1;
    models.log2 = 12;
    models.n_prb = 273;
    models.ls_stall = 0;
    models.eq_stall = 0;
    models.ssb_stall = 0;
    models.meas_ready_pct = 100;
    repeat (cycles) @(negedge vif.aclk);
    vif.aresetn = 1;
    @(negedge vif.aclk);
  endtask

  task automatic expect_read(bit [15:0] addr, bit [31:0] value, string what,
                             bit [31:0] mask = 32'hffffffff);
    bit [31:0] data;
    bit [ 1:0] resp;
    bus.read(addr, data, resp);
    score.check(
        resp == OKAY && (data & mask) == (value & mask), $sformatf(
        "%s: read 0x%04h = 0x%08h resp %0d, expected 0x%08h", what, addr, data, resp, value & mask
        ));
  endtask

  task automatic wait_cycles(int n);
    repeat (n) @(negedge vif.aclk);
  endtask

  // wait until no tag is in use
  task automatic wait_queue_empty(int limit = 20000);
    bit [31:0] value;
    int waited = 0;
    do begin
      bus.rd(R_QUEUE, value);
      wait_cycles(20);
      waited += 25;
    end while (value[4:0] != 0 && waited < limit);
    score.check(value[4:0] == 0, $sformatf("queue still holds %0d jobs", value[4:0]));
  endtask

  task automatic commit(desc_t d, output bit [1:0] resp, output int tag, output int cause);
    bus.commit(d, resp, tag, cause);
  endtask

  task automatic commit_ok(desc_t d, output int tag, input string what);
    bit [1:0] resp;
    int cause;
    bus.commit(d, resp, tag, cause);
    score.check(resp == OKAY, $sformatf("%s: commit refused, cause %0d", what, cause));
  endtask

  // work items and the record of one job against the descriptor
  task automatic check_job(int tag, desc_t d, int outcome, string what, int drop_mask = 0);
    record_t found[$];
    int r[$];
    int list[$];
    int entry_of[int];
    int slot = d[0][31:16];
    int tmode = d[6][9:8];
    bit extrap = d[6][11];
    bit dbl = d[2][11];
    bit [13:0] data = d[1][29:16];
    int last_data = -1;
    int seen = 0;
    int prev = -1;
    if (d[0][2:0] > 2) r.delete();
    else RefModel::rs_list(d, r);
    for (int l = 0; l < 14; l++) if (data[l]) last_data = l;

    // rs work items
    foreach (models.ls_log[i]) begin
      bit [`FI_LSWI_W-1:0] wi = models.ls_log[i].wi;
      int index;
      if (wi[`FI_LSWI_TAG_LSB+:4] != tag) continue;
      index = wi[`FI_LSWI_RSIDX_LSB+:2];
      entry_of[index] = wi[`FI_LSWI_ENTRY_LSB+:3];
      score.check(wi[`FI_LSWI_SYM_LSB+:4] == r[index], $sformatf("%s: ls symbol", what));
      score.check(wi[`FI_LSWI_PAGE0_LSB+:5] == models.page_of_sym[slot*16+r[index]], $sformatf(
                  "%s: ls page0 of symbol %0d", what, r[index]));
      if (dbl)
        score.check(wi[`FI_LSWI_PAGE1_LSB+:5] == models.page_of_sym[slot*16+r[index]+1], $sformatf(
                    "%s: ls page1", what));
      score.check(wi[`FI_LSWI_TYPE_LSB+:3] == d[0][2:0], $sformatf("%s: ls type", what));
      score.check(wi[`FI_LSWI_PATTERN_LSB+:16] == d[2][15:0], $sformatf("%s: ls pattern", what));
      score.check(wi[`FI_LSWI_PORTS_LSB+:24] == d[3][23:0], $sformatf("%s: ls ports", what));
      score.check(wi[`FI_LSWI_PRB_LSB+:21] == d[4][20:0], $sformatf("%s: ls prb", what));
      score.check(wi[`FI_LSWI_SCALE_LSB+:29] == d[5][28:0], $sformatf("%s: ls scale", what));
      score.check(wi[`FI_LSWI_KERNEL_LSB+:3] == d[6][6:4], $sformatf("%s: ls kernel", what));
      for (int g = 0; g < 3; g++) begin
        int first = dbl ? 2 * index : index;
        score.check(wi[`FI_LSWI_CINIT_LSB+31*g+:31] == d[8+3*first+g][30:0], $sformatf(
                    "%s: ls c_init %0d group %0d", what, index, g));
        if (dbl)
          score.check(wi[`FI_LSWI_CINIT1_LSB+31*g+:31] == d[8+3*(first+1)+g][30:0], $sformatf(
                      "%s: ls second c_init %0d group %0d", what, index, g));
      end
      seen++;
    end
    if (outcome == O_DONE) begin
      int expected_ls = 0;
      foreach (r[i]) if (!drop_mask[r[i]] && !(dbl && drop_mask[r[i]+1])) expected_ls++;
      score.check(seen == expected_ls, $sformatf(
                  "%s: %0d ls items, expected %0d", what, seen, expected_ls));
    end

    // data work items, in symbol order
    seen = 0;
    foreach (models.eq_log[i]) begin
      bit [`FI_EQWI_W-1:0] wi = models.eq_log[i].wi;
      int l;
      if (wi[`FI_EQWI_TAG_LSB+:4] != tag) continue;
      l = wi[`FI_EQWI_SYM_LSB+:4];
      score.check(l > prev && data[l], $sformatf("%s: eq symbol %0d out of order", what, l));
      prev = l;
      seen++;
      score.check(wi[`FI_EQWI_LAST_LSB] == (l == last_data), $sformatf("%s: eq last", what));
      score.check(wi[`FI_EQWI_ISRS_LSB] == d[1][l], $sformatf("%s: eq isrs", what));
      score.check(wi[`FI_EQWI_PVALID_LSB] == !drop_mask[l], $sformatf("%s: eq pvalid", what));
      if (!drop_mask[l])
        score.check(wi[`FI_EQWI_PAGE_LSB+:5] == models.page_of_sym[slot*16+l], $sformatf(
                    "%s: eq page of symbol %0d", what, l));
      score.check(wi[`FI_EQWI_PATTERN_LSB+:16] == d[2][15:0], $sformatf("%s: eq pattern", what));
      score.check(wi[`FI_EQWI_PORTS_LSB+:24] == d[3][23:0], $sformatf("%s: eq ports", what));
      score.check(wi[`FI_EQWI_PRB_LSB+:21] == d[4][20:0], $sformatf("%s: eq prb", what));
      score.check(wi[`FI_EQWI_MODE_LSB+:12] == d[6][11:0], $sformatf("%s: eq mode", what));
      RefModel::entry_list(r, l, tmode, extrap, list);
      score.check(wi[`FI_EQWI_NENT_LSB+:3] == list.size(), $sformatf(
                  "%s: symbol %0d lists %0d entries, expected %0d",
                  what,
                  l,
                  wi[`FI_EQWI_NENT_LSB+:3],
                  list.size()
                  ));
      foreach (list[k]) begin
        bit failed = drop_mask[r[list[k]]] || (dbl && drop_mask[r[list[k]]+1]);
        score.check(wi[`FI_EQWI_ENTSYM_LSB+4*k+:4] == r[list[k]], $sformatf(
                    "%s: symbol %0d entry symbol %0d", what, l, k));
        score.check(wi[`FI_EQWI_ENTFAIL_LSB+k] == failed, $sformatf(
                    "%s: symbol %0d entry %0d failed flag", what, l, k));
        if (entry_of.exists(list[k]))
          score.check(wi[`FI_EQWI_ENT_LSB+3*k+:3] == entry_of[list[k]], $sformatf(
                      "%s: symbol %0d entry id %0d", what, l, k));
      end
    end
    if (outcome == O_DONE)
      score.check(seen == $countones(data), $sformatf(
                  "%s: %0d eq items, expected %0d", what, seen, $countones(data)));

    // status record
    void'(models.job_records(tag, found));
    score.check(found.size() >= 1, $sformatf("%s: no job record for tag %0d", what, tag));
    if (found.size() >= 1) begin
      record_t rec = found[found.size()-1];
      score.check(rec.words.size() == 3, $sformatf("%s: job record length", what));
      score.check(rec.words[0][23:20] == outcome, $sformatf(
                  "%s: outcome %0d, expected %0d", what, rec.words[0][23:20], outcome));
      score.check(rec.words[0][18:16] == d[0][2:0], $sformatf("%s: record type", what));
      score.check(rec.words[1][15:0] == slot, $sformatf("%s: record slot", what));
    end
  endtask

  `include "ctrl_tests_regs.svh"
  `include "ctrl_tests_jobs.svh"

  task automatic run_all();
    vif.aresetn = 0;
    bus.idle();
    models.drive_idle();
    models.run();
    reset();
    score.current = "registers";
    t_reset_values();
    t_read_write();
    t_status_and_irq();
    t_counters();
    t_bus_errors();
    t_commands();
    t_readback();
    score.current = "commit";
    t_malformed();
    t_random_descriptors();
    t_queue_full();
    score.current = "pages";
    t_page_readers();
    t_release_and_claim();
    t_commit_vs_start();
    t_hold_late();
    t_hold_retire_race();
    t_hold_release_race();
    score.current = "dispatch";
    t_dr1_wiener();
    t_dr1_two_jobs();
    t_commit_order();
    t_cross_slot();
    t_ssb_job();
    t_dropped_symbols();
    t_random_traffic();
    t_meas_holdoff();
    score.current = "config";
    t_retire();
    t_stale_epoch();
    t_place_loops_held();
    t_place_hold();
    t_event_held();
    t_place_past();
    t_arm();
    score.current = "flush";
    t_flush();
    t_reset_mid_traffic();
    t_reset_one_edge();
    score.current = "pairs";
    t_dropped_pairs();
  endtask
endclass
