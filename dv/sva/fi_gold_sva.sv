module fi_gold_sva (
    input logic        aclk,
    input logic        aresetn,
    input logic        load_valid,
    input logic        load_ready,
    input logic [30:0] load_cinit,
    input logic [15:0] load_offset,
    input logic        busy,
    input logic        step,
    input logic        out_valid
);

  localparam int SETUP_CYCLES = 17;

  logic live;
  logic load_fire;

  always_ff @(posedge aclk) live <= aresetn;

  assign load_fire = load_valid && load_ready;

  a_reset_closed :
  assert property (@(posedge aclk) !aresetn |=> !load_ready && !busy && !out_valid)
  else $error("fi_gold: port open during reset");

  a_known :
  assert property (@(posedge aclk) disable iff (!aresetn) !$isunknown(
      {load_ready, busy, out_valid}
  ))
  else $error("fi_gold: unknown control output");

  a_load_stable :
  assert property (@(posedge aclk) disable iff (!aresetn || !live)
      load_valid && !load_ready |=> load_valid && $stable(
      {load_cinit, load_offset}
  ))
  else $error("fi_gold: load request changed while stalled");

  a_ready_not_busy :
  assert property (@(posedge aclk) disable iff (!aresetn || !live) load_ready == !busy)
  else $error("fi_gold: load ready while busy");

  // setup takes a fixed number of cycles
  a_setup_length :
  assert property (@(posedge aclk) disable iff (!aresetn)
      load_fire |=> busy [* SETUP_CYCLES] ##1 !busy)
  else $error("fi_gold: setup length wrong");

  // steps are only issued between setups
  a_step_idle :
  assert property (@(posedge aclk) disable iff (!aresetn) step |-> !busy && !load_fire)
  else $error("fi_gold: step while busy or loading");

  a_output_follows_step :
  assert property (@(posedge aclk) disable iff (!aresetn || !live) out_valid |-> $past(
      step && !busy && !load_fire
  ))
  else $error("fi_gold: output without step");

endmodule

bind fi_gold fi_gold_sva u_fi_gold_sva (
    .aclk       (aclk),
    .aresetn    (aresetn),
    .load_valid (load_valid),
    .load_ready (load_ready),
    .load_cinit (load_cinit),
    .load_offset(load_offset),
    .busy       (busy),
    .step       (step),
    .out_valid  (out_valid)
);
