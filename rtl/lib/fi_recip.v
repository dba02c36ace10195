module fi_recip #(
    parameter W         = 16,
    parameter SEED_BITS = (W + 1) / 2
) (
    input  wire         aclk,
    input  wire         aresetn,
    input  wire         in_valid,
    input  wire [W-1:0] in_mant,
    output wire         out_valid,
    output wire [W-1:0] out_mant
);

  localparam SEED_W = SEED_BITS + 2;
  localparam NSEED = 1 << SEED_BITS;
  localparam PROD_W = W + SEED_W;
  localparam ERR_FRAC = W + 1;
  localparam ERR_W = ERR_FRAC + 2;
  localparam DROP_1 = W - 1 + SEED_W - ERR_FRAC;
  localparam Y1_W = SEED_W + ERR_W;
  localparam DROP_2 = SEED_W + ERR_FRAC - (W - 1);
  localparam [ERR_W-1:0] TWO = {2'b10, {ERR_FRAC{1'b0}}};
  localparam [Y1_W-1:0] ROUND = {{(Y1_W - 1) {1'b0}}, 1'b1} << (DROP_2 - 1);
  localparam [W-1:0] ONE = {1'b1, {(W - 1) {1'b0}}};

  // seed for the mantissas whose bits below the leading one start with index:
  // 2 / (a + b) over the interval [a, b), in Q0.SEED_W, rounded to nearest
  function [SEED_W-1:0] seed_value;
    input integer index;
    /* verilator lint_off UNUSEDSIGNAL */  // the seed is below one
    integer quotient;
    /* verilator lint_on UNUSEDSIGNAL */
    begin
      quotient   = ((1 << (SEED_W + SEED_BITS + 2)) / (NSEED * 2 + index * 2 + 1) + 1) / 2;
      seed_value = quotient[SEED_W-1:0];
    end
  endfunction

  wire [NSEED*SEED_W-1:0] seed_table;

  genvar i;
  generate
    for (i = 0; i < NSEED; i = i + 1) begin : g_seed
      assign seed_table[i*SEED_W+:SEED_W] = seed_value(i);
    end
  endgenerate

  // stage 1: seed lookup
  reg                    valid_1_reg;
  reg  [          W-1:0] x_1_reg;
  reg  [     SEED_W-1:0] y0_1_reg;

  // stage 2: x * y0
  reg                    valid_2_reg;
  reg  [     PROD_W-1:0] p_2_reg;
  reg  [     SEED_W-1:0] y0_2_reg;

  // stage 3: 2 - x * y0
  reg                    valid_3_reg;
  reg  [      ERR_W-1:0] e_3_reg;
  reg  [     SEED_W-1:0] y0_3_reg;

  // stage 4: y0 * (2 - x * y0)
  reg                    valid_4_reg;
  reg  [       Y1_W-1:0] y1_4_reg;

  // stage 5: rounded result
  reg                    valid_5_reg;
  reg  [          W-1:0] out_5_reg;

  wire [  SEED_BITS-1:0] seed_index;
  /* verilator lint_off UNUSEDSIGNAL */  // bits below the error precision are dropped
  wire [     PROD_W-1:0] p_trunc;
  wire [       Y1_W-1:0] y1_round;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [Y1_W-DROP_2-1:0] y1_scaled;

  assign seed_index = in_mant[W-2-:SEED_BITS];

  always @(posedge aclk) begin
    x_1_reg  <= in_mant;
    y0_1_reg <= seed_table[seed_index*SEED_W+:SEED_W];
  end

  always @(posedge aclk) begin
    p_2_reg  <= x_1_reg * y0_1_reg;
    y0_2_reg <= y0_1_reg;
  end

  assign p_trunc = p_2_reg >> DROP_1;

  always @(posedge aclk) begin
    e_3_reg  <= TWO - p_trunc[ERR_W-1:0];
    y0_3_reg <= y0_2_reg;
  end

  always @(posedge aclk) begin
    y1_4_reg <= y0_3_reg * e_3_reg;
  end

  assign y1_round  = y1_4_reg + ROUND;
  assign y1_scaled = y1_round[Y1_W-1:DROP_2];

  // the result never exceeds one, which the clamp keeps exact
  always @(posedge aclk) begin
    if (y1_scaled > {{(Y1_W - DROP_2 - W) {1'b0}}, ONE}) begin
      out_5_reg <= ONE;
    end else begin
      out_5_reg <= y1_scaled[W-1:0];
    end
  end

  always @(posedge aclk) begin
    if (!aresetn) begin
      valid_1_reg <= 1'b0;
      valid_2_reg <= 1'b0;
      valid_3_reg <= 1'b0;
      valid_4_reg <= 1'b0;
      valid_5_reg <= 1'b0;
    end else begin
      valid_1_reg <= in_valid;
      valid_2_reg <= valid_1_reg;
      valid_3_reg <= valid_2_reg;
      valid_4_reg <= valid_3_reg;
      valid_5_reg <= valid_4_reg;
    end
  end

  assign out_valid = valid_5_reg;
  assign out_mant  = out_5_reg;

endmodule
