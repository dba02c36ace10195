`include "fi_defs.vh"

module fi_ctrl_meas_sva #(
    parameter NSRC = 6,
    parameter [NSRC-1:0] KEEP = {1'b1, {(NSRC - 1) {1'b0}}}
) (
    input logic                      aclk,
    input logic                      aresetn,
    input logic                      push,
    input logic                      fifo_s_ready,
    input logic                      dropped,
    input logic                      take,
    input logic                      out_valid_reg,
    input logic                      out_last_reg,
    input logic                      m_meas_tready,
    input logic [               2:0] word_index_reg,
    input logic [          NSRC-1:0] src_valid,
    input logic [NSRC*`FI_REP_W-1:0] src_data,
    input logic [               2:0] pick,
    input logic [     `FI_REP_W-1:0] pick_data
);

  // whole records only: a record is pushed or dropped, never both
  a_push_room :
  assert property (@(posedge aclk) disable iff (!aresetn) push |-> fifo_s_ready);
  a_push_or_drop :
  assert property (@(posedge aclk) disable iff (!aresetn) take |-> push != dropped);

  // the word index is zero whenever the serializer is idle
  a_word_index :
  assert property (@(posedge aclk) disable iff (!aresetn) !out_valid_reg && !$past(
      out_valid_reg
  ) |-> word_index_reg == 3'd0);

  // a job status record is never taken while a record of its job waits at a unit's port
  logic status_take;
  logic job_record_waits;

  always_comb begin
    logic [7:0] kind;
    status_take = take && (pick < NSRC) && KEEP[pick];
    job_record_waits = 1'b0;
    for (int g = 0; g < NSRC; g++) begin
      kind = src_data[`FI_REP_W*g+:8];
      if (src_valid[g] && !KEEP[g] &&
          (kind == `FI_REC_RS || kind == `FI_REC_EQ || kind == `FI_REC_SSB) &&
          src_data[`FI_REP_W*g+12+:4] == pick_data[15:12]) begin
        job_record_waits = 1'b1;
      end
    end
  end

  a_job_records_first :
  assert property (@(posedge aclk) disable iff (!aresetn) status_take |-> !job_record_waits)
  else $error("fi_ctrl_meas: job status record taken ahead of a record of its job");

endmodule
