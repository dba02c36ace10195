module fi_loops_sva (
    input logic         aclk,
    input logic         aresetn,
    input logic         flush,
    input logic         tl_valid,
    input logic [119:0] tl_event,
    input logic         tl_boundary,
    input logic         tl_running,
    input logic         nco_valid,
    input logic         nco_immediate,
    input logic         slip_valid,
    input logic         rep_valid,
    input logic         rep_ready,
    input logic [255:0] rep_data
);

  logic live;

  always_ff @(posedge aclk) live <= aresetn;

  // the nco word changes only at a slot boundary, or at once while idle
  a_nco_boundary :
  assert property (@(posedge aclk) disable iff (!aresetn) nco_valid && !nco_immediate |-> tl_boundary)
  else $error("fi_loops: nco word outside a slot boundary");

  a_nco_idle :
  assert property (@(posedge aclk) disable iff (!aresetn) nco_valid && nco_immediate |-> !tl_running)
  else $error("fi_loops: immediate nco word while running");

  a_boundary :
  assert property (@(posedge aclk) disable iff (!aresetn) tl_boundary |-> tl_valid && tl_event[50:47] == 4'd13)
  else $error("fi_loops: boundary without the event of symbol 13");

  a_slip_running :
  assert property (@(posedge aclk) disable iff (!aresetn) slip_valid |-> tl_running)
  else $error("fi_loops: slip without a timeline");

  // at most one slip between two events
  logic slip_open;

  always_ff @(posedge aclk) begin
    if (!aresetn || flush) slip_open <= 1'b0;
    else if (slip_valid) slip_open <= 1'b1;
    else if (tl_valid) slip_open <= 1'b0;
  end

  a_one_slip :
  assert property (@(posedge aclk) disable iff (!aresetn || flush) slip_valid |-> !slip_open)
  else $error("fi_loops: two slips for one symbol");

  a_event_pulse :
  assert property (@(posedge aclk) disable iff (!aresetn) tl_valid |=> !tl_valid)
  else $error("fi_loops: events in consecutive cycles");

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
    .tl_valid     (tl_valid),
    .tl_event     (tl_event),
    .tl_boundary  (tl_boundary),
    .tl_running   (tl_running),
    .nco_valid    (nco_valid),
    .nco_immediate(nco_immediate),
    .slip_valid   (slip_valid),
    .rep_valid    (rep_valid),
    .rep_ready    (rep_ready),
    .rep_data     (rep_data)
);
