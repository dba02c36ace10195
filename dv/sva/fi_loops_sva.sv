module fi_loops_sva (
    input logic         aclk,
    input logic         aresetn,
    input logic         flush,
    input logic         sv_valid,
    input logic [ 31:0] sv_index,
    input logic         place_valid,
    input logic [ 31:0] place_index,
    input logic [  3:0] place_sym,
    input logic         cfg_scs,
    input logic [  3:0] cfg_fft_log2,
    input logic         tl_stop,
    input logic         events_room,
    input logic         armed,
    input logic [ 31:0] ann_start,
    input logic         tl_valid,
    input logic [121:0] tl_event,
    input logic         tl_boundary,
    input logic         tl_running,
    input logic         nco_valid,
    input logic         nco_immediate,
    input logic         slip_valid,
    input logic [ 31:0] slip_index,
    input logic         rep_valid,
    input logic         rep_ready,
    input logic [255:0] rep_data,
    input logic         mul_start,
    input logic         mul_wait,
    input logic         input_wait,
    input logic         err_valid,
    input logic [  1:0] epoch,
    input logic         placed
);

  localparam int LATENCY = 64;

  logic live;

  always_ff @(posedge aclk) live <= aresetn;

  // the nco word changes at a slot start: issued with the event of symbol 13, or reissued
  // with the event of symbol 0 after a numerology change; at once only while idle
  a_nco_boundary :
  assert property (@(posedge aclk) disable iff (!aresetn) nco_valid && !nco_immediate |->
      tl_valid && (tl_boundary || tl_event[50:47] == 4'd0))
  else $error("fi_loops: nco word outside a slot start");

  a_nco_idle :
  assert property (@(posedge aclk) disable iff (!aresetn) nco_valid && nco_immediate |-> !tl_running)
  else $error("fi_loops: immediate nco word while running");

  a_boundary :
  assert property (@(posedge aclk) disable iff (!aresetn) tl_boundary |-> tl_valid && tl_event[50:47] == 4'd13)
  else $error("fi_loops: boundary without the event of symbol 13");

  // a slip goes out with the event of its symbol, at its first cp sample
  a_slip_event :
  assert property (@(posedge aclk) disable iff (!aresetn) slip_valid |-> tl_valid && slip_index == tl_event[31:0])
  else $error("fi_loops: slip apart from the event of its symbol");

  a_event_running :
  assert property (@(posedge aclk) disable iff (!aresetn) tl_valid |-> tl_running)
  else $error("fi_loops: event without a running timeline");

  // every event carries the epoch of its placement, which advances only when a placement takes effect
  a_event_epoch :
  assert property (@(posedge aclk) disable iff (!aresetn) tl_valid |-> tl_event[121:120] == epoch)
  else $error("fi_loops: event of epoch %0d in epoch %0d", tl_event[121:120], epoch);

  a_epoch_step :
  assert property (@(posedge aclk) disable iff (!aresetn || flush) 1'b1 |=> epoch == ($past(
      placed
  ) ? $past(
      epoch
  ) + 2'd1 : $past(
      epoch
  )))
  else $error("fi_loops: epoch changed outside a placement");

  a_epoch_clear :
  assert property (@(posedge aclk) !aresetn || flush |=> epoch == 2'd0)
  else $error("fi_loops: epoch not cleared by reset or flush");

  a_event_pulse :
  assert property (@(posedge aclk) disable iff (!aresetn) tl_valid |=> !tl_valid)
  else $error("fi_loops: events in consecutive cycles");

  // The first event of a placement is due from the cycle in which sv_index reaches its lead point
  // p - (N + cp), with N and cp of the configuration active in that cycle, the comparison made in
  // the cycle of the take as well. Until then no event leaves.
  logic [31:0] lead_index;
  logic [ 3:0] lead_sym;
  logic        lead_open;
  logic        lead_wait;
  logic [ 3:0] lead_class;
  logic [31:0] lead_point;
  logic        lead_hit;

  assign lead_class = cfg_scs ? ((lead_sym == 4'd0) ? 4'd11 : 4'd9) :
      ((lead_sym == 4'd0 || lead_sym == 4'd7) ? 4'd10 : 4'd9);
  assign lead_point = lead_index - ((32'd128 + 32'(lead_class)) << (cfg_fft_log2 - 4'd7));
  assign lead_hit = !(sv_index - lead_point >= 32'h8000_0000);

  always_ff @(posedge aclk) begin
    if (place_valid) begin
      lead_index <= place_index;
      lead_sym   <= place_sym;
    end
    if (!aresetn || flush) begin
      lead_open <= 1'b0;
      lead_wait <= 1'b0;
    end else begin
      if (placed) begin
        lead_open <= 1'b0;
        lead_wait <= !lead_hit;
      end else if (lead_wait && !lead_open && lead_hit) begin
        lead_wait <= 1'b0;
      end
      if (place_valid) lead_open <= 1'b1;
      if (tl_stop) lead_wait <= 1'b0;
    end
  end

  a_lead_wait :
  assert property (@(posedge aclk) disable iff (!aresetn || flush) lead_wait |-> !tl_valid)
  else $error("fi_loops: event before the lead point of its placement");

  // an event leaves within 64 cycles of the cycle in which it becomes due, not counting the
  // cycles in which fi_fft or fi_cpml has no room for it
  logic       event_owed;
  logic [7:0] event_age;
  logic       trigger;
  logic       lead_due;

  assign trigger  = armed && sv_valid && !(sv_index - ann_start >= 32'h8000_0000);
  assign lead_due = placed ? lead_hit : lead_wait && !lead_open && lead_hit;

  always_ff @(posedge aclk) begin
    if (!aresetn || flush) begin
      event_owed <= 1'b0;
      event_age  <= '0;
    end else if (place_valid) begin
      event_owed <= 1'b0;
    end else if ((lead_due || trigger) && !tl_stop) begin
      event_owed <= 1'b1;
      event_age  <= '0;
    end else if (tl_stop || tl_valid) begin
      event_owed <= 1'b0;
    end else if (event_owed && event_age != 8'hff && events_room) begin
      event_age <= event_age + 1'b1;
    end
  end

  a_event_latency :
  assert property (@(posedge aclk) disable iff (!aresetn || flush) event_owed |-> event_age < LATENCY)
  else $error("fi_loops: event later than %0d cycles after it became due", LATENCY);

  // Every event starts at most one longest symbol, Lx = N + cpx, after sv_index in the cycle it
  // leaves. After a change of FFT size the symbol before it can be the longer one.
  logic        [31:0] symbol_max;
  logic        [31:0] symbol_max_last;
  logic               symbol_known;
  logic signed [31:0] ahead;
  logic signed [31:0] ahead_bound;

  assign symbol_max = (32'd128 + (tl_event[46] ? 32'd11 : 32'd10)) << (tl_event[45:42] - 4'd7);
  assign ahead = tl_event[31:0] - sv_index;
  assign ahead_bound = (symbol_known && symbol_max_last > symbol_max) ? symbol_max_last : symbol_max;

  always_ff @(posedge aclk) begin
    if (!aresetn) begin
      symbol_known <= 1'b0;
    end else if (tl_valid) begin
      symbol_known    <= 1'b1;
      symbol_max_last <= symbol_max;
    end
  end

  a_event_ahead :
  assert property (@(posedge aclk) disable iff (!aresetn) tl_valid |-> ahead <= ahead_bound)
  else $error("fi_loops: event at %0d more than Lx after sv_index %0d", tl_event[31:0], sv_index);

  // the multiplier is read only in a wait entered from the cycle that started it, so its
  // state before the first start after reset never reaches the loops
  a_mul_order :
  assert property (@(posedge aclk) disable iff (!aresetn || flush || !live) mul_wait && !$past(
      mul_wait
  ) |-> $past(
      mul_start
  ))
  else $error("fi_loops: multiplier read without a start");

  // an input's errors come back while the sequencer waits for them, and only then
  a_input_wait :
  assert property (@(posedge aclk) disable iff (!aresetn || flush) err_valid |-> input_wait)
  else $error("fi_loops: input errors outside their wait");

  a_input_done :
  assert property (@(posedge aclk) disable iff (!aresetn || flush) input_wait |-> ##[0:6] err_valid)
  else $error("fi_loops: input errors late");

  // report handshake
  a_rep_stable :
  assert property (@(posedge aclk) disable iff (!aresetn || flush || !live) rep_valid && !rep_ready |=> rep_valid && $stable(
      rep_data
  ))
  else $error("fi_loops: report changed while stalled");

  a_known :
  assert property (@(posedge aclk) disable iff (!aresetn) !$isunknown(
      {tl_valid, tl_running, nco_valid, slip_valid, rep_valid}
  ))
  else $error("fi_loops: unknown control output");

endmodule

bind fi_loops fi_loops_sva u_fi_loops_sva (
    .aclk         (aclk),
    .aresetn      (aresetn),
    .flush        (flush),
    .sv_valid     (sv_valid),
    .sv_index     (sv_index),
    .place_valid  (place_valid),
    .place_index  (place_index),
    .place_sym    (place_sym),
    .cfg_scs      (cfg_scs),
    .cfg_fft_log2 (cfg_fft_log2),
    .tl_stop      (tl_stop),
    .events_room  (events_room),
    .armed        (armed_reg),
    .ann_start    (ann_start_reg),
    .tl_valid     (tl_valid),
    .tl_event     (tl_event),
    .tl_boundary  (tl_boundary),
    .tl_running   (tl_running),
    .nco_valid    (nco_valid),
    .nco_immediate(nco_immediate),
    .slip_valid   (slip_valid),
    .slip_index   (slip_index),
    .rep_valid    (rep_valid),
    .rep_ready    (rep_ready),
    .rep_data     (rep_data),
    .mul_start    (mul_start),
    .mul_wait     (state_reg == S_REF_WAIT || state_reg == S_WIN_WAIT || state_reg == S_CAR_WAIT),
    .input_wait   (state_reg == S_INPUT),
    .err_valid    (err_valid),
    .epoch        (epoch_reg),
    .placed       (count_clear)
);
