module fi_cmul_sva (
    input logic aclk,
    input logic aresetn,
    input logic in_valid,
    input logic out_valid
);

  localparam int LATENCY = 2;

  logic live;

  always_ff @(posedge aclk) live <= aresetn;

  a_reset_idle :
  assert property (@(posedge aclk) !aresetn |=> !out_valid)
  else $error("fi_cmul: output valid during reset");

  a_known :
  assert property (@(posedge aclk) disable iff (!aresetn) !$isunknown(out_valid))
  else $error("fi_cmul: unknown valid");

  a_latency :
  assert property (@(posedge aclk) disable iff (!aresetn || !live) in_valid |-> ##LATENCY out_valid)
  else $error("fi_cmul: result missing");

endmodule

bind fi_cmul fi_cmul_sva u_fi_cmul_sva (
    .aclk     (aclk),
    .aresetn  (aresetn),
    .in_valid (in_valid),
    .out_valid(out_valid)
);
