module fi_cordic_sva #(
    parameter int ITER = 16
) (
    input logic aclk,
    input logic aresetn,
    input logic in_valid,
    input logic out_valid
);

  localparam int LATENCY = ITER + 3;

  logic live;

  always_ff @(posedge aclk) live <= aresetn;

  a_reset_idle :
  assert property (@(posedge aclk) !aresetn |=> !out_valid)
  else $error("fi_cordic: output valid during reset");

  a_known :
  assert property (@(posedge aclk) disable iff (!aresetn) !$isunknown(out_valid))
  else $error("fi_cordic: unknown valid");

  a_latency :
  assert property (@(posedge aclk) disable iff (!aresetn || !live) in_valid |-> ##LATENCY out_valid)
  else $error("fi_cordic: result missing");

endmodule

bind fi_cordic fi_cordic_sva #(
    .ITER(ITER)
) u_fi_cordic_sva (
    .aclk     (aclk),
    .aresetn  (aresetn),
    .in_valid (in_valid),
    .out_valid(out_valid)
);
