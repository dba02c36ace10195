module fi_ctrl_dispatch_sva #(
    parameter NJOB = 16
) (
    input logic            aclk,
    input logic            aresetn,
    input logic            flush,
    input logic [     4:0] inflight_count_reg,
    input logic            grant,
    input logic            head_found,
    input logic            head_valid_reg,
    input logic [     3:0] head_tag_reg,
    input logic [NJOB-1:0] waiting,
    input logic            eq_pick_found,
    input logic            eq_req_valid_reg,
    input logic [     1:0] eq_cool_reg,
    input logic            ls_pick_found,
    input logic            ls_req_valid_reg,
    input logic            ssb_pick_found,
    input logic            ssb_req_valid_reg,
    input logic [     3:0] entries_free,
    input logic [     2:0] head_rs_count
);

  // dispatcher progress: a ready candidate becomes a request in the next cycle
  a_eq_progress :
  assert property (@(posedge aclk) disable iff (!aresetn || flush)
                   eq_pick_found && !eq_req_valid_reg && eq_cool_reg == 0 &&
                   inflight_count_reg < 16 |=> eq_req_valid_reg);
  a_ls_progress :
  assert property (@(posedge aclk) disable iff (!aresetn || flush)
                   ls_pick_found && !ls_req_valid_reg |=> ls_req_valid_reg);
  a_ssb_progress :
  assert property (@(posedge aclk) disable iff (!aresetn || flush)
                   ssb_pick_found && !ssb_req_valid_reg |=> ssb_req_valid_reg);

  // the oldest waiting job gets its entries within four cycles once they are free. The
  // consequent is a bitwise or, because Verilator 5.052 never fails a || consequent behind a
  // repeated antecedent.
  a_grant_progress :
  assert property (@(posedge aclk) disable iff (!aresetn || flush)
                   head_found && ({1'b0, head_rs_count} <= entries_free) [* 4] |->
                   grant | !waiting[head_tag_reg] | $past(
      grant
  ) | $past(
      grant, 2
  ) | $past(
      grant, 3
  ));
  a_grant_head :
  assert property (@(posedge aclk) disable iff (!aresetn || flush) grant |-> head_valid_reg);

  // the in-flight queue never overflows
  a_inflight_bound :
  assert property (@(posedge aclk) disable iff (!aresetn) inflight_count_reg <= 16);

endmodule
