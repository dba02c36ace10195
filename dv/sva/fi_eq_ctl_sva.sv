module fi_eq_ctl_sva (
    input logic         aclk,
    input logic         aresetn,
    input logic         flush,
    input logic [  8:0] ti_credit_reg,
    input logic [  6:0] pg_credit_reg,
    input logic [  5:0] fac_credit_reg,
    input logic [  9:0] elem_count_reg,
    input logic [  5:0] fac_ready_reg,
    input logic [  8:0] ti_out_reg,
    input logic [  6:0] pg_out_reg,
    input logic         rd_rvalid,
    input logic         ti_rsp_valid,
    input logic         rd_rsp_taken,
    input logic         ti_rsp_taken,
    input logic         ti_rsp_bstart,
    input logic         pg_fifo_in_ready,
    input logic         ti_fifo_in_ready,
    input logic         cov_fifo_in_ready,
    input logic         irc_fifo_in_ready,
    input logic         ti_load_bstart,
    input logic         join_pop,
    input logic         join_go,
    input logic         elem_release,
    input logic         el_walk_bstart,
    input logic         fac_made,
    input logic         fac_used,
    input logic [536:0] ti_fifo_data
);

  // credits stay within the buffer space they stand for
  a_credit_range :
  assert property (@(posedge aclk) disable iff (!aresetn)
      ti_credit_reg <= 128 && pg_credit_reg <= 32 && fac_credit_reg <= 16 && elem_count_reg <= 256 &&
      fac_ready_reg <= 16)
  else $error("fi_eq_ctl: credit out of range");

  a_no_credit_underflow :
  assert property (@(posedge aclk) disable iff (!aresetn || flush)
      !(join_pop && ti_credit_reg == 0) && !(elem_release && elem_count_reg == 0) &&
      !(fac_used && fac_credit_reg == 0))
  else $error("fi_eq_ctl: credit released twice");

  // responses always find room
  a_page_room :
  assert property (@(posedge aclk) disable iff (!aresetn || flush) rd_rsp_taken |-> pg_fifo_in_ready)
  else $error("fi_eq_ctl: page word with the queue full");

  a_row_room :
  assert property (@(posedge aclk) disable iff (!aresetn || flush)
      ti_rsp_taken |-> ti_fifo_in_ready && (!ti_rsp_bstart || cov_fifo_in_ready))
  else $error("fi_eq_ctl: channel row with the queue full");

  a_mode_room :
  assert property (@(posedge aclk) disable iff (!aresetn || flush) ti_load_bstart |-> irc_fifo_in_ready)
  else $error("fi_eq_ctl: bundle mode with the queue full");

  // every response answers a read
  a_page_answer :
  assert property (@(posedge aclk) disable iff (!aresetn || flush) rd_rvalid |-> pg_out_reg != 0)
  else $error("fi_eq_ctl: page word without a read");

  a_row_answer :
  assert property (@(posedge aclk) disable iff (!aresetn || flush) ti_rsp_valid |-> ti_out_reg != 0)
  else $error("fi_eq_ctl: channel row without a read");

  // bundle starts computed here agree with those of fi_tinterp
  a_bundle_start :
  assert property (@(posedge aclk) disable iff (!aresetn || flush) join_pop |-> ti_fifo_data[536] == el_walk_bstart)
  else $error("fi_eq_ctl: bundle start differs from the channel row");

  c_factor_wait :
  cover property (@(posedge aclk) fac_made && fac_ready_reg == 0 && !fac_used);

endmodule

bind fi_eq_ctl fi_eq_ctl_sva u_fi_eq_ctl_sva (.*);
