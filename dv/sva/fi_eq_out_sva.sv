module fi_eq_out_sva (
    input logic         aclk,
    input logic         aresetn,
    input logic         flush,
    input logic         in_valid,
    input logic         fifo_in_ready,
    input logic         abort_load,
    input logic         normal_load,
    input logic [ 15:0] open_reg,
    input logic         out_valid_reg,
    input logic         out_done_reg,
    input logic         out_job_last_reg,
    input logic         out_abort_reg,
    input logic         take,
    input logic         done_valid,
    input logic [  3:0] done_tag,
    input logic         done_wait_reg,
    input logic         rec_9_valid_reg,
    input logic         rec_10_valid_reg,
    input logic [159:0] rec_10_reg,
    input logic         rep_ready,
    input logic         fifo_valid,
    input logic         load_free,
    input logic         head_item_last
);

  a_queue_room :
  assert property (@(posedge aclk) disable iff (!aresetn || flush) in_valid |-> fifo_in_ready)
  else $error("fi_eq_out: element with the queue full");

  // one record in flight: the record register is free when the next record arrives
  a_record_alone :
  assert property (@(posedge aclk) disable iff (!aresetn || flush) rec_9_valid_reg |-> !rec_10_valid_reg)
  else $error("fi_eq_out: record with the record register full");

  // Item ends are counted from the beats taken, job ends from the records handed over. The
  // done of a job's last work item must come after that job's record, and the record must
  // be followed by exactly that done.
  int records_out;
  bit end_last[$];
  bit head_last;

  assign head_last = end_last.size() > 0 && end_last[0];

  always @(posedge aclk) begin
    if (!aresetn || flush) begin
      end_last.delete();
      records_out <= 0;
    end else begin
      records_out <= records_out + int'(rec_10_valid_reg && rep_ready) -
          int'(done_valid && head_last);
      if (done_valid && end_last.size() > 0) begin
        void'(end_last.pop_front());
      end
      if (take && out_done_reg && !out_abort_reg) begin
        end_last.push_back(out_job_last_reg);
      end
    end
  end

  a_done_has_end :
  assert property (@(posedge aclk) disable iff (!aresetn || flush) done_valid |-> end_last.size() > 0)
  else $error("fi_eq_out: done without a finished work item");

  a_last_done_after_record :
  assert property (@(posedge aclk) disable iff (!aresetn || flush)
      done_valid && head_last |-> records_out > 0)
  else $error("fi_eq_out: done of a job's last work item before its record was taken");

  a_record_then_done :
  assert property (@(posedge aclk) disable iff (!aresetn || flush)
      rec_10_valid_reg && rep_ready |=> flush || (done_valid && done_tag == $past(
      rec_10_reg[15:12]
  )))
  else $error("fi_eq_out: record taken without the done of its job");

  // a job's record reaches the register a fixed time after its last beat, so the done never hangs
  a_record_follows :
  assert property (@(posedge aclk) disable iff (!aresetn || flush)
      take && out_job_last_reg && !out_abort_reg |-> ##10 rec_10_valid_reg)
  else $error("fi_eq_out: record of a job missing after its last beat");

  a_wait_covers_record :
  assert property (@(posedge aclk) disable iff (!aresetn || flush) rec_10_valid_reg |-> done_wait_reg)
  else $error("fi_eq_out: record waiting without a held done");

  c_done_wait :
  cover property (@(posedge aclk) !flush && fifo_valid && load_free && head_item_last && done_wait_reg);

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
