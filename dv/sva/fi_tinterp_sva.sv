module fi_tinterp_sva (
    input logic       aclk,
    input logic       aresetn,
    input logic       flush,
    input logic       row_valid,
    input logic       row_ready,
    input logic [2:0] row_entry,
    input logic [5:0] bank_read,
    input logic       cov_valid,
    input logic [2:0] cov_entry,
    input logic [5:0] cov_read,
    input logic       ti_set_valid,
    input logic       ti_set_ready,
    input logic       ti_rd_valid,
    input logic       ti_rd_ready,
    input logic       ti_rsp_valid,
    input logic [5:0] valid_reg
);

  logic rd_fire;

  assign rd_fire = ti_rd_valid && ti_rd_ready;

  a_closed :
  assert property (@(posedge aclk) !aresetn || flush |-> !ti_set_ready && !ti_rd_ready)
  else $error("fi_tinterp: accepts requests in reset or flush");

  a_known :
  assert property (@(posedge aclk) disable iff (!aresetn) !$isunknown(
      {ti_set_ready, ti_rd_ready, ti_rsp_valid}
  ))
  else $error("fi_tinterp: unknown handshake");

  // an entry that is being written is never read
  a_bank_conflict :
  assert property (@(posedge aclk) disable iff (!aresetn || flush)
      row_valid && row_ready |-> !bank_read[row_entry])
  else $error("fi_tinterp: entry %0d read while written", row_entry);

  // nor is a covariance store that is being written: the write would take
  // the store and the read be lost
  a_cov_conflict :
  assert property (@(posedge aclk) disable iff (!aresetn || flush)
      cov_valid |-> !cov_read[cov_entry])
  else $error("fi_tinterp: covariance of entry %0d read while written", cov_entry);

  // fixed response latency: bank request, bank read and four stages
  a_latency :
  assert property (@(posedge aclk) disable iff (!aresetn || flush) rd_fire |-> ##6 ti_rsp_valid)
  else $error("fi_tinterp: response not six cycles after its read");

  a_no_spurious :
  assert property (@(posedge aclk) disable iff (!aresetn || flush) ti_rsp_valid |-> $past(
      rd_fire, 6
  ))
  else $error("fi_tinterp: response without a read");

  a_set_drained :
  assert property (@(posedge aclk) disable iff (!aresetn || flush)
      ti_set_valid && ti_set_ready |-> valid_reg == 6'd0)
  else $error("fi_tinterp: read setup changed with reads in flight");

endmodule
