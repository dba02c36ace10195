`include "fi_eq_fields.vh"

module fi_eq_fac (
    input  wire                            aclk,
    input  wire                            aresetn,
    input  wire                            in_valid,
    input  wire        [`FI_COV_REC_W-1:0] in_cov,
    input  wire                            in_irc,
    input  wire signed [              5:0] in_yexp,
    output wire                            out_valid,
    output wire        [  `FI_EQFAC_W-1:0] out_fac
);

  localparam MANT_W = 16;
  localparam EXP_W = 12;
  localparam SET_W = 17;
  localparam NSET = 16;
  localparam X_W = 32;
  localparam S_W = 34;
  localparam LDL_LAT = 47;
  localparam NORM_LAT = 2;
  localparam FLOOR_SHIFT = 2;
  localparam SH_W = 6;
  localparam signed [EXP_W-1:0] ZERO_EXP = -12'sd64;
  localparam [MANT_W-1:0] ZERO_DIAG = 16'h4000;
  localparam signed [EXP_W-1:0] QFLOOR_BASE = 12'sd14;
  localparam signed [EXP_W-1:0] QFLOOR_TOP = 12'sd30;
  localparam signed [EXP_W-1:0] QFLOOR_CAP = 12'sd46;
  localparam signed [EXP_W-1:0] QFLOOR_REXP = -12'sd16;
  localparam [SH_W-1:0] QFLOOR_SHIFT_MAX = 6'd16;

  // record fields
  wire [MANT_W-1:0] field[0:15];
  wire signed [5:0] rec_exp;
  wire [MANT_W-1:0] noise_var;

  genvar n;
  generate
    for (n = 0; n < 16; n = n + 1) begin : g_field
      assign field[n] = in_cov[n*MANT_W+:MANT_W];
    end
  endgenerate

  assign rec_exp   = in_cov[`FI_COV_W+:6];
  assign noise_var = in_cov[`FI_COV_W+6+:MANT_W];

  // stage 1: covariance or noise variance, lower terms are the conjugates
  reg                         valid_1_reg;
  reg        [NSET*SET_W-1:0] set_1_reg;
  reg                         zero_1_reg;
  reg signed [     EXP_W-1:0] exp_1_reg;
  reg signed [     EXP_W-1:0] yexp2_1_reg;

  reg        [NSET*SET_W-1:0] set_next;
  reg        [           3:0] diag_nonzero;


  always @(*) begin : set_next_loop
    integer k;
    set_next     = {(NSET * SET_W) {1'b0}};
    diag_nonzero = 4'd0;
    for (k = 0; k < 4; k = k + 1) begin
      if (in_irc) begin
        if (!field[k][MANT_W-1]) begin
          set_next[k*SET_W+:SET_W] = {1'b0, field[k]};
        end
      end else begin
        set_next[k*SET_W+:SET_W] = {1'b0, noise_var};
      end
      diag_nonzero[k] = |set_next[k*SET_W+:SET_W];
    end
    if (in_irc) begin
      for (k = 0; k < 6; k = k + 1) begin
        set_next[(4+2*k)*SET_W+:SET_W] = {field[4+2*k][MANT_W-1], field[4+2*k]};
        set_next[(5+2*k)*SET_W+:SET_W] = -{field[5+2*k][MANT_W-1], field[5+2*k]};
      end
    end
  end

  always @(posedge aclk) begin
    set_1_reg   <= set_next;
    zero_1_reg  <= ~|diag_nonzero;
    exp_1_reg   <= {{(EXP_W - 6) {rec_exp[5]}}, rec_exp};
    yexp2_1_reg <= {{(EXP_W - 7) {in_yexp[5]}}, in_yexp, 1'b0};
  end

  // stages 2 and 3: block normalization
  wire [NSET*MANT_W-1:0] set_norm;
  wire signed [7:0] set_delta;

  fi_eq_bnorm #(
      .N    (NSET),
      .W    (SET_W),
      .TRUNC(0)
  ) u_norm (
      .aclk     (aclk),
      .in_data  (set_1_reg),
      .out_data (set_norm),
      .out_delta(set_delta)
  );

  // The floor is the power of half an LSB of the page word, 2^(2 ey - 2), in
  // the core's units: 2^fe with fe = 2 ey + 14 - eR. Its exponent is formed
  // beside the normalization.
  reg                    zero_2_reg;
  reg signed [EXP_W-1:0] exp_2_reg;
  reg signed [EXP_W-1:0] qexp_2_reg;
  reg signed [EXP_W-1:0] qzero_2_reg;
  reg signed [EXP_W-1:0] qrexp_2_reg;
  reg                    zero_3_reg;
  reg signed [EXP_W-1:0] exp_3_reg;
  reg signed [EXP_W-1:0] qexp_3_reg;
  reg signed [EXP_W-1:0] qzero_3_reg;
  reg signed [EXP_W-1:0] qrexp_3_reg;

  always @(posedge aclk) begin
    zero_2_reg  <= zero_1_reg;
    exp_2_reg   <= exp_1_reg;
    qexp_2_reg  <= yexp2_1_reg + QFLOOR_BASE - exp_1_reg;
    qzero_2_reg <= yexp2_1_reg + QFLOOR_BASE - ZERO_EXP;
    qrexp_2_reg <= yexp2_1_reg + QFLOOR_REXP;
    zero_3_reg  <= zero_2_reg;
    exp_3_reg   <= exp_2_reg;
    qexp_3_reg  <= qexp_2_reg;
    qzero_3_reg <= qzero_2_reg;
    qrexp_3_reg <= qrexp_2_reg;
  end

  // stage 4: zero covariance, exponents of R and of the floor
  reg                         valid_4_reg;
  reg         [ 4*MANT_W-1:0] diag_4_reg;
  reg         [12*MANT_W-1:0] off_4_reg;
  reg signed  [    EXP_W-1:0] rexp_4_reg;
  reg signed  [    EXP_W-1:0] qexp_4_reg;
  reg signed  [    EXP_W-1:0] qrexp_4_reg;

  wire signed [    EXP_W-1:0] delta_wide;

  assign delta_wide = {{(EXP_W - 8) {set_delta[7]}}, set_delta};

  always @(posedge aclk) begin
    if (zero_3_reg) begin
      diag_4_reg <= {4{ZERO_DIAG}};
      off_4_reg  <= {(12 * MANT_W) {1'b0}};
      rexp_4_reg <= ZERO_EXP;
      qexp_4_reg <= qzero_3_reg;
    end else begin
      diag_4_reg <= set_norm[0+:4*MANT_W];
      off_4_reg  <= set_norm[4*MANT_W+:12*MANT_W];
      rexp_4_reg <= exp_3_reg + delta_wide;
      qexp_4_reg <= qexp_3_reg - delta_wide;
    end
    qrexp_4_reg <= qrexp_3_reg;
  end

  // stage 5: an R under the floor is shifted down so that the floor is 2^30
  reg                        valid_5_reg;
  reg        [ 4*MANT_W-1:0] diag_5_reg;
  reg        [12*MANT_W-1:0] off_5_reg;
  reg signed [    EXP_W-1:0] rexp_5_reg;
  reg signed [    EXP_W-1:0] qexp_5_reg;
  reg signed [     SH_W-1:0] down_5_reg;

  wire       [     SH_W-1:0] excess;

  assign excess = qexp_4_reg[SH_W-1:0] - QFLOOR_TOP[SH_W-1:0];

  always @(posedge aclk) begin
    diag_5_reg <= diag_4_reg;
    off_5_reg  <= off_4_reg;
    if (qexp_4_reg > QFLOOR_TOP) begin
      rexp_5_reg <= qrexp_4_reg;
      qexp_5_reg <= QFLOOR_TOP;
      if (qexp_4_reg > QFLOOR_CAP) begin
        down_5_reg <= -$signed(QFLOOR_SHIFT_MAX);
      end else begin
        down_5_reg <= -$signed(excess);
      end
    end else begin
      rexp_5_reg <= rexp_4_reg;
      qexp_5_reg <= qexp_4_reg;
      down_5_reg <= {SH_W{1'b0}};
    end
  end

  // stage 6: R shifted, floor term decoded
  reg                        valid_6_reg;
  reg        [ 4*MANT_W-1:0] diag_6_reg;
  reg        [12*MANT_W-1:0] off_6_reg;
  reg signed [    EXP_W-1:0] rexp_6_reg;
  reg        [      S_W-1:0] qfloor_6_reg;

  genvar m;
  generate
    for (m = 0; m < NSET; m = m + 1) begin : g_down

      wire signed [MANT_W-1:0] member_down;

      if (m < 4) begin : g_diag
        fi_eq_shsat #(
            .IN_W (MANT_W),
            .OUT_W(MANT_W),
            .SH_W (SH_W)
        ) u_shift (
            .in_data (diag_5_reg[m*MANT_W+:MANT_W]),
            .shift   (down_5_reg),
            .out_data(member_down)
        );

        always @(posedge aclk) begin
          diag_6_reg[m*MANT_W+:MANT_W] <= member_down;
        end
      end else begin : g_off
        fi_eq_shsat #(
            .IN_W (MANT_W),
            .OUT_W(MANT_W),
            .SH_W (SH_W)
        ) u_shift (
            .in_data (off_5_reg[(m-4)*MANT_W+:MANT_W]),
            .shift   (down_5_reg),
            .out_data(member_down)
        );

        always @(posedge aclk) begin
          off_6_reg[(m-4)*MANT_W+:MANT_W] <= member_down;
        end
      end

    end
  endgenerate

  always @(posedge aclk) begin
    rexp_6_reg <= rexp_5_reg;
    if (qexp_5_reg[EXP_W-1]) begin
      qfloor_6_reg <= {{(S_W - 1) {1'b0}}, 1'b1};
    end else begin
      qfloor_6_reg <= {{(S_W - 1) {1'b0}}, 1'b1} << qexp_5_reg[4:0];
    end
  end

  // stages 7 and 8: trace
  reg                        valid_7_reg;
  reg        [ 4*MANT_W-1:0] diag_7_reg;
  reg        [12*MANT_W-1:0] off_7_reg;
  reg signed [    EXP_W-1:0] rexp_7_reg;
  reg        [      S_W-1:0] qfloor_7_reg;
  reg        [     MANT_W:0] pair_7_reg   [0:1];
  reg                        valid_8_reg;
  reg        [ 4*MANT_W-1:0] diag_8_reg;
  reg        [12*MANT_W-1:0] off_8_reg;
  reg signed [    EXP_W-1:0] rexp_8_reg;
  reg        [      S_W-1:0] qfloor_8_reg;
  reg        [   MANT_W+1:0] trace_8_reg;

  always @(posedge aclk) begin
    diag_7_reg    <= diag_6_reg;
    off_7_reg     <= off_6_reg;
    rexp_7_reg    <= rexp_6_reg;
    qfloor_7_reg  <= qfloor_6_reg;
    pair_7_reg[0] <= {1'b0, diag_6_reg[0*MANT_W+:MANT_W]} + {1'b0, diag_6_reg[1*MANT_W+:MANT_W]};
    pair_7_reg[1] <= {1'b0, diag_6_reg[2*MANT_W+:MANT_W]} + {1'b0, diag_6_reg[3*MANT_W+:MANT_W]};
    diag_8_reg    <= diag_7_reg;
    off_8_reg     <= off_7_reg;
    rexp_8_reg    <= rexp_7_reg;
    qfloor_8_reg  <= qfloor_7_reg;
    trace_8_reg   <= {1'b0, pair_7_reg[0]} + {1'b0, pair_7_reg[1]};
  end

  // stage 9: floor, the larger of the trace term and the quantization term
  reg                        valid_9_reg;
  reg        [ 4*MANT_W-1:0] diag_9_reg;
  reg        [12*MANT_W-1:0] off_9_reg;
  reg signed [    EXP_W-1:0] rexp_9_reg;
  reg signed [      S_W-1:0] floor_9_reg;

  wire       [      S_W-1:0] trace_floor;

  assign trace_floor = {
    {(S_W - MANT_W - 2 - FLOOR_SHIFT) {1'b0}}, trace_8_reg, {FLOOR_SHIFT{1'b0}}
  };

  always @(posedge aclk) begin
    diag_9_reg  <= diag_8_reg;
    off_9_reg   <= off_8_reg;
    rexp_9_reg  <= rexp_8_reg;
    floor_9_reg <= (trace_floor > qfloor_8_reg) ? trace_floor : qfloor_8_reg;
  end

  // row 3 of R goes to the core one cycle after the rest
  reg  [3*2*MANT_W-1:0] row3_10_reg;
  wire [3*2*MANT_W-1:0] ldl_off;

  always @(posedge aclk) begin
    row3_10_reg <= {
      off_9_reg[5*2*MANT_W+:2*MANT_W],
      off_9_reg[4*2*MANT_W+:2*MANT_W],
      off_9_reg[2*2*MANT_W+:2*MANT_W]
    };
  end

  assign ldl_off = valid_9_reg ? {
    off_9_reg[3*2*MANT_W+:2*MANT_W], off_9_reg[1*2*MANT_W+:2*MANT_W], off_9_reg[0*2*MANT_W+:2*MANT_W]
  } : row3_10_reg;

  // factorization
  wire                       ldl_valid;
  wire        [4*MANT_W-1:0] ldl_recip;
  wire        [ 4*EXP_W-1:0] ldl_exp;
  /* verilator lint_off UNUSEDSIGNAL */  // the covariance pivots are never reported
  wire        [         3:0] ldl_clamp;
  /* verilator lint_on UNUSEDSIGNAL */
  wire        [ 6*2*X_W-1:0] ldl_x;
  wire signed [   EXP_W-1:0] rexp_ldl;

  fi_eq_ldl u_ldl (
      .aclk     (aclk),
      .aresetn  (aresetn),
      .in_valid (valid_9_reg),
      .in_four  (1'b1),
      .in_diag  (diag_9_reg),
      .in_off   (ldl_off),
      .in_floor (floor_9_reg),
      .out_valid(ldl_valid),
      .out_recip(ldl_recip),
      .out_exp  (ldl_exp),
      .out_clamp(ldl_clamp),
      .out_x    (ldl_x)
  );

  fi_eq_dline #(
      .W(EXP_W),
      .N(LDL_LAT)
  ) u_ldl_side (
      .aclk    (aclk),
      .aresetn (aresetn),
      .in_data (rexp_9_reg),
      .out_data(rexp_ldl)
  );

  // stage 10: split every reciprocal exponent into an even row shift and a parity
  reg                       valid_10_reg;
  reg        [ 6*2*X_W-1:0] x_10_reg;
  reg        [4*MANT_W-1:0] recip_10_reg;
  reg        [         3:0] parity_10_reg;
  reg signed [   EXP_W-1:0] smax_10_reg;
  reg signed [   EXP_W-1:0] lag_10_reg    [0:3];
  reg signed [   EXP_W-1:0] rexp_10_reg;

  reg signed [   EXP_W-1:0] row_shift     [0:3];
  reg signed [   EXP_W-1:0] row_max;

  always @(*) begin : row_shift_loop
    integer k;
    for (k = 0; k < 4; k = k + 1) begin
      row_shift[k] = $signed(ldl_exp[k*EXP_W+:EXP_W]) >>> 1;
    end
    row_max = row_shift[0];
    for (k = 1; k < 4; k = k + 1) begin
      if (row_shift[k] > row_max) begin
        row_max = row_shift[k];
      end
    end
  end

  always @(posedge aclk) begin : x_loop
    integer k;
    x_10_reg     <= ldl_x;
    recip_10_reg <= ldl_recip;
    smax_10_reg  <= row_max;
    rexp_10_reg  <= rexp_ldl;
    for (k = 0; k < 4; k = k + 1) begin
      parity_10_reg[k] <= ldl_exp[k*EXP_W];
      lag_10_reg[k]    <= row_shift[k] - row_max;
    end
  end

  // stage 11: rows aligned to the largest shift
  reg                       valid_11_reg;
  reg        [NSET*X_W-1:0] tset_11_reg;
  reg        [4*MANT_W-1:0] recip_11_reg;
  reg        [         3:0] parity_11_reg;
  reg signed [   EXP_W-1:0] smax_11_reg;
  reg signed [   EXP_W-1:0] rexp_11_reg;

  function automatic integer off_index;
    input integer row;
    input integer col;
    begin
      off_index = row - 1 + ((col == 0) ? 0 : col + 1);
    end
  endfunction

  genvar r;
  genvar c;
  generate
    for (r = 0; r < 4; r = r + 1) begin : g_trow

      wire signed [X_W-1:0] diag_aligned;

      fi_eq_shsat #(
          .IN_W (X_W),
          .OUT_W(X_W),
          .SH_W (EXP_W)
      ) u_diag (
          .in_data (32'sh0040_0000),
          .shift   (lag_10_reg[r]),
          .out_data(diag_aligned)
      );

      always @(posedge aclk) begin
        tset_11_reg[r*X_W+:X_W] <= diag_aligned;
      end

      for (c = 0; c < r; c = c + 1) begin : g_tcol

        wire signed [X_W-1:0] re_aligned;
        wire signed [X_W-1:0] im_aligned;

        fi_eq_shsat #(
            .IN_W (X_W),
            .OUT_W(X_W),
            .SH_W (EXP_W)
        ) u_re (
            .in_data (x_10_reg[off_index(r, c)*2*X_W+:X_W]),
            .shift   (lag_10_reg[r]),
            .out_data(re_aligned)
        );

        fi_eq_shsat #(
            .IN_W (X_W),
            .OUT_W(X_W),
            .SH_W (EXP_W)
        ) u_im (
            .in_data (x_10_reg[off_index(r, c)*2*X_W+X_W+:X_W]),
            .shift   (lag_10_reg[r]),
            .out_data(im_aligned)
        );

        always @(posedge aclk) begin
          tset_11_reg[(4+2*off_index(r, c))*X_W+:X_W] <= re_aligned;
          tset_11_reg[(5+2*off_index(r, c))*X_W+:X_W] <= im_aligned;
        end

      end
    end
  endgenerate

  always @(posedge aclk) begin
    recip_11_reg  <= recip_10_reg;
    parity_11_reg <= parity_10_reg;
    smax_11_reg   <= smax_10_reg;
    rexp_11_reg   <= rexp_10_reg;
  end

  // stages 12 and 13: scaled inverse factor T
  wire [NSET*MANT_W-1:0] tset_norm;
  wire signed [7:0] tset_delta;
  wire [4*MANT_W+4+2*EXP_W-1:0] side_13;

  fi_eq_bnorm #(
      .N    (NSET),
      .W    (X_W),
      .TRUNC(0)
  ) u_tnorm (
      .aclk     (aclk),
      .in_data  (tset_11_reg),
      .out_data (tset_norm),
      .out_delta(tset_delta)
  );

  fi_eq_dline #(
      .W(4 * MANT_W + 4 + 2 * EXP_W),
      .N(NORM_LAT)
  ) u_tnorm_side (
      .aclk    (aclk),
      .aresetn (aresetn),
      .in_data ({rexp_11_reg, smax_11_reg, parity_11_reg, recip_11_reg}),
      .out_data(side_13)
  );

  // stage 14: factor record
  reg                           valid_14_reg;
  reg         [`FI_EQFAC_W-1:0] fac_14_reg;

  wire signed [      EXP_W-1:0] smax_13;
  wire signed [      EXP_W-1:0] texp_13;

  assign smax_13 = side_13[4*MANT_W+4+:EXP_W];
  assign texp_13 = smax_13 - 12'sd22 + {{(EXP_W - 8) {tset_delta[7]}}, tset_delta};

  always @(posedge aclk) begin
    fac_14_reg[`FI_EQFAC_T_LSB+:`FI_EQFAC_T_W] <= tset_norm;
    fac_14_reg[`FI_EQFAC_TEXP_LSB+:EXP_W] <= texp_13;
    fac_14_reg[`FI_EQFAC_RECIP_LSB+:4*MANT_W] <= side_13[0+:4*MANT_W];
    fac_14_reg[`FI_EQFAC_PARITY_LSB+:4] <= side_13[4*MANT_W+:4];
    fac_14_reg[`FI_EQFAC_REXP_LSB+:EXP_W] <= side_13[4*MANT_W+4+EXP_W+:EXP_W];
  end

  // valid chain
  wire valid_3;
  reg  valid_12_reg;
  reg  valid_13_reg;

  always @(posedge aclk) begin
    if (!aresetn) begin
      valid_1_reg  <= 1'b0;
      valid_4_reg  <= 1'b0;
      valid_5_reg  <= 1'b0;
      valid_6_reg  <= 1'b0;
      valid_7_reg  <= 1'b0;
      valid_8_reg  <= 1'b0;
      valid_9_reg  <= 1'b0;
      valid_10_reg <= 1'b0;
      valid_11_reg <= 1'b0;
      valid_12_reg <= 1'b0;
      valid_13_reg <= 1'b0;
      valid_14_reg <= 1'b0;
    end else begin
      valid_1_reg  <= in_valid;
      valid_4_reg  <= valid_3;
      valid_5_reg  <= valid_4_reg;
      valid_6_reg  <= valid_5_reg;
      valid_7_reg  <= valid_6_reg;
      valid_8_reg  <= valid_7_reg;
      valid_9_reg  <= valid_8_reg;
      valid_10_reg <= ldl_valid;
      valid_11_reg <= valid_10_reg;
      valid_12_reg <= valid_11_reg;
      valid_13_reg <= valid_12_reg;
      valid_14_reg <= valid_13_reg;
    end
  end

  fi_eq_vpipe #(
      .N(NORM_LAT)
  ) u_norm_valid (
      .aclk     (aclk),
      .aresetn  (aresetn),
      .in_valid (valid_1_reg),
      .out_valid(valid_3)
  );

  assign out_valid = valid_14_reg;
  assign out_fac   = fac_14_reg;

endmodule
