module fi_finterp_filter_sva (
    input logic       aclk,
    input logic       run,
    input logic [4:0] flight_reg,
    input logic [4:0] out_count
);

  a_credit :
  assert property (@(posedge aclk) disable iff (!run) flight_reg + out_count <= 16)
  else $error("fi_finterp: more rows in flight than output space");

endmodule
