`include "fi_defs.vh"

module fi_fft_ring_sva (
    input logic                              aclk,
    input logic                              aresetn,
    input logic                              flush,
    input logic [             `FI_NPAGE-1:0] busy,
    input logic                              wr_en,
    input logic [            `FI_PAGE_W-1:0] wr_page,
    input logic [           `FI_NREADER-1:0] rd_valid,
    input logic [           `FI_NREADER-1:0] rd_ready,
    input logic [`FI_NREADER*`FI_PAGE_W-1:0] rd_page
);

  localparam int NPAGE = `FI_NPAGE;
  localparam int NREADER = `FI_NREADER;
  localparam int PAGE_W = `FI_PAGE_W;

  logic [NREADER-1:0] served;
  logic [NREADER-1:0] alone;
  logic [NREADER-1:0] rivals[NREADER];
  int winner_reg;
  int first[NREADER];

  function automatic logic [PAGE_W-1:0] page_of(int reader);
    return rd_page[reader*PAGE_W+:PAGE_W];
  endfunction

  // readers that may be served, and who shares a page with whom
  always_comb begin
    for (int r = 0; r < NREADER; r++) begin
      served[r] = rd_valid[r] && (int'(page_of(r)) < NPAGE) && !busy[page_of(r)];
    end
    for (int r = 0; r < NREADER; r++) begin
      rivals[r] = '0;
      for (int q = 0; q < NREADER; q++)
      rivals[r][q] = served[q] && served[r] && page_of(q) == page_of(r);
      alone[r] = served[r] && (rivals[r] == (NREADER'(1) << r));
      first[r] = -1;
      for (int k = 1; k <= NREADER; k++) begin
        if (first[r] < 0 && rivals[r][(winner_reg+k)%NREADER])
          first[r] = (winner_reg + k) % NREADER;
      end
    end
  end

  // last reader that won a contest, starting with eq so that ssb goes first
  always_ff @(posedge aclk) begin
    if (!aresetn || flush) begin
      winner_reg <= NREADER - 1;
    end else begin
      for (int r = 0; r < NREADER; r++) begin
        if (served[r] && rd_ready[r] && $countones(rivals[r]) > 1) winner_reg <= r;
      end
    end
  end

  for (genvar r = 0; r < NREADER; r++) begin : g_reader
    a_alone_served :
    assert property (@(posedge aclk) disable iff (!aresetn || flush) alone[r] |-> rd_ready[r])
    else $error("fi_fft_ring: reader %0d alone on page %0d not served", r, page_of(r));

    a_round_robin :
    assert property (@(posedge aclk) disable iff (!aresetn || flush) served[r] && ($countones(
        rivals[r]
    ) > 1) |-> (rd_ready[r] == (first[r] == r)))
    else $error("fi_fft_ring: reader %0d contest on page %0d out of turn", r, page_of(r));

    a_never_written_page :
    assert property (@(posedge aclk) disable iff (!aresetn || flush)
        rd_ready[r] |-> served[r] && !(wr_en && wr_page == page_of(
        r
    )))
    else $error("fi_fft_ring: reader %0d served on a page being written", r);
  end

endmodule

bind fi_fft_ring fi_fft_ring_sva u_fi_fft_ring_sva (
    .aclk    (aclk),
    .aresetn (aresetn),
    .flush   (flush),
    .busy    (busy),
    .wr_en   (wr_en),
    .wr_page (wr_page),
    .rd_valid(rd_valid),
    .rd_ready(rd_ready),
    .rd_page (rd_page)
);
