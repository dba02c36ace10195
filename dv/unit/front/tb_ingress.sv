`include "fi_defs.vh"

module tb_ingress;

  localparam MAX_SAMP = 4096;
  localparam WATCHDOG = 200000;
  localparam MAX_LEAD = 6;

  reg                   aclk = 1'b0;
  reg                   aresetn = 1'b0;
  reg                   flush = 1'b0;
  reg  [           3:0] s_valid = '0;
  wire [           3:0] s_ready;
  reg  [          31:0] s_data               [0:3];
  reg                   nco_valid = 1'b0;
  reg  [          31:0] nco_word = '0;
  reg                   nco_immediate = 1'b0;
  reg  [          31:0] nco_index = '0;
  reg                   slip_valid = 1'b0;
  reg                   slip_insert = 1'b0;
  reg  [          31:0] slip_index = '0;
  reg                   tl_valid = 1'b0;
  reg  [  `FI_TL_W-1:0] tl_event = '0;
  reg  [          11:0] cfg_clip_thr = '0;
  reg  [           4:0] cfg_pwr_log2win = '0;
  wire                  sv_valid;
  wire [ `FI_VEC_W-1:0] sv_data;
  wire [ `FI_IDX_W-1:0] sv_index;
  wire                  clip_valid;
  wire [           3:0] clip_flags;
  wire [ `FI_SYM_W-1:0] clip_sym;
  wire [`FI_SLOT_W-1:0] clip_slot;
  wire                  lane_err;
  wire [          15:0] slip_count;
  wire [          15:0] insert_count;
  wire [          31:0] nco_phase;
  wire                  pwr_valid;
  wire [         127:0] pwr;
  wire [          63:0] clip_count;

  always #1 aclk = !aclk;

  fi_ingress dut (
      .aclk           (aclk),
      .aresetn        (aresetn),
      .flush          (flush),
      .s_rx0_tvalid   (s_valid[0]),
      .s_rx0_tready   (s_ready[0]),
      .s_rx0_tdata    (s_data[0]),
      .s_rx1_tvalid   (s_valid[1]),
      .s_rx1_tready   (s_ready[1]),
      .s_rx1_tdata    (s_data[1]),
      .s_rx2_tvalid   (s_valid[2]),
      .s_rx2_tready   (s_ready[2]),
      .s_rx2_tdata    (s_data[2]),
      .s_rx3_tvalid   (s_valid[3]),
      .s_rx3_tready   (s_ready[3]),
      .s_rx3_tdata    (s_data[3]),
      .nco_valid      (nco_valid),
      .nco_word       (nco_word),
      .nco_immediate  (nco_immediate),
      .nco_index      (nco_index),
      .slip_valid     (slip_valid),
      .slip_insert    (slip_insert),
      .slip_index     (slip_index),
      .tl_valid       (tl_valid),
      .tl_event       (tl_event),
      .cfg_clip_thr   (cfg_clip_thr),
      .cfg_pwr_log2win(cfg_pwr_log2win),
      .sv_valid       (sv_valid),
      .sv_data        (sv_data),
      .sv_index       (sv_index),
      .clip_valid     (clip_valid),
      .clip_flags     (clip_flags),
      .clip_sym       (clip_sym),
      .clip_slot      (clip_slot),
      .lane_err       (lane_err),
      .slip_count     (slip_count),
      .insert_count   (insert_count),
      .nco_phase      (nco_phase),
      .pwr_valid      (pwr_valid),
      .pwr            (pwr),
      .clip_count     (clip_count)
  );

  // case data
  reg [127:0] lanes[0:MAX_SAMP-1];
  int unsigned
      nsamp, first_word, ncmd, nevent, nout, nclip, npwr, exp_slips, exp_inserts, exp_phase;
  int unsigned clip_thr, pwr_log2, nreset;
  int unsigned cmd_kind[64], cmd_value[64], cmd_index[64];
  int unsigned ev[64][6];
  int unsigned out_index[$];
  int unsigned out_clip[$];
  logic [127:0] out_data[$];
  int unsigned clip_rows[$];
  int unsigned pwr_rows[$];
  int unsigned reset_index[$];
  int unsigned reset_clip[$];
  logic [127:0] reset_data[$];
  bit reset_phase = 1'b0;
  string case_dir;

  // checks
  int errors = 0;
  int outputs_seen = 0;
  int clips_seen = 0;
  int pwr_seen = 0;
  int lane_errors = 0;
  bit phase_one = 1'b1;
  int cycle = 0;

  task automatic fail(string text);
    $display("ERROR: %s", text);
    errors++;
  endtask

  task automatic read_case();
    int fd, code;
    int unsigned a, b, c, d;
    logic [127:0] value;
    if (!$value$plusargs("case=%s", case_dir)) begin
      $display("ERROR: no +case");
      $finish;
    end
    fd = $fopen({case_dir, "/case.txt"}, "r");
    if (fd == 0) begin
      $display("ERROR: cannot open case");
      $display("ingress: FAIL");
      $finish;
    end
    code = $fscanf(
        fd,
        "%d %d %d %d %d %d %d %d %d %d %d %d %d",
        nsamp,
        first_word,
        ncmd,
        nevent,
        nout,
        nclip,
        npwr,
        exp_slips,
        exp_inserts,
        exp_phase,
        clip_thr,
        pwr_log2,
        nreset
    );
    $fclose(fd);
    $readmemh({case_dir, "/lanes.hex"}, lanes, 0, nsamp - 1);
    fd = $fopen({case_dir, "/commands.txt"}, "r");
    for (int k = 0; k < ncmd; k++)
      code = $fscanf(fd, "%d %d %d", cmd_kind[k], cmd_value[k], cmd_index[k]);
    $fclose(fd);
    fd = $fopen({case_dir, "/events.txt"}, "r");
    for (int k = 0; k < nevent; k++)
      code = $fscanf(fd, "%d %d %d %d %d %d", ev[k][0], ev[k][1], ev[k][2], ev[k][3], ev[k][4],
                     ev[k][5]);
    $fclose(fd);
    fd = $fopen({case_dir, "/outputs.hex"}, "r");
    for (int k = 0; k < nout; k++) begin
      code = $fscanf(fd, "%h %h %h", a, b, value);
      out_index.push_back(a);
      out_clip.push_back(b);
      out_data.push_back(value);
    end
    $fclose(fd);
    fd = $fopen({case_dir, "/reset_outputs.hex"}, "r");
    for (int k = 0; k < nreset; k++) begin
      code = $fscanf(fd, "%h %h %h", a, b, value);
      reset_index.push_back(a);
      reset_clip.push_back(b);
      reset_data.push_back(value);
    end
    $fclose(fd);
    fd = $fopen({case_dir, "/clips.txt"}, "r");
    for (int k = 0; k < nclip; k++) begin
      code = $fscanf(fd, "%d %d %d", a, b, c);
      clip_rows.push_back(a);
      clip_rows.push_back(b);
      clip_rows.push_back(c);
    end
    $fclose(fd);
    fd = $fopen({case_dir, "/power.txt"}, "r");
    for (int k = 0; k < npwr; k++) begin
      code = $fscanf(fd, "%d %d %d %d", a, b, c, d);
      pwr_rows.push_back(a);
      pwr_rows.push_back(b);
      pwr_rows.push_back(c);
      pwr_rows.push_back(d);
    end
    $fclose(fd);
  endtask

  // output checks
  always @(posedge aclk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      $display("ERROR: watchdog");
      $display("ingress: FAIL");
      $finish;
    end
    if (aresetn && lane_err) lane_errors <= lane_errors + 1;
    if (aresetn && sv_valid && !phase_one) outputs_seen <= outputs_seen + 1;
    if (aresetn && sv_valid && phase_one) begin
      if (out_index.size() == 0) begin
        fail("unexpected output vector");
      end else begin
        if (sv_index != out_index[0] || sv_data != out_data[0]) begin
          $display("ERROR: output %0d index %0d data %h, want index %0d data %h", outputs_seen,
                   sv_index, sv_data, out_index[0], out_data[0]);
          errors++;
        end
        out_index.delete(0);
        out_clip.delete(0);
        out_data.delete(0);
      end
      outputs_seen <= outputs_seen + 1;
    end
    if (aresetn && sv_valid && reset_phase && reset_index.size() != 0) begin
      if (sv_index != reset_index[0] || sv_data != reset_data[0]) begin
        $display("ERROR: after reset, output index %0d data %h, want index %0d data %h", sv_index,
                 sv_data, reset_index[0], reset_data[0]);
        errors++;
      end
      reset_index.delete(0);
      reset_clip.delete(0);
      reset_data.delete(0);
    end
    if (aresetn && clip_valid && phase_one) begin
      if (clip_rows.size() < 3) begin
        fail("unexpected clip pulse");
      end else begin
        if (clip_flags != clip_rows[0] || clip_sym != clip_rows[1] || clip_slot != clip_rows[2]) begin
          $display("ERROR: clip pulse flags %0d sym %0d slot %0d, want %0d %0d %0d", clip_flags,
                   clip_sym, clip_slot, clip_rows[0], clip_rows[1], clip_rows[2]);
          errors++;
        end
        repeat (3) clip_rows.delete(0);
      end
      clips_seen <= clips_seen + 1;
    end
    if (aresetn && pwr_valid && phase_one && pwr_rows.size() >= 4) begin
      for (int a = 0; a < 4; a++) begin
        if (pwr[32*a+:32] != pwr_rows[a]) begin
          $display("ERROR: power window %0d antenna %0d got %0d want %0d", pwr_seen, a,
                   pwr[32*a+:32], pwr_rows[a]);
          errors++;
        end
      end
      repeat (4) pwr_rows.delete(0);
      pwr_seen <= pwr_seen + 1;
    end
  end

  // lanes run with their own gaps, never more than MAX_LEAD beats apart
  int sent[4];
  int stop_lane = -1;
  int limit = 0;

  function automatic int min_sent();
    int m;
    m = sent[0];
    for (int a = 1; a < 4; a++) if (sent[a] < m) m = sent[a];
    return m;
  endfunction

  genvar g;
  generate
    for (g = 0; g < 4; g = g + 1) begin : g_lane
      initial begin
        int gap;
        s_data[g] = '0;
        @(posedge aresetn);
        repeat (2 + 3 * g) @(posedge aclk);
        forever begin
          if (sent[g] < limit && g != stop_lane && (!phase_one || sent[g] - min_sent() < MAX_LEAD)) begin
            s_valid[g] <= 1'b1;
            s_data[g]  <= lanes[sent[g]%nsamp][32*g+:32];
            @(posedge aclk);
            while (!s_ready[g]) @(posedge aclk);
            sent[g] = sent[g] + 1;
            s_valid[g] <= 1'b0;
            gap = phase_one ? 1 + $urandom % 4 : 2;
            repeat (gap) @(posedge aclk);
          end else begin
            @(posedge aclk);
          end
        end
      end
    end
  endgenerate

  // commands a little ahead of their index, events one symbol ahead
  initial begin
    int next_cmd;
    int next_event;
    read_case();
    cfg_clip_thr = clip_thr[11:0];
    cfg_pwr_log2win = pwr_log2[4:0];
    repeat (4) @(posedge aclk);
    if (s_ready != 4'b0000) fail("tready high in reset");
    aresetn <= 1'b1;
    @(posedge aclk);
    nco_valid <= 1'b1;
    nco_immediate <= 1'b1;
    nco_word <= first_word;
    @(posedge aclk);
    nco_valid <= 1'b0;
    nco_immediate <= 1'b0;
    tl_valid <= 1'b1;
    tl_event <= '0;
    tl_event[`FI_TL_START_LSB+:32] <= ev[0][0];
    tl_event[`FI_TL_CP_LSB+:10] <= ev[0][1];
    tl_event[`FI_TL_LOG2_LSB+:4] <= ev[0][2];
    tl_event[`FI_TL_SYM_LSB+:4] <= ev[0][4];
    tl_event[`FI_TL_SLOT_LSB+:16] <= ev[0][5];
    @(posedge aclk);
    tl_valid <= 1'b0;
    repeat (3) @(posedge aclk);
    limit = nsamp;
    next_cmd = 0;
    next_event = 1;
    while (outputs_seen < nout) begin
      @(posedge aclk);
      if (next_cmd < ncmd && outputs_seen + 30 >= cmd_index[next_cmd]) begin
        if (cmd_kind[next_cmd] == 0) begin
          nco_valid <= 1'b1;
          nco_word  <= cmd_value[next_cmd];
          nco_index <= cmd_index[next_cmd];
        end else begin
          slip_valid  <= 1'b1;
          slip_insert <= cmd_value[next_cmd][0];
          slip_index  <= cmd_index[next_cmd];
        end
        next_cmd++;
        @(posedge aclk);
        nco_valid  <= 1'b0;
        slip_valid <= 1'b0;
      end
      if (next_event < nevent && sv_valid && sv_index == ev[next_event-1][0]) begin
        tl_valid <= 1'b1;
        tl_event <= '0;
        tl_event[`FI_TL_START_LSB+:32] <= ev[next_event][0];
        tl_event[`FI_TL_CP_LSB+:10] <= ev[next_event][1];
        tl_event[`FI_TL_LOG2_LSB+:4] <= ev[next_event][2];
        tl_event[`FI_TL_SYM_LSB+:4] <= ev[next_event][4];
        tl_event[`FI_TL_SLOT_LSB+:16] <= ev[next_event][5];
        next_event++;
        @(posedge aclk);
        tl_valid <= 1'b0;
      end
    end
    repeat (20) @(posedge aclk);
    if (slip_count != exp_slips || insert_count != exp_inserts || nco_phase != exp_phase) begin
      $display("ERROR: counters slips %0d inserts %0d phase %h, want %0d %0d %h", slip_count,
               insert_count, nco_phase, exp_slips, exp_inserts, exp_phase);
      errors++;
    end
    if (clip_rows.size() != 0) fail("clip pulses missing");
    if (pwr_seen != npwr) begin
      $display("ERROR: %0d power windows, want %0d", pwr_seen, npwr);
      errors++;
    end
    if (lane_errors != 0) fail("lane error in the aligned phase");
    $display("ingress: %0d vectors, %0d clip pulses, %0d power windows checked", outputs_seen,
             clips_seen, pwr_seen);

    // lane drift: one lane stops until its neighbours overflow
    phase_one = 1'b0;
    begin
      int count_before;
      int err_cycle;
      stop_lane = 2;
      limit = nsamp + 40;
      err_cycle = 0;
      for (int k = 0; k < 400 && lane_errors == 0; k++) @(posedge aclk);
      if (lane_errors != 1) begin
        $display("ERROR: %0d lane errors after a lane stopped, want 1", lane_errors);
        errors++;
      end
      count_before = outputs_seen;
      for (int a = 0; a < 4; a++) sent[a] = nsamp + 40;
      limit = nsamp + 100;
      stop_lane = -1;
      for (int k = 0; k < 2000 && min_sent() < limit; k++) @(posedge aclk);
      repeat (50) @(posedge aclk);
      if (outputs_seen - count_before != 60) begin
        $display("ERROR: only %0d vectors after resynchronization", outputs_seen - count_before);
        errors++;
      end
      if (lane_errors != 1) fail("lane error repeated after resynchronization");
    end

    // flush holds tready low
    flush <= 1'b1;
    @(posedge aclk);
    #0;
    if (s_ready != 4'b0000) fail("tready high during flush");
    repeat (4) @(posedge aclk);
    flush <= 1'b0;
    repeat (2) @(posedge aclk);
    if (s_ready != 4'b1111) fail("tready low after flush");

    // reset in mid-traffic, then the index restarts at zero
    begin
      int unsigned first_after;
      for (int a = 0; a < 4; a++) sent[a] = 0;
      limit = 200;
      repeat (60) @(posedge aclk);
      aresetn <= 1'b0;
      @(posedge aclk);
      #0;
      if (s_ready != 4'b0000) fail("tready high in reset");
      repeat (4) @(posedge aclk);
      if (sv_valid) fail("vector output in reset");
      aresetn <= 1'b1;
      @(posedge aclk);
      #0;
      if (s_ready != 4'b1111) fail("tready low in the first cycle after reset");
      for (int k = 0; k < 400 && !sv_valid; k++) @(posedge aclk);
      first_after = sv_index;
      if (!sv_valid || first_after != 0) begin
        $display("ERROR: first index after reset %0d", first_after);
        errors++;
      end
      if (slip_count != 0 || insert_count != 0 || nco_phase != 0) begin
        $display("ERROR: after reset slips %0d inserts %0d phase %h", slip_count, insert_count,
                 nco_phase);
        errors++;
      end
    end

    // an insert commanded in the first cycle after reset, before any sample
    limit = 0;
    repeat (60) @(posedge aclk);
    aresetn <= 1'b0;
    repeat (4) @(posedge aclk);
    for (int a = 0; a < 4; a++) sent[a] = 0;
    reset_phase = 1'b1;
    aresetn <= 1'b1;
    slip_valid <= 1'b1;
    slip_insert <= 1'b1;
    slip_index <= 32'd0;
    @(posedge aclk);
    slip_valid <= 1'b0;
    limit = nreset;
    for (int k = 0; k < 4000 && reset_index.size() != 0; k++) @(posedge aclk);
    repeat (20) @(posedge aclk);
    if (reset_index.size() != 0) begin
      $display("ERROR: %0d outputs missing after the insert at reset", reset_index.size());
      errors++;
    end
    if (insert_count != 1 || slip_count != 0) begin
      $display("ERROR: after the insert at reset, inserts %0d slips %0d", insert_count, slip_count);
      errors++;
    end
    $display("ingress: insert as the first output after reset, %0d vectors checked", nreset);

    if (errors == 0) $display("ingress: PASS");
    else $display("ingress: FAIL");
    $finish;
  end

endmodule
