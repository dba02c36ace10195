`include "fi_defs.vh"

module tb_loops_case;

  localparam WATCHDOG = 2000000;
  localparam SETTLE = 3;
  localparam ACTION_GAP = 8;

  reg                       aclk = 1'b0;
  reg                       aresetn = 1'b0;
  reg                       flush = 1'b0;
  reg                       sv_valid = 1'b0;
  reg  [     `FI_IDX_W-1:0] sv_index = '0;
  reg                       est_valid = 1'b0;
  reg  [     `FI_EST_W-1:0] est = '0;
  reg                       pil_cfo_valid = 1'b0;
  reg  [              15:0] pil_cfo = '0;
  reg                       fpt_valid = 1'b0;
  reg  [              15:0] fpt_timing = '0;
  reg  [               3:0] pil_sym = '0;
  reg  [              15:0] pil_slot = '0;
  reg  [               3:0] pil_first = '0;
  reg  [               1:0] pil_epoch = '0;
  reg                       cfg_scs = 1'b1;
  reg  [`FI_FFT_LOG2_W-1:0] cfg_fft_log2 = 4'd8;
  reg  [     `FI_PRB_W-1:0] cfg_n_prb = '0;
  reg  [ `FI_BACKOFF_W-1:0] cfg_backoff = '0;
  reg  [              15:0] cfg_afc_gain = 16'h1f1f;
  reg  [              15:0] cfg_tim_gain = 16'h1f1f;
  reg  [               1:0] cfg_loop_en = 2'b00;
  reg  [              31:0] cfg_carrier_step = '0;
  reg                       place_valid = 1'b0;
  reg  [              31:0] place_index = '0;
  reg  [               3:0] place_sym = '0;
  reg  [              15:0] place_slot = '0;
  reg                       renum_valid = 1'b0;
  reg  [              15:0] renum_slot = '0;
  reg                       fw_nco_valid = 1'b0;
  reg  [              31:0] fw_nco_word = '0;
  reg                       tl_stop = 1'b0;
  reg                       acq_valid = 1'b0;
  reg  [     `FI_ACQ_W-1:0] acq_data = '0;
  wire                      tl_valid;
  wire [      `FI_TL_W-1:0] tl_event;
  wire                      tl_boundary;
  wire                      tl_running;
  wire                      nco_valid;
  wire [              31:0] nco_word;
  wire                      nco_immediate;
  wire [              31:0] nco_index;
  wire                      slip_valid;
  wire                      slip_insert;
  wire [              31:0] slip_index;
  wire [              31:0] afc_word;
  wire [              15:0] tim_err;
  wire                      rep_valid;
  reg                       rep_ready = 1'b1;
  wire [     `FI_REP_W-1:0] rep_data;
  wire [               3:0] held_epochs;

  always #1 aclk = !aclk;

  fi_loops dut (
      .aclk            (aclk),
      .aresetn         (aresetn),
      .flush           (flush),
      .sv_valid        (sv_valid),
      .sv_index        (sv_index),
      .est_valid       (est_valid),
      .est             (est),
      .pil_cfo_valid   (pil_cfo_valid),
      .pil_cfo         (pil_cfo),
      .fpt_valid       (fpt_valid),
      .fpt_timing      (fpt_timing),
      .pil_sym         (pil_sym),
      .pil_slot        (pil_slot),
      .pil_first       (pil_first),
      .pil_epoch       (pil_epoch),
      .cfg_scs         (cfg_scs),
      .cfg_fft_log2    (cfg_fft_log2),
      .cfg_n_prb       (cfg_n_prb),
      .cfg_backoff     (cfg_backoff),
      .cfg_afc_gain    (cfg_afc_gain),
      .cfg_tim_gain    (cfg_tim_gain),
      .cfg_loop_en     (cfg_loop_en),
      .cfg_carrier_step(cfg_carrier_step),
      .place_valid     (place_valid),
      .place_index     (place_index),
      .place_sym       (place_sym),
      .place_slot      (place_slot),
      .renum_valid     (renum_valid),
      .renum_slot      (renum_slot),
      .fw_nco_valid    (fw_nco_valid),
      .fw_nco_word     (fw_nco_word),
      .tl_stop         (tl_stop),
      .events_room     (1'b1),
      .acq_valid       (acq_valid),
      .acq_data        (acq_data),
      .tl_valid        (tl_valid),
      .tl_event        (tl_event),
      .tl_boundary     (tl_boundary),
      .tl_running      (tl_running),
      .nco_valid       (nco_valid),
      .nco_word        (nco_word),
      .nco_immediate   (nco_immediate),
      .nco_index       (nco_index),
      .slip_valid      (slip_valid),
      .slip_insert     (slip_insert),
      .slip_index      (slip_index),
      .afc_word        (afc_word),
      .tim_err         (tim_err),
      .rep_valid       (rep_valid),
      .rep_ready       (rep_ready),
      .rep_data        (rep_data),
      .held_epochs     (held_epochs)
  );

  // one script command, anchored after a number of events
  class command;
    int unsigned anchor;
    string kind;
    int unsigned arg[8];
  endclass

  // expected outputs in order, and the checks of each output
  class scoreboard;
    int unsigned outputs[$][18];
    int unsigned records[$][8];
    int unsigned checks[$][2];
    int errors = 0;
    int events = 0;
    int immediates = 0;
    int records_seen = 0;
    int checks_done = 0;

    function void fail(string text);
      $display("ERROR: %s", text);
      errors++;
    endfunction

    function void check_event(logic [`FI_TL_W-1:0] value, bit boundary, bit slip, bit insert,
                              int unsigned slip_at, bit nco, bit immediate, int unsigned word,
                              int unsigned nco_at);
      int unsigned got [18];
      int unsigned want[18];
      if (outputs.size() == 0) begin
        fail($sformatf("unexpected event sym %0d", value[`FI_TL_SYM_LSB+:4]));
        return;
      end
      want = outputs[0];
      outputs.delete(0);
      got[0]  = 1;
      got[1]  = value[`FI_TL_START_LSB+:32];
      got[2]  = value[`FI_TL_CP_LSB+:10];
      got[3]  = value[`FI_TL_LOG2_LSB+:4];
      got[4]  = value[`FI_TL_SCS_LSB];
      got[5]  = value[`FI_TL_SYM_LSB+:4];
      got[6]  = value[`FI_TL_SLOT_LSB+:16];
      got[7]  = value[`FI_TL_RAMP_LSB+:20];
      got[8]  = value[`FI_TL_CPE_LSB+:16];
      got[9]  = value[`FI_TL_BACKOFF_LSB+:8];
      got[10] = value[`FI_TL_NPRB_LSB+:9];
      got[11] = boundary;
      got[12] = slip;
      got[13] = slip && insert;
      got[14] = nco;
      got[15] = nco ? word : 0;
      got[16] = nco ? nco_at : 0;
      got[17] = value[`FI_TL_EPOCH_LSB+:2];
      if (got[12] && slip_at != got[1]) fail("slip index is not the start of its symbol");
      if (nco && immediate) fail("immediate nco word with an event");
      if (want[0] != 1) begin
        fail($sformatf("event %0d where an immediate nco word was expected", events));
      end else begin
        for (int k = 1; k < 18; k++) begin
          if (got[k] != want[k]) begin
            fail($sformatf(
                 "event %0d field %0d got %0d want %0d (sym %0d slot %0d)",
                 events,
                 k,
                 got[k],
                 want[k],
                 got[5],
                 got[6]
                 ));
          end
        end
      end
      events++;
    endfunction

    function void check_immediate(int unsigned word);
      int unsigned want[18];
      if (outputs.size() == 0) begin
        fail("unexpected immediate nco word");
        return;
      end
      want = outputs[0];
      outputs.delete(0);
      if (want[0] != 0 || want[1] != word) begin
        fail($sformatf("immediate nco word %h, want kind %0d word %h", word, want[0], want[1]));
      end
      immediates++;
    endfunction

    function void check_record(logic [`FI_REP_W-1:0] value);
      int unsigned want[8];
      if (records.size() == 0) begin
        fail($sformatf("unexpected record type %h", value[7:0]));
        return;
      end
      want = records[0];
      records.delete(0);
      for (int k = 0; k < 8; k++) begin
        if (value[32*k+:32] != want[k]) begin
          fail($sformatf(
               "record %0d word %0d got %h want %h", records_seen, k, value[32*k+:32], want[k]));
        end
      end
      records_seen++;
    endfunction

    function void check_readback(int unsigned afc, int unsigned tim);
      int unsigned want[2];
      if (checks.size() == 0) begin
        fail("check beyond the expected list");
        return;
      end
      want = checks[0];
      checks.delete(0);
      if (afc != want[0] || tim != want[1]) begin
        fail($sformatf(
             "check %0d afc_word %h tim_err %h, want %h %h", checks_done, afc, tim, want[0], want[1]
             ));
      end
      checks_done++;
    endfunction
  endclass

  scoreboard board;
  command script[$];
  string case_dir;
  int unsigned base;
  int unsigned ncmd;
  int unsigned nout;
  int unsigned nrec;
  int unsigned nchk;
  int cycle = 0;
  int unsigned ann_start = 0;

  function automatic int open_case(string file);
    int fd;
    fd = $fopen({case_dir, "/", file}, "r");
    if (fd == 0) begin
      $display("ERROR: cannot open %s/%s", case_dir, file);
      $display("loops %s: FAIL", case_dir);
      $finish;
    end
    return fd;
  endfunction

  task automatic read_case();
    int fd;
    int code;
    int unsigned row[18];
    int unsigned rec[8];
    int unsigned chk[2];
    string kind;
    if (!$value$plusargs("case=%s", case_dir)) begin
      $display("ERROR: no +case");
      $display("loops case: FAIL");
      $finish;
    end
    fd   = open_case("case.txt");
    code = $fscanf(fd, "%d %d %d %d %d", base, ncmd, nout, nrec, nchk);
    $fclose(fd);
    fd = open_case("script.txt");
    for (int k = 0; k < ncmd; k++) begin
      command c = new();
      code = $fscanf(
          fd,
          "%d %s %d %d %d %d %d %d %d %d",
          c.anchor,
          kind,
          c.arg[0],
          c.arg[1],
          c.arg[2],
          c.arg[3],
          c.arg[4],
          c.arg[5],
          c.arg[6],
          c.arg[7]
      );
      c.kind = kind;
      script.push_back(c);
    end
    $fclose(fd);
    fd = open_case("outputs.txt");
    for (int k = 0; k < nout; k++) begin
      code = $fscanf(
          fd,
          "%d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d",
          row[0],
          row[1],
          row[2],
          row[3],
          row[4],
          row[5],
          row[6],
          row[7],
          row[8],
          row[9],
          row[10],
          row[11],
          row[12],
          row[13],
          row[14],
          row[15],
          row[16],
          row[17]
      );
      board.outputs.push_back(row);
    end
    $fclose(fd);
    fd = open_case("records.txt");
    for (int k = 0; k < nrec; k++) begin
      code = $fscanf(
          fd,
          "%d %d %d %d %d %d %d %d",
          rec[0],
          rec[1],
          rec[2],
          rec[3],
          rec[4],
          rec[5],
          rec[6],
          rec[7]
      );
      board.records.push_back(rec);
    end
    $fclose(fd);
    fd = open_case("checks.txt");
    for (int k = 0; k < nchk; k++) begin
      code = $fscanf(fd, "%d %d", chk[0], chk[1]);
      board.checks.push_back(chk);
    end
    $fclose(fd);
  endtask

  // monitor
  always @(posedge aclk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      $display("ERROR: watchdog");
      $display("loops %s: FAIL", case_dir);
      $finish;
    end
    if (aresetn && tl_valid) begin
      board.check_event(tl_event, tl_boundary, slip_valid, slip_insert, slip_index, nco_valid,
                        nco_immediate, nco_word, nco_index);
      ann_start <= tl_event[`FI_TL_START_LSB+:32];
    end else if (aresetn && nco_valid) begin
      if (!nco_immediate) board.fail("nco word without an event");
      else board.check_immediate(nco_word);
    end
    if (aresetn && slip_valid && !tl_valid) board.fail("slip without an event");
    if (aresetn && rep_valid && rep_ready) board.check_record(rep_data);
  end

  // sample index stream, one vector every two or three cycles
  bit stream_on = 0;
  always @(posedge aclk) begin
    sv_valid <= 1'b0;
    if (stream_on && !sv_valid && ($urandom % 3 != 0)) begin
      sv_valid <= 1'b1;
      sv_index <= sv_index + 1;
    end
  end

  // a burst sends its estimates one a cycle from a few cycles after the trigger of an event
  function automatic bit burst(command c);
    return c.kind == "busy" || c.kind == "estq";
  endfunction

  task automatic wait_trigger();
    do @(posedge aclk); while (!(sv_valid && (sv_index - ann_start) < 32'h8000_0000));
  endtask

  task automatic execute(command c);
    case (c.kind)
      "cfg": begin
        cfg_scs = c.arg[0][0];
        cfg_fft_log2 = c.arg[1][3:0];
        cfg_n_prb = c.arg[2][8:0];
        cfg_backoff = c.arg[3][7:0];
        cfg_afc_gain = c.arg[4][15:0];
        cfg_tim_gain = c.arg[5][15:0];
        cfg_loop_en = c.arg[6][1:0];
        cfg_carrier_step = c.arg[7];
      end
      "nco": begin
        fw_nco_valid <= 1'b1;
        fw_nco_word  <= c.arg[0];
      end
      "place", "placeat": begin
        int k;
        k = (c.kind == "placeat") ? 1 : 0;
        if (k == 1) begin
          wait_trigger();
          repeat (c.arg[0]) @(posedge aclk);
        end
        place_valid <= 1'b1;
        place_index <= c.arg[k];
        place_sym   <= c.arg[k+1][3:0];
        place_slot  <= c.arg[k+2][15:0];
      end
      "stopat": begin
        wait_trigger();
        repeat (c.arg[0]) @(posedge aclk);
        tl_stop <= 1'b1;
      end
      "stop":  tl_stop <= 1'b1;
      "renum": begin
        renum_valid <= 1'b1;
        renum_slot  <= c.arg[0][15:0];
      end
      "est", "estq": begin
        est_valid <= 1'b1;
        est <= '0;
        est[`FI_EST_SYM_LSB+:4] <= c.arg[0][3:0];
        est[`FI_EST_SLOT_LSB+:16] <= c.arg[1][15:0];
        est[`FI_EST_TIME_LSB+:8] <= c.arg[2][7:0];
        est[`FI_EST_CFO_LSB+:16] <= c.arg[3][15:0];
        est[`FI_EST_METRIC_LSB+:16] <= c.arg[6][15:0];
        est[`FI_EST_GATE_LSB] <= c.arg[4][0];
        est[`FI_EST_EPOCH_LSB+:2] <= c.arg[5][1:0];
      end
      "busy": begin
        wait_trigger();
        repeat (c.arg[0]) @(posedge aclk);
      end
      "idle":  repeat (c.arg[0]) @(posedge aclk);
      "running": begin
        if (tl_running != c.arg[0][0]) begin
          board.fail($sformatf("tl_running %0d, want %0d", tl_running, c.arg[0][0]));
        end
      end
      "pil": begin
        pil_cfo_valid <= 1'b1;
        pil_cfo <= c.arg[0][15:0];
        pil_sym <= c.arg[1][3:0];
        pil_slot <= c.arg[2][15:0];
        pil_first <= c.arg[3][3:0];
        pil_epoch <= c.arg[4][1:0];
      end
      "fpt": begin
        fpt_valid <= 1'b1;
        fpt_timing <= c.arg[0][15:0];
        pil_sym <= c.arg[1][3:0];
        pil_slot <= c.arg[2][15:0];
        pil_epoch <= c.arg[3][1:0];
      end
      "acq": begin
        acq_valid <= 1'b1;
        acq_data  <= {c.arg[3][15:0], c.arg[2], c.arg[1], c.arg[0]};
      end
      "ready": rep_ready <= c.arg[0][0];
      "check": board.check_readback(afc_word, {16'd0, tim_err});
      "flush": begin
        flush <= 1'b1;
        repeat (4) @(posedge aclk);
      end
      default: board.fail({"unknown command ", c.kind});
    endcase
    @(posedge aclk);
    fw_nco_valid <= 1'b0;
    place_valid <= 1'b0;
    tl_stop <= 1'b0;
    renum_valid <= 1'b0;
    if (!burst(c)) est_valid <= 1'b0;
    pil_cfo_valid <= 1'b0;
    fpt_valid <= 1'b0;
    acq_valid <= 1'b0;
    flush <= 1'b0;
    if (!burst(c)) repeat (ACTION_GAP) @(posedge aclk);
  endtask

  initial begin
    board = new();
    read_case();
    repeat (4) @(posedge aclk);
    aresetn <= 1'b1;
    sv_index = base;
    @(posedge aclk);
    stream_on = 1;
    // The estimates of a burst leave one a cycle, and the pulse ends with the first command
    // after them. A clear and a set of est_valid in one time step would race.
    foreach (script[k]) begin
      if (script[k].kind != "estq") est_valid <= 1'b0;
      while (board.events < script[k].anchor) @(posedge aclk);
      if (script[k].kind != "estq") repeat (SETTLE) @(posedge aclk);
      execute(script[k]);
    end
    est_valid <= 1'b0;
    for (int k = 0; k < 4000 && board.records.size() != 0; k++) @(posedge aclk);
    repeat (2000) @(posedge aclk);
    if (board.outputs.size() != 0) begin
      board.fail($sformatf("%0d expected outputs missing", board.outputs.size()));
    end
    if (board.records.size() != 0) begin
      board.fail($sformatf("%0d expected records missing", board.records.size()));
    end
    if (board.checks.size() != 0) board.fail("checks left over");
    $display("loops %s: %0d events, %0d immediate words, %0d records, %0d readbacks checked",
             case_dir, board.events, board.immediates, board.records_seen, board.checks_done);
    if (board.errors == 0) $display("loops %s: PASS", case_dir);
    else $display("loops %s: FAIL", case_dir);
    $finish;
  end

endmodule
