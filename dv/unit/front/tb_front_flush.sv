`include "fi_defs.vh"

module tb_front_flush;

  localparam WATCHDOG = 400000;
  localparam FLUSH_SHORT = 4;
  localparam FLUSH_LONG = 40;

  // flush instants
  localparam AT_PAGE = 0;
  localparam AT_BOUNDARY = 1;
  localparam AT_SLIP_COMMAND = 2;
  localparam AT_SLIP_APPLIED = 3;

  reg                     aclk = 1'b0;
  reg                     aresetn = 1'b0;
  reg                     flush_hold = 1'b0;
  reg                     flush_arm = 1'b0;
  integer                 flush_at = AT_PAGE;
  wire                    flush;

  reg     [          3:0] rx_valid = 4'd0;
  reg     [        127:0] rx_data = '0;
  wire    [          3:0] rx_ready;

  reg                     place_valid = 1'b0;
  reg     [         31:0] place_index = '0;
  reg                     fpt_valid = 1'b0;
  reg     [         15:0] fpt_timing = '0;
  reg     [          3:0] fpt_sym = '0;
  reg     [         15:0] fpt_slot = '0;
  reg     [          1:0] fpt_epoch = '0;
  reg                     fw_nco_valid = 1'b0;

  wire                    sv_valid;
  wire    [`FI_VEC_W-1:0] sv_data;
  wire    [`FI_IDX_W-1:0] sv_index;
  wire                    tl_valid;
  wire    [ `FI_TL_W-1:0] tl_event;
  wire                    tl_boundary;
  wire                    tl_running;
  wire                    nco_valid;
  wire    [         31:0] nco_word;
  wire                    nco_immediate;
  wire    [         31:0] nco_index;
  wire                    slip_valid;
  wire                    slip_insert;
  wire    [         31:0] slip_index;
  wire    [         31:0] afc_word;
  wire    [         15:0] tim_err;
  wire                    est_valid;
  wire    [`FI_EST_W-1:0] est;
  wire                    acq_valid;
  wire                    cpml_room;
  wire    [`FI_ACQ_W-1:0] acq_data;
  wire                    rep_valid;
  wire    [`FI_REP_W-1:0] rep_data;
  wire    [          3:0] held_epochs;
  wire    [         15:0] slip_count;
  wire    [         15:0] insert_count;

  always #1 aclk = !aclk;

  // the instant under test, from registered state only
  wire page_start = sv_valid && tl_running && (sv_index == u_loops.ann_start_reg);
  wire slip_apply = u_ingress.take && u_ingress.slip_due_reg && !u_ingress.slip_insert_reg;
  reg  instant;

  always @(*) begin
    case (flush_at)
      AT_PAGE: instant = page_start;
      AT_BOUNDARY: instant = tl_boundary;
      AT_SLIP_COMMAND: instant = slip_valid;
      default: instant = slip_apply;
    endcase
  end

  assign flush = flush_hold || (flush_arm && instant);

  fi_ingress u_ingress (
      .aclk           (aclk),
      .aresetn        (aresetn),
      .flush          (flush),
      .s_rx0_tvalid   (rx_valid[0]),
      .s_rx0_tready   (rx_ready[0]),
      .s_rx0_tdata    (rx_data[31:0]),
      .s_rx1_tvalid   (rx_valid[1]),
      .s_rx1_tready   (rx_ready[1]),
      .s_rx1_tdata    (rx_data[63:32]),
      .s_rx2_tvalid   (rx_valid[2]),
      .s_rx2_tready   (rx_ready[2]),
      .s_rx2_tdata    (rx_data[95:64]),
      .s_rx3_tvalid   (rx_valid[3]),
      .s_rx3_tready   (rx_ready[3]),
      .s_rx3_tdata    (rx_data[127:96]),
      .nco_valid      (nco_valid),
      .nco_word       (nco_word),
      .nco_immediate  (nco_immediate),
      .nco_index      (nco_index),
      .slip_valid     (slip_valid),
      .slip_insert    (slip_insert),
      .slip_index     (slip_index),
      .tl_valid       (tl_valid),
      .tl_event       (tl_event),
      .cfg_clip_thr   (12'd0),
      .cfg_pwr_log2win(5'd6),
      .sv_valid       (sv_valid),
      .sv_data        (sv_data),
      .sv_index       (sv_index),
      .clip_valid     (),
      .clip_flags     (),
      .clip_sym       (),
      .clip_slot      (),
      .lane_err       (),
      .slip_count     (slip_count),
      .insert_count   (insert_count),
      .nco_phase      (),
      .pwr_valid      (),
      .pwr            (),
      .clip_count     ()
  );

  fi_cpml u_cpml (
      .aclk        (aclk),
      .aresetn     (aresetn),
      .flush       (flush),
      .sv_valid    (sv_valid),
      .sv_data     (sv_data),
      .sv_index    (sv_index),
      .tl_valid    (tl_valid),
      .tl_event    (tl_event),
      .slip_valid  (slip_valid),
      .slip_insert (slip_insert),
      .cfg_cpml_win(6'd4),
      .cfg_gate    (16'hffff),
      .acq_start   (1'b0),
      .acq_log2n   (4'd0),
      .est_valid   (est_valid),
      .est         (est),
      .sco         (),
      .events_room     (cpml_room),
      .acq_valid   (acq_valid),
      .acq_data    (acq_data)
  );

  fi_loops u_loops (
      .aclk            (aclk),
      .aresetn         (aresetn),
      .flush           (flush),
      .sv_valid        (sv_valid),
      .sv_index        (sv_index),
      .est_valid       (est_valid),
      .est             (est),
      .acq_valid       (acq_valid),
      .acq_data        (acq_data),
      .pil_cfo_valid   (1'b0),
      .pil_cfo         (16'd0),
      .fpt_valid       (fpt_valid),
      .fpt_timing      (fpt_timing),
      .pil_sym         (fpt_sym),
      .pil_slot        (fpt_slot),
      .pil_first       (4'd0),
      .pil_epoch       (fpt_epoch),
      .cfg_scs         (1'b1),
      .cfg_fft_log2    (4'd8),
      .cfg_n_prb       (9'd20),
      .cfg_backoff     (8'd4),
      .cfg_afc_gain    (16'h1f1f),
      .cfg_tim_gain    (16'h001f),
      .cfg_loop_en     (2'b10),
      .cfg_carrier_step(32'd0),
      .place_valid     (place_valid),
      .place_index     (place_index),
      .place_sym       (4'd0),
      .place_slot      (16'd0),
      .renum_valid     (1'b0),
      .renum_slot      (16'd0),
      .fw_nco_valid    (fw_nco_valid),
      .fw_nco_word     (32'd0),
      .tl_stop         (1'b0),
      .events_room     (cpml_room),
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
      .rep_ready       (1'b1),
      .rep_data        (rep_data),
      .held_epochs     (held_epochs)
  );

  integer errors = 0;

  task automatic fail(input string text);
    $display("ERROR: %s", text);
    errors++;
  endtask

  // sample k carries k in every component, so an output vector names its input sample
  function automatic [127:0] sample (input int unsigned k);
    sample = {4{2'b00, k[13:0], 2'b00, k[13:0]}};
  endfunction

  // one beat on every lane every 2.9 cycles on average
  int unsigned sent = 0;
  int          pace = 0;

  always @(posedge aclk) begin
    if (aresetn) begin
      if (rx_valid != 4'd0) begin
        if (rx_ready == 4'hf) begin
          sent <= sent + 1;
          rx_valid <= 4'd0;
        end
      end else begin
        pace <= pace + 10;
        if (pace + 10 >= 29) begin
          pace <= pace + 10 - 29;
          rx_valid <= 4'hf;
          rx_data <= sample (sent);
        end
      end
    end
  end

  // every input sample leaves once, in order, unless a slip drops it or an insert repeats one
  int unsigned next_sample = 0;
  int unsigned vectors = 0;
  int unsigned events = 0;
  int unsigned estimates = 0;
  int unsigned slips_seen = 0;
  bit          have_index = 1'b0;
  int unsigned last_index;
  bit          flushed = 1'b0;

  always @(posedge aclk) begin
    if (aresetn) begin
      if (flush) flushed <= 1'b1;
      if (tl_valid) events <= events + 1;
      if (est_valid) estimates <= estimates + 1;
      if (slip_valid) slips_seen <= slips_seen + 1;
      if (tl_valid && flushed && !tl_running) fail("event without a running timeline");
      if (sv_valid) begin
        int unsigned k;
        k = sv_data[13:0];
        vectors <= vectors + 1;
        if (have_index && sv_index != last_index + 1) begin
          fail($sformatf("index %0d after %0d", sv_index, last_index));
        end
        last_index <= sv_index;
        have_index <= 1'b1;
        if (k == (next_sample & 16'h3fff)) begin
          next_sample <= next_sample + 1;
        end else if (k == ((next_sample + 1) & 16'h3fff)) begin
          next_sample <= next_sample + 2;
        end else if (k != ((next_sample - 1) & 16'h3fff)) begin
          fail($sformatf("vector of input sample %0d, want %0d", k, next_sample & 16'h3fff));
        end
      end
    end
  end

  // base word reissued in the first cycle after every flush
  reg flush_prev = 1'b0;

  always @(posedge aclk) begin
    flush_prev <= flush;
    if (aresetn && flush_prev && !flush && !(nco_valid && nco_immediate && nco_word == 32'd0)) begin
      fail("base word not issued in the first cycle after the flush");
    end
  end

  task automatic place(input int unsigned ahead);
    @(posedge aclk);
    place_valid <= 1'b1;
    place_index <= last_index + ahead;
    @(posedge aclk);
    place_valid <= 1'b0;
  endtask

  // the first-path timing of one sample per symbol keeps the timing loop slipping
  task automatic drift();
    int unsigned events_before;
    events_before = events;
    while (events == events_before) @(posedge aclk);
    @(posedge aclk);
    fpt_sym    <= u_loops.ann_sym_reg;
    fpt_slot   <= u_loops.ann_slot_reg;
    fpt_epoch  <= u_loops.epoch_reg;
    fpt_valid  <= 1'b1;
    fpt_timing <= 16'h0100;
    @(posedge aclk);
    fpt_valid <= 1'b0;
  endtask

  task automatic flush_when(input int kind, input int length, input string name);
    int unsigned events_before;
    int unsigned slips_before;
    int unsigned inserts_before;
    int          wait_cycles;

    flush_at = kind;
    flush_arm <= 1'b1;
    wait_cycles = 0;
    while (!(flush_arm && instant) && wait_cycles < 60000) begin
      @(posedge aclk);
      #0;
      wait_cycles++;
    end
    if (wait_cycles >= 60000) begin
      fail($sformatf("%s: the instant never came", name));
      flush_arm <= 1'b0;
      return;
    end
    flush_hold <= 1'b1;
    flush_arm  <= 1'b0;
    @(posedge aclk);
    #0;
    if (rx_ready != 4'd0) fail($sformatf("%s: s_rx ready during the flush", name));
    repeat (length - 2) @(posedge aclk);
    flush_hold <= 1'b0;
    @(posedge aclk);
    #0;
    if (tl_running) fail($sformatf("%s: timeline runs after the flush", name));
    if (afc_word != 32'd0 || tim_err != 16'd0) begin
      fail($sformatf("%s: afc_word %h tim_err %h after the flush", name, afc_word, tim_err));
    end

    // nothing runs until the next placement, which is announced again
    events_before  = events;
    slips_before   = slip_count;
    inserts_before = insert_count;
    repeat (3000) @(posedge aclk);
    if (events != events_before) fail($sformatf("%s: events without a placement", name));
    if (slip_count != slips_before || insert_count != inserts_before) begin
      fail($sformatf("%s: a command applied after the flush", name));
    end
    place(300);
    drift();
    repeat (12000) @(posedge aclk);
    if (events < events_before + 10) fail($sformatf("%s: timeline did not restart", name));
    $display("front flush: %s, %0d vectors, %0d events, %0d estimates, %0d slips", name, vectors,
             events, estimates, slip_count);
  endtask

  initial begin
    int unsigned est_before;

    repeat (4) @(posedge aclk);
    aresetn <= 1'b1;
    @(posedge aclk);
    fw_nco_valid <= 1'b1;
    @(posedge aclk);
    fw_nco_valid <= 1'b0;
    repeat (200) @(posedge aclk);
    place(300);
    drift();
    repeat (6000) @(posedge aclk);

    flush_when(AT_PAGE, FLUSH_SHORT, "page start");
    flush_when(AT_BOUNDARY, FLUSH_SHORT, "slot boundary");
    flush_when(AT_SLIP_COMMAND, FLUSH_SHORT, "slip command");
    flush_when(AT_SLIP_APPLIED, FLUSH_LONG, "slip applied");
    flush_when(AT_PAGE, FLUSH_LONG, "page start, long flush");

    est_before = estimates;
    repeat (4000) @(posedge aclk);
    if (estimates == est_before) fail("no estimates after the last flush");
    if (slip_count == 0) fail("no slip was applied");
    if (vectors + slip_count - insert_count + 16 < sent) begin
      fail($sformatf(
           "%0d samples sent, %0d vectors, %0d slips, %0d inserts",
           sent,
           vectors,
           slip_count,
           insert_count
           ));
    end
    if (errors == 0) $display("front flush: PASS");
    $finish;
  end

  initial begin
    #(2 * WATCHDOG);
    $display("ERROR: watchdog");
    $finish;
  end

endmodule
