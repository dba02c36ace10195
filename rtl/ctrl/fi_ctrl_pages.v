`include "fi_defs.vh"

module fi_ctrl_pages (
    input wire aclk,
    input wire aresetn,
    input wire flush,

    input wire                  start_valid,
    input wire [`FI_PAGE_W-1:0] start_page,
    // readers of the page started in the previous cycle
    input wire [           5:0] start_amount,
    input wire                  written_valid,
    input wire [`FI_PAGE_W-1:0] written_page,

    input wire [2*`FI_NPAGE-1:0] commit_amount,
    input wire [  `FI_NPAGE-1:0] release_ls0,
    input wire [  `FI_NPAGE-1:0] release_ls1,
    input wire [  `FI_NPAGE-1:0] release_fail,
    input wire [  `FI_NPAGE-1:0] release_eq,
    input wire [  `FI_NPAGE-1:0] release_ssb,
    input wire [  `FI_NPAGE-1:0] release_hold,

    output wire [           `FI_NPAGE-1:0] page_free,
    output wire [           `FI_NPAGE-1:0] page_written,
    output wire [`FI_NPAGE*`FI_RCNT_W-1:0] page_count,
    output wire [                     4:0] free_count
);

  localparam NPAGE = `FI_NPAGE;
  localparam RCNT_W = `FI_RCNT_W;
  localparam [RCNT_W+2:0] COUNT_MAX = {3'b000, {RCNT_W{1'b1}}};

  reg [RCNT_W-1:0] count_reg[0:NPAGE-1];
  reg [NPAGE-1:0] busy_reg;
  reg [NPAGE-1:0] written_reg;
  reg [NPAGE-1:0] free_reg;

  // count changes, one cycle behind their events
  reg start_valid_reg;
  reg [`FI_PAGE_W-1:0] start_page_reg;
  reg [3*NPAGE-1:0] decrement_reg;

  reg [RCNT_W+2:0] increment;
  reg [RCNT_W+2:0] total;
  reg [RCNT_W-1:0] count_next[0:NPAGE-1];
  reg [NPAGE-1:0] busy_next;
  reg [3*NPAGE-1:0] decrement_next;
  reg [4:0] free_count_comb;

  integer p;

  // release decode
  always @(*) begin
    for (p = 0; p < NPAGE; p = p + 1) begin
      decrement_next[3*p+:3] = {2'b00, release_ls0[p]} + {2'b00, release_ls1[p]} +
          {2'b00, release_fail[p]} + {2'b00, release_eq[p]} + {2'b00, release_ssb[p]} +
          {2'b00, release_hold[p]};
    end
  end

  // counts and free flags
  always @(*) begin
    for (p = 0; p < NPAGE; p = p + 1) begin
      increment = {{(RCNT_W + 1) {1'b0}}, commit_amount[2*p+:2]};
      if (start_valid_reg && (start_page_reg == p[`FI_PAGE_W-1:0])) begin
        increment = increment + {1'b0, start_amount};
      end

      // saturate both ways, the checker flags either case
      total = {3'b000, count_reg[p]} + increment;
      if (total < {{RCNT_W{1'b0}}, decrement_reg[3*p+:3]}) begin
        count_next[p] = {RCNT_W{1'b0}};
      end else begin
        total = total - {{RCNT_W{1'b0}}, decrement_reg[3*p+:3]};
        count_next[p] = (total > COUNT_MAX) ? {RCNT_W{1'b1}} : total[RCNT_W-1:0];
      end

      // busy follows the events at once, so a page whose readers are still on their way is held
      busy_next[p] = busy_reg[p];
      if (written_valid && (written_page == p[`FI_PAGE_W-1:0])) begin
        busy_next[p] = 1'b0;
      end
      if (start_valid && (start_page == p[`FI_PAGE_W-1:0])) begin
        busy_next[p] = 1'b1;
      end
    end
  end

  always @(*) begin
    free_count_comb = 5'd0;
    for (p = 0; p < NPAGE; p = p + 1) begin
      free_count_comb = free_count_comb + {4'd0, free_reg[p]};
    end
  end

  always @(posedge aclk) begin
    if (!aresetn || flush) begin
      for (p = 0; p < NPAGE; p = p + 1) begin
        count_reg[p] <= {RCNT_W{1'b0}};
      end
      decrement_reg   <= {(3 * NPAGE) {1'b0}};
      start_valid_reg <= 1'b0;
      start_page_reg  <= {`FI_PAGE_W{1'b0}};
      busy_reg        <= {NPAGE{1'b0}};
      written_reg     <= {NPAGE{1'b0}};
      free_reg        <= {NPAGE{1'b1}};
    end else begin
      start_valid_reg <= start_valid;
      start_page_reg  <= start_page;
      decrement_reg   <= decrement_next;
      for (p = 0; p < NPAGE; p = p + 1) begin
        count_reg[p] <= count_next[p];
        free_reg[p]  <= (count_next[p] == {RCNT_W{1'b0}}) && !busy_next[p];
        if (start_valid && (start_page == p[`FI_PAGE_W-1:0])) begin
          written_reg[p] <= 1'b0;
        end else if (written_valid && (written_page == p[`FI_PAGE_W-1:0])) begin
          written_reg[p] <= 1'b1;
        end
      end
      busy_reg <= busy_next;
    end
  end

  genvar g;
  generate
    for (g = 0; g < NPAGE; g = g + 1) begin : g_count
      assign page_count[RCNT_W*g+:RCNT_W] = count_reg[g];
    end
  endgenerate

  assign page_free = free_reg;
  assign page_written = written_reg;
  assign free_count = free_count_comb;

endmodule
