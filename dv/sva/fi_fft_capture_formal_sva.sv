module fi_fft_capture_formal_sva (
    input logic       aclk,
    input logic       aresetn,
    input logic       flush,
    input logic       events_room,
    input logic [2:0] events_count,
    input logic       ann_valid_reg
);

  // room shown to fi_loops is room for one more event after those on their way in
  a_room_promise :
  assert property (@(posedge aclk) disable iff (!aresetn || flush)
      events_room |-> 4'(events_count) + 4'(ann_valid_reg) < 4'd4)
  else $error("fi_fft_capture: room shown with %0d events held", events_count);

endmodule

bind fi_fft_capture fi_fft_capture_formal_sva u_fi_fft_capture_formal_sva (
    .aclk         (aclk),
    .aresetn      (aresetn),
    .flush        (flush),
    .events_room  (events_room),
    .events_count (events_count),
    .ann_valid_reg(ann_valid_reg)
);
