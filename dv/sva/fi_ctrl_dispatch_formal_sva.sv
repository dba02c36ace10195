module fi_ctrl_dispatch_formal_sva (
    input logic aclk,
    input logic aresetn,
    input logic flush,
    input logic eq_pick_found,
    input logic eq_req_ready,
    input logic eq_take,
    input logic ls_pick_found,
    input logic ls_req_ready,
    input logic ls_take,
    input logic [4:0] inflight_count_reg
);

  localparam int EQ_WAIT = 6;
  localparam int LS_WAIT = 3;

  logic run;
  logic eq_ready_prev;
  logic ls_ready_prev;
  int   eq_wait;
  int   ls_wait;

  assign run = aresetn && !flush;

  // cycles with work ready and none taken, while the unit takes work at least every other cycle
  always_ff @(posedge aclk) begin
    eq_ready_prev <= eq_req_ready;
    ls_ready_prev <= ls_req_ready;
    if (!run || !eq_pick_found || eq_take || (!eq_req_ready && !eq_ready_prev) ||
        inflight_count_reg == 5'd16)
      eq_wait <= 0;
    else eq_wait <= eq_wait + 1;
    if (!run || !ls_pick_found || ls_take || (!ls_req_ready && !ls_ready_prev)) ls_wait <= 0;
    else ls_wait <= ls_wait + 1;
  end

  a_eq_progress :
  assert property (@(posedge aclk) disable iff (!run) eq_wait < EQ_WAIT)
  else $error("fi_ctrl_dispatch: data symbol ready for %0d cycles and not sent", eq_wait);

  a_ls_progress :
  assert property (@(posedge aclk) disable iff (!run) ls_wait < LS_WAIT)
  else $error("fi_ctrl_dispatch: RS estimate ready for %0d cycles and not sent", ls_wait);

endmodule

bind fi_ctrl_dispatch fi_ctrl_dispatch_formal_sva u_fi_ctrl_dispatch_formal_sva (
    .aclk              (aclk),
    .aresetn           (aresetn),
    .flush             (flush),
    .eq_pick_found     (eq_pick_found),
    .eq_req_ready      (eq_req_ready),
    .eq_take           (eq_take),
    .ls_pick_found     (ls_pick_found),
    .ls_req_ready      (ls_req_ready),
    .ls_take           (ls_take),
    .inflight_count_reg(inflight_count_reg)
);
