`include "fi_defs.vh"

module tb_search;

  localparam int WATCHDOG = 400000;

  logic aclk = 1'b0;
  logic aresetn = 1'b0;
  logic flush = 1'b0;
  logic sv_valid = 1'b0;
  logic [`FI_VEC_W-1:0] sv_data = '0;
  logic [`FI_IDX_W-1:0] sv_index = '0;
  logic cfg_scs = 1'b1;
  logic [`FI_FFT_LOG2_W-1:0] cfg_fft_log2 = 4'd12;
  logic [`FI_PHASE_W-1:0] cfg_ssb_mix = '0;
  logic srch_start = 1'b0;
  logic [23:0] srch_window = '0;
  logic srch_busy;
  logic srch_done;
  logic [`FI_NPEAK*`FI_PEAK_W-1:0] srch_peaks;
  logic rep_valid;
  logic rep_ready = 1'b0;
  logic [`FI_REP_W-1:0] rep_data;

  always #1 aclk = !aclk;

  fi_search dut (
      .aclk        (aclk),
      .aresetn     (aresetn),
      .flush       (flush),
      .sv_valid    (sv_valid),
      .sv_data     (sv_data),
      .sv_index    (sv_index),
      .cfg_scs     (cfg_scs),
      .cfg_fft_log2(cfg_fft_log2),
      .cfg_ssb_mix (cfg_ssb_mix),
      .srch_start  (srch_start),
      .srch_window (srch_window),
      .srch_busy   (srch_busy),
      .srch_done   (srch_done),
      .srch_peaks  (srch_peaks),
      .rep_valid   (rep_valid),
      .rep_ready   (rep_ready),
      .rep_data    (rep_data)
  );

  // one precomputed case: configuration, expected list, sample vectors
  class search_case;
    string name;
    int scs, log2n, window, pace, nvec, npeak;
    longint unsigned mix_word, index0;
    int nid2, hyp;
    longint unsigned pss_index;
    logic [63:0] peaks[8];
    logic [127:0] vectors[$];

    function bit load(string path);
      int fd;
      int code;
      logic [127:0] word;
      fd = $fopen(path, "r");
      if (fd == 0) return 0;
      code =
          $fscanf(fd, "%d %d %d %d %d %d %d\n", scs, log2n, mix_word, window, pace, index0, nvec);
      if (code != 7) return 0;
      code = $fscanf(fd, "%d %d %d\n", nid2, hyp, pss_index);
      if (code != 3) return 0;
      code = $fscanf(fd, "%d\n", npeak);
      if (code != 1) return 0;
      for (int i = 0; i < 8; i++) begin
        code = $fscanf(fd, "%h\n", peaks[i]);
        if (code != 1) return 0;
      end
      for (int v = 0; v < nvec; v++) begin
        code = $fscanf(fd, "%h\n", word);
        if (code != 1) return 0;
        vectors.push_back(word);
      end
      $fclose(fd);
      return 1;
    endfunction
  endclass

  int passed = 0;
  int failed = 0;
  int case_cycles = 0;
  int credit = 0;

  // cycles to the next vector for a pace given in eighths of a cycle; with
  // jitter a step now and then takes one cycle more and the next ones make
  // up for it, as the front end does
  function automatic int next_step(int pace8, bit jitter);
    int step;
    // a negative pace is the burst pattern: 80 beats two cycles apart, then
    // a 72-cycle pause, 2.9 cycles a beat on average
    if (pace8 < 0) begin
      credit++;
      if (credit == 80) begin
        credit = 0;
        return 74;
      end
      return 2;
    end
    credit += pace8;
    step = credit / 8;
    credit -= 8 * step;
    if (jitter && ($urandom % 5 == 0)) begin
      step++;
      credit -= 8;
    end
    if (step < 2) begin
      credit -= 8 * (2 - step);
      step = 2;
    end
    return step;
  endfunction

  always @(posedge aclk) case_cycles <= case_cycles + 1;

  task automatic reset_dut();
    aresetn <= 1'b0;
    repeat (4) @(posedge aclk);
    aresetn <= 1'b1;
    @(posedge aclk);
  endtask

  task automatic flush_dut();
    flush <= 1'b1;
    repeat (4) @(posedge aclk);
    flush <= 1'b0;
    @(posedge aclk);
  endtask

  // start a search, feed part of the case, then cut it with a flush or a reset
  task automatic cut_case(search_case c, bit by_reset, output bit ok);
    int seen_done = 0;
    int seen_record = 0;
    ok = 1;
    srch_window <= c.window[23:0];
    srch_start  <= 1'b1;
    @(posedge aclk);
    srch_start <= 1'b0;
    rep_ready  <= 1'b1;
    for (int v = 0; v < c.nvec / 2; v++) begin
      sv_valid <= 1'b1;
      sv_data  <= c.vectors[v];
      sv_index <= c.index0[31:0] + v;
      @(posedge aclk);
      sv_valid <= 1'b0;
      repeat (next_step(c.pace, 0) - 1) @(posedge aclk);
      if (srch_done) seen_done++;
      if (rep_valid) seen_record++;
    end
    if (by_reset) begin
      aresetn <= 1'b0;
      repeat (2) @(posedge aclk);
      if (srch_busy || rep_valid) ok = 0;
      repeat (2) @(posedge aclk);
      aresetn <= 1'b1;
      @(posedge aclk);
    end else begin
      flush <= 1'b1;
      @(posedge aclk);
      @(posedge aclk);
      if (srch_busy || rep_valid) ok = 0;
      repeat (2) @(posedge aclk);
      flush <= 1'b0;
      @(posedge aclk);
    end
    rep_ready <= 1'b0;
    if (seen_done != 0 || seen_record != 0) ok = 0;
    if (srch_busy || srch_peaks != '0) ok = 0;
    if (!ok)
      $display("FAIL %s: search not cut cleanly by the %s", c.name, by_reset ? "reset" : "flush");
  endtask

  task automatic run_case(search_case c, int order);
    bit ok = 1;
    logic [`FI_REP_W-1:0] record;
    bit got_record = 0;
    cfg_scs = c.scs[0];
    cfg_fft_log2 = c.log2n[3:0];
    cfg_ssb_mix = c.mix_word[31:0];
    if (order % 3 == 2) begin
      cut_case(c, order % 2, ok);
      if (!ok) begin
        failed++;
        return;
      end
    end
    // restart between cases alternates between reset and flush
    if (order % 2 == 0) reset_dut();
    else flush_dut();
    case_cycles = 0;
    credit = 0;
    srch_window <= c.window[23:0];
    srch_start  <= 1'b1;
    @(posedge aclk);
    srch_start <= 1'b0;
    if (!srch_busy) @(posedge aclk);
    for (int v = 0; v < c.nvec; v++) begin
      sv_valid <= 1'b1;
      sv_data  <= c.vectors[v];
      sv_index <= c.index0[31:0] + v;
      @(posedge aclk);
      sv_valid <= 1'b0;
      repeat (next_step(c.pace, (c.pace > 0) && (c.pace < 32)) - 1) @(posedge aclk);
    end
    while (!srch_done && case_cycles < WATCHDOG) @(posedge aclk);
    if (!srch_done) begin
      $display("FAIL %s: no srch_done within %0d cycles", c.name, WATCHDOG);
      failed++;
      return;
    end
    // list against the model
    for (int i = 0; i < 8; i++) begin
      if (srch_peaks[64*i+:64] !== c.peaks[i]) begin
        $display("FAIL %s: peak %0d got %016h expected %016h", c.name, i, srch_peaks[64*i+:64],
                 c.peaks[i]);
        ok = 0;
      end
    end
    if (c.peaks[0][33:32] != c.nid2[1:0] || c.peaks[0][37:34] != c.hyp[3:0]) begin
      $display("FAIL %s: rank 0 is N_ID2 %0d hypothesis %0d, the signal has %0d %0d", c.name,
               c.peaks[0][33:32], c.peaks[0][37:34], c.nid2, c.hyp);
      ok = 0;
    end
    // the peak lies within one decimated sample of the pss
    begin
      int err;
      err = int'(c.peaks[0][31:0] - c.pss_index[31:0]);
      if (err > (1 << (c.log2n - 8)) || err < -(1 << (c.log2n - 8))) begin
        $display("FAIL %s: rank 0 is %0d samples from the pss", c.name, err);
        ok = 0;
      end
    end
    // record, with a few cycles of backpressure
    repeat (3) @(posedge aclk);
    rep_ready <= 1'b1;
    for (int t = 0; t < 20 && !got_record; t++) begin
      @(posedge aclk);
      if (rep_valid && rep_ready) begin
        record = rep_data;
        got_record = 1;
      end
    end
    rep_ready <= 1'b0;
    if (!got_record) begin
      $display("FAIL %s: no search record", c.name);
      ok = 0;
    end else begin
      if (record[7:0] != `FI_REC_SEARCH || record[11:8] != 4'd7 || record[19:16] != c.npeak[3:0] ||
          record[20] != 1'b0 || record[32+:192] != {c.peaks[2], c.peaks[1], c.peaks[0]} ||
          record[255:224] != 32'd0) begin
        $display("FAIL %s: record %h", c.name, record);
        ok = 0;
      end
    end
    @(posedge aclk);
    if (srch_busy) begin
      $display("FAIL %s: still busy after the record", c.name);
      ok = 0;
    end
    if (ok) begin
      string note;
      note = "";
      if (order % 3 == 2) note = (order % 2) ? ", after a cut by reset" : ", after a cut by flush";
      $display("PASS %s (%0d cycles, metric %0d%s)", c.name, case_cycles, c.peaks[0][63:48], note);
      passed++;
    end else begin
      failed++;
    end
  endtask

  // vectors too fast for the correlator: the search still ends, flagged
  task automatic overrun_case(string list_path, string name);
    search_case c;
    bit ok = 1;
    bit got_record = 0;
    c = new();
    if (!c.load({list_path, "/", name, ".txt"})) begin
      $display("FAIL overrun: case file unreadable");
      failed++;
      return;
    end
    cfg_scs = c.scs[0];
    cfg_fft_log2 = 4'd8;
    cfg_ssb_mix = c.mix_word[31:0];
    reset_dut();
    case_cycles = 0;
    srch_window <= 24'd60;
    srch_start  <= 1'b1;
    @(posedge aclk);
    srch_start <= 1'b0;
    for (int v = 0; v < 1200 && v < c.nvec; v++) begin
      sv_valid <= 1'b1;
      sv_data  <= c.vectors[v];
      sv_index <= v;
      @(posedge aclk);
      sv_valid <= 1'b0;
      repeat (2) @(posedge aclk);
    end
    while (!srch_done && case_cycles < WATCHDOG) @(posedge aclk);
    rep_ready <= 1'b1;
    for (int t = 0; t < 20 && !got_record; t++) begin
      @(posedge aclk);
      if (rep_valid && rep_ready) begin
        got_record = 1;
        if (!rep_data[20]) ok = 0;
      end
    end
    rep_ready <= 1'b0;
    if (!got_record) ok = 0;
    if (ok) begin
      $display("PASS overrun flagged at N = 256 with a three-cycle pace");
      passed++;
    end else begin
      $display("FAIL overrun: not flagged or no record");
      failed++;
    end
  endtask

  initial begin
    string list_path;
    string names[$];
    string name;
    int fd;
    if (!$value$plusargs("cases=%s", list_path)) list_path = "dv/tests/cases/ssb";
    fd = $fopen({list_path, "/search_list.txt"}, "r");
    if (fd == 0) begin
      $display("FAIL search: case list missing");
      failed++;
    end else begin
      while ($fscanf(fd, "%s\n", name) == 1) names.push_back(name);
      $fclose(fd);
    end
    foreach (names[i]) begin
      search_case c;
      c = new();
      c.name = names[i];
      if (!c.load({list_path, "/", names[i], ".txt"})) begin
        $display("FAIL %s: case file unreadable", names[i]);
        failed++;
        continue;
      end
      run_case(c, i);
    end
    if (names.size() > 0) overrun_case(list_path, names[names.size()-1]);
    $display("search: %0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
