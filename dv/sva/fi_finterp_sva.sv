module fi_finterp_sva (
    input logic         aclk,
    input logic         aresetn,
    input logic         flush,
    input logic         comb_valid,
    input logic         comb_ready,
    input logic         row_valid,
    input logic         row_ready,
    input logic [ 11:0] row_sc,
    input logic [511:0] row_h,
    input logic         row_last
);

  logic live;

  always_ff @(posedge aclk) live <= aresetn && !flush;

  a_closed :
  assert property (@(posedge aclk) !aresetn || flush |-> !comb_ready)
  else $error("fi_finterp: accepts beats in reset or flush");

  a_known :
  assert property (@(posedge aclk) disable iff (!aresetn) !$isunknown({comb_ready, row_valid}))
  else $error("fi_finterp: unknown handshake");

  a_row_stable :
  assert property (@(posedge aclk) disable iff (!aresetn || flush || !live)
      row_valid && !row_ready |=> row_valid && $stable(
      row_sc
  ) && $stable(
      row_h
  ) && $stable(
      row_last
  ))
  else $error("fi_finterp: row changed while stalled");

endmodule
