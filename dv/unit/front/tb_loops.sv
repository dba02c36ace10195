`include "fi_defs.vh"

module tb_loops;

  localparam WATCHDOG = 3000000;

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
  reg  [     `FI_PRB_W-1:0] cfg_n_prb = 9'd20;
  reg  [ `FI_BACKOFF_W-1:0] cfg_backoff = 8'd4;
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
  reg                       events_room = 1'b1;
  reg                       acq_valid = 1'b0;
  reg  [             107:0] acq_data = '0;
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
      .events_room     (events_room),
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

  // expected timeline, written from the numerology table
  class timeline_model;
    int unsigned start;
    int unsigned sym;
    int unsigned slot;
    int unsigned log2n;
    bit scs;
    bit renum_pending;
    int unsigned renum_value;
    bit first;

    function int unsigned cp_of(int unsigned symbol);
      int unsigned c;
      if (scs) c = (symbol == 0) ? 11 : 9;
      else c = (symbol == 0 || symbol == 7) ? 10 : 9;
      return c << (log2n - 7);
    endfunction

    function void place(int unsigned index, int unsigned symbol, int unsigned slot_number);
      start = index;
      sym   = symbol;
      slot  = slot_number;
      first = 1;
    endfunction

    function void advance();
      if (first) begin
        first = 0;
        return;
      end
      start = start + (1 << log2n) + cp_of(sym);
      if (sym == 13) begin
        sym = 0;
        slot = renum_pending ? renum_value : (slot + 1) & 16'hffff;
        renum_pending = 0;
      end else begin
        sym = sym + 1;
      end
    endfunction
  endclass

  timeline_model model;
  int errors = 0;
  int events_seen = 0;
  int boundaries = 0;
  int ncos = 0;
  int slips = 0;
  int inserts = 0;
  int cycle = 0;
  bit check_timeline = 0;
  bit check_cpe = 0;
  int unsigned place_at;
  int unsigned last_start;
  int unsigned last_len;
  int unsigned last_sym;
  int unsigned last_slot;
  int unsigned last_slip_start;
  int unsigned nco_pending_index;
  int unsigned nco_pending_word;
  bit nco_pending;
  bit slip_pending;
  bit slip_pending_insert;
  int unsigned slip_pending_index;
  int unsigned nco_now_word;
  int unsigned base_word;
  longint signed net_slips;
  int unsigned ev_starts[$];
  int unsigned ev_lens[$];
  int unsigned ev_syms[$];
  int unsigned ev_slots[$];
  int unsigned ev_epochs[$];
  int unsigned ev_words[$];
  int ev_slips[$];

  task automatic fail(string text);
    $display("ERROR: %s", text);
    errors++;
  endtask

  // monitor
  always @(posedge aclk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      $display("ERROR: watchdog");
      $display("front loops: FAIL");
      $finish;
    end
    // a slip leaves with the event of its own symbol
    if (aresetn && slip_valid) begin
      if (!tl_valid) fail("slip apart from its event");
      if (slip_pending) fail("second slip in one symbol");
      slip_pending = 1;
      slip_pending_insert = slip_insert;
      slip_pending_index = slip_index;
      if (slip_insert) begin
        inserts <= inserts + 1;
        net_slips = net_slips - 1;
      end else begin
        slips <= slips + 1;
        net_slips = net_slips + 1;
      end
    end
    if (aresetn && tl_valid) begin
      int unsigned start;
      int unsigned cp;
      int unsigned sym;
      int unsigned slot;
      start = tl_event[`FI_TL_START_LSB+:32];
      cp = tl_event[`FI_TL_CP_LSB+:10];
      sym = tl_event[`FI_TL_SYM_LSB+:4];
      slot = tl_event[`FI_TL_SLOT_LSB+:16];
      events_seen <= events_seen + 1;
      if (check_timeline) begin
        model.advance();
        if (start != model.start || sym != model.sym || slot != model.slot || cp != model.cp_of(
                sym
            ) || tl_event[`FI_TL_SCS_LSB] != model.scs ||
                tl_event[`FI_TL_LOG2_LSB+:4] != model.log2n) begin
          $display("ERROR: event start %0d cp %0d sym %0d slot %0d, want %0d %0d %0d %0d", start,
                   cp, sym, slot, model.start, model.cp_of(model.sym), model.sym, model.slot);
          errors++;
        end
        if (tl_boundary != (sym == 13)) fail("tl_boundary not with the event of symbol 13");
        if (tl_event[`FI_TL_BACKOFF_LSB+:8] != cfg_backoff || tl_event[`FI_TL_NPRB_LSB+:9] != cfg_n_prb)
          fail("backoff or prb count not passed on");
        if (sv_index - start < 32'h8000_0000 && events_seen > 1)
          fail("event announced after its start");
      end
      if (check_cpe) begin
        longint unsigned true_index;
        int unsigned expect_cpe;
        int unsigned expect_ramp;
        true_index  = longint'(start + cp - place_at) + net_slips;
        expect_cpe  = int'(((true_index * cfg_carrier_step + 32768) >> 16) & 16'hffff);
        expect_ramp = (cfg_backoff << (20 - model.log2n)) & 20'hfffff;
        if (tl_event[`FI_TL_CPE_LSB+:16] != expect_cpe) begin
          $display("ERROR: cpe %0d want %0d at symbol %0d", tl_event[`FI_TL_CPE_LSB+:16],
                   expect_cpe, sym);
          errors++;
        end
        if (tl_event[`FI_TL_RAMP_LSB+:20] != expect_ramp) begin
          $display("ERROR: ramp %0d want %0d", tl_event[`FI_TL_RAMP_LSB+:20], expect_ramp);
          errors++;
        end
      end
      ev_starts.push_back(start);
      ev_lens.push_back((1 << tl_event[`FI_TL_LOG2_LSB+:4]) + cp);
      ev_syms.push_back(sym);
      ev_slots.push_back(slot);
      ev_epochs.push_back(tl_event[`FI_TL_EPOCH_LSB+:2]);
      if (nco_pending && (start - nco_pending_index) < 32'h8000_0000)
        ev_words.push_back(nco_pending_word);
      else ev_words.push_back(nco_now_word);
      if (slip_pending) begin
        if (slip_pending_index != start) fail("slip index is not the cp start of the next symbol");
        ev_slips.push_back(slip_pending_insert ? -1 : 1);
        slip_pending = 0;
      end else begin
        ev_slips.push_back(0);
      end
      last_start <= start;
      last_len   <= (1 << tl_event[`FI_TL_LOG2_LSB+:4]) + cp;
      last_sym   <= sym;
      last_slot  <= slot;
    end
    if (aresetn && nco_valid) begin
      ncos <= ncos + 1;
      if (nco_immediate) begin
        if (tl_running) fail("immediate nco word while the timeline runs");
        nco_now_word <= nco_word;
      end else begin
        if (!tl_boundary) fail("nco word outside a slot boundary");
        if (nco_index != last_start + last_len && nco_index != tl_event[31:0] + ev_lens[$])
          fail("nco index is not the first sample of the next slot");
        nco_pending <= 1;
        nco_pending_index <= nco_index;
        nco_pending_word <= nco_word;
      end
    end
    if (aresetn && sv_valid && nco_pending && sv_index == nco_pending_index) begin
      nco_now_word <= nco_pending_word;
      nco_pending  <= 0;
    end
    if (aresetn && tl_boundary) boundaries <= boundaries + 1;
  end

  // sample index stream, one vector every two or three cycles, or single vectors
  bit stream_on = 0;
  int step_vectors = 0;
  always @(posedge aclk) begin
    sv_valid <= 1'b0;
    if (stream_on && !sv_valid && ($urandom % 3 != 0)) begin
      sv_valid <= 1'b1;
      sv_index <= sv_index + 1;
    end else if (step_vectors > 0 && !sv_valid) begin
      sv_valid <= 1'b1;
      sv_index <= sv_index + 1;
      step_vectors <= step_vectors - 1;
    end
  end

  task automatic reset_all();
    aresetn <= 1'b0;
    stream_on = 0;
    repeat (3) @(posedge aclk);
    if (tl_running || tl_valid) fail("timeline active in reset");
    aresetn <= 1'b1;
    ev_starts.delete();
    ev_lens.delete();
    ev_syms.delete();
    ev_slots.delete();
    ev_epochs.delete();
    ev_words.delete();
    ev_slips.delete();
    net_slips = 0;
    nco_pending = 0;
    slip_pending = 0;
    slips = 0;
    inserts = 0;
    @(posedge aclk);
  endtask

  task automatic place(int unsigned index, int unsigned symbol, int unsigned slot_number);
    place_valid <= 1'b1;
    place_index <= index;
    place_sym   <= symbol[3:0];
    place_slot  <= slot_number[15:0];
    place_at = index;
    model.place(index, symbol, slot_number);
    @(posedge aclk);
    place_valid <= 1'b0;
  endtask

  task automatic run_events(int count);
    int target;
    target = events_seen + count;
    while (events_seen < target) @(posedge aclk);
  endtask

  // synthetic estimates: true timing offset and frequency against the nco in force
  real true_cfo;
  int  true_offset;
  bit  est_on = 0;
  int  est_next = 0;
  bit  burst_on = 0;
  always @(posedge aclk) begin
    est_valid <= burst_on;
    if (burst_on) begin
      est <= '0;
      est[`FI_EST_METRIC_LSB+:16] <= 16'h0100;
    end
    if (est_on && est_next < ev_starts.size() &&
        (sv_index - (ev_starts[est_next] + ev_lens[est_next] + 12)) < 32'h8000_0000) begin
      real residual;
      int  slips_before;
      int  cfo_value;
      slips_before = 0;
      for (int k = 0; k <= est_next; k++) begin
        slips_before += ev_slips[k];
      end
      residual = true_cfo -
          real'($signed(ev_words[est_next] - base_word)) / real'(1 << (32 - model.log2n));
      residual = residual - $floor(residual + 0.5);
      cfo_value = int'($floor(residual * 65536.0 + 0.5));
      if (cfo_value > 32767) cfo_value = 32767;
      est <= '0;
      est[`FI_EST_SYM_LSB+:4] <= ev_syms[est_next];
      est[`FI_EST_SLOT_LSB+:16] <= ev_slots[est_next];
      est[`FI_EST_EPOCH_LSB+:2] <= 2'(ev_epochs[est_next]);
      est[`FI_EST_TIME_LSB+:8] <= 8'(true_offset - slips_before);
      est[`FI_EST_CFO_LSB+:16] <= 16'(cfo_value);
      est[`FI_EST_METRIC_LSB+:16] <= 16'hf000;
      est[`FI_EST_GATE_LSB] <= 1'b1;
      est_valid <= 1'b1;
      est_next <= est_next + 1;
    end
  end

  task automatic timeline_test(bit scs, int unsigned log2n, int unsigned symbol);
    reset_all();
    cfg_scs = scs;
    cfg_fft_log2 = log2n[3:0];
    model.scs = scs;
    model.log2n = log2n;
    model.renum_pending = 0;
    sv_index = 32'hffff_f000;
    check_timeline = 1;
    check_cpe = 1;
    cfg_carrier_step = 32'h1234_5679;
    stream_on = 1;
    repeat (10) @(posedge aclk);
    place(sv_index + 300, symbol, 7);
    run_events(20);

    // renumbering takes effect at the next boundary
    renum_valid <= 1'b1;
    renum_slot  <= 16'd900;
    model.renum_pending = 1;
    model.renum_value   = 900;
    @(posedge aclk);
    renum_valid <= 1'b0;
    run_events(20);
    check_cpe = 0;
    check_timeline = 0;
    tl_stop <= 1'b1;
    @(posedge aclk);
    tl_stop <= 1'b0;
    @(posedge aclk);
    if (tl_running) fail("timeline still running after stop");
    cfg_carrier_step = 0;
  endtask

  task automatic afc_test(real cfo, string name);
    real final_cfo;
    real error;
    reset_all();
    cfg_scs = 1;
    cfg_fft_log2 = 8;
    model.scs = 1;
    model.log2n = 8;
    base_word = 32'h0123_4567;
    fw_nco_valid <= 1'b1;
    fw_nco_word  <= base_word;
    @(posedge aclk);
    fw_nco_valid <= 1'b0;
    repeat (2) @(posedge aclk);
    if (nco_now_word != base_word) fail("fw nco word not issued at once");
    cfg_loop_en = 2'b01;
    cfg_afc_gain = 16'h0602;
    true_cfo = cfo;
    true_offset = 0;
    stream_on = 1;
    est_next = 0;
    est_on = 1;
    place(sv_index + 200, 0, 3);
    run_events(14 * 12);
    est_on = 0;
    final_cfo = real'($signed(nco_now_word - base_word)) / real'(1 << 24);
    error = final_cfo - cfo;
    error = error - $floor(error + 0.5);
    $display("front loops: afc %s true %f converged %f", name, cfo, final_cfo);
    if (error > 0.002 || error < -0.002) begin
      $display("ERROR: afc %s residual %f subcarriers", name, error);
      errors++;
    end
    if ((cfo < 0.5 && cfo > -0.5) && (final_cfo - cfo > 0.01 || final_cfo - cfo < -0.01))
      fail("afc converged to an alias one subcarrier away");
    cfg_loop_en = 2'b00;
  endtask

  task automatic timing_test();
    reset_all();
    cfg_scs = 0;
    cfg_fft_log2 = 8;
    model.scs = 0;
    model.log2n = 8;
    base_word = 0;
    cfg_loop_en = 2'b10;
    cfg_tim_gain = 16'h0401;
    true_cfo = 0.0;
    true_offset = 3;
    stream_on = 1;
    est_next = 0;
    est_on = 1;
    place(sv_index + 200, 0, 3);
    run_events(14 * 6);
    est_on = 0;
    $display("front loops: timing offset %0d gave %0d slips and %0d inserts, tim_err %0d/256",
             true_offset, slips, inserts, $signed(tim_err));
    if (slips < 2 || slips > 3 || inserts != 0) fail("slips do not follow the timing offset");
    if ($signed(
            tim_err
        ) + 256 * (slips - inserts) < 256 * true_offset - 30 || $signed(
            tim_err
        ) + 256 * (slips - inserts) > 256 * true_offset + 30)
      fail("timing loop did not settle on the offset");

    // the other way
    true_offset = -2;
    slips = 0;
    reset_all();
    slips = 0;
    inserts = 0;
    est_next = 0;
    est_on = 1;
    stream_on = 1;
    place(sv_index + 200, 0, 3);
    run_events(14 * 6);
    est_on = 0;
    $display("front loops: timing offset %0d gave %0d slips and %0d inserts, tim_err %0d/256",
             true_offset, slips, inserts, $signed(tim_err));
    if (inserts < 1 || inserts > 2 || slips != 0) fail("inserts do not follow the timing offset");
    cfg_loop_en = 2'b00;
  endtask

  // pilot residuals: the carrier above the receiver reads positive, the path after the
  // ramp reads as first-path timing against the slot reference
  bit pilots_on = 0;
  real pilot_offset;
  int unsigned last_ramp;
  int pilots_sent = 0;
  bit pilot_due = 0;
  bit fpt_send = 0;

  // the residuals leave one cycle after the event, once the monitor has counted its slip
  always @(posedge aclk) begin
    pil_cfo_valid <= 1'b0;
    fpt_valid <= 1'b0;
    if (pilots_on && aresetn && pilot_due) begin
      real residual;
      real reference;
      longint slips_now;
      if (cfg_loop_en[0]) begin
        residual = true_cfo - real'($signed(afc_word - base_word)) / real'(1 << (32 - model.log2n));
        pil_cfo_valid <= 1'b1;
        pil_cfo <= 16'($rtoi($floor(residual * 65536.0 + 0.5)));
      end
      if (cfg_loop_en[1]) begin
        slips_now = net_slips;
        reference = real'(last_ramp) * real'(1 << (model.log2n - 4)) / 65536.0 - real'(cfg_backoff);
        residual = pilot_offset - real'(slips_now) - reference;
        fpt_valid  <= 1'b1;
        fpt_timing <= 16'($rtoi($floor(residual * 256.0 + 0.5)));
      end
      pilots_sent <= pilots_sent + 1;
    end
    if (aresetn && tl_valid) begin
      pil_sym   <= tl_event[`FI_TL_SYM_LSB+:4];
      pil_slot  <= tl_event[`FI_TL_SLOT_LSB+:16];
      pil_first <= tl_event[`FI_TL_SYM_LSB+:4] - 4'd2;
      pil_epoch <= tl_event[`FI_TL_EPOCH_LSB+:2];
    end
    pilot_due <= aresetn && tl_valid && tl_event[`FI_TL_SYM_LSB] == 1'b0 &&
        tl_event[`FI_TL_SYM_LSB+:4] != 4'd0;
    if (aresetn && tl_valid) last_ramp <= tl_event[`FI_TL_RAMP_LSB+:20];
    if (fpt_send) begin
      fpt_valid  <= 1'b1;
      fpt_timing <= 16'd0;
      pil_epoch  <= 2'd2;
      fpt_send = 0;
    end
  end

  task automatic pilot_afc_test(real cfo);
    real final_cfo;
    real error;
    reset_all();
    cfg_scs = 1;
    cfg_fft_log2 = 8;
    model.scs = 1;
    model.log2n = 8;
    base_word = 32'h0123_4567;
    fw_nco_valid <= 1'b1;
    fw_nco_word  <= base_word;
    @(posedge aclk);
    fw_nco_valid <= 1'b0;
    cfg_loop_en = 2'b01;
    cfg_afc_gain = 16'h0602;
    true_cfo = cfo;
    stream_on = 1;
    pilots_on = 1;
    place(sv_index + 200, 0, 3);
    run_events(14 * 10);
    pilots_on = 0;
    final_cfo = real'($signed(nco_now_word - base_word)) / real'(1 << 24);
    error = final_cfo - cfo;
    $display("front loops: pilot afc true %f converged %f", cfo, final_cfo);
    if (error > 0.002 || error < -0.002) begin
      $display("ERROR: pilot afc residual %f subcarriers", error);
      errors++;
    end
    cfg_loop_en = 2'b00;
  endtask

  task automatic pilot_timing_test(real offset);
    reset_all();
    cfg_scs = 0;
    cfg_fft_log2 = 8;
    model.scs = 0;
    model.log2n = 8;
    cfg_loop_en = 2'b10;
    cfg_tim_gain = 16'h0401;
    pilot_offset = offset;
    stream_on = 1;
    pilots_on = 1;
    place(sv_index + 200, 0, 3);
    run_events(14 * 8);
    pilots_on = 0;
    $display("front loops: first-path offset %f gave %0d slips and %0d inserts, tim_err %0d/256",
             offset, slips, inserts, $signed(tim_err));
    if ($signed(
            tim_err
        ) + 256 * (slips - inserts) < $rtoi(
            256.0 * offset
        ) - 30 || $signed(
            tim_err
        ) + 256 * (slips - inserts) > $rtoi(
            256.0 * offset
        ) + 30)
      fail("timing loop did not settle on the first-path offset");
    if (offset > 0 && inserts != 0) fail("inserts for a late first path");
    if (offset < 0 && slips != 0) fail("slips for an early first path");
    cfg_loop_en = 2'b00;
  endtask

  // events wait while fi_fft or fi_cpml has no room, none is skipped, and a placement is
  // taken at once with its first event held back
  task automatic room_test();
    int seen;
    int waited;
    reset_all();
    cfg_scs = 1;
    cfg_fft_log2 = 4'd8;
    sv_index = 32'h0000_1000;
    stream_on = 1;
    repeat (10) @(posedge aclk);
    place(sv_index + 200, 3, 2);
    run_events(3);
    events_room <= 1'b0;
    seen = events_seen;
    repeat (2000) @(posedge aclk);
    if (events_seen != seen) fail("event while no unit has room");
    events_room <= 1'b1;
    waited = 0;
    while (events_seen == seen && waited < 200) begin
      @(posedge aclk);
      waited++;
    end
    if (events_seen == seen || waited > 64) fail("event late after room returned");
    run_events(6);
    for (int k = 1; k < ev_starts.size(); k++) begin
      if (ev_starts[k] != ev_starts[k-1] + ev_lens[k-1])
        fail("symbol skipped while waiting for room");
    end

    events_room <= 1'b0;
    @(posedge aclk);
    seen = ev_syms.size();
    place(sv_index + 200, 6, 9);
    repeat (300) @(posedge aclk);
    if (ev_syms.size() != seen) fail("event of the new placement without room");
    events_room <= 1'b1;
    repeat (80) @(posedge aclk);
    if (ev_syms.size() == seen) fail("first event of a placement not sent once room returned");
    else if (ev_syms[seen] != 6 || ev_slots[seen] != 9 || ev_epochs[seen] != 2)
      fail("first event after the wait is not that of the new placement");
    tl_stop <= 1'b1;
    @(posedge aclk);
    tl_stop <= 1'b0;
  endtask

  // The first event of a placement is due once sv_index reaches p - (N + cp), cp that of the
  // placed symbol, compared in every cycle and not only with a vector. The stream is stopped at
  // one sample short of the lead point, then a single vector reaches it.
  localparam LEAD_CYCLES = 64 + 2;

  task automatic lead_test(bit scs, int unsigned log2n, int unsigned symbol, int unsigned index);
    int unsigned length;
    int seen;
    int waited;
    reset_all();
    cfg_scs = scs;
    cfg_fft_log2 = log2n[3:0];
    model.scs = scs;
    model.log2n = log2n;
    length = (1 << log2n) + model.cp_of(symbol);
    sv_index = index;
    stream_on = 1;
    repeat (20) @(posedge aclk);
    stream_on = 0;
    repeat (2) @(posedge aclk);

    seen = events_seen;
    place(sv_index + length + 1, symbol, 5);
    repeat (300) @(posedge aclk);
    if (events_seen != seen) fail("first event one sample before its lead point");
    if (!tl_running) fail("timeline not running while its first event waits");
    step_vectors = 1;
    waited = 0;
    while (events_seen == seen && waited < 200) begin
      @(posedge aclk);
      waited++;
    end
    if (events_seen == seen || waited > LEAD_CYCLES) begin
      $display("ERROR: first event %0d cycles after the vector of its lead point", waited);
      errors++;
    end else if (ev_starts[$] != sv_index + length || ev_syms[$] != symbol || ev_slots[$] != 5 ||
                 ev_epochs[$] != 1) begin
      fail("first event at its lead point is not that of the placement");
    end

    // a lead point reached by the index already held is due without a vector
    tl_stop <= 1'b1;
    @(posedge aclk);
    tl_stop <= 1'b0;
    seen = events_seen;
    place(sv_index + length, symbol, 6);
    waited = 0;
    while (events_seen == seen && waited < 200) begin
      @(posedge aclk);
      waited++;
    end
    if (events_seen == seen || waited > LEAD_CYCLES) begin
      $display("ERROR: first event %0d cycles after a placement at its lead point", waited);
      errors++;
    end else if (ev_starts[$] != sv_index + length || ev_slots[$] != 6) begin
      fail("first event of a reached lead point is not that of the placement");
    end

    // stopped while it waits, then replaced while it waits: neither is ever announced
    place(sv_index + 3 * length, symbol, 7);
    repeat (20) @(posedge aclk);
    tl_stop <= 1'b1;
    @(posedge aclk);
    tl_stop <= 1'b0;
    @(posedge aclk);
    if (tl_running) fail("timeline running after a stop during the wait for the lead point");
    seen = ev_slots.size();
    step_vectors = 3 * length;
    wait (step_vectors == 0);
    repeat (100) @(posedge aclk);
    if (ev_slots.size() != seen) fail("event of a placement stopped before its lead point");
    place(sv_index + 32'h4000_0000, symbol, 8);
    repeat (100) @(posedge aclk);
    place(sv_index + 2 * length, symbol, 9);
    step_vectors = 2 * length;
    wait (step_vectors == 0);
    repeat (100) @(posedge aclk);
    if (ev_slots.size() != seen + 2 || ev_slots[seen] != 9 || ev_epochs[seen] != 1)
      fail("a placement replaced during its wait was announced, or the next one was not");
    tl_stop <= 1'b1;
    @(posedge aclk);
    tl_stop <= 1'b0;
  endtask

  // A first-path timing of epoch 2 waits behind a stream of estimates for far longer than
  // 256 cycles. Its epoch must be reported from the cycle after its arrival until it is served.
  task automatic held_input_test();
    int held_cycles;
    int wait_cycles;
    reset_all();
    burst_on = 1;
    repeat (8) @(negedge aclk);
    fpt_send = 1;
    @(negedge aclk);
    if (!fpt_valid) fail("first-path timing not sent");
    if (held_epochs[2]) fail("epoch 2 reported before its input arrived");
    held_cycles = 0;
    repeat (600) begin
      @(negedge aclk);
      if (held_epochs[2]) held_cycles++;
      if (!held_epochs[0]) fail("epoch of the estimate stream not reported");
    end
    if (held_cycles != 600) begin
      $display("ERROR: epoch 2 reported in %0d of 600 cycles while its input waits", held_cycles);
      errors++;
    end

    // the stream stops, the estimates drain and the first-path timing is served
    burst_on = 0;
    wait_cycles = 0;
    while (held_epochs != 4'b0000 && wait_cycles < 200) begin
      @(negedge aclk);
      wait_cycles++;
    end
    $display(
        "front loops: first-path timing held %0d cycles behind estimates, reported throughout, released %0d cycles after the stream",
        600 + wait_cycles, wait_cycles);
    if (held_epochs != 4'b0000) fail("inputs still reported after the queues drained");
    repeat (20) @(negedge aclk);
    if (held_epochs != 4'b0000) fail("epoch reported again without an input");
  endtask

  initial begin
    model = new();
    timeline_test(1, 8, 11);
    timeline_test(0, 8, 4);
    timeline_test(0, 9, 0);
    $display("front loops: %0d events, %0d boundaries checked", events_seen, boundaries);
    afc_test(0.2, "mid");
    afc_test(0.49, "near half");
    afc_test(-0.49, "near minus half");
    afc_test(0.5, "at half");
    timing_test();
    pilot_afc_test(0.31);
    pilot_afc_test(-0.27);
    pilot_timing_test(2.6);
    pilot_timing_test(-1.4);
    room_test();
    lead_test(1, 8, 0, 32'hffff_ff00);
    lead_test(0, 9, 7, 32'h7fff_fe00);
    lead_test(1, 12, 5, 32'h0001_0000);
    held_input_test();

    // flush and reset in mid-slot
    stream_on = 1;
    place(sv_index + 200, 5, 1);
    run_events(4);
    flush <= 1'b1;
    @(posedge aclk);
    flush <= 1'b0;
    @(posedge aclk);
    if (tl_running) fail("timeline running after flush");
    repeat (3000) @(posedge aclk);
    place(sv_index + 200, 5, 1);
    run_events(4);
    aresetn <= 1'b0;
    repeat (3) @(posedge aclk);
    if (tl_running || tl_valid || nco_valid || slip_valid) fail("timeline output in reset");
    aresetn <= 1'b1;
    place_valid <= 1'b1;
    place_index <= sv_index + 200;
    place_sym <= 4'd2;
    place_slot <= 16'd5;
    @(posedge aclk);
    place_valid <= 1'b0;
    repeat (80) @(posedge aclk);
    if (!tl_running || ev_syms[$] != 2) fail("placement in the first cycle after reset lost");
    if (errors == 0) $display("front loops: PASS");
    else $display("front loops: FAIL");
    $finish;
  end

endmodule
