module fi_cmul #(
    parameter A_W   = 16,
    parameter B_W   = 16,
    parameter OUT_W = 16,
    parameter SHIFT = 15
) (
    input  wire                    aclk,
    input  wire                    aresetn,
    input  wire                    in_valid,
    input  wire signed [  A_W-1:0] a_re,
    input  wire signed [  A_W-1:0] a_im,
    input  wire signed [  B_W-1:0] b_re,
    input  wire signed [  B_W-1:0] b_im,
    input  wire                    conj_b,
    output wire                    out_valid,
    output wire signed [OUT_W-1:0] p_re,
    output wire signed [OUT_W-1:0] p_im
);

  localparam PROD_W = A_W + B_W;
  localparam SUM_W = PROD_W + 1;
  localparam SCALED_W = SUM_W - SHIFT;

  // round half up
  localparam [SUM_W-1:0] ROUND = (SHIFT > 0) ? ({{(SUM_W - 1) {1'b0}}, 1'b1} << (SHIFT - 1)) : {SUM_W{1'b0}};
  localparam signed [SCALED_W-1:0] OUT_MAX = {
    {(SCALED_W - OUT_W + 1) {1'b0}}, {(OUT_W - 1) {1'b1}}
  };
  localparam signed [SCALED_W-1:0] OUT_MIN = ~OUT_MAX;

  // products
  reg                        valid_1_reg;
  reg                        conj_1_reg;
  reg signed  [  PROD_W-1:0] re_re_reg;
  reg signed  [  PROD_W-1:0] im_im_reg;
  reg signed  [  PROD_W-1:0] re_im_reg;
  reg signed  [  PROD_W-1:0] im_re_reg;

  // sums
  reg                        valid_2_reg;
  reg signed  [   OUT_W-1:0] p_re_reg;
  reg signed  [   OUT_W-1:0] p_im_reg;

  wire signed [   SUM_W-1:0] sum_re;
  wire signed [   SUM_W-1:0] sum_im;
  /* verilator lint_off UNUSEDSIGNAL */  // the low SHIFT bits are rounded away
  wire signed [   SUM_W-1:0] round_re;
  wire signed [   SUM_W-1:0] round_im;
  /* verilator lint_on UNUSEDSIGNAL */
  wire signed [SCALED_W-1:0] scaled_re;
  wire signed [SCALED_W-1:0] scaled_im;

  always @(posedge aclk) begin
    re_re_reg  <= a_re * b_re;
    im_im_reg  <= a_im * b_im;
    re_im_reg  <= a_re * b_im;
    im_re_reg  <= a_im * b_re;
    conj_1_reg <= conj_b;
  end

  assign sum_re = conj_1_reg ? (re_re_reg + im_im_reg) : (re_re_reg - im_im_reg);
  assign sum_im = conj_1_reg ? (im_re_reg - re_im_reg) : (im_re_reg + re_im_reg);
  assign round_re = sum_re + ROUND;
  assign round_im = sum_im + ROUND;
  assign scaled_re = round_re[SUM_W-1:SHIFT];
  assign scaled_im = round_im[SUM_W-1:SHIFT];

  always @(posedge aclk) begin
    if (scaled_re > OUT_MAX) begin
      p_re_reg <= OUT_MAX[OUT_W-1:0];
    end else if (scaled_re < OUT_MIN) begin
      p_re_reg <= OUT_MIN[OUT_W-1:0];
    end else begin
      p_re_reg <= scaled_re[OUT_W-1:0];
    end

    if (scaled_im > OUT_MAX) begin
      p_im_reg <= OUT_MAX[OUT_W-1:0];
    end else if (scaled_im < OUT_MIN) begin
      p_im_reg <= OUT_MIN[OUT_W-1:0];
    end else begin
      p_im_reg <= scaled_im[OUT_W-1:0];
    end
  end

  always @(posedge aclk) begin
    if (!aresetn) begin
      valid_1_reg <= 1'b0;
      valid_2_reg <= 1'b0;
    end else begin
      valid_1_reg <= in_valid;
      valid_2_reg <= valid_1_reg;
    end
  end

  assign out_valid = valid_2_reg;
  assign p_re = p_re_reg;
  assign p_im = p_im_reg;

endmodule
