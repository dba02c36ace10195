`include "fi_defs.vh"

module fi_eq_fac (
    input  wire                     aclk,
    input  wire                     aresetn,
    input  wire                     in_valid,
    input  wire [`FI_COV_REC_W-1:0] in_cov,
    input  wire                     in_irc,
    output wire                     out_valid,
    output wire [            347:0] out_fac
);

  localparam MANT_W = 16;
  localparam EXP_W = 12;
  localparam SET_W = 17;
  localparam NSET = 16;
  localparam X_W = 32;
  localparam S_W = 34;
  localparam LDL_LAT = 46;
  localparam NORM_LAT = 2;
  localparam FLOOR_SHIFT = 2;
  localparam signed [EXP_W-1:0] ZERO_EXP = -12'sd64;
  localparam [MANT_W-1:0] ZERO_DIAG = 16'h4000;
  localparam [S_W-1:0] ZERO_FLOOR = 34'd262144;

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
    set_1_reg  <= set_next;
    zero_1_reg <= ~|diag_nonzero;
    exp_1_reg  <= {{(EXP_W - 6) {rec_exp[5]}}, rec_exp};
  end

  // stages 2 and 3: block normalization
  wire [NSET*MANT_W-1:0] set_norm;
  wire signed [7:0] set_delta;
  wire zero_3;
  wire signed [EXP_W-1:0] exp_3;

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

  fi_eq_dline #(
      .W(EXP_W + 1),
      .N(NORM_LAT)
  ) u_norm_side (
      .aclk    (aclk),
      .aresetn (aresetn),
      .in_data ({zero_1_reg, exp_1_reg}),
      .out_data({zero_3, exp_3})
  );

  // stage 4: zero covariance, floor
  reg                        valid_4_reg;
  reg        [ 4*MANT_W-1:0] diag_4_reg;
  reg        [12*MANT_W-1:0] off_4_reg;
  reg signed [      S_W-1:0] floor_4_reg;
  reg signed [    EXP_W-1:0] rexp_4_reg;

  wire       [   MANT_W+1:0] trace;

  assign trace = {2'b00, set_norm[0*MANT_W+:MANT_W]} + {2'b00, set_norm[1*MANT_W+:MANT_W]} +
      {2'b00, set_norm[2*MANT_W+:MANT_W]} + {2'b00, set_norm[3*MANT_W+:MANT_W]};

  always @(posedge aclk) begin
    if (zero_3) begin
      diag_4_reg  <= {4{ZERO_DIAG}};
      off_4_reg   <= {(12 * MANT_W) {1'b0}};
      floor_4_reg <= ZERO_FLOOR;
      rexp_4_reg  <= ZERO_EXP;
    end else begin
      diag_4_reg <= set_norm[0+:4*MANT_W];
      off_4_reg  <= set_norm[4*MANT_W+:12*MANT_W];
      if (trace == {(MANT_W + 2) {1'b0}}) begin
        floor_4_reg <= {{(S_W - 1) {1'b0}}, 1'b1};
      end else begin
        floor_4_reg <= {{(S_W - MANT_W - 2 - FLOOR_SHIFT) {1'b0}}, trace, {FLOOR_SHIFT{1'b0}}};
      end
      rexp_4_reg <= exp_3 + {{(EXP_W - 8) {set_delta[7]}}, set_delta};
    end
  end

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
      .in_valid (valid_4_reg),
      .in_diag  (diag_4_reg),
      .in_off   (off_4_reg),
      .in_floor (floor_4_reg),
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
      .in_data (rexp_4_reg),
      .out_data(rexp_ldl)
  );

  // stage 5: split every reciprocal exponent into an even row shift and a parity
  reg                       valid_5_reg;
  reg        [ 6*2*X_W-1:0] x_5_reg;
  reg        [4*MANT_W-1:0] recip_5_reg;
  reg        [         3:0] parity_5_reg;
  reg signed [   EXP_W-1:0] smax_5_reg;
  reg signed [   EXP_W-1:0] lag_5_reg    [0:3];
  reg signed [   EXP_W-1:0] rexp_5_reg;

  reg signed [   EXP_W-1:0] row_shift    [0:3];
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
    x_5_reg     <= ldl_x;
    recip_5_reg <= ldl_recip;
    smax_5_reg  <= row_max;
    rexp_5_reg  <= rexp_ldl;
    for (k = 0; k < 4; k = k + 1) begin
      parity_5_reg[k] <= ldl_exp[k*EXP_W];
      lag_5_reg[k]    <= row_shift[k] - row_max;
    end
  end

  // stage 6: rows aligned to the largest shift
  reg                       valid_6_reg;
  reg        [NSET*X_W-1:0] tset_6_reg;
  reg        [4*MANT_W-1:0] recip_6_reg;
  reg        [         3:0] parity_6_reg;
  reg signed [   EXP_W-1:0] smax_6_reg;
  reg signed [   EXP_W-1:0] rexp_6_reg;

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
          .shift   (lag_5_reg[r]),
          .out_data(diag_aligned)
      );

      always @(posedge aclk) begin
        tset_6_reg[r*X_W+:X_W] <= diag_aligned;
      end

      for (c = 0; c < r; c = c + 1) begin : g_tcol

        wire signed [X_W-1:0] re_aligned;
        wire signed [X_W-1:0] im_aligned;

        fi_eq_shsat #(
            .IN_W (X_W),
            .OUT_W(X_W),
            .SH_W (EXP_W)
        ) u_re (
            .in_data (x_5_reg[off_index(r, c)*2*X_W+:X_W]),
            .shift   (lag_5_reg[r]),
            .out_data(re_aligned)
        );

        fi_eq_shsat #(
            .IN_W (X_W),
            .OUT_W(X_W),
            .SH_W (EXP_W)
        ) u_im (
            .in_data (x_5_reg[off_index(r, c)*2*X_W+X_W+:X_W]),
            .shift   (lag_5_reg[r]),
            .out_data(im_aligned)
        );

        always @(posedge aclk) begin
          tset_6_reg[(4+2*off_index(r, c))*X_W+:X_W] <= re_aligned;
          tset_6_reg[(5+2*off_index(r, c))*X_W+:X_W] <= im_aligned;
        end

      end
    end
  endgenerate

  always @(posedge aclk) begin
    recip_6_reg  <= recip_5_reg;
    parity_6_reg <= parity_5_reg;
    smax_6_reg   <= smax_5_reg;
    rexp_6_reg   <= rexp_5_reg;
  end

  // stages 7 and 8: scaled inverse factor T
  wire [NSET*MANT_W-1:0] tset_norm;
  wire signed [7:0] tset_delta;
  wire [4*MANT_W+4+2*EXP_W-1:0] side_8;

  fi_eq_bnorm #(
      .N    (NSET),
      .W    (X_W),
      .TRUNC(0)
  ) u_tnorm (
      .aclk     (aclk),
      .in_data  (tset_6_reg),
      .out_data (tset_norm),
      .out_delta(tset_delta)
  );

  fi_eq_dline #(
      .W(4 * MANT_W + 4 + 2 * EXP_W),
      .N(NORM_LAT)
  ) u_tnorm_side (
      .aclk    (aclk),
      .aresetn (aresetn),
      .in_data ({rexp_6_reg, smax_6_reg, parity_6_reg, recip_6_reg}),
      .out_data(side_8)
  );

  // stage 9: factor record
  reg                     valid_9_reg;
  reg         [    347:0] fac_9_reg;

  wire signed [EXP_W-1:0] smax_8;
  wire signed [EXP_W-1:0] texp_8;

  assign smax_8 = side_8[4*MANT_W+4+:EXP_W];
  assign texp_8 = smax_8 - 12'sd22 + {{(EXP_W - 8) {tset_delta[7]}}, tset_delta};

  always @(posedge aclk) begin
    fac_9_reg[0+:256]  <= tset_norm;
    fac_9_reg[256+:12] <= texp_8;
    fac_9_reg[268+:64] <= side_8[0+:4*MANT_W];
    fac_9_reg[332+:4]  <= side_8[4*MANT_W+:4];
    fac_9_reg[336+:12] <= side_8[4*MANT_W+4+EXP_W+:EXP_W];
  end

  // valid chain
  reg  valid_7_reg;
  reg  valid_8_reg;
  wire valid_3;

  always @(posedge aclk) begin
    if (!aresetn) begin
      valid_1_reg <= 1'b0;
      valid_4_reg <= 1'b0;
      valid_5_reg <= 1'b0;
      valid_6_reg <= 1'b0;
      valid_7_reg <= 1'b0;
      valid_8_reg <= 1'b0;
      valid_9_reg <= 1'b0;
    end else begin
      valid_1_reg <= in_valid;
      valid_4_reg <= valid_3;
      valid_5_reg <= ldl_valid;
      valid_6_reg <= valid_5_reg;
      valid_7_reg <= valid_6_reg;
      valid_8_reg <= valid_7_reg;
      valid_9_reg <= valid_8_reg;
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

  assign out_valid = valid_9_reg;
  assign out_fac   = fac_9_reg;

endmodule
