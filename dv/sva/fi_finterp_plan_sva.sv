module fi_finterp_plan_sva (
    input logic        aclk,
    input logic        run,
    input logic [32:0] recv_reg,
    input logic [32:0] plan_first_reg,
    input logic [ 2:0] group_used,
    input logic        plan_valid_reg,
    input logic [11:0] plan_sc_reg,
    input logic        a_valid_reg,
    input logic        a_last_reg,
    input logic [11:0] a_sc_reg
);

  // the registered plan is the subcarrier after the one in stage a
  a_plan_next :
  assert property (@(posedge aclk) disable iff (!run)
      plan_valid_reg && a_valid_reg && !a_last_reg |-> plan_sc_reg == a_sc_reg + 12'd1)
  else $error("fi_finterp: plan skips or repeats a subcarrier");

  // no unit enters a window that still holds a unit in use
  for (genvar g = 0; g < 3; g++) begin : g_window
    a_window :
    assert property (@(posedge aclk) disable iff (!run)
        plan_valid_reg && group_used[g] |-> recv_reg[11*g+:11] - plan_first_reg[11*g+:11] <= 11'd8)
    else $error("fi_finterp: window of group %0d overrun", g);
  end

endmodule
