module fi_fft_delay_sva #(
    parameter int DELAY_LOG2 = 11
) (
    input logic                  aclk,
    input logic                  aresetn,
    input logic                  flush,
    input logic                  push,
    input logic [DELAY_LOG2-1:0] index,
    input logic                  fill_reg,
    input logic                  fill_slot_reg
);

  // a slot is refilled only after its pair has been used
  a_fill_other_slot :
  assert property (@(posedge aclk) disable iff (!aresetn || flush) fill_reg && push |-> index[1] != fill_slot_reg)
  else $error("fi_fft_delay: slot refilled while in use");

  a_read_odd :
  assert property (@(posedge aclk) disable iff (!aresetn || flush) fill_reg |-> $past(
      push && index[0]
  ))
  else $error("fi_fft_delay: read without an odd push");

endmodule

bind fi_fft_delay fi_fft_delay_sva #(
    .DELAY_LOG2(DELAY_LOG2)
) u_fi_fft_delay_sva (
    .aclk         (aclk),
    .aresetn      (aresetn),
    .flush        (flush),
    .push         (push),
    .index        (index),
    .fill_reg     (fill_reg),
    .fill_slot_reg(fill_slot_reg)
);
