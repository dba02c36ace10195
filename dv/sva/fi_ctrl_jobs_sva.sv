module fi_ctrl_jobs_sva #(
    parameter NJOB = 16
) (
    input logic            aclk,
    input logic            aresetn,
    input logic            flush,
    input logic            accept,
    input logic [     3:0] new_tag,
    input logic [NJOB-1:0] valid_reg,
    input logic [NJOB-1:0] ending_reg,
    input logic            rec_take,
    input logic [     3:0] rec_tag,
    input logic            eq_done_valid,
    input logic [     3:0] eq_done_tag,
    input logic            eq_done_take,
    input logic [     3:0] head_done_tag,
    input logic            commit_done,
    input logic            commit_error,
    input logic [     1:0] epoch,
    input logic            page_start_valid,
    input logic [     1:0] page_start_epoch,
    input logic            page_drop_valid,
    input logic [     1:0] page_drop_epoch,
    input logic [NJOB-1:0] counted,
    input logic [NJOB-1:0] retire_late,
    input logic [     5:0] start_amount
);

  logic live;

  always_ff @(posedge aclk) live <= aresetn;

  // a job enters a free tag and leaves it exactly once, through its record
  a_accept_free :
  assert property (@(posedge aclk) disable iff (!aresetn) accept |-> !valid_reg[new_tag]);
  a_record_once :
  assert property (@(posedge aclk) disable iff (!aresetn)
                   rec_take |-> valid_reg[rec_tag] && ending_reg[rec_tag]);

  genvar t;
  generate
    for (t = 0; t < NJOB; t = t + 1) begin : g_tag
      // a tag in use at a reset edge falls in the first cycle after it, which a reset of one
      // edge leaves to compare with the reset cycle, so that cycle is not checked
      a_leave_by_record :
      assert property (@(posedge aclk) disable iff (!aresetn || !live) $fell(
          valid_reg[t]
      ) |-> $past(
          rec_take && rec_tag == t
      ));
      a_enter_by_commit :
      assert property (@(posedge aclk) disable iff (!aresetn) $rose(
          valid_reg[t]
      ) |-> $past(
          accept && new_tag == t
      ));
    end
  endgenerate

  a_reset_clears :
  assert property (@(posedge aclk) !aresetn |=> valid_reg == '0);

  // a refusal is only signalled with its commit response
  a_error_with_done :
  assert property (@(posedge aclk) disable iff (!aresetn) commit_error |-> commit_done);

  // a page start or drop of an earlier placement epoch matches no job, retires none and gets
  // no reader
  logic start_stale;
  logic drop_stale;

  assign start_stale = page_start_valid && !page_drop_valid && page_start_epoch != epoch;
  assign drop_stale  = page_drop_valid && page_drop_epoch != epoch;

  a_stale_page_unmatched :
  assert property (@(posedge aclk) disable iff (!aresetn || flush)
                   start_stale || drop_stale |-> counted == '0 && retire_late == '0);
  a_stale_page_unread :
  assert property (@(posedge aclk) disable iff (!aresetn || flush)
                   start_stale |=> start_amount == 6'd0);

  // fi_eq completes its work items in dispatch order
  a_eq_order :
  assert property (@(posedge aclk) disable iff (!aresetn || flush)
                   eq_done_valid |-> eq_done_take && eq_done_tag == head_done_tag);

endmodule
