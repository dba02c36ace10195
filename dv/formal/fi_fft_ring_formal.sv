module fi_fft_ring_formal (
    input logic                              aclk,
    input logic                              aresetn,
    input logic                              flush,
    input logic [             `FI_NPAGE-1:0] busy,
    input logic                              wr_en,
    input logic [            `FI_PAGE_W-1:0] wr_page,
    input logic [              `FI_SC_W-1:0] wr_addr,
    input logic [       `FI_PAGE_WORD_W-1:0] wr_data,
    input logic [           `FI_NREADER-1:0] rd_valid,
    input logic [`FI_NREADER*`FI_PAGE_W-1:0] rd_page,
    input logic [  `FI_NREADER*`FI_SC_W-1:0] rd_addr,
    input logic [            `FI_PAGE_W-1:0] track_page,
    input logic [              `FI_SC_W-1:0] track_addr
);

  localparam int NPAGE = `FI_NPAGE;
  localparam int NREADER = `FI_NREADER;
  localparam int PAGE_W = `FI_PAGE_W;
  localparam int SC_W = `FI_SC_W;
  localparam int WORD_W = `FI_PAGE_WORD_W;
  localparam int DEPTH = `FI_NSC_MAX;
  localparam int WAIT_MAX = NREADER - 1;

  logic [       NREADER-1:0] rd_ready;
  logic [       NREADER-1:0] rd_rvalid;
  logic [NREADER*WORD_W-1:0] rd_rdata;

  fi_fft_ring dut (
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

  // reset in the first cycle
  logic first = 1'b1;
  logic live = 1'b0;

  always @(posedge aclk) begin
    first <= 1'b0;
    live  <= aresetn && !flush;
  end

  logic clear;

  assign clear = !aresetn || flush;

  // the writer only writes the pages it holds, inside the page
  always @(*) begin
    if (first) assume (!aresetn);
    assume (!wr_en || (wr_page < NPAGE && busy[wr_page] && wr_addr < DEPTH));
  end

  // a reader holds its request until it is taken
  logic [NREADER-1:0] held_valid;
  logic [NREADER*PAGE_W-1:0] held_page;
  logic [NREADER*SC_W-1:0] held_addr;

  always @(posedge aclk) begin
    held_valid <= rd_valid & ~rd_ready & {NREADER{!clear}};
    held_page  <= rd_page;
    held_addr  <= rd_addr;
  end

  for (genvar r = 0; r < NREADER; r++) begin : g_reader
    logic [PAGE_W-1:0] page;
    logic [SC_W-1:0] addr;
    logic want;
    logic rival;
    logic [1:0] wait_count;

    assign page = rd_page[r*PAGE_W+:PAGE_W];
    assign addr = rd_addr[r*SC_W+:SC_W];
    assign want = rd_valid[r] && page < NPAGE && !busy[page];

    always @(*) begin
      if (!clear) begin
        assume (!rd_valid[r] || addr < DEPTH);
        if (held_valid[r]) begin
          assume (rd_valid[r] && page == held_page[r*PAGE_W+:PAGE_W] &&
                  addr == held_addr[r*SC_W+:SC_W]);
        end
      end
    end

    always @(*) begin
      rival = 1'b0;
      for (int q = 0; q < NREADER; q++) begin
        if (q != r && rd_valid[q] && rd_page[q*PAGE_W+:PAGE_W] == page) rival = 1'b1;
      end
    end

    // cycles a served request has waited
    always @(posedge aclk) begin
      if (clear || !want || rd_ready[r]) wait_count <= '0;
      else wait_count <= wait_count + 1'b1;
    end

    always @(posedge aclk) begin
      if (live && !clear) begin
        a_grant_served : assert (!rd_ready[r] || want);
        a_alone : assert (!(want && !rival) || rd_ready[r]);
        a_no_starve : assert (wait_count <= WAIT_MAX);
        c_longest_wait : cover (wait_count == WAIT_MAX && rd_ready[r]);
      end
    end
  end

  // word returned to each reader, two cycles after its request
  logic [NREADER-1:0] sent1;
  logic [NREADER-1:0] sent2;

  always @(posedge aclk) begin
    if (clear) begin
      sent1 <= '0;
      sent2 <= '0;
    end else begin
      sent1 <= rd_ready;
      sent2 <= sent1;
    end
  end

  // one tracked page word and its content
  logic [PAGE_W-1:0] track_page_reg;
  logic [SC_W-1:0] track_addr_reg;
  logic [WORD_W-1:0] track_word;
  logic track_known;

  always @(posedge aclk) begin
    track_page_reg <= track_page;
    track_addr_reg <= track_addr;
  end

  always @(*) begin
    assume (track_page < NPAGE && track_addr < DEPTH);
    if (!first) assume (track_page == track_page_reg && track_addr == track_addr_reg);
  end

  always @(posedge aclk) begin
    if (!aresetn) begin
      track_known <= 1'b0;
    end else if (wr_en && wr_page == track_page && wr_addr == track_addr) begin
      track_known <= 1'b1;
      track_word  <= wr_data;
    end
  end

  logic [NREADER-1:0] hit1;
  logic [NREADER-1:0] hit2;
  logic [NREADER*WORD_W-1:0] expect1;
  logic [NREADER*WORD_W-1:0] expect2;

  always @(posedge aclk) begin
    for (int r = 0; r < NREADER; r++) begin
      hit1[r] <= rd_ready[r] && track_known && rd_page[r*PAGE_W+:PAGE_W] == track_page &&
          rd_addr[r*SC_W+:SC_W] == track_addr;
      hit2[r] <= hit1[r];
    end
    expect1 <= {NREADER{track_word}};
    expect2 <= expect1;
  end

  always @(posedge aclk) begin
    if (live && !clear) begin
      a_return : assert (rd_rvalid == sent2);
      c_all_served : cover (rd_ready == '1);
      c_tracked_return : cover (rd_rvalid[NREADER-1] && hit2[NREADER-1]);
      for (int r = 0; r < NREADER; r++) begin
        if (rd_rvalid[r] && hit2[r]) begin
          assert (rd_rdata[r*WORD_W+:WORD_W] == expect2[r*WORD_W+:WORD_W]);
        end
      end
    end
  end

endmodule
