module fi_eq_gram (
    input  wire             aclk,
    input  wire             aresetn,
    input  wire             in_valid,
    input  wire [    530:0] in_tok,
    input  wire [    347:0] fac_data,
    output wire             fac_pop,
    output wire             out_valid,
    output wire [ 4*16-1:0] out_recip,
    output wire [ 4*12-1:0] out_exp,
    output wire [      3:0] out_clamp,
    output wire [ 6*64-1:0] out_x,
    output wire [16*32-1:0] out_q,
    output wire [     11:0] out_qexp,
    output wire [     11:0] out_aexp,
    output wire [      5:0] out_meta
);

  localparam MANT_W = 16;
  localparam EXP_W = 12;
  localparam CPLX_W = 32;
  localparam SUM_W = 36;
  localparam FAC_W = 348;
  localparam DOT_LAT = 4;
  localparam NORM_LAT = 2;
  localparam LDL_LAT = 46;
  localparam LOAD_LAT = 5;
  localparam SIDE_LAT = LDL_LAT + LOAD_LAT - 1;
  localparam FLOOR_SHIFT = 4;
  localparam [MANT_W-1:0] UNIT_DIAG = 16'h4000;
  localparam SIDE_W = 16 * CPLX_W + 2 * EXP_W + 6;

  function automatic integer off_index;
    input integer row;
    input integer col;
    begin
      off_index = row - 1 + ((col == 0) ? 0 : col + 1);
    end
  endfunction

  function automatic [7:0] bit_length;
    input [SUM_W-1:0] value;
    integer b;
    reg found;
    begin
      bit_length = 8'd0;
      found = 1'b0;
      for (b = SUM_W - 1; b >= 0; b = b - 1) begin
        if (!found && value[b]) begin
          bit_length = b[7:0] + 8'd1;
          found = 1'b1;
        end
      end
    end
  endfunction

  // bundle factor, a new one with the first solve of every bundle
  reg  [FAC_W-1:0] fac_hold_reg;
  wire [FAC_W-1:0] fac_now;
  wire             new_bundle;

  assign new_bundle = in_tok[524];
  assign fac_pop    = in_valid && new_bundle;
  assign fac_now    = new_bundle ? fac_data : fac_hold_reg;

  always @(posedge aclk) begin
    if (fac_pop) begin
      fac_hold_reg <= fac_data;
    end
  end

  // stage 1
  reg                        valid_1_reg;
  reg        [16*CPLX_W-1:0] h_1_reg;
  reg        [    FAC_W-1:0] fac_1_reg;
  reg signed [    EXP_W-1:0] hexp_1_reg;
  reg        [          5:0] meta_1_reg;

  always @(posedge aclk) begin
    h_1_reg    <= in_tok[0+:16*CPLX_W];
    fac_1_reg  <= fac_now;
    hexp_1_reg <= in_tok[512+:EXP_W];
    meta_1_reg <= in_tok[525+:6];
  end

  // factor fields as complex lower-triangular T
  wire [CPLX_W-1:0] t_1[0:3][0:3];
  wire signed [EXP_W-1:0] texp_1;
  wire signed [EXP_W-1:0] rexp_1;

  genvar k;
  genvar l;
  genvar j;
  generate
    for (k = 0; k < 4; k = k + 1) begin : g_trow
      for (j = 0; j < 4; j = j + 1) begin : g_tcol
        if (j == k) begin : g_diag
          assign t_1[k][j] = {{MANT_W{1'b0}}, fac_1_reg[k*MANT_W+:MANT_W]};
        end else if (j < k) begin : g_off
          assign t_1[k][j] = fac_1_reg[4*MANT_W+off_index(k, j)*CPLX_W+:CPLX_W];
        end else begin : g_zero
          assign t_1[k][j] = {CPLX_W{1'b0}};
        end
      end
    end
  endgenerate

  assign texp_1 = fac_1_reg[256+:EXP_W];
  assign rexp_1 = fac_1_reg[336+:EXP_W];

  // whitening G = T H
  wire [16*2*SUM_W-1:0] g_sum;

  generate
    for (k = 0; k < 4; k = k + 1) begin : g_grow
      for (l = 0; l < 4; l = l + 1) begin : g_gcol
        fi_eq_cdot #(
            .CONJ_B(0)
        ) u_dot (
            .aclk(aclk),
            .a({t_1[k][3], t_1[k][2], t_1[k][1], t_1[k][0]}),
            .b({
              h_1_reg[(l*4+3)*CPLX_W+:CPLX_W],
              h_1_reg[(l*4+2)*CPLX_W+:CPLX_W],
              h_1_reg[(l*4+1)*CPLX_W+:CPLX_W],
              h_1_reg[(l*4+0)*CPLX_W+:CPLX_W]
            }),
            .sum(g_sum[(k*4+l)*2*SUM_W+:2*SUM_W])
        );
      end
    end
  endgenerate

  wire [16*CPLX_W-1:0] g_norm;
  wire signed [7:0] g_delta;

  fi_eq_bnorm #(
      .N    (32),
      .W    (SUM_W),
      .TRUNC(0)
  ) u_gnorm (
      .aclk     (aclk),
      .in_data  (g_sum),
      .out_data (g_norm),
      .out_delta(g_delta)
  );

  // factor and token fields wait for the normalized G (stage 7)
  localparam TPACK_W = 4 * MANT_W + 6 * CPLX_W;
  localparam SIDE7_W = 4 * MANT_W + 4 + 3 * EXP_W + 6 + TPACK_W;
  wire [SIDE7_W-1:0] side_7;
  wire [TPACK_W-1:0] tpack_1;

  assign tpack_1 = fac_1_reg[0+:TPACK_W];

  fi_eq_dline #(
      .W(SIDE7_W),
      .N(DOT_LAT + NORM_LAT)
  ) u_side7 (
      .aclk(aclk),
      .aresetn(aresetn),
      .in_data({
        tpack_1, meta_1_reg, hexp_1_reg, rexp_1, texp_1, fac_1_reg[332+:4], fac_1_reg[268+:4*MANT_W]
      }),
      .out_data(side_7)
  );

  wire [4*MANT_W-1:0] recip_7;
  wire [3:0] parity_7;
  wire signed [EXP_W-1:0] texp_7;
  wire signed [EXP_W-1:0] rexp_7;
  wire signed [EXP_W-1:0] hexp_7;
  wire [5:0] meta_7;
  wire [TPACK_W-1:0] tpack_7;
  wire signed [EXP_W-1:0] gexp_7;

  assign recip_7  = side_7[0+:4*MANT_W];
  assign parity_7 = side_7[4*MANT_W+:4];
  assign texp_7   = side_7[4*MANT_W+4+:EXP_W];
  assign rexp_7   = side_7[4*MANT_W+4+EXP_W+:EXP_W];
  assign hexp_7   = side_7[4*MANT_W+4+2*EXP_W+:EXP_W];
  assign meta_7   = side_7[4*MANT_W+4+3*EXP_W+:6];
  assign tpack_7  = side_7[4*MANT_W+4+3*EXP_W+6+:TPACK_W];
  assign gexp_7   = texp_7 + {{(EXP_W - 8) {g_delta[7]}}, g_delta};

  // scaling P = M G (stages 8 and 9)
  reg [16*CPLX_W-1:0] g_8_reg;
  reg [16*CPLX_W-1:0] g_9_reg;
  reg [16*CPLX_W-1:0] p_9_reg;
  reg [          3:0] parity_8_reg;

  generate
    for (k = 0; k < 4; k = k + 1) begin : g_prow
      for (l = 0; l < 4; l = l + 1) begin : g_pcol

        reg signed [2*MANT_W:0] pm_re_reg;
        reg signed [2*MANT_W:0] pm_im_reg;

        always @(posedge aclk) begin
          pm_re_reg <= $signed(
              g_norm[(k*4+l)*CPLX_W+:MANT_W]
          ) * $signed(
              {1'b0, recip_7[k*MANT_W+:MANT_W]}
          );
          pm_im_reg <= $signed(
              g_norm[(k*4+l)*CPLX_W+MANT_W+:MANT_W]
          ) * $signed(
              {1'b0, recip_7[k*MANT_W+:MANT_W]}
          );
        end

        wire signed [2*MANT_W+1:0] round_re;
        wire signed [2*MANT_W+1:0] round_im;
        /* verilator lint_off UNUSEDSIGNAL */  // the low bits are rounded away
        wire signed [2*MANT_W+1:0] scaled_re;
        wire signed [2*MANT_W+1:0] scaled_im;
        /* verilator lint_on UNUSEDSIGNAL */

        assign round_re  = parity_8_reg[k] ? ({pm_re_reg[2*MANT_W], pm_re_reg} + 34'sd16384) :
            ({pm_re_reg[2*MANT_W], pm_re_reg} + 34'sd32768);
        assign round_im  = parity_8_reg[k] ? ({pm_im_reg[2*MANT_W], pm_im_reg} + 34'sd16384) :
            ({pm_im_reg[2*MANT_W], pm_im_reg} + 34'sd32768);
        assign scaled_re = parity_8_reg[k] ? (round_re >>> 15) : (round_re >>> 16);
        assign scaled_im = parity_8_reg[k] ? (round_im >>> 15) : (round_im >>> 16);

        always @(posedge aclk) begin
          if (scaled_re > 34'sd32767) begin
            p_9_reg[(k*4+l)*CPLX_W+:MANT_W] <= 16'sh7fff;
          end else if (scaled_re < -34'sd32768) begin
            p_9_reg[(k*4+l)*CPLX_W+:MANT_W] <= 16'sh8000;
          end else begin
            p_9_reg[(k*4+l)*CPLX_W+:MANT_W] <= scaled_re[MANT_W-1:0];
          end
          if (scaled_im > 34'sd32767) begin
            p_9_reg[(k*4+l)*CPLX_W+MANT_W+:MANT_W] <= 16'sh7fff;
          end else if (scaled_im < -34'sd32768) begin
            p_9_reg[(k*4+l)*CPLX_W+MANT_W+:MANT_W] <= 16'sh8000;
          end else begin
            p_9_reg[(k*4+l)*CPLX_W+MANT_W+:MANT_W] <= scaled_im[MANT_W-1:0];
          end
        end

      end
    end
  endgenerate

  reg signed [EXP_W-1:0] texp_8_reg;
  reg signed [EXP_W-1:0] gexp_8_reg;
  reg [5:0] meta_8_reg;
  reg [TPACK_W-1:0] tpack_8_reg;
  reg [5:0] meta_9_reg;
  reg [TPACK_W-1:0] tpack_9_reg;

  // exponents of B and Q, formed while the products run
  reg signed [EXP_W-1:0] bpart_8_reg;
  reg signed [EXP_W-1:0] qpart_8_reg;
  reg signed [EXP_W-1:0] bexp_9_reg;
  reg signed [EXP_W-1:0] qbase_9_reg;
  reg signed [EXP_W-1:0] lam_top_10_reg;
  reg signed [EXP_W-1:0] lam_base_10_reg;
  reg signed [EXP_W-1:0] aexp_base_10_reg;

  always @(posedge aclk) begin
    bpart_8_reg      <= 12'sd2 * hexp_7 - rexp_7 + 12'sd16;
    qpart_8_reg      <= hexp_7 - rexp_7 + 12'sd16;
    bexp_9_reg       <= bpart_8_reg + 12'sd2 * gexp_8_reg;
    qbase_9_reg      <= qpart_8_reg + gexp_8_reg + texp_8_reg;
    lam_top_10_reg   <= 12'sd1 - bexp_9_reg;
    lam_base_10_reg  <= 12'sd14 - bexp_9_reg;
    aexp_base_10_reg <= bexp_9_reg - 12'sd14;
  end

  always @(posedge aclk) begin
    g_8_reg      <= g_norm;
    g_9_reg      <= g_8_reg;
    parity_8_reg <= parity_7;
    texp_8_reg   <= texp_7;
    gexp_8_reg   <= gexp_7;
    meta_8_reg   <= meta_7;
    tpack_8_reg  <= tpack_7;
    meta_9_reg   <= meta_8_reg;
    tpack_9_reg  <= tpack_8_reg;
  end

  wire [CPLX_W-1:0] t_9[0:3][0:3];

  generate
    for (k = 0; k < 4; k = k + 1) begin : g_t9row
      for (j = 0; j < 4; j = j + 1) begin : g_t9col
        if (j == k) begin : g_diag
          assign t_9[k][j] = {{MANT_W{1'b0}}, tpack_9_reg[k*MANT_W+:MANT_W]};
        end else if (j < k) begin : g_off
          assign t_9[k][j] = tpack_9_reg[4*MANT_W+off_index(k, j)*CPLX_W+:CPLX_W];
        end else begin : g_zero
          assign t_9[k][j] = {CPLX_W{1'b0}};
        end
      end
    end
  endgenerate

  // gram B = G^H P (lower triangle) and numerator Q = P^H T (stages 10 to 13)
  wire [SUM_W-1:0] b_re[0:3][0:3];
  wire [SUM_W-1:0] b_im[0:3][0:3];
  wire [16*2*SUM_W-1:0] q_sum;

  generate
    for (l = 0; l < 4; l = l + 1) begin : g_brow
      for (j = 0; j < 4; j = j + 1) begin : g_bcol
        if (j <= l) begin : g_lower
          fi_eq_cdot #(
              .CONJ_B(1)
          ) u_dot (
              .aclk(aclk),
              .a({
                p_9_reg[(3*4+j)*CPLX_W+:CPLX_W],
                p_9_reg[(2*4+j)*CPLX_W+:CPLX_W],
                p_9_reg[(1*4+j)*CPLX_W+:CPLX_W],
                p_9_reg[(0*4+j)*CPLX_W+:CPLX_W]
              }),
              .b({
                g_9_reg[(3*4+l)*CPLX_W+:CPLX_W],
                g_9_reg[(2*4+l)*CPLX_W+:CPLX_W],
                g_9_reg[(1*4+l)*CPLX_W+:CPLX_W],
                g_9_reg[(0*4+l)*CPLX_W+:CPLX_W]
              }),
              .sum({b_im[l][j], b_re[l][j]})
          );
        end else begin : g_upper
          assign b_re[l][j] = {SUM_W{1'b0}};
          assign b_im[l][j] = {SUM_W{1'b0}};
        end

        fi_eq_cdot #(
            .CONJ_B(1)
        ) u_qdot (
            .aclk(aclk),
            .a({t_9[3][j], t_9[2][j], t_9[1][j], t_9[0][j]}),
            .b({
              p_9_reg[(3*4+l)*CPLX_W+:CPLX_W],
              p_9_reg[(2*4+l)*CPLX_W+:CPLX_W],
              p_9_reg[(1*4+l)*CPLX_W+:CPLX_W],
              p_9_reg[(0*4+l)*CPLX_W+:CPLX_W]
            }),
            .sum(q_sum[(l*4+j)*2*SUM_W+:2*SUM_W])
        );
      end
    end
  endgenerate

  // side fields at stages 13 and 14
  wire [EXP_W+6-1:0] side_13;
  wire [3*EXP_W-1:0] side_14;

  fi_eq_dline #(
      .W(EXP_W + 6),
      .N(DOT_LAT)
  ) u_side13 (
      .aclk    (aclk),
      .aresetn (aresetn),
      .in_data ({meta_9_reg, qbase_9_reg}),
      .out_data(side_13)
  );

  fi_eq_dline #(
      .W(3 * EXP_W),
      .N(DOT_LAT)
  ) u_side14 (
      .aclk    (aclk),
      .aresetn (aresetn),
      .in_data ({aexp_base_10_reg, lam_base_10_reg, lam_top_10_reg}),
      .out_data(side_14)
  );

  wire [2:0] rank_13;
  wire zf_13;
  wire [3:0] active_13;

  assign rank_13 = side_13[EXP_W+:3];
  assign zf_13   = side_13[EXP_W+3];

  generate
    for (l = 0; l < 4; l = l + 1) begin : g_active
      assign active_13[l] = (rank_13 > l);
    end
  endgenerate

  // Q normalization (stages 14 and 15)
  wire [16*CPLX_W-1:0] q_norm;
  wire signed [7:0] q_delta;

  fi_eq_bnorm #(
      .N    (32),
      .W    (SUM_W),
      .TRUNC(0)
  ) u_qnorm (
      .aclk     (aclk),
      .in_data  (q_sum),
      .out_data (q_norm),
      .out_delta(q_delta)
  );

  // stage 14: bit length of the active entries of B
  reg [SUM_W-1:0] magnitude_or;

  always @(*) begin : magnitude_or_loop
    integer a;
    integer c;
    magnitude_or = {SUM_W{1'b0}};
    for (a = 0; a < 4; a = a + 1) begin
      for (c = 0; c <= a; c = c + 1) begin
        if (active_13[a] && active_13[c]) begin
          magnitude_or = magnitude_or | (b_re[a][c] ^ {SUM_W{b_re[a][c][SUM_W-1]}});
          if (a != c) begin
            magnitude_or = magnitude_or | (b_im[a][c] ^ {SUM_W{b_im[a][c][SUM_W-1]}});
          end
        end
      end
    end
  end

  reg [SUM_W-1:0] b_re_14_reg[0:3][0:3];
  reg [SUM_W-1:0] b_im_14_reg[0:3][0:3];
  reg [7:0] b_bits_14_reg;
  reg [3:0] active_14_reg;
  reg zf_14_reg;

  always @(posedge aclk) begin : b_14_loop
    integer a;
    integer c;
    for (a = 0; a < 4; a = a + 1) begin
      for (c = 0; c < 4; c = c + 1) begin
        b_re_14_reg[a][c] <= b_re[a][c];
        b_im_14_reg[a][c] <= b_im[a][c];
      end
    end
    b_bits_14_reg <= bit_length(magnitude_or);
    active_14_reg <= active_13;
    zf_14_reg     <= zf_13;
  end

  // stage 15: scale of A, the larger of the entries and the loading
  wire signed [EXP_W-1:0] lam_top_14;
  wire signed [EXP_W-1:0] lam_base_14;
  wire signed [EXP_W-1:0] aexp_base_14;
  wire signed [EXP_W-1:0] top;

  assign lam_top_14 = side_14[0+:EXP_W];
  assign lam_base_14 = side_14[EXP_W+:EXP_W];
  assign aexp_base_14 = side_14[2*EXP_W+:EXP_W];
  assign top = (!zf_14_reg && (lam_top_14 > $signed(
      {4'd0, b_bits_14_reg}
  ))) ? lam_top_14 : $signed(
      {4'd0, b_bits_14_reg}
  );

  reg [SUM_W-1:0] b_re_15_reg[0:3][0:3];
  reg [SUM_W-1:0] b_im_15_reg[0:3][0:3];
  reg signed [EXP_W-1:0] shift_15_reg;
  reg signed [EXP_W-1:0] lam_exp_15_reg;
  reg signed [EXP_W-1:0] aexp_15_reg;
  reg [3:0] active_15_reg;
  reg zf_15_reg;

  always @(posedge aclk) begin : b_15_loop
    integer a;
    integer c;
    for (a = 0; a < 4; a = a + 1) begin
      for (c = 0; c < 4; c = c + 1) begin
        b_re_15_reg[a][c] <= b_re_14_reg[a][c];
        b_im_15_reg[a][c] <= b_im_14_reg[a][c];
      end
    end
    shift_15_reg   <= 12'sd14 - top;
    lam_exp_15_reg <= lam_base_14 - top;
    aexp_15_reg    <= aexp_base_14 + top;
    active_15_reg  <= active_14_reg;
    zf_15_reg      <= zf_14_reg;
  end

  // stage 16: B rounded to the scale of A, loading decoded
  localparam AL_W = 20;

  reg signed [AL_W-1:0] al_re_16_reg[0:3][0:3];
  reg signed [AL_W-1:0] al_im_16_reg[0:3][0:3];
  reg signed [AL_W:0] lam_16_reg;
  reg [3:0] active_16_reg;

  generate
    for (l = 0; l < 4; l = l + 1) begin : g_arow
      for (j = 0; j <= l; j = j + 1) begin : g_acol

        wire signed [AL_W-1:0] al_re;
        wire signed [AL_W-1:0] al_im;

        fi_eq_shsat #(
            .IN_W (SUM_W),
            .OUT_W(AL_W),
            .SH_W (EXP_W)
        ) u_re (
            .in_data (b_re_15_reg[l][j]),
            .shift   (shift_15_reg),
            .out_data(al_re)
        );

        always @(posedge aclk) begin
          al_re_16_reg[l][j] <= al_re;
        end

        if (j != l) begin : g_im

          fi_eq_shsat #(
              .IN_W (SUM_W),
              .OUT_W(AL_W),
              .SH_W (EXP_W)
          ) u_im (
              .in_data (b_im_15_reg[l][j]),
              .shift   (shift_15_reg),
              .out_data(al_im)
          );

          always @(posedge aclk) begin
            al_im_16_reg[l][j] <= al_im;
          end

        end else begin : g_real

          assign al_im = {AL_W{1'b0}};

          /* verilator lint_off UNUSEDSIGNAL */  // the diagonal is real
          wire unused_im;
          /* verilator lint_on UNUSEDSIGNAL */
          assign unused_im = ^b_im_15_reg[l][j] ^ ^al_im;

        end
      end
    end
  endgenerate

  always @(posedge aclk) begin
    if (zf_15_reg || lam_exp_15_reg[EXP_W-1]) begin
      lam_16_reg <= {(AL_W + 1) {1'b0}};
    end else if (lam_exp_15_reg > 12'sd15) begin
      lam_16_reg <= 21'sd32768;
    end else begin
      lam_16_reg <= 21'sd1 <<< lam_exp_15_reg[3:0];
    end
    active_16_reg <= active_15_reg;
  end

  // stage 17: A entries, loaded and saturated
  reg [  MANT_W-1:0] a_diag_17_reg [0:3];
  reg [2*MANT_W-1:0] a_off_17_reg  [0:5];
  reg [         3:0] active_17_reg;

  function automatic [MANT_W-1:0] sat16;
    input signed [AL_W:0] value;
    begin
      if (value > 21'sd32767) begin
        sat16 = 16'h7fff;
      end else if (value < -21'sd32768) begin
        sat16 = 16'h8000;
      end else begin
        sat16 = value[MANT_W-1:0];
      end
    end
  endfunction

  always @(posedge aclk) begin : a_17_loop
    integer a;
    integer c;
    for (a = 0; a < 4; a = a + 1) begin
      if (!active_16_reg[a]) begin
        a_diag_17_reg[a] <= UNIT_DIAG;
      end else begin
        a_diag_17_reg[a] <= sat16({al_re_16_reg[a][a][AL_W-1], al_re_16_reg[a][a]} + lam_16_reg);
      end
      for (c = 0; c < a; c = c + 1) begin
        if (active_16_reg[a] && active_16_reg[c]) begin
          a_off_17_reg[off_index(
              a, c
          )] <= {
            sat16({al_im_16_reg[a][c][AL_W-1], al_im_16_reg[a][c]}),
            sat16({al_re_16_reg[a][c][AL_W-1], al_re_16_reg[a][c]})
          };
        end else begin
          a_off_17_reg[off_index(a, c)] <= {(2 * MANT_W) {1'b0}};
        end
      end
    end
    active_17_reg <= active_16_reg;
  end

  // stages 18 to 20: trace of the active diagonal and the floor
  reg [4*MANT_W-1:0] a_diag_18_reg;
  reg [6*CPLX_W-1:0] a_off_18_reg;
  reg signed [MANT_W:0] pair_18_reg[0:1];
  reg [4*MANT_W-1:0] a_diag_19_reg;
  reg [6*CPLX_W-1:0] a_off_19_reg;
  reg signed [MANT_W+1:0] trace_19_reg;
  reg [4*MANT_W-1:0] a_diag_20_reg;
  reg [6*CPLX_W-1:0] a_off_20_reg;
  reg signed [33:0] floor_20_reg;

  reg signed [MANT_W-1:0] trace_term[0:3];

  always @(*) begin : trace_term_loop
    integer a;
    for (a = 0; a < 4; a = a + 1) begin
      trace_term[a] = active_17_reg[a] ? a_diag_17_reg[a] : {MANT_W{1'b0}};
    end
  end

  always @(posedge aclk) begin : a_18_loop
    integer a;
    for (a = 0; a < 4; a = a + 1) begin
      a_diag_18_reg[a*MANT_W+:MANT_W] <= a_diag_17_reg[a];
    end
    for (a = 0; a < 6; a = a + 1) begin
      a_off_18_reg[a*CPLX_W+:CPLX_W] <= a_off_17_reg[a];
    end
    pair_18_reg[0] <= {trace_term[0][MANT_W-1], trace_term[0]} + {trace_term[1][MANT_W-1], trace_term[1]};
    pair_18_reg[1] <= {trace_term[2][MANT_W-1], trace_term[2]} + {trace_term[3][MANT_W-1], trace_term[3]};
    a_diag_19_reg <= a_diag_18_reg;
    a_off_19_reg <= a_off_18_reg;
    trace_19_reg   <= {pair_18_reg[0][MANT_W], pair_18_reg[0]} + {pair_18_reg[1][MANT_W], pair_18_reg[1]};
    a_diag_20_reg <= a_diag_19_reg;
    a_off_20_reg <= a_off_19_reg;
    if (trace_19_reg <= 0) begin
      floor_20_reg <= 34'sd1;
    end else begin
      floor_20_reg <=
          $signed({{(34 - MANT_W - 2 - FLOOR_SHIFT) {1'b0}}, trace_19_reg, {FLOOR_SHIFT{1'b0}}});
    end
  end

  // Q and exponents wait for the factorization
  reg [16*CPLX_W-1:0] q_16_reg;
  reg signed [EXP_W-1:0] qexp_16_reg;
  reg signed [EXP_W-1:0] aexp_16_reg;
  reg [5:0] meta_16_reg;
  wire [5:0] meta_15;
  wire signed [EXP_W-1:0] qexp_15;
  wire [EXP_W+6-1:0] side_15;

  fi_eq_dline #(
      .W(EXP_W + 6),
      .N(NORM_LAT)
  ) u_side15 (
      .aclk    (aclk),
      .aresetn (aresetn),
      .in_data (side_13),
      .out_data(side_15)
  );

  assign meta_15 = side_15[EXP_W+:6];
  assign qexp_15 = side_15[0+:EXP_W] + {{(EXP_W - 8) {q_delta[7]}}, q_delta};

  always @(posedge aclk) begin
    q_16_reg    <= q_norm;
    qexp_16_reg <= qexp_15;
    aexp_16_reg <= aexp_15_reg;
    meta_16_reg <= meta_15;
  end

  // valid chain
  wire valid_20;

  always @(posedge aclk) begin
    if (!aresetn) begin
      valid_1_reg <= 1'b0;
    end else begin
      valid_1_reg <= in_valid;
    end
  end

  fi_eq_vpipe #(
      .N(19)
  ) u_valid20 (
      .aclk     (aclk),
      .aresetn  (aresetn),
      .in_valid (valid_1_reg),
      .out_valid(valid_20)
  );

  fi_eq_ldl u_ldl (
      .aclk     (aclk),
      .aresetn  (aresetn),
      .in_valid (valid_20),
      .in_diag  (a_diag_20_reg),
      .in_off   (a_off_20_reg),
      .in_floor (floor_20_reg),
      .out_valid(out_valid),
      .out_recip(out_recip),
      .out_exp  (out_exp),
      .out_clamp(out_clamp),
      .out_x    (out_x)
  );

  fi_eq_dline #(
      .W(SIDE_W),
      .N(SIDE_LAT)
  ) u_side_ldl (
      .aclk    (aclk),
      .aresetn (aresetn),
      .in_data ({meta_16_reg, aexp_16_reg, qexp_16_reg, q_16_reg}),
      .out_data({out_meta, out_aexp, out_qexp, out_q})
  );

endmodule
