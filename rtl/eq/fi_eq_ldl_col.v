module fi_eq_ldl_col (
    input  wire                   aclk,
    input  wire                   aresetn,
    input  wire        [2*34-1:0] in_s,
    input  wire        [    15:0] piv_recip,
    input  wire signed [    11:0] piv_exp,
    output wire        [2*16-1:0] out_oper,
    output wire signed [    11:0] out_oper_exp,
    output wire        [2*16-1:0] out_l,
    output wire signed [    11:0] out_l_exp,
    output wire        [2*32-1:0] out_xcol
);

  localparam S_W = 34;
  localparam X_W = 32;
  localparam MANT_W = 16;
  localparam EXP_W = 12;
  localparam SH_W = 8;
  localparam PIV_LAT = 7;
  localparam NORM_LAT = 2;

  // operand of the column, truncated to 16 bits
  wire [2*MANT_W-1:0] oper_norm;
  wire signed [7:0] oper_delta;
  wire [2*MANT_W-1:0] oper_piv;
  wire signed [EXP_W-1:0] oper_exp_piv;

  fi_eq_bnorm #(
      .N    (2),
      .W    (S_W),
      .TRUNC(1)
  ) u_oper (
      .aclk     (aclk),
      .in_data  (in_s),
      .out_data (oper_norm),
      .out_delta(oper_delta)
  );

  fi_eq_dline #(
      .W(2 * MANT_W + EXP_W),
      .N(PIV_LAT - NORM_LAT)
  ) u_oper_wait (
      .aclk    (aclk),
      .aresetn (aresetn),
      .in_data ({{{(EXP_W - 8) {oper_delta[7]}}, oper_delta} - 12'sd16, oper_norm}),
      .out_data({oper_exp_piv, oper_piv})
  );

  // operand times pivot reciprocal
  reg signed [2*MANT_W:0] lmul_re_reg;
  reg signed [2*MANT_W:0] lmul_im_reg;
  reg signed [EXP_W-1:0] lexp_mul_reg;
  reg [2*MANT_W-1:0] oper_mul_reg;
  reg signed [EXP_W-1:0] oper_exp_mul_reg;

  always @(posedge aclk) begin
    lmul_re_reg      <= $signed(oper_piv[0+:MANT_W]) * $signed({1'b0, piv_recip});
    lmul_im_reg      <= $signed(oper_piv[MANT_W+:MANT_W]) * $signed({1'b0, piv_recip});
    lexp_mul_reg     <= oper_exp_piv + piv_exp + 12'sd15;
    oper_mul_reg     <= oper_piv;
    oper_exp_mul_reg <= oper_exp_piv;
  end

  wire signed [2*MANT_W+1:0] lround_re;
  wire signed [2*MANT_W+1:0] lround_im;
  /* verilator lint_off UNUSEDSIGNAL */  // the low bits are rounded away
  wire signed [2*MANT_W+1:0] lscale_re;
  wire signed [2*MANT_W+1:0] lscale_im;
  /* verilator lint_on UNUSEDSIGNAL */

  assign lround_re = {lmul_re_reg[2*MANT_W], lmul_re_reg} + 34'sd16384;
  assign lround_im = {lmul_im_reg[2*MANT_W], lmul_im_reg} + 34'sd16384;
  assign lscale_re = lround_re >>> 15;
  assign lscale_im = lround_im >>> 15;

  reg signed [MANT_W-1:0] l_re_reg;
  reg signed [MANT_W-1:0] l_im_reg;
  reg signed [EXP_W-1:0] lexp_reg;
  reg [2*MANT_W-1:0] oper_reg;
  reg signed [EXP_W-1:0] oper_exp_reg;

  always @(posedge aclk) begin
    if (lscale_re > 34'sd32767) begin
      l_re_reg <= 16'sh7fff;
    end else if (lscale_re < -34'sd32768) begin
      l_re_reg <= -16'sh8000;
    end else begin
      l_re_reg <= lscale_re[MANT_W-1:0];
    end
    if (lscale_im > 34'sd32767) begin
      l_im_reg <= 16'sh7fff;
    end else if (lscale_im < -34'sd32768) begin
      l_im_reg <= -16'sh8000;
    end else begin
      l_im_reg <= lscale_im[MANT_W-1:0];
    end
    lexp_reg     <= lexp_mul_reg;
    oper_reg     <= oper_mul_reg;
    oper_exp_reg <= oper_exp_mul_reg;
  end

  assign out_oper     = oper_reg;
  assign out_oper_exp = oper_exp_reg;
  assign out_l        = {l_im_reg, l_re_reg};
  assign out_l_exp    = lexp_reg;

  // new column of the inverse factor, X[i][k] = -L[i]
  wire signed [ X_W-1:0] xcol_re;
  wire signed [ X_W-1:0] xcol_im;
  wire signed [SH_W-1:0] xcol_shift;

  assign xcol_shift = lexp_reg[SH_W-1:0] + 8'sd22;

  fi_eq_shsat #(
      .IN_W (MANT_W),
      .OUT_W(X_W),
      .SH_W (SH_W)
  ) u_xcol_re (
      .in_data (l_re_reg),
      .shift   (xcol_shift),
      .out_data(xcol_re)
  );

  fi_eq_shsat #(
      .IN_W (MANT_W),
      .OUT_W(X_W),
      .SH_W (SH_W)
  ) u_xcol_im (
      .in_data (l_im_reg),
      .shift   (xcol_shift),
      .out_data(xcol_im)
  );

  reg signed [X_W-1:0] xcol_re_1_reg;
  reg signed [X_W-1:0] xcol_im_1_reg;
  reg signed [X_W-1:0] xcol_re_2_reg;
  reg signed [X_W-1:0] xcol_im_2_reg;
  reg signed [X_W-1:0] xcol_re_3_reg;
  reg signed [X_W-1:0] xcol_im_3_reg;

  always @(posedge aclk) begin
    xcol_re_1_reg <= xcol_re;
    xcol_im_1_reg <= xcol_im;
    xcol_re_2_reg <= (xcol_re_1_reg == -32'sh80000000) ? 32'sh7fffffff : -xcol_re_1_reg;
    xcol_im_2_reg <= (xcol_im_1_reg == -32'sh80000000) ? 32'sh7fffffff : -xcol_im_1_reg;
    xcol_re_3_reg <= xcol_re_2_reg;
    xcol_im_3_reg <= xcol_im_2_reg;
  end

  assign out_xcol = {xcol_im_3_reg, xcol_re_3_reg};

endmodule
