module fi_ctrl_place_sva (
    input logic        aclk,
    input logic        aresetn,
    input logic        flush,
    input logic [31:0] sv_index,
    input logic [ 3:0] act_fft_log2,
    input logic        armed,
    input logic [ 3:0] armed_fft_log2,
    input logic        place_valid,
    input logic [31:0] place_index,
    input logic        refused,
    input logic        pending,
    input logic        place_past_status,
    input logic [ 1:0] epoch,
    input logic [ 1:0] place_epoch,
    input logic        timeline_reset,
    input logic        tl_stop
);

  // fi_ctrl decides in the cycle before the pulse, so the sample index and sizes are taken from it
  logic [31:0] sv_index_prev;
  logic [ 3:0] limit_log2_prev;

  always_ff @(posedge aclk) begin
    sv_index_prev   <= sv_index;
    limit_log2_prev <= (armed && armed_fft_log2 < act_fft_log2) ? armed_fft_log2 : act_fft_log2;
  end

  function automatic bit far_behind(logic [31:0] now, logic [31:0] index, logic [3:0] log2);
    longint lag = longint'($signed(now - index));
    return lag >= (longint'(16) << log2);
  endfunction

  wire behind = far_behind(sv_index_prev, place_index, limit_log2_prev);

  // a placement 16 N or more behind is never pulsed, and only such a placement is refused
  a_place_not_past :
  assert property (@(posedge aclk) disable iff (!aresetn || flush) place_valid |-> !behind)
  else
    $error(
        "fi_ctrl: placement at %08h pulsed with sv_index %08h, 16 N = %0d",
        place_index,
        sv_index_prev,
        32'd16 << limit_log2_prev
    );

  a_refused_past :
  assert property (@(posedge aclk) disable iff (!aresetn || flush) refused |-> behind)
  else
    $error(
        "fi_ctrl: placement at %08h refused with sv_index %08h, 16 N = %0d",
        place_index,
        sv_index_prev,
        32'd16 << limit_log2_prev
    );

  // a refused placement leaves the pulse, the pending request, the started-symbol record and the
  // epoch copy alone, and sets its error bit
  a_refused_quiet :
  assert property (@(posedge aclk) disable iff (!aresetn || flush)
                   refused |-> !place_valid && !pending && (timeline_reset == tl_stop))
  else $error("fi_ctrl: refused placement pulsed, still pending or cleared the started symbols");

  a_refused_epoch :
  assert property (@(posedge aclk) disable iff (!aresetn || flush) refused |=> $stable(
      epoch
  ) && $stable(
      place_epoch
  ))
  else $error("fi_ctrl: refused placement moved the epoch copy to %0d", epoch);

  a_refused_status :
  assert property (@(posedge aclk) disable iff (!aresetn || flush) refused |=> place_past_status)
  else $error("fi_ctrl: refused placement without ERR_STATUS.PLACE_PAST");

endmodule

bind fi_ctrl fi_ctrl_place_sva u_fi_ctrl_place_sva (
    .aclk             (aclk),
    .aresetn          (aresetn),
    .flush            (flush),
    .sv_index         (sv_index),
    .act_fft_log2     (cfg_fft_log2),
    .armed            (u_regs.armed_reg),
    .armed_fft_log2   (u_regs.armed_fft_log2),
    .place_valid      (place_valid),
    .place_index      (place_index),
    .refused          (u_regs.place_refused_reg),
    .pending          (u_regs.place_wait_reg),
    .place_past_status(u_regs.err_status_reg[11]),
    .epoch            (epoch),
    .place_epoch      (place_epoch),
    .timeline_reset   (timeline_reset),
    .tl_stop          (tl_stop)
);
