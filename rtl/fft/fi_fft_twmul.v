module fi_fft_twmul #(
    parameter IN_W  = 20,
    parameter OUT_W = 19
) (
    input  wire                    aclk,
    input  wire signed [ IN_W-1:0] in_re,
    input  wire signed [ IN_W-1:0] in_im,
    input  wire signed [     15:0] cos,
    input  wire signed [     15:0] sin,
    output wire signed [OUT_W-1:0] out_re,
    output wire signed [OUT_W-1:0] out_im
);

  // the data word is split into a signed upper 16 bits and an unsigned
  // remainder, so that no multiplier is wider than 16x16
  localparam TW_W = 16;
  localparam HI_W = 16;
  localparam LO_W = IN_W - HI_W;
  localparam HI_PROD_W = HI_W + TW_W;
  localparam LO_PROD_W = LO_W + 1 + TW_W;
  localparam HI_SUM_W = HI_PROD_W + 1;
  localparam LO_SUM_W = LO_PROD_W + 1;
  localparam UPPER_W = HI_SUM_W + 1;
  localparam ROUND_SHIFT = 15;
  localparam HALF_W = UPPER_W + LO_W - ROUND_SHIFT + 1;

  // split
  wire signed [HI_W-1:0] re_hi;
  wire signed [HI_W-1:0] im_hi;
  wire signed [  LO_W:0] re_lo;
  wire signed [  LO_W:0] im_lo;

  assign re_hi = in_re[IN_W-1:LO_W];
  assign im_hi = in_im[IN_W-1:LO_W];
  assign re_lo = $signed({1'b0, in_re[LO_W-1:0]});
  assign im_lo = $signed({1'b0, in_im[LO_W-1:0]});

  // products
  reg signed [HI_PROD_W-1:0] re_cos_hi_reg;
  reg signed [HI_PROD_W-1:0] im_sin_hi_reg;
  reg signed [HI_PROD_W-1:0] im_cos_hi_reg;
  reg signed [HI_PROD_W-1:0] re_sin_hi_reg;
  reg signed [LO_PROD_W-1:0] re_cos_lo_reg;
  reg signed [LO_PROD_W-1:0] im_sin_lo_reg;
  reg signed [LO_PROD_W-1:0] im_cos_lo_reg;
  reg signed [LO_PROD_W-1:0] re_sin_lo_reg;

  always @(posedge aclk) begin
    re_cos_hi_reg <= re_hi * cos;
    im_sin_hi_reg <= im_hi * sin;
    im_cos_hi_reg <= im_hi * cos;
    re_sin_hi_reg <= re_hi * sin;
    re_cos_lo_reg <= re_lo * cos;
    im_sin_lo_reg <= im_lo * sin;
    im_cos_lo_reg <= im_lo * cos;
    re_sin_lo_reg <= re_lo * sin;
  end

  // partial sums, re = v_re C + v_im S and im = v_im C - v_re S
  reg signed [HI_SUM_W-1:0] sum_re_hi_reg;
  reg signed [HI_SUM_W-1:0] sum_im_hi_reg;
  reg signed [LO_SUM_W-1:0] sum_re_lo_reg;
  reg signed [LO_SUM_W-1:0] sum_im_lo_reg;

  always @(posedge aclk) begin
    sum_re_hi_reg <= {re_cos_hi_reg[HI_PROD_W-1], re_cos_hi_reg} +
        {im_sin_hi_reg[HI_PROD_W-1], im_sin_hi_reg};
    sum_im_hi_reg <= {im_cos_hi_reg[HI_PROD_W-1], im_cos_hi_reg} -
        {re_sin_hi_reg[HI_PROD_W-1], re_sin_hi_reg};
    sum_re_lo_reg <= {re_cos_lo_reg[LO_PROD_W-1], re_cos_lo_reg} +
        {im_sin_lo_reg[LO_PROD_W-1], im_sin_lo_reg};
    sum_im_lo_reg <= {im_cos_lo_reg[LO_PROD_W-1], im_cos_lo_reg} -
        {re_sin_lo_reg[LO_PROD_W-1], re_sin_lo_reg};
  end

  // recombine. The low LO_W bits of the lower sum lie below the rounding point
  // and never carry into it, so they are dropped.
  localparam KEEP_LSB = ROUND_SHIFT - 1 - LO_W;

  /* verilator lint_off UNUSEDSIGNAL */  // bits below the rounding point are dropped
  wire signed [UPPER_W-1:0] upper_re;
  wire signed [UPPER_W-1:0] upper_im;
  /* verilator lint_on UNUSEDSIGNAL */

  reg signed  [ HALF_W-1:0] half_re_reg;
  reg signed  [ HALF_W-1:0] half_im_reg;

  assign upper_re = {sum_re_hi_reg[HI_SUM_W-1], sum_re_hi_reg} +
      {{(UPPER_W - LO_SUM_W + LO_W) {sum_re_lo_reg[LO_SUM_W-1]}}, sum_re_lo_reg[LO_SUM_W-1:LO_W]};
  assign upper_im = {sum_im_hi_reg[HI_SUM_W-1], sum_im_hi_reg} +
      {{(UPPER_W - LO_SUM_W + LO_W) {sum_im_lo_reg[LO_SUM_W-1]}}, sum_im_lo_reg[LO_SUM_W-1:LO_W]};

  always @(posedge aclk) begin
    half_re_reg <= upper_re[UPPER_W-1:KEEP_LSB];
    half_im_reg <= upper_im[UPPER_W-1:KEEP_LSB];
  end

  // round half up: floor((floor(x / 2^14) + 1) / 2)
  /* verilator lint_off UNUSEDSIGNAL */  // the format table leaves only sign copies in the top bits
  wire signed [HALF_W-1:0] round_re;
  wire signed [HALF_W-1:0] round_im;
  /* verilator lint_on UNUSEDSIGNAL */

  reg signed  [ OUT_W-1:0] out_re_reg;
  reg signed  [ OUT_W-1:0] out_im_reg;

  assign round_re = half_re_reg + {{(HALF_W - 1) {1'b0}}, 1'b1};
  assign round_im = half_im_reg + {{(HALF_W - 1) {1'b0}}, 1'b1};

  always @(posedge aclk) begin
    out_re_reg <= round_re[OUT_W:1];
    out_im_reg <= round_im[OUT_W:1];
  end

  assign out_re = out_re_reg;
  assign out_im = out_im_reg;

endmodule
