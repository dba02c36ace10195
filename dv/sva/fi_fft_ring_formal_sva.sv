`include "fi_defs.vh"

module fi_fft_ring_formal_sva (
    input logic                                   aclk,
    input logic                                   aresetn,
    input logic                                   flush,
    input logic [                  `FI_NPAGE-1:0] busy,
    input logic                                   wr_en,
    input logic [                 `FI_PAGE_W-1:0] wr_page,
    input logic [                   `FI_SC_W-1:0] wr_addr,
    input logic [            `FI_PAGE_WORD_W-1:0] wr_data,
    input logic [                `FI_NREADER-1:0] rd_valid,
    input logic [                `FI_NREADER-1:0] rd_ready,
    input logic [     `FI_NREADER*`FI_PAGE_W-1:0] rd_page,
    input logic [       `FI_NREADER*`FI_SC_W-1:0] rd_addr,
    input logic [                `FI_NREADER-1:0] rd_rvalid,
    input logic [`FI_NREADER*`FI_PAGE_WORD_W-1:0] rd_rdata
);

  localparam int NPAGE = `FI_NPAGE;
  localparam int NREADER = `FI_NREADER;
  localparam int PAGE_W = `FI_PAGE_W;
  localparam int SC_W = `FI_SC_W;
  localparam int WORD_W = `FI_PAGE_WORD_W;
  localparam int WAIT_MAX = NREADER - 1;

  logic clear;
  logic live;
  logic [NREADER-1:0] sent1;
  logic [NREADER-1:0] sent2;
  logic [WORD_W-1:0] shadow[bit [PAGE_W+SC_W-1:0]];
  logic [NREADER-1:0] known1;
  logic [NREADER-1:0] known2;
  logic [WORD_W-1:0] expect1[NREADER];
  logic [WORD_W-1:0] expect2[NREADER];
  logic [NREADER-1:0] held_valid;
  logic [NREADER*PAGE_W-1:0] held_page;
  logic [NREADER*SC_W-1:0] held_addr;
  int wait_count[NREADER];

  assign clear = !aresetn || flush;

  // page words as written, and the word each granted request must return
  always_ff @(posedge aclk) begin
    live <= !clear;
    if (wr_en) shadow[{wr_page, wr_addr}] = wr_data;
    for (int r = 0; r < NREADER; r++) begin
      known1[r] <= rd_ready[r] && shadow.exists({rd_page[r*PAGE_W+:PAGE_W], rd_addr[r*SC_W+:SC_W]});
      expect1[r] <= shadow.exists(
          {rd_page[r*PAGE_W+:PAGE_W], rd_addr[r*SC_W+:SC_W]}
      ) ? shadow[{rd_page[r*PAGE_W+:PAGE_W], rd_addr[r*SC_W+:SC_W]}] : '0;
      known2[r] <= known1[r];
      expect2[r] <= expect1[r];
    end
    if (clear) begin
      sent1 <= '0;
      sent2 <= '0;
    end else begin
      sent1 <= rd_ready;
      sent2 <= sent1;
    end
    held_valid <= rd_valid & ~rd_ready & {NREADER{!clear}};
    held_page  <= rd_page;
    held_addr  <= rd_addr;
  end

  // the writer only writes the pages it holds
  a_write_busy :
  assert property (@(posedge aclk) disable iff (clear) wr_en |-> wr_page < NPAGE && busy[wr_page])
  else $error("fi_fft_ring: write to page %0d that is not held", wr_page);

  // words come back two cycles after their request, in request order
  a_return :
  assert property (@(posedge aclk) disable iff (clear || !live) rd_rvalid == sent2)
  else $error("fi_fft_ring: read return %b, expected %b", rd_rvalid, sent2);

  for (genvar r = 0; r < NREADER; r++) begin : g_reader
    logic [PAGE_W-1:0] page;
    logic want;

    assign page = rd_page[r*PAGE_W+:PAGE_W];
    assign want = rd_valid[r] && page < NPAGE && !busy[page];

    always_ff @(posedge aclk) begin
      if (clear || !want || rd_ready[r]) wait_count[r] <= 0;
      else wait_count[r] <= wait_count[r] + 1;
    end

    // a reader holds its request until it is taken
    a_request_held :
    assert property (@(posedge aclk) disable iff (clear) held_valid[r] |->
        rd_valid[r] && page == held_page[r*PAGE_W+:PAGE_W] &&
        rd_addr[r*SC_W+:SC_W] == held_addr[r*SC_W+:SC_W])
    else $error("fi_fft_ring: reader %0d changed its request before it was taken", r);

    a_no_starve :
    assert property (@(posedge aclk) disable iff (clear) wait_count[r] <= WAIT_MAX)
    else $error("fi_fft_ring: reader %0d waited %0d cycles", r, wait_count[r]);

    a_data :
    assert property (@(posedge aclk) disable iff (clear) rd_rvalid[r] && known2[r] |->
        rd_rdata[r*WORD_W+:WORD_W] == expect2[r])
    else $error("fi_fft_ring: reader %0d got a word other than the one written", r);
  end

endmodule

bind fi_fft_ring fi_fft_ring_formal_sva u_fi_fft_ring_formal_sva (
    .aclk     (aclk),
    .aresetn  (aresetn),
    .flush    (flush),
    .busy     (busy),
    .wr_en    (wr_en),
    .wr_page  (wr_page),
    .wr_addr  (wr_addr),
    .wr_data  (wr_data),
    .rd_valid (rd_valid),
    .rd_ready (rd_ready),
    .rd_page  (rd_page),
    .rd_addr  (rd_addr),
    .rd_rvalid(rd_rvalid),
    .rd_rdata (rd_rdata)
);
