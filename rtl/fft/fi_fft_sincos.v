module fi_fft_sincos (
    input  wire               aclk,
    input  wire        [11:0] angle,
    output wire signed [15:0] cos,
    output wire signed [15:0] sin
);

  localparam INDEX_W = 10;
  localparam VALUE_W = 15;
  localparam OUT_W = 16;
  localparam [INDEX_W-1:0] OCTANT = 10'd512;

  `include "fi_fft_sincos_tbl.vh"

  // octant fold
  wire [        1:0] quadrant;
  wire [INDEX_W-1:0] rest;
  wire               fold;
  wire [INDEX_W-1:0] folded;

  reg  [INDEX_W-1:0] index_reg;
  reg                swap_reg;
  reg                neg_cos_reg;
  reg                neg_sin_reg;

  assign quadrant = angle[11:10];
  assign rest     = angle[INDEX_W-1:0];
  assign fold     = (rest > OCTANT);
  assign folded   = fold ? ({INDEX_W{1'b0}} - rest) : rest;

  always @(posedge aclk) begin
    index_reg   <= folded;
    swap_reg    <= fold ^ quadrant[0];
    neg_cos_reg <= quadrant[1] ^ quadrant[0];
    neg_sin_reg <= quadrant[1];
  end

  // table and quadrant signs
  wire [2*VALUE_W-1:0] entry;
  wire [VALUE_W-1:0] cos_mag;
  wire [VALUE_W-1:0] sin_mag;

  reg signed [OUT_W-1:0] cos_reg;
  reg signed [OUT_W-1:0] sin_reg;

  assign entry   = fft_octant(index_reg);
  assign cos_mag = swap_reg ? entry[VALUE_W-1:0] : entry[2*VALUE_W-1:VALUE_W];
  assign sin_mag = swap_reg ? entry[2*VALUE_W-1:VALUE_W] : entry[VALUE_W-1:0];

  always @(posedge aclk) begin
    cos_reg <= neg_cos_reg ? -$signed({1'b0, cos_mag}) : $signed({1'b0, cos_mag});
    sin_reg <= neg_sin_reg ? -$signed({1'b0, sin_mag}) : $signed({1'b0, sin_mag});
  end

  assign cos = cos_reg;
  assign sin = sin_reg;

endmodule
