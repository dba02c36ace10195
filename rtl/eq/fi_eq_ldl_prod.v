module fi_eq_ldl_prod #(
    parameter OUT_W  = 34,
    parameter CONJ   = 1,
    parameter OFFSET = 16
) (
    input  wire                      aclk,
    input  wire        [   2*16-1:0] in_l,
    input  wire signed [       11:0] in_l_exp,
    input  wire        [   2*16-1:0] in_o,
    input  wire signed [       11:0] in_o_exp,
    output wire        [2*OUT_W-1:0] out_term
);

  localparam MANT_W = 16;
  localparam SH_W = 8;

  wire signed [MANT_W-1:0] l_re;
  wire signed [MANT_W-1:0] l_im;
  wire signed [MANT_W-1:0] o_re;
  wire signed [MANT_W-1:0] o_im;

  assign l_re = in_l[0+:MANT_W];
  assign l_im = in_l[MANT_W+:MANT_W];
  assign o_re = in_o[0+:MANT_W];
  assign o_im = in_o[MANT_W+:MANT_W];

  /* verilator lint_off UNUSEDSIGNAL */  // the alignment shift is taken modulo 2^8
  wire unused_exp;
  /* verilator lint_on UNUSEDSIGNAL */
  assign unused_exp = ^{in_l_exp[11:SH_W], in_o_exp[11:SH_W]};

  reg signed [2*MANT_W-1:0] rr_reg;
  reg signed [2*MANT_W-1:0] ii_reg;
  reg signed [2*MANT_W-1:0] ri_reg;
  reg signed [2*MANT_W-1:0] ir_reg;
  reg signed [SH_W-1:0] shift_1_reg;

  always @(posedge aclk) begin
    rr_reg      <= l_re * o_re;
    ii_reg      <= l_im * o_im;
    ri_reg      <= l_re * o_im;
    ir_reg      <= l_im * o_re;
    shift_1_reg <= in_l_exp[SH_W-1:0] + in_o_exp[SH_W-1:0] + OFFSET[SH_W-1:0];
  end

  // L conj(o) for the Schur update, L o for the inverse factor
  reg signed [2*MANT_W:0] p_re_reg;
  reg signed [2*MANT_W:0] p_im_reg;
  reg signed [  SH_W-1:0] shift_2_reg;

  always @(posedge aclk) begin
    if (CONJ != 0) begin
      p_re_reg <= rr_reg + ii_reg;
      p_im_reg <= ir_reg - ri_reg;
    end else begin
      p_re_reg <= rr_reg - ii_reg;
      p_im_reg <= ir_reg + ri_reg;
    end
    shift_2_reg <= shift_1_reg;
  end

  wire signed [OUT_W-1:0] a_re;
  wire signed [OUT_W-1:0] a_im;

  fi_eq_shsat #(
      .IN_W (2 * MANT_W + 1),
      .OUT_W(OUT_W),
      .SH_W (SH_W)
  ) u_align_re (
      .in_data (p_re_reg),
      .shift   (shift_2_reg),
      .out_data(a_re)
  );

  fi_eq_shsat #(
      .IN_W (2 * MANT_W + 1),
      .OUT_W(OUT_W),
      .SH_W (SH_W)
  ) u_align_im (
      .in_data (p_im_reg),
      .shift   (shift_2_reg),
      .out_data(a_im)
  );

  reg signed [OUT_W-1:0] a_re_reg;
  reg signed [OUT_W-1:0] a_im_reg;

  always @(posedge aclk) begin
    a_re_reg <= a_re;
    a_im_reg <= a_im;
  end

  assign out_term = {a_im_reg, a_re_reg};

endmodule
