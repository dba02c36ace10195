module fi_norm_sva #(
    parameter int W       = 32,
    parameter int SHIFT_W = 5
) (
    input logic               aclk,
    input logic               aresetn,
    input logic               in_valid,
    input logic               out_valid,
    input logic [      W-1:0] out_data,
    input logic [SHIFT_W-1:0] out_shift
);

  localparam int LATENCY = 3;

  logic live;

  always_ff @(posedge aclk) live <= aresetn;

  a_reset_idle :
  assert property (@(posedge aclk) !aresetn |=> !out_valid)
  else $error("fi_norm: output valid during reset");

  a_known :
  assert property (@(posedge aclk) disable iff (!aresetn) !$isunknown(out_valid))
  else $error("fi_norm: unknown valid");

  a_latency :
  assert property (@(posedge aclk) disable iff (!aresetn || !live) in_valid |-> ##LATENCY out_valid)
  else $error("fi_norm: result missing");

  // normalized unless the input was all sign bits
  a_normalized :
  assert property (@(posedge aclk) disable iff (!aresetn)
      out_valid && (out_data[W-1] == out_data[W-2]) |-> out_shift == W - 1)
  else $error("fi_norm: result not normalized");

  initial begin
    if ((1 << SHIFT_W) < W) $error("fi_norm: SHIFT_W %0d too small for width %0d", SHIFT_W, W);
  end

endmodule

bind fi_norm fi_norm_sva #(
    .W      (W),
    .SHIFT_W(SHIFT_W)
) u_fi_norm_sva (
    .aclk     (aclk),
    .aresetn  (aresetn),
    .in_valid (in_valid),
    .out_valid(out_valid),
    .out_data (out_data),
    .out_shift(out_shift)
);
