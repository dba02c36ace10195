`include "fi_defs.vh"

module fi_fft_hdr_sva (
    input logic                           aclk,
    input logic                           aresetn,
    input logic                           flush,
    input logic [          `FI_NPAGE-1:0] busy,
    input logic                           claim_valid,
    input logic [         `FI_PAGE_W-1:0] claim_page,
    input logic                           written_valid,
    input logic [         `FI_PAGE_W-1:0] written_page,
    input logic [`FI_NPAGE*`FI_HDR_W-1:0] page_hdr
);

  a_claim_range :
  assert property (@(posedge aclk) disable iff (!aresetn || flush) claim_valid |-> int'(claim_page) < `FI_NPAGE)
  else $error("fi_fft_hdr: claim of page %0d", claim_page);

  a_claim_clears :
  assert property (@(posedge aclk) disable iff (!aresetn || flush)
      claim_valid |=> !page_hdr[claim_page*`FI_HDR_W+`FI_HDR_VALID_LSB])
  else $error("fi_fft_hdr: claimed page %0d still valid", claim_page);

  logic                  written_prev;
  logic [`FI_PAGE_W-1:0] written_page_prev;

  always_ff @(posedge aclk) begin
    written_prev      <= written_valid && aresetn && !flush;
    written_page_prev <= written_page;
  end

  a_written_busy :
  assert property (@(posedge aclk) disable iff (!aresetn || flush) written_valid |-> busy[written_page])
  else $error("fi_fft_hdr: written page %0d not claimed", written_page);

  a_written_sets :
  assert property (@(posedge aclk) disable iff (!aresetn || flush)
      written_prev |-> page_hdr[written_page_prev*`FI_HDR_W+`FI_HDR_VALID_LSB])
  else $error("fi_fft_hdr: written page %0d not valid", written_page_prev);

  a_claim_written_apart :
  assert property (@(posedge aclk) disable iff (!aresetn || flush)
      claim_valid && written_valid |-> claim_page != written_page)
  else $error("fi_fft_hdr: page %0d claimed and written together", claim_page);

endmodule

bind fi_fft_hdr fi_fft_hdr_sva u_fi_fft_hdr_sva (
    .aclk         (aclk),
    .aresetn      (aresetn),
    .flush        (flush),
    .busy         (busy),
    .claim_valid  (claim_valid),
    .claim_page   (claim_page),
    .written_valid(written_valid),
    .written_page (written_page),
    .page_hdr     (page_hdr)
);
