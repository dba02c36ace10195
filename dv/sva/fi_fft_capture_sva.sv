`include "fi_defs.vh"

module fi_fft_capture_sva (
    input logic                  aclk,
    input logic                  aresetn,
    input logic                  flush,
    input logic                  ann_valid_reg,
    input logic                  events_ready,
    input logic                  begin_window,
    input logic                  any_free,
    input logic [ `FI_NPAGE-1:0] page_free,
    input logic [ `FI_NPAGE-1:0] busy_reg,
    input logic [`FI_PAGE_W-1:0] lowest,
    input logic                  written_valid,
    input logic [`FI_PAGE_W-1:0] written_page,
    input logic                  capture_reg,
    input logic [          11:0] count_reg,
    input logic [          11:0] mask_reg,
    input logic                  claim_valid,
    input logic                  drop_valid
);

  // at most four announced symbols wait
  a_events_fit :
  assert property (@(posedge aclk) disable iff (!aresetn || flush) ann_valid_reg |-> events_ready)
  else $error("fi_fft_capture: more than four pending events");

  a_claim_lowest :
  assert property (@(posedge aclk) disable iff (!aresetn || flush)
      begin_window && any_free |-> page_free[lowest] && !busy_reg[lowest] &&
          ((page_free & ~busy_reg & ((`FI_NPAGE'(1) << lowest) - 1'b1)) == '0))
  else $error("fi_fft_capture: page %0d is not the lowest free page", lowest);

  a_written_busy :
  assert property (@(posedge aclk) disable iff (!aresetn || flush) written_valid |-> busy_reg[written_page])
  else $error("fi_fft_capture: page %0d written but not claimed", written_page);

  a_count_range :
  assert property (@(posedge aclk) disable iff (!aresetn || flush) capture_reg |-> count_reg <= mask_reg)
  else $error("fi_fft_capture: window count past its size");

  a_one_event :
  assert property (@(posedge aclk) disable iff (!aresetn || flush) !(claim_valid && drop_valid))
  else $error("fi_fft_capture: claim and drop together");

endmodule

bind fi_fft_capture fi_fft_capture_sva u_fi_fft_capture_sva (
    .aclk         (aclk),
    .aresetn      (aresetn),
    .flush        (flush),
    .ann_valid_reg(ann_valid_reg),
    .events_ready (events_ready),
    .begin_window (begin_window),
    .any_free     (any_free),
    .page_free    (page_free),
    .busy_reg     (busy_reg),
    .lowest       (lowest),
    .written_valid(written_valid),
    .written_page (written_page),
    .capture_reg  (capture_reg),
    .count_reg    (count_reg),
    .mask_reg     (mask_reg),
    .claim_valid  (claim_valid_reg),
    .drop_valid   (drop_valid_reg)
);
