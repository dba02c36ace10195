module fi_eq_ldl_step #(
    parameter K = 0
) (
    input  wire                   aclk,
    input  wire                   aresetn,
    input  wire                   in_valid,
    input  wire        [4*34-1:0] in_diag,
    input  wire        [6*68-1:0] in_off,
    input  wire        [6*64-1:0] in_x,
    input  wire signed [    33:0] in_floor,
    output wire                   out_valid,
    output wire        [4*34-1:0] out_diag,
    output wire        [6*68-1:0] out_off,
    output wire        [6*64-1:0] out_x,
    output wire signed [    33:0] out_floor,
    output wire        [    15:0] out_recip,
    output wire signed [    11:0] out_exp,
    output wire                   out_clamp
);

  localparam S_W = 34;
  localparam X_W = 32;
  localparam MANT_W = 16;
  localparam EXP_W = 12;
  localparam SH_W = 8;
  localparam STATE_W = 4 * S_W + 6 * 2 * S_W + 6 * 2 * X_W;
  localparam PIV_LAT = 7;
  localparam NORM_LAT = 2;
  localparam STEP_LAT = 13;
  localparam SUB_AT = 12;
  localparam PROD_AT = 9;

  function automatic integer off_index;
    input integer row;
    input integer col;
    begin
      off_index = row - 1 + ((col == 0) ? 0 : col + 1);
    end
  endfunction

  // pivot reciprocal
  wire                     piv_valid;
  wire        [MANT_W-1:0] piv_recip;
  wire signed [ EXP_W-1:0] piv_exp;
  wire                     piv_clamp;

  fi_eq_piv u_piv (
      .aclk     (aclk),
      .aresetn  (aresetn),
      .in_valid (in_valid),
      .in_pivot (in_diag[K*S_W+:S_W]),
      .in_floor (in_floor),
      .out_valid(piv_valid),
      .out_recip(piv_recip),
      .out_exp  (piv_exp),
      .out_clamp(piv_clamp)
  );

  fi_eq_dline #(
      .W(MANT_W + EXP_W + 1),
      .N(STEP_LAT - PIV_LAT)
  ) u_piv_out (
      .aclk    (aclk),
      .aresetn (aresetn),
      .in_data ({piv_clamp, piv_exp, piv_recip}),
      .out_data({out_clamp, out_exp, out_recip})
  );

  fi_eq_vpipe #(
      .N(STEP_LAT - PIV_LAT)
  ) u_valid (
      .aclk     (aclk),
      .aresetn  (aresetn),
      .in_valid (piv_valid),
      .out_valid(out_valid)
  );

  fi_eq_dline #(
      .W(S_W),
      .N(STEP_LAT)
  ) u_floor (
      .aclk    (aclk),
      .aresetn (aresetn),
      .in_data (in_floor),
      .out_data(out_floor)
  );

  // state carried to the subtract stage
  wire [STATE_W-1:0] state_sub;
  wire [  4*S_W-1:0] diag_sub;
  wire [6*2*S_W-1:0] off_sub;
  wire [6*2*X_W-1:0] x_sub;

  fi_eq_dline #(
      .W(STATE_W),
      .N(SUB_AT)
  ) u_state (
      .aclk    (aclk),
      .aresetn (aresetn),
      .in_data ({in_x, in_off, in_diag}),
      .out_data(state_sub)
  );

  assign diag_sub = state_sub[0+:4*S_W];
  assign off_sub  = state_sub[4*S_W+:6*2*S_W];
  assign x_sub    = state_sub[4*S_W+6*2*S_W+:6*2*X_W];

  reg [  4*S_W-1:0] diag_out_reg;
  reg [6*2*S_W-1:0] off_out_reg;
  reg [6*2*X_W-1:0] x_out_reg;

  assign out_diag = diag_out_reg;
  assign out_off  = off_out_reg;
  assign out_x    = x_out_reg;

  // column operands, column factor and the new inverse-factor column, rows
  // above K only
  /* verilator lint_off UNUSEDSIGNAL */  // rows at or above K carry nothing
  wire [4*2*MANT_W-1:0] oper_prod;
  wire [4*EXP_W-1:0] oper_exp_prod;
  wire [4*2*MANT_W-1:0] lcol_prod;
  wire [4*EXP_W-1:0] lcol_exp_prod;
  wire [4*2*X_W-1:0] xcol_sub;
  /* verilator lint_on UNUSEDSIGNAL */

  genvar i;
  genvar j;
  generate
    for (i = 0; i < 4; i = i + 1) begin : g_row
      if (i > K) begin : g_active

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
            .in_data  (in_off[off_index(i, K)*2*S_W+:2*S_W]),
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
        reg signed [EXP_W-1:0] lexp_8_reg;
        reg [2*MANT_W-1:0] oper_8_reg;
        reg signed [EXP_W-1:0] oper_exp_8_reg;

        always @(posedge aclk) begin
          lmul_re_reg    <= $signed(oper_piv[0+:MANT_W]) * $signed({1'b0, piv_recip});
          lmul_im_reg    <= $signed(oper_piv[MANT_W+:MANT_W]) * $signed({1'b0, piv_recip});
          lexp_8_reg     <= oper_exp_piv + piv_exp + 12'sd15;
          oper_8_reg     <= oper_piv;
          oper_exp_8_reg <= oper_exp_piv;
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
        reg signed [EXP_W-1:0] lexp_9_reg;
        reg [2*MANT_W-1:0] oper_9_reg;
        reg signed [EXP_W-1:0] oper_exp_9_reg;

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
          lexp_9_reg     <= lexp_8_reg;
          oper_9_reg     <= oper_8_reg;
          oper_exp_9_reg <= oper_exp_8_reg;
        end

        assign oper_prod[i*2*MANT_W+:2*MANT_W] = oper_9_reg;
        assign oper_exp_prod[i*EXP_W+:EXP_W]   = oper_exp_9_reg;
        assign lcol_prod[i*2*MANT_W+:2*MANT_W] = {l_im_reg, l_re_reg};
        assign lcol_exp_prod[i*EXP_W+:EXP_W]   = lexp_9_reg;

        // new column of the inverse factor, X[i][K] = -L[i]
        wire signed [ X_W-1:0] xcol_re;
        wire signed [ X_W-1:0] xcol_im;
        wire signed [SH_W-1:0] xcol_shift;

        assign xcol_shift = lexp_9_reg[SH_W-1:0] + 8'sd22;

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

        reg signed [X_W-1:0] xcol_re_10_reg;
        reg signed [X_W-1:0] xcol_im_10_reg;
        reg signed [X_W-1:0] xcol_re_11_reg;
        reg signed [X_W-1:0] xcol_im_11_reg;
        reg signed [X_W-1:0] xcol_re_12_reg;
        reg signed [X_W-1:0] xcol_im_12_reg;

        always @(posedge aclk) begin
          xcol_re_10_reg <= xcol_re;
          xcol_im_10_reg <= xcol_im;
          xcol_re_11_reg <= (xcol_re_10_reg == -32'sh80000000) ? 32'sh7fffffff : -xcol_re_10_reg;
          xcol_im_11_reg <= (xcol_im_10_reg == -32'sh80000000) ? 32'sh7fffffff : -xcol_im_10_reg;
          xcol_re_12_reg <= xcol_re_11_reg;
          xcol_im_12_reg <= xcol_im_11_reg;
        end

        assign xcol_sub[i*2*X_W+:2*X_W] = {xcol_im_12_reg, xcol_re_12_reg};

      end else begin : g_idle

        assign oper_prod[i*2*MANT_W+:2*MANT_W] = {(2 * MANT_W) {1'b0}};
        assign oper_exp_prod[i*EXP_W+:EXP_W]   = {EXP_W{1'b0}};
        assign lcol_prod[i*2*MANT_W+:2*MANT_W] = {(2 * MANT_W) {1'b0}};
        assign lcol_exp_prod[i*EXP_W+:EXP_W]   = {EXP_W{1'b0}};
        assign xcol_sub[i*2*X_W+:2*X_W]        = {(2 * X_W) {1'b0}};

      end
    end
  endgenerate

  // operands of row K of the inverse factor, columns below K only
  /* verilator lint_off UNUSEDSIGNAL */  // the first step has no such column
  wire [4*2*MANT_W-1:0] xoper_prod;
  wire [4*EXP_W-1:0] xoper_exp_prod;
  /* verilator lint_on UNUSEDSIGNAL */

  generate
    for (j = 0; j < 4; j = j + 1) begin : g_xoper
      if (j < K) begin : g_active

        wire [2*MANT_W-1:0] xoper_norm;
        wire signed [7:0] xoper_delta;

        fi_eq_bnorm #(
            .N    (2),
            .W    (X_W),
            .TRUNC(1)
        ) u_xoper (
            .aclk     (aclk),
            .in_data  (in_x[off_index(K, j)*2*X_W+:2*X_W]),
            .out_data (xoper_norm),
            .out_delta(xoper_delta)
        );

        fi_eq_dline #(
            .W(2 * MANT_W + EXP_W),
            .N(PROD_AT - NORM_LAT)
        ) u_xoper_wait (
            .aclk    (aclk),
            .aresetn (aresetn),
            .in_data ({{{(EXP_W - 8) {xoper_delta[7]}}, xoper_delta} - 12'sd22, xoper_norm}),
            .out_data({xoper_exp_prod[j*EXP_W+:EXP_W], xoper_prod[j*2*MANT_W+:2*MANT_W]})
        );

      end else begin : g_idle

        assign xoper_prod[j*2*MANT_W+:2*MANT_W] = {(2 * MANT_W) {1'b0}};
        assign xoper_exp_prod[j*EXP_W+:EXP_W]   = {EXP_W{1'b0}};

      end
    end
  endgenerate

  // schur update of the lower triangle, S[i][j] -= L[i] conj(o[j]) for K < j <= i
  generate
    for (i = 0; i < 4; i = i + 1) begin : g_srow
      for (j = 0; j <= i; j = j + 1) begin : g_scol
        if (j > K) begin : g_update

          wire signed [MANT_W-1:0] l_re;
          wire signed [MANT_W-1:0] l_im;
          wire signed [MANT_W-1:0] o_re;
          wire signed [MANT_W-1:0] o_im;

          assign l_re = lcol_prod[i*2*MANT_W+:MANT_W];
          assign l_im = lcol_prod[i*2*MANT_W+MANT_W+:MANT_W];
          assign o_re = oper_prod[j*2*MANT_W+:MANT_W];
          assign o_im = oper_prod[j*2*MANT_W+MANT_W+:MANT_W];

          reg signed [2*MANT_W-1:0] rr_reg;
          reg signed [2*MANT_W-1:0] ii_reg;
          reg signed [2*MANT_W-1:0] ri_reg;
          reg signed [2*MANT_W-1:0] ir_reg;
          reg signed [SH_W-1:0] shift_10_reg;

          always @(posedge aclk) begin
            rr_reg       <= l_re * o_re;
            ii_reg       <= l_im * o_im;
            ri_reg       <= l_re * o_im;
            ir_reg       <= l_im * o_re;
            shift_10_reg <= lcol_exp_prod[i*EXP_W+:SH_W] + oper_exp_prod[j*EXP_W+:SH_W] + 8'sd16;
          end

          reg signed [2*MANT_W:0] p_re_reg;
          reg signed [2*MANT_W:0] p_im_reg;
          reg signed [  SH_W-1:0] shift_11_reg;

          always @(posedge aclk) begin
            p_re_reg     <= rr_reg + ii_reg;
            p_im_reg     <= ir_reg - ri_reg;
            shift_11_reg <= shift_10_reg;
          end

          wire signed [S_W-1:0] a_re;
          wire signed [S_W-1:0] a_im;

          fi_eq_shsat #(
              .IN_W (2 * MANT_W + 1),
              .OUT_W(S_W),
              .SH_W (SH_W)
          ) u_align_re (
              .in_data (p_re_reg),
              .shift   (shift_11_reg),
              .out_data(a_re)
          );

          fi_eq_shsat #(
              .IN_W (2 * MANT_W + 1),
              .OUT_W(S_W),
              .SH_W (SH_W)
          ) u_align_im (
              .in_data (p_im_reg),
              .shift   (shift_11_reg),
              .out_data(a_im)
          );

          reg signed [S_W-1:0] a_re_reg;
          reg signed [S_W-1:0] a_im_reg;

          always @(posedge aclk) begin
            a_re_reg <= a_re;
            a_im_reg <= a_im;
          end

          wire signed [  S_W:0] d_re;
          wire signed [  S_W:0] d_im;
          reg signed  [S_W-1:0] d_re_sat;
          reg signed  [S_W-1:0] d_im_sat;

          if (i == j) begin : g_diag
            assign d_re = $signed(diag_sub[i*S_W+:S_W]) - a_re_reg;
            assign d_im = {(S_W + 1) {1'b0}};
          end else begin : g_off
            assign d_re = $signed(off_sub[off_index(i, j)*2*S_W+:S_W]) - a_re_reg;
            assign d_im = $signed(off_sub[off_index(i, j)*2*S_W+S_W+:S_W]) - a_im_reg;
          end

          always @(*) begin
            if (d_re > $signed({2'b00, {(S_W - 1) {1'b1}}})) begin
              d_re_sat = {1'b0, {(S_W - 1) {1'b1}}};
            end else if (d_re < $signed({2'b11, {(S_W - 1) {1'b0}}})) begin
              d_re_sat = {1'b1, {(S_W - 1) {1'b0}}};
            end else begin
              d_re_sat = d_re[S_W-1:0];
            end
            if (d_im > $signed({2'b00, {(S_W - 1) {1'b1}}})) begin
              d_im_sat = {1'b0, {(S_W - 1) {1'b1}}};
            end else if (d_im < $signed({2'b11, {(S_W - 1) {1'b0}}})) begin
              d_im_sat = {1'b1, {(S_W - 1) {1'b0}}};
            end else begin
              d_im_sat = d_im[S_W-1:0];
            end
          end

          if (i == j) begin : g_diag_out
            always @(posedge aclk) begin
              diag_out_reg[i*S_W+:S_W] <= d_re_sat;
            end
            /* verilator lint_off UNUSEDSIGNAL */  // the diagonal is real
            wire unused_im;
            /* verilator lint_on UNUSEDSIGNAL */
            assign unused_im = ^d_im_sat ^ ^a_im_reg;
          end else begin : g_off_out
            always @(posedge aclk) begin
              off_out_reg[off_index(i, j)*2*S_W+:2*S_W] <= {d_im_sat, d_re_sat};
            end
          end

        end else begin : g_keep

          if (i == j) begin : g_diag_out
            always @(posedge aclk) begin
              diag_out_reg[i*S_W+:S_W] <= diag_sub[i*S_W+:S_W];
            end
          end else begin : g_off_out
            always @(posedge aclk) begin
              off_out_reg[off_index(i, j)*2*S_W+:2*S_W] <= off_sub[off_index(i, j)*2*S_W+:2*S_W];
            end
          end

        end
      end
    end
  endgenerate

  // inverse factor, X[i][j] -= L[i] ox[j] for j < K < i, X[i][K] = -L[i]
  generate
    for (i = 1; i < 4; i = i + 1) begin : g_xrow
      for (j = 0; j < i; j = j + 1) begin : g_xcol
        if ((i > K) && (j < K)) begin : g_update

          wire signed [MANT_W-1:0] l_re;
          wire signed [MANT_W-1:0] l_im;
          wire signed [MANT_W-1:0] o_re;
          wire signed [MANT_W-1:0] o_im;

          assign l_re = lcol_prod[i*2*MANT_W+:MANT_W];
          assign l_im = lcol_prod[i*2*MANT_W+MANT_W+:MANT_W];
          assign o_re = xoper_prod[j*2*MANT_W+:MANT_W];
          assign o_im = xoper_prod[j*2*MANT_W+MANT_W+:MANT_W];

          reg signed [2*MANT_W-1:0] rr_reg;
          reg signed [2*MANT_W-1:0] ii_reg;
          reg signed [2*MANT_W-1:0] ri_reg;
          reg signed [2*MANT_W-1:0] ir_reg;
          reg signed [SH_W-1:0] shift_10_reg;

          always @(posedge aclk) begin
            rr_reg       <= l_re * o_re;
            ii_reg       <= l_im * o_im;
            ri_reg       <= l_re * o_im;
            ir_reg       <= l_im * o_re;
            shift_10_reg <= lcol_exp_prod[i*EXP_W+:SH_W] + xoper_exp_prod[j*EXP_W+:SH_W] + 8'sd22;
          end

          reg signed [2*MANT_W:0] p_re_reg;
          reg signed [2*MANT_W:0] p_im_reg;
          reg signed [  SH_W-1:0] shift_11_reg;

          always @(posedge aclk) begin
            p_re_reg     <= rr_reg - ii_reg;
            p_im_reg     <= ir_reg + ri_reg;
            shift_11_reg <= shift_10_reg;
          end

          wire signed [X_W-1:0] a_re;
          wire signed [X_W-1:0] a_im;

          fi_eq_shsat #(
              .IN_W (2 * MANT_W + 1),
              .OUT_W(X_W),
              .SH_W (SH_W)
          ) u_align_re (
              .in_data (p_re_reg),
              .shift   (shift_11_reg),
              .out_data(a_re)
          );

          fi_eq_shsat #(
              .IN_W (2 * MANT_W + 1),
              .OUT_W(X_W),
              .SH_W (SH_W)
          ) u_align_im (
              .in_data (p_im_reg),
              .shift   (shift_11_reg),
              .out_data(a_im)
          );

          reg signed [X_W-1:0] a_re_reg;
          reg signed [X_W-1:0] a_im_reg;

          always @(posedge aclk) begin
            a_re_reg <= a_re;
            a_im_reg <= a_im;
          end

          wire signed [X_W:0] d_re;
          wire signed [X_W:0] d_im;

          assign d_re = $signed(x_sub[off_index(i, j)*2*X_W+:X_W]) - a_re_reg;
          assign d_im = $signed(x_sub[off_index(i, j)*2*X_W+X_W+:X_W]) - a_im_reg;

          always @(posedge aclk) begin
            if (d_re > 33'sh0_7fff_ffff) begin
              x_out_reg[off_index(i, j)*2*X_W+:X_W] <= 32'sh7fff_ffff;
            end else if (d_re < -33'sh0_8000_0000) begin
              x_out_reg[off_index(i, j)*2*X_W+:X_W] <= -32'sh8000_0000;
            end else begin
              x_out_reg[off_index(i, j)*2*X_W+:X_W] <= d_re[X_W-1:0];
            end
            if (d_im > 33'sh0_7fff_ffff) begin
              x_out_reg[off_index(i, j)*2*X_W+X_W+:X_W] <= 32'sh7fff_ffff;
            end else if (d_im < -33'sh0_8000_0000) begin
              x_out_reg[off_index(i, j)*2*X_W+X_W+:X_W] <= -32'sh8000_0000;
            end else begin
              x_out_reg[off_index(i, j)*2*X_W+X_W+:X_W] <= d_im[X_W-1:0];
            end
          end

        end else if (j == K) begin : g_new

          always @(posedge aclk) begin
            x_out_reg[off_index(i, j)*2*X_W+:2*X_W] <= xcol_sub[i*2*X_W+:2*X_W];
          end

        end else begin : g_keep

          always @(posedge aclk) begin
            x_out_reg[off_index(i, j)*2*X_W+:2*X_W] <= x_sub[off_index(i, j)*2*X_W+:2*X_W];
          end

        end
      end
    end
  endgenerate

endmodule
