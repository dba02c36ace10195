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
    input logic [        4*`FI_EXP_W-1:0] written_exps,
    input logic [                    1:0] open_valid_reg,
    input logic [                    1:0] open_free,
    input logic [       2*`FI_PAGE_W-1:0] open_page_reg,
    input logic [          `FI_NPAGE-1:0] pending_reg,
    input logic                           complete_valid,
    input logic [         `FI_PAGE_W-1:0] complete_page,
    input logic [`FI_NPAGE*`FI_HDR_W-1:0] page_hdr
);

  localparam int NPAGE = `FI_NPAGE;
  localparam int HDR_W = `FI_HDR_W;
  localparam int PAGE_W = `FI_PAGE_W;
  localparam int EXPS_W = 4 * `FI_EXP_W;

  a_claim_range :
  assert property (@(posedge aclk) disable iff (!aresetn || flush) claim_valid |-> int'(claim_page) < `FI_NPAGE)
  else $error("fi_fft_hdr: claim of page %0d", claim_page);

  a_claim_clears :
  assert property (@(posedge aclk) disable iff (!aresetn || flush)
      claim_valid |=> !page_hdr[claim_page*`FI_HDR_W+`FI_HDR_VALID_LSB])
  else $error("fi_fft_hdr: claimed page %0d still valid", claim_page);

  // a page is claimed again only once it is complete
  a_claim_idle :
  assert property (@(posedge aclk) disable iff (!aresetn || flush) claim_valid |-> !pending_reg[claim_page])
  else $error("fi_fft_hdr: page %0d claimed before it was complete", claim_page);

  // two entries hold every page that waits for its last vector
  a_open_room :
  assert property (@(posedge aclk) disable iff (!aresetn || flush) claim_valid |-> open_free != 2'b00)
  else $error("fi_fft_hdr: page %0d claimed with no entry free", claim_page);

  logic                   live;
  logic                   written_prev;
  logic [     PAGE_W-1:0] written_page_prev;
  logic [     EXPS_W-1:0] written_exps_prev;
  logic                   claim_prev;
  logic [     PAGE_W-1:0] claim_page_prev;
  logic                   complete_prev;
  logic [     PAGE_W-1:0] complete_page_prev;
  logic [      NPAGE-1:0] open_prev;
  logic [      NPAGE-1:0] header_valid;
  logic [      NPAGE-1:0] header_valid_prev;
  logic [NPAGE*HDR_W-1:0] page_hdr_prev;
  logic [      NPAGE-1:0] open_now;

  always_comb begin
    for (int p = 0; p < NPAGE; p++) begin
      header_valid[p] = page_hdr[p*HDR_W+`FI_HDR_VALID_LSB];
      open_now[p] = 1'b0;
      for (int e = 0; e < 2; e++) begin
        if (open_valid_reg[e] && (int'(open_page_reg[e*PAGE_W+:PAGE_W]) == p)) open_now[p] = 1'b1;
      end
    end
  end

  always_ff @(posedge aclk) begin
    live               <= aresetn && !flush;
    written_prev       <= written_valid && aresetn && !flush;
    written_page_prev  <= written_page;
    written_exps_prev  <= written_exps;
    claim_prev         <= claim_valid;
    claim_page_prev    <= claim_page;
    complete_prev      <= complete_valid && aresetn && !flush;
    complete_page_prev <= complete_page;
    open_prev          <= open_now;
    header_valid_prev  <= header_valid;
    page_hdr_prev      <= page_hdr;
  end

  a_written_busy :
  assert property (@(posedge aclk) disable iff (!aresetn || flush) written_valid |-> busy[written_page])
  else $error("fi_fft_hdr: written page %0d not claimed", written_page);

  a_written_exponents :
  assert property (@(posedge aclk) disable iff (!aresetn || flush)
      written_prev |-> page_hdr[written_page_prev*HDR_W+`FI_HDR_EXP_LSB+:EXPS_W] == written_exps_prev)
  else $error("fi_fft_hdr: written page %0d without its exponents", written_page_prev);

  a_claim_written_apart :
  assert property (@(posedge aclk) disable iff (!aresetn || flush)
      claim_valid && written_valid |-> claim_page != written_page)
  else $error("fi_fft_hdr: page %0d claimed and written together", claim_page);

  // valid bits rise one a cycle, each for the page chosen the cycle before
  a_one_valid :
  assert property (@(posedge aclk) disable iff (!aresetn || flush || !live) $countones(
      header_valid & ~header_valid_prev
  ) <= 1)
  else $error("fi_fft_hdr: valid bits %b rose together", header_valid & ~header_valid_prev);

  a_complete_sets :
  assert property (@(posedge aclk) disable iff (!aresetn || flush)
      complete_prev |-> header_valid[complete_page_prev] && !header_valid_prev[complete_page_prev])
  else $error("fi_fft_hdr: complete page %0d not made valid", complete_page_prev);

  for (genvar p = 0; p < NPAGE; p++) begin : g_page
    a_valid_chosen :
    assert property (@(posedge aclk) disable iff (!aresetn || flush || !live)
        header_valid[p] && !header_valid_prev[p] |-> complete_prev && (int'(complete_page_prev) == p))
    else $error("fi_fft_hdr: page %0d valid without completing", p);

    // no field of a valid header changes until the page is claimed again
    a_valid_kept :
    assert property (@(posedge aclk) disable iff (!aresetn || flush || !live)
        header_valid[p] && header_valid_prev[p] |->
            page_hdr[p*HDR_W+:HDR_W] == page_hdr_prev[p*HDR_W+:HDR_W])
    else $error("fi_fft_hdr: header of valid page %0d changed", p);

    // clip reports reach a page only while it waits for its last vector
    a_clip_final :
    assert property (@(posedge aclk) disable iff (!aresetn || flush || !live)
        !open_prev[p] && !(claim_prev && (int'(claim_page_prev) == p)) |->
            page_hdr[p*HDR_W+`FI_HDR_CLIP_LSB+:4] == page_hdr_prev[p*HDR_W+`FI_HDR_CLIP_LSB+:4])
    else $error("fi_fft_hdr: clip flags of page %0d changed after its last vector", p);

    a_complete_final :
    assert property (@(posedge aclk) disable iff (!aresetn || flush)
        complete_valid && (int'(complete_page) == p) |-> !busy[p] || (written_valid && (int'(written_page) == p)))
    else $error("fi_fft_hdr: page %0d complete before its last word", p);
  end

endmodule

bind fi_fft_hdr fi_fft_hdr_sva u_fi_fft_hdr_sva (
    .aclk          (aclk),
    .aresetn       (aresetn),
    .flush         (flush),
    .busy          (busy),
    .claim_valid   (claim_valid),
    .claim_page    (claim_page),
    .written_valid (written_valid),
    .written_page  (written_page),
    .written_exps  (written_exps),
    .open_valid_reg(open_valid_reg),
    .open_free     (open_free),
    .open_page_reg (open_page_reg),
    .pending_reg   (pending_reg),
    .complete_valid(complete_valid),
    .complete_page (complete_page),
    .page_hdr      (page_hdr)
);
