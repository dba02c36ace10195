`include "fi_defs.vh"

module fi_ctrl_epoch (
    input wire aclk,
    input wire aresetn,
    input wire flush,

    input  wire                   place_valid,
    output wire [`FI_EPOCH_W-1:0] epoch,
    output wire [`FI_EPOCH_W-1:0] place_epoch,
    output wire                   place_hold,

    input wire                   tl_valid,
    input wire [`FI_EPOCH_W-1:0] tl_epoch,

    input wire                   page_start_valid,
    input wire [ `FI_PAGE_W-1:0] page_start_page,
    input wire [`FI_EPOCH_W-1:0] page_start_epoch,
    input wire                   page_drop_valid,
    input wire [`FI_EPOCH_W-1:0] page_drop_epoch,
    input wire [  `FI_NPAGE-1:0] page_free,

    input wire                   est_valid,
    input wire [`FI_EPOCH_W-1:0] est_epoch,
    input wire                   pil_cfo_valid,
    input wire                   fpt_valid,
    input wire [`FI_EPOCH_W-1:0] pil_epoch,
    input wire [ `FI_NEPOCH-1:0] loops_held
);

  localparam EPOCH_W = `FI_EPOCH_W;
  localparam NEPOCH = 1 << EPOCH_W;
  localparam NPAGE = `FI_NPAGE;
  localparam PAGE_W = `FI_PAGE_W;
  localparam COUNT_W = 4;
  localparam GAP_W = 4;

  // Pulses are kept 16 cycles apart, because fi_loops merges a pulse that finds the previous
  // one still pending into the same epoch step.
  localparam [GAP_W-1:0] GAP = 4'd14;

  // epoch copy and the epoch the next placement would take
  reg [EPOCH_W-1:0] epoch_reg;
  reg [EPOCH_W-1:0] reuse_reg;

  always @(posedge aclk) begin
    if (!aresetn || flush) begin
      epoch_reg <= {EPOCH_W{1'b0}};
      reuse_reg <= {{(EPOCH_W - 1) {1'b0}}, 1'b1};
    end else if (place_valid) begin
      epoch_reg <= epoch_reg + 1'b1;
      reuse_reg <= reuse_reg + 1'b1;
    end
  end

  // events held by fi_fft and fi_cpml per epoch
  reg [COUNT_W-1:0] fft_count_reg[0:NEPOCH-1];
  reg [COUNT_W-1:0] cpml_count_reg[0:NEPOCH-1];

  integer e;

  always @(posedge aclk) begin
    for (e = 0; e < NEPOCH; e = e + 1) begin
      if (!aresetn || flush) begin
        fft_count_reg[e]  <= {COUNT_W{1'b0}};
        cpml_count_reg[e] <= {COUNT_W{1'b0}};
      end else begin
        fft_count_reg[e] <= fft_count_reg[e] +
            {{(COUNT_W - 1) {1'b0}}, tl_valid && (tl_epoch == e[EPOCH_W-1:0])} -
            {{(COUNT_W - 1) {1'b0}}, page_start_valid && (page_start_epoch == e[EPOCH_W-1:0])} -
            {{(COUNT_W - 1) {1'b0}}, page_drop_valid && (page_drop_epoch == e[EPOCH_W-1:0])};
        cpml_count_reg[e] <= cpml_count_reg[e] +
            {{(COUNT_W - 1) {1'b0}}, tl_valid && (tl_epoch == e[EPOCH_W-1:0])} -
            {{(COUNT_W - 1) {1'b0}}, est_valid && (est_epoch == e[EPOCH_W-1:0])};
      end
    end
  end

  // epoch of every page, taken at its start
  reg [EPOCH_W-1:0] page_epoch_reg[0:NPAGE-1];

  integer p;

  always @(posedge aclk) begin
    for (p = 0; p < NPAGE; p = p + 1) begin
      if (page_start_valid && (page_start_page == p[PAGE_W-1:0])) begin
        page_epoch_reg[p] <= page_start_epoch;
      end
    end
  end

  // loop inputs on their way into fi_loops, which reports them from the next cycle on
  reg [NEPOCH-1:0] arrival;

  always @(*) begin
    for (e = 0; e < NEPOCH; e = e + 1) begin
      arrival[e] = (est_valid && (est_epoch == e[EPOCH_W-1:0])) ||
          ((pil_cfo_valid || fpt_valid) && (pil_epoch == e[EPOCH_W-1:0]));
    end
  end

  // live epochs
  reg [NEPOCH-1:0] page_live;
  reg [NEPOCH-1:0] live_reg;

  always @(*) begin
    page_live = {NEPOCH{1'b0}};
    for (p = 0; p < NPAGE; p = p + 1) begin
      if (!page_free[p]) begin
        page_live = page_live | ({{(NEPOCH - 1) {1'b0}}, 1'b1} << page_epoch_reg[p]);
      end
    end
  end

  always @(posedge aclk) begin
    if (!aresetn || flush) begin
      live_reg <= {NEPOCH{1'b0}};
    end else begin
      for (e = 0; e < NEPOCH; e = e + 1) begin
        live_reg[e] <= (fft_count_reg[e] != {COUNT_W{1'b0}}) ||
            (cpml_count_reg[e] != {COUNT_W{1'b0}}) || page_live[e] || arrival[e] || loops_held[e];
      end
    end
  end

  // hold decision
  reg             reuse_live_reg;
  reg [GAP_W-1:0] gap_reg;

  always @(posedge aclk) begin
    if (!aresetn || flush) begin
      reuse_live_reg <= 1'b0;
      gap_reg        <= {GAP_W{1'b0}};
    end else begin
      reuse_live_reg <= live_reg[reuse_reg];
      if (place_valid) begin
        gap_reg <= GAP;
      end else if (gap_reg != {GAP_W{1'b0}}) begin
        gap_reg <= gap_reg - 1'b1;
      end
    end
  end

  assign epoch       = epoch_reg;
  assign place_epoch = reuse_reg;
  assign place_hold  = reuse_live_reg || (gap_reg != {GAP_W{1'b0}});

endmodule
