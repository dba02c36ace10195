`include "fi_defs.vh"

module fi_search_peak (
    input  wire                            aclk,
    input  wire                            aresetn,
    input  wire                            clear,
    input  wire                            in_valid,
    input  wire [                    15:0] in_metric,
    input  wire [                     1:0] in_nid2,
    input  wire [                     3:0] in_hyp,
    input  wire [           `FI_IDX_W-1:0] in_start,
    input  wire                            drain,
    output wire [`FI_NPEAK*`FI_PEAK_W-1:0] peaks,
    output wire [                     3:0] peak_count
);

  localparam NHIST = 9;
  localparam CENTRE = 4;
  localparam NPEAK = `FI_NPEAK;
  localparam PEAK_W = `FI_PEAK_W;
  localparam METRIC_LSB = 48;
  localparam VALID_BIT = 38;

  // an entry is {metric, 9'd0, valid, hyp, nid2, start}, the peak word itself
  reg     [PEAK_W-1:0] hist_reg       [0:NHIST-1];
  reg                  shifted_reg;
  reg                  peak_valid_reg;
  reg     [PEAK_W-1:0] peak_reg;
  reg     [PEAK_W-1:0] list_reg       [0:NPEAK-1];

  wire    [PEAK_W-1:0] entry;
  wire    [      15:0] centre_metric;
  reg                  is_peak;
  wire    [ NPEAK-1:0] keep;

  integer              k;

  assign entry = in_valid ? {in_metric, 9'd0, 1'b1, in_hyp, in_nid2, in_start} : {PEAK_W{1'b0}};
  assign centre_metric = hist_reg[CENTRE][PEAK_W-1:METRIC_LSB];

  // strictly above the earlier neighbours, at least the later ones
  always @(*) begin
    is_peak = hist_reg[CENTRE][VALID_BIT];
    for (k = 0; k < CENTRE; k = k + 1) begin
      if (hist_reg[k][VALID_BIT] && (hist_reg[k][PEAK_W-1:METRIC_LSB] > centre_metric)) begin
        is_peak = 1'b0;
      end
    end
    for (k = CENTRE + 1; k < NHIST; k = k + 1) begin
      if (hist_reg[k][VALID_BIT] && (hist_reg[k][PEAK_W-1:METRIC_LSB] >= centre_metric)) begin
        is_peak = 1'b0;
      end
    end
  end

  always @(posedge aclk) begin
    if (!aresetn || clear) begin
      for (k = 0; k < NHIST; k = k + 1) begin
        hist_reg[k] <= {PEAK_W{1'b0}};
      end
      shifted_reg    <= 1'b0;
      peak_valid_reg <= 1'b0;
      for (k = 0; k < NPEAK; k = k + 1) begin
        list_reg[k] <= {PEAK_W{1'b0}};
      end
    end else begin
      shifted_reg <= in_valid || drain;
      if (in_valid || drain) begin
        hist_reg[0] <= entry;
        for (k = 1; k < NHIST; k = k + 1) begin
          hist_reg[k] <= hist_reg[k-1];
        end
      end
      peak_valid_reg <= shifted_reg && is_peak;
      if (shifted_reg) begin
        peak_reg <= hist_reg[CENTRE];
      end
      if (peak_valid_reg) begin
        for (k = 0; k < NPEAK; k = k + 1) begin
          if (!keep[k]) begin
            if ((k == 0) || keep[(k>0)?k-1 : 0]) begin
              list_reg[k] <= peak_reg;
            end else begin
              list_reg[k] <= list_reg[(k>0)?k-1 : 0];
            end
          end
        end
      end
    end
  end

  // the list is sorted, so keep is a run of ones from rank 0
  genvar r;
  generate
    for (r = 0; r < NPEAK; r = r + 1) begin : g_rank
      assign keep[r] = list_reg[r][VALID_BIT] &&
          (list_reg[r][PEAK_W-1:METRIC_LSB] >= peak_reg[PEAK_W-1:METRIC_LSB]);
      assign peaks[r*PEAK_W+:PEAK_W] = list_reg[r];
    end
  endgenerate

  reg [3:0] count;
  always @(*) begin
    count = 4'd0;
    for (k = 0; k < NPEAK; k = k + 1) begin
      count = count + {3'd0, list_reg[k][VALID_BIT]};
    end
  end

  assign peak_count = count;

endmodule
