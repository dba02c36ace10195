module fi_recip_sva #(
    parameter int W = 16
) (
    input logic         aclk,
    input logic         aresetn,
    input logic         in_valid,
    input logic [W-1:0] in_mant,
    input logic         out_valid,
    input logic [W-1:0] out_mant
);

  localparam int LATENCY = 5;

  logic live;

  always_ff @(posedge aclk) live <= aresetn;

  a_reset_idle :
  assert property (@(posedge aclk) !aresetn |=> !out_valid)
  else $error("fi_recip: output valid during reset");

  a_known :
  assert property (@(posedge aclk) disable iff (!aresetn) !$isunknown(out_valid))
  else $error("fi_recip: unknown valid");

  a_latency :
  assert property (@(posedge aclk) disable iff (!aresetn || !live) in_valid |-> ##LATENCY out_valid)
  else $error("fi_recip: result missing");

  a_input_normalized :
  assert property (@(posedge aclk) disable iff (!aresetn) in_valid |-> in_mant[W-1])
  else $error("fi_recip: mantissa %h not normalized", in_mant);

  // results lie in (1/2, 1]
  a_output_range :
  assert property (@(posedge aclk) disable iff (!aresetn)
      out_valid |-> (out_mant >= (1 << (W - 2))) && (out_mant <= (1 << (W - 1))))
  else $error("fi_recip: result %h out of range", out_mant);

endmodule

bind fi_recip fi_recip_sva #(
    .W(W)
) u_fi_recip_sva (
    .aclk     (aclk),
    .aresetn  (aresetn),
    .in_valid (in_valid),
    .in_mant  (in_mant),
    .out_valid(out_valid),
    .out_mant (out_mant)
);
