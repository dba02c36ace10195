module fi_loops_sva (
    input logic         aclk,
    input logic         aresetn,
    input logic         flush,
    input logic         sv_valid,
    input logic [ 31:0] sv_index,
    input logic         place_valid,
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

  // an event leaves within 64 cycles of its placement or of its trigger vector, not counting
  // the cycles in which fi_fft or fi_cpml has no room for it
  logic       event_owed;
  logic [7:0] event_age;
  logic       trigger;

  assign trigger = armed && sv_valid && !(sv_index - ann_start >= 32'h8000_0000);

  always_ff @(posedge aclk) begin
    if (!aresetn || flush) begin
      event_owed <= 1'b0;
      event_age  <= '0;
    end else if (place_valid || (trigger && !tl_stop)) begin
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
  else $error("fi_loops: event later than %0d cycles after its trigger", LATENCY);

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
