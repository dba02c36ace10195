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
    input logic         row_last,
    input logic [  4:0] flight_reg,
    input logic [  4:0] out_count,
    input logic         unit_fire,
    input logic         issue,
    input logic [ 32:0] recv_reg,
    input logic [ 32:0] plan_first_reg,
    input logic [  2:0] group_used,
    input logic         plan_valid_reg,
    input logic [ 11:0] plan_sc_reg,
    input logic [  6:0] valid_reg,
    input logic         a_last_reg,
    input logic [ 11:0] a_sc_reg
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

  a_credit :
  assert property (@(posedge aclk) disable iff (!aresetn || flush) flight_reg + out_count <= 16)
  else $error("fi_finterp: more rows in flight than output space");

  // the registered plan is the subcarrier after the one in stage a
  a_plan_next :
  assert property (@(posedge aclk) disable iff (!aresetn || flush)
      plan_valid_reg && valid_reg[0] && !a_last_reg |-> plan_sc_reg == a_sc_reg + 12'd1)
  else $error("fi_finterp: plan skips or repeats a subcarrier");

  // no unit enters a window that still holds a unit in use
  for (genvar g = 0; g < 3; g++) begin : g_window
    a_window :
    assert property (@(posedge aclk) disable iff (!aresetn || flush)
        plan_valid_reg && group_used[g] |-> recv_reg[11*g+:11] - plan_first_reg[11*g+:11] <= 11'd8)
    else $error("fi_finterp: window of group %0d overrun", g);
  end

endmodule
