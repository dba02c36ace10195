`include "fi_defs.vh"

module fi_fft_ring (
    input  wire                                   aclk,
    input  wire                                   aresetn,
    input  wire                                   flush,
    input  wire [                  `FI_NPAGE-1:0] busy,
    input  wire                                   wr_en,
    input  wire [                 `FI_PAGE_W-1:0] wr_page,
    input  wire [                   `FI_SC_W-1:0] wr_addr,
    input  wire [            `FI_PAGE_WORD_W-1:0] wr_data,
    input  wire [                `FI_NREADER-1:0] rd_valid,
    output wire [                `FI_NREADER-1:0] rd_ready,
    input  wire [     `FI_NREADER*`FI_PAGE_W-1:0] rd_page,
    input  wire [       `FI_NREADER*`FI_SC_W-1:0] rd_addr,
    output wire [                `FI_NREADER-1:0] rd_rvalid,
    output wire [`FI_NREADER*`FI_PAGE_WORD_W-1:0] rd_rdata
);

  localparam NPAGE = `FI_NPAGE;
  localparam NREADER = `FI_NREADER;
  localparam PAGE_W = `FI_PAGE_W;
  localparam SC_W = `FI_SC_W;
  localparam WORD_W = `FI_PAGE_WORD_W;
  localparam DEPTH = `FI_NSC_MAX;
  localparam [PAGE_W-1:0] PAGE_LIMIT = NPAGE;

  wire clear_n;

  assign clear_n = aresetn && !flush;

  // requests that may be served: a real page that the writer does not own
  reg     [          1:0] last_reg;
  reg     [2*NREADER-1:0] rank;
  wire    [  NREADER-1:0] want;
  wire    [  NREADER-1:0] grant;
  wire    [  NREADER-1:0] contested;

  integer                 r;

  // rank 0 is served first: the reader after the last contest winner
  always @(*) begin
    case (last_reg)
      2'd0: rank = {2'd1, 2'd0, 2'd2};
      2'd1: rank = {2'd0, 2'd2, 2'd1};
      default: rank = {2'd2, 2'd1, 2'd0};
    endcase
  end

  genvar g;
  genvar h;
  generate
    for (g = 0; g < NREADER; g = g + 1) begin : g_arbiter
      wire [ PAGE_W-1:0] page;
      wire [NREADER-1:0] beaten;
      wire [NREADER-1:0] shared;

      assign page    = rd_page[g*PAGE_W+:PAGE_W];
      assign want[g] = clear_n && rd_valid[g] && (page < PAGE_LIMIT) && !busy[page];

      for (h = 0; h < NREADER; h = h + 1) begin : g_rival
        if (h == g) begin : g_self
          assign shared[h] = 1'b0;
          assign beaten[h] = 1'b0;
        end else begin : g_other
          assign shared[h] = want[h] && (rd_page[h*PAGE_W+:PAGE_W] == page);
          assign beaten[h] = shared[h] && (rank[2*h+:2] < rank[2*g+:2]);
        end
      end

      assign grant[g]     = want[g] && (beaten == {NREADER{1'b0}});
      assign contested[g] = want[g] && (shared != {NREADER{1'b0}});
    end
  endgenerate

  always @(posedge aclk) begin
    if (!clear_n) begin
      last_reg <= 2'd2;
    end else begin
      for (r = 0; r < NREADER; r = r + 1) begin
        if (grant[r] && contested[r]) begin
          last_reg <= r[1:0];
        end
      end
    end
  end

  assign rd_ready = grant;

  // one bank per page
  wire [NPAGE*WORD_W-1:0] bank_rdata;

  genvar p;
  generate
    for (p = 0; p < NPAGE; p = p + 1) begin : g_page
      localparam [PAGE_W-1:0] PAGE_ID = p;

      wire                  write;
      reg     [NREADER-1:0] select;
      reg     [   SC_W-1:0] read_addr;

      integer               reader;

      assign write = wr_en && (wr_page == PAGE_ID);

      always @(*) begin
        read_addr = {SC_W{1'b0}};
        for (reader = NREADER - 1; reader >= 0; reader = reader - 1) begin
          select[reader] = grant[reader] && (rd_page[reader*PAGE_W+:PAGE_W] == PAGE_ID);
          if (select[reader]) begin
            read_addr = rd_addr[reader*SC_W+:SC_W];
          end
        end
      end

      fi_ram_sp #(
          .WIDTH (WORD_W),
          .DEPTH (DEPTH),
          .ADDR_W(SC_W)
      ) u_bank (
          .aclk (aclk),
          .en   (aresetn && (write || (select != {NREADER{1'b0}}))),
          .we   (write),
          .addr (write ? wr_addr : read_addr),
          .wdata(wr_data),
          .rdata(bank_rdata[p*WORD_W+:WORD_W])
      );
    end
  endgenerate

  // words return two cycles after the request
  reg [       NREADER-1:0] valid1_reg;
  reg [NREADER*PAGE_W-1:0] page1_reg;
  reg [       NREADER-1:0] valid2_reg;
  reg [NREADER*WORD_W-1:0] data2_reg;

  always @(posedge aclk) begin
    if (!clear_n) begin
      valid1_reg <= {NREADER{1'b0}};
      valid2_reg <= {NREADER{1'b0}};
    end else begin
      valid1_reg <= grant;
      valid2_reg <= valid1_reg;
    end
  end

  generate
    for (g = 0; g < NREADER; g = g + 1) begin : g_return
      wire [PAGE_W-1:0] page1;

      assign page1 = page1_reg[g*PAGE_W+:PAGE_W];

      always @(posedge aclk) begin
        if (grant[g]) begin
          page1_reg[g*PAGE_W+:PAGE_W] <= rd_page[g*PAGE_W+:PAGE_W];
        end
        if (valid1_reg[g]) begin
          data2_reg[g*WORD_W+:WORD_W] <= bank_rdata[page1*WORD_W+:WORD_W];
        end
      end
    end
  endgenerate

  assign rd_rvalid = valid2_reg;
  assign rd_rdata  = data2_reg;

endmodule
