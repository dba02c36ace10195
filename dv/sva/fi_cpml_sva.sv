module fi_cpml_sva (
    input logic        aclk,
    input logic        aresetn,
    input logic        flush,
    input logic        tl_valid,
    input logic        events_ready,
    input logic        est_valid,
    input logic [62:0] est,
    input logic [15:0] cfg_gate,
    input logic        side_valid,
    input logic        side_ready,
    input logic        side_push,
    input logic        side_pop,
    input logic        ticket_push,
    input logic        ticket_ready,
    input logic        acq_valid
);

  // at most four announced symbols wait, and no event comes while the queue is closed
  a_events_fit :
  assert property (@(posedge aclk) disable iff (!aresetn || flush) tl_valid |-> events_ready)
  else $error("fi_cpml: event refused by a full or closed queue");

  // the side queue tracks the cordic exactly
  a_side_room :
  assert property (@(posedge aclk) disable iff (!aresetn || flush) side_push |-> side_ready)
  else $error("fi_cpml: side queue overflow");

  a_side_match :
  assert property (@(posedge aclk) disable iff (!aresetn || flush) side_pop |-> side_valid)
  else $error("fi_cpml: cordic result without its side data");

  a_ticket_room :
  assert property (@(posedge aclk) disable iff (!aresetn || flush) ticket_push |-> ticket_ready)
  else $error("fi_cpml: ticket discarded");

  // estimates are single pulses and the gate follows the metric
  a_est_pulse :
  assert property (@(posedge aclk) disable iff (!aresetn) est_valid |=> !est_valid)
  else $error("fi_cpml: estimate held for two cycles");

  a_gate :
  assert property (@(posedge aclk) disable iff (!aresetn) est_valid |-> est[60] == (est[59:44] >= cfg_gate))
  else $error("fi_cpml: gate does not follow the metric");

  a_known :
  assert property (@(posedge aclk) disable iff (!aresetn) !$isunknown({est_valid, acq_valid}))
  else $error("fi_cpml: unknown control output");

endmodule

bind fi_cpml fi_cpml_sva u_fi_cpml_sva (
    .aclk        (aclk),
    .aresetn     (aresetn),
    .flush       (flush),
    .tl_valid    (tl_valid),
    .events_ready(events_ready),
    .est_valid   (est_valid),
    .est         (est),
    .cfg_gate    (cfg_gate),
    .side_valid  (u_search.side_valid),
    .side_ready  (u_search.side_ready),
    .side_push   (u_search.k3_valid_reg),
    .side_pop    (u_search.cordic_valid),
    .ticket_push (ticket_valid_reg),
    .ticket_ready(u_final.ticket_ready),
    .acq_valid   (acq_valid)
);
