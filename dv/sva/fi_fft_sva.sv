`include "fi_defs.vh"

module fi_fft_sva (
    input logic                              aclk,
    input logic                              aresetn,
    input logic                              flush,
    input logic [             `FI_NPAGE-1:0] page_free,
    input logic [             `FI_NPAGE-1:0] busy,
    input logic                              page_start_valid,
    input logic [            `FI_PAGE_W-1:0] page_start_page,
    input logic                              page_written_valid,
    input logic [            `FI_PAGE_W-1:0] page_written_page,
    input logic                              page_drop_valid,
    input logic [   `FI_NPAGE*`FI_HDR_W-1:0] page_hdr,
    input logic [           `FI_NREADER-1:0] rd_valid,
    input logic [           `FI_NREADER-1:0] rd_ready,
    input logic [`FI_NREADER*`FI_PAGE_W-1:0] rd_page,
    input logic [           `FI_NREADER-1:0] rd_rvalid
);

  localparam int NPAGE = `FI_NPAGE;
  localparam int NREADER = `FI_NREADER;
  localparam int PAGE_W = `FI_PAGE_W;

  logic live;
  logic [NPAGE-1:0] header_valid;
  logic [NPAGE-1:0] free_prev;
  logic [NPAGE-1:0] busy_prev;

  always_ff @(posedge aclk) begin
    live      <= aresetn && !flush;
    free_prev <= page_free;
    busy_prev <= busy;
  end

  always_comb begin
    for (int p = 0; p < NPAGE; p++) header_valid[p] = page_hdr[p*`FI_HDR_W+`FI_HDR_VALID_LSB];
  end

  // quiet in reset and flush
  a_reset_quiet :
  assert property (@(posedge aclk) (!aresetn || flush) |=>
      !page_start_valid && !page_written_valid && !page_drop_valid && (rd_rvalid == '0))
  else $error("fi_fft: event during reset or flush");

  a_closed :
  assert property (@(posedge aclk) (!aresetn || flush) |-> rd_ready == '0)
  else $error("fi_fft: read accepted during reset or flush");

  a_flush_clears :
  assert property (@(posedge aclk) disable iff (!aresetn) flush |=> header_valid == '0)
  else $error("fi_fft: header valid after flush");

  a_known :
  assert property (@(posedge aclk) disable iff (!aresetn) !$isunknown(
      {page_start_valid, page_written_valid, page_drop_valid, rd_ready, rd_rvalid}
  ))
  else $error("fi_fft: unknown event or handshake");

  // page events
  a_start_or_drop :
  assert property (@(posedge aclk) disable iff (!aresetn || flush) !(page_start_valid && page_drop_valid))
  else $error("fi_fft: start and drop together");

  a_claim_free :
  assert property (@(posedge aclk) disable iff (!aresetn || flush || !live)
      page_start_valid |-> free_prev[page_start_page] && !busy_prev[page_start_page])
  else $error("fi_fft: page %0d claimed while not free", page_start_page);

  a_written_claimed :
  assert property (@(posedge aclk) disable iff (!aresetn || flush || !live)
      page_written_valid |-> busy_prev[page_written_page] && !busy[page_written_page] &&
          header_valid[page_written_page])
  else $error("fi_fft: page %0d written without a claim", page_written_page);

  // readers
  for (genvar r = 0; r < NREADER; r++) begin : g_reader
    logic [PAGE_W-1:0] page;

    assign page = rd_page[r*PAGE_W+:PAGE_W];

    // fi_ctrl never lets a reader at a page the unit is writing
    a_writer_alone :
    assert property (@(posedge aclk) disable iff (!aresetn || flush)
        rd_valid[r] |-> (int'(page) < NPAGE) && !busy[page])
    else $error("fi_fft: reader %0d asks for page %0d while it is written", r, page);

    a_return :
    assert property (@(posedge aclk) disable iff (!aresetn || flush)
        rd_valid[r] && rd_ready[r] |-> ##2 rd_rvalid[r])
    else $error("fi_fft: reader %0d word missing", r);

    a_no_spurious :
    assert property (@(posedge aclk) disable iff (!aresetn || flush || !live)
        rd_rvalid[r] |-> $past(
        rd_valid[r] && rd_ready[r], 2
    ))
    else $error("fi_fft: reader %0d word without a request", r);
  end

endmodule

bind fi_fft fi_fft_sva u_fi_fft_sva (
    .aclk              (aclk),
    .aresetn           (aresetn),
    .flush             (flush),
    .page_free         (page_free),
    .busy              (busy),
    .page_start_valid  (page_start_valid),
    .page_start_page   (page_start_page),
    .page_written_valid(page_written_valid),
    .page_written_page (page_written_page),
    .page_drop_valid   (page_drop_valid),
    .page_hdr          (page_hdr),
    .rd_valid          (rd_valid),
    .rd_ready          (rd_ready),
    .rd_page           (rd_page),
    .rd_rvalid         (rd_rvalid)
);
