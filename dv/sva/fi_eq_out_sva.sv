module fi_eq_out_sva (
    input logic        aclk,
    input logic        aresetn,
    input logic        flush,
    input logic        in_valid,
    input logic        fifo_in_ready,
    input logic        abort_load,
    input logic        normal_load,
    input logic [15:0] open_reg,
    input logic        out_valid_reg,
    input logic        done_valid,
    input logic        rec_10_valid_reg,
    input logic        rep_in_ready,
    input logic [ 2:0] rec_held_reg,
    input logic        fifo_valid,
    input logic        load_free,
    input logic        head_job_last,
    input logic        rec_room
);

  a_queue_room :
  assert property (@(posedge aclk) disable iff (!aresetn || flush) in_valid |-> fifo_in_ready)
  else $error("fi_eq_out: element with the queue full");

  // a record always finds a place in its queue
  a_record_room :
  assert property (@(posedge aclk) disable iff (!aresetn || flush) rec_10_valid_reg |-> rep_in_ready)
  else $error("fi_eq_out: record with the queue full");

  a_record_places :
  assert property (@(posedge aclk) disable iff (!aresetn) rec_held_reg <= 3'd4)
  else $error("fi_eq_out: more record places held than the queue has");

  c_record_wait :
  cover property (@(posedge aclk) !flush && fifo_valid && load_free && head_job_last && !rec_room);

  a_abort_in_flush :
  assert property (@(posedge aclk) disable iff (!aresetn) abort_load |-> flush && !normal_load)
  else $error("fi_eq_out: abort beat outside a flush");

  a_no_done_in_flush :
  assert property (@(posedge aclk) disable iff (!aresetn) flush |=> !done_valid)
  else $error("fi_eq_out: done during a flush");

  // a flush that lasts ends with every packet closed
  a_flush_closes :
  assert property (@(posedge aclk) disable iff (!aresetn)
      flush && !out_valid_reg && open_reg == 0 |=> open_reg == 0 || !flush)
  else $error("fi_eq_out: packet opened during a flush");

endmodule

bind fi_eq_out fi_eq_out_sva u_fi_eq_out_sva (.*);
