module fi_cpml_formal_sva (
    input logic       aclk,
    input logic       aresetn,
    input logic       flush,
    input logic       events_room,
    input logic [2:0] events_count
);

  // room shown to fi_loops is room for one more event
  a_room_promise :
  assert property (@(posedge aclk) disable iff (!aresetn || flush) events_room |-> events_count < 3'd4)
  else $error("fi_cpml: room shown with %0d events held", events_count);

endmodule

bind fi_cpml fi_cpml_formal_sva u_fi_cpml_formal_sva (
    .aclk        (aclk),
    .aresetn     (aresetn),
    .flush       (flush),
    .events_room (events_room),
    .events_count(events_count)
);
