`include "fi_eq_fields.vh"

module fi_eq_gram (
    input  wire                                aclk,
    input  wire                                aresetn,
    input  wire                                in_valid,
    input  wire [             `FI_EQTOK_W-1:0] in_tok,
    input  wire [             `FI_EQFAC_W-1:0] fac_data,
    output wire                                fac_pop,
    output wire                                out_valid,
    output wire [`FI_EQ_NTRI*`FI_EQ_DOT_W-1:0] out_b,
    output wire [  `FI_NLINK*`FI_EQ_DOT_W-1:0] out_q,
    output wire [            `FI_EQMETA_W-1:0] out_meta,
    output wire [            `FI_EQ_EXP_W-1:0] out_qbase,
    output wire [            `FI_EQ_LAM_W-1:0] out_lam
);

  localparam MANT_W = `FI_EQ_MANT_W;
  localparam EXP_W = `FI_EQ_EXP_W;
  localparam CPLX_W = `FI_CPLX_W;
  localparam SUM_W = `FI_EQ_SUM_W;
  localparam DOT_W = `FI_EQ_DOT_W;
  localparam META_W = `FI_EQMETA_W;
  localparam H_W = `FI_NLINK * CPLX_W;
  localparam TPACK_W = `FI_EQFAC_T_W;
  localparam NORM_LAT = 2;
  localparam DOT_LAT = 4;
  localparam SCALE_LAT = 2;
  localparam GATHER_LAT = 2;

  localparam FAC_W = `FI_EQFAC_W;
  localparam FAC_T_LSB = `FI_EQFAC_T_LSB;
  localparam FAC_TEXP_LSB = `FI_EQFAC_TEXP_LSB;
  localparam FAC_RECIP_LSB = `FI_EQFAC_RECIP_LSB;
  localparam FAC_PARITY_LSB = `FI_EQFAC_PARITY_LSB;
  localparam FAC_REXP_LSB = `FI_EQFAC_REXP_LSB;
  localparam TOK_H_LSB = `FI_EQTOK_H_LSB;
  localparam TOK_HEXP_LSB = `FI_EQTOK_HEXP_LSB;
  localparam TOK_BSTART = `FI_EQTOK_BSTART;
  localparam TOK_META_LSB = `FI_EQTOK_META_LSB;

  // stage numbers of the folded units, each taking the lower two layers in
  // its first cycle and the upper two in its second
  localparam G_AT = 1;
  localparam GN_AT = G_AT + DOT_LAT + GATHER_LAT + NORM_LAT;
  localparam P_AT = GN_AT;
  localparam BQ_AT = P_AT + SCALE_LAT + GATHER_LAT;
  localparam OUT_AT = BQ_AT + DOT_LAT + GATHER_LAT;

  function automatic integer off_index;
    input integer row;
    input integer col;
    begin
      off_index = row - 1 + ((col == 0) ? 0 : col + 1);
    end
  endfunction

  genvar k;
  genvar l;
  genvar j;
  genvar s;

  // bundle factor, a new one with the first solve of every bundle
  reg  [FAC_W-1:0] fac_hold_reg;
  wire [FAC_W-1:0] fac_now;
  wire             new_bundle;

  assign new_bundle = in_tok[TOK_BSTART];
  assign fac_pop    = in_valid && new_bundle;
  assign fac_now    = new_bundle ? fac_data : fac_hold_reg;

  always @(posedge aclk) begin
    if (fac_pop) begin
      fac_hold_reg <= fac_data;
    end
  end

  // stage 1: the solve, held for both halves
  reg                     start_1_reg;
  reg                     second_1_reg;
  reg        [   H_W-1:0] h_1_reg;
  reg        [ FAC_W-1:0] fac_1_reg;
  reg signed [ EXP_W-1:0] hexp_1_reg;
  reg        [META_W-1:0] meta_1_reg;

  always @(posedge aclk) begin
    if (in_valid) begin
      h_1_reg    <= in_tok[TOK_H_LSB+:H_W];
      fac_1_reg  <= fac_now;
      hexp_1_reg <= in_tok[TOK_HEXP_LSB+:EXP_W];
      meta_1_reg <= in_tok[TOK_META_LSB+:META_W];
    end
  end

  always @(posedge aclk) begin
    if (!aresetn) begin
      start_1_reg  <= 1'b0;
      second_1_reg <= 1'b0;
    end else begin
      start_1_reg  <= in_valid;
      second_1_reg <= start_1_reg && (meta_1_reg[2:0] > 3'd2);
    end
  end

  // phase of every later unit
  wire g_valid;
  wire start_g;
  wire second_g;
  wire second_gn;
  wire start_p;
  wire second_p;
  wire start_p_out;
  wire second_p_out;
  wire four_bq;
  wire second_bq;
  wire start_bq_out;
  wire second_bq_out;

  fi_eq_vpipe #(
      .N(DOT_LAT)
  ) u_start_g (
      .aclk     (aclk),
      .aresetn  (aresetn),
      .in_valid (start_1_reg),
      .out_valid(start_g)
  );

  fi_eq_vpipe #(
      .N(DOT_LAT)
  ) u_second_g (
      .aclk     (aclk),
      .aresetn  (aresetn),
      .in_valid (second_1_reg),
      .out_valid(second_g)
  );

  fi_eq_vpipe #(
      .N(NORM_LAT)
  ) u_start_p (
      .aclk     (aclk),
      .aresetn  (aresetn),
      .in_valid (g_valid),
      .out_valid(start_p)
  );

  fi_eq_vpipe #(
      .N(GATHER_LAT)
  ) u_second_gn (
      .aclk     (aclk),
      .aresetn  (aresetn),
      .in_valid (second_g),
      .out_valid(second_gn)
  );

  fi_eq_vpipe #(
      .N(NORM_LAT)
  ) u_second_p (
      .aclk     (aclk),
      .aresetn  (aresetn),
      .in_valid (second_gn),
      .out_valid(second_p)
  );

  fi_eq_vpipe #(
      .N(SCALE_LAT)
  ) u_start_p_out (
      .aclk     (aclk),
      .aresetn  (aresetn),
      .in_valid (start_p),
      .out_valid(start_p_out)
  );

  fi_eq_vpipe #(
      .N(SCALE_LAT)
  ) u_second_p_out (
      .aclk     (aclk),
      .aresetn  (aresetn),
      .in_valid (second_p),
      .out_valid(second_p_out)
  );

  fi_eq_vpipe #(
      .N(BQ_AT - P_AT - 1)
  ) u_four_bq (
      .aclk     (aclk),
      .aresetn  (aresetn),
      .in_valid (second_p),
      .out_valid(four_bq)
  );

  fi_eq_vpipe #(
      .N(1)
  ) u_second_bq (
      .aclk     (aclk),
      .aresetn  (aresetn),
      .in_valid (four_bq),
      .out_valid(second_bq)
  );

  fi_eq_vpipe #(
      .N(DOT_LAT)
  ) u_second_bq_out (
      .aclk     (aclk),
      .aresetn  (aresetn),
      .in_valid (second_bq),
      .out_valid(second_bq_out)
  );

  // factor fields as complex lower-triangular T
  wire [CPLX_W-1:0] t_1[0:3][0:3];
  wire signed [EXP_W-1:0] texp_1;
  wire signed [EXP_W-1:0] rexp_1;

  generate
    for (k = 0; k < 4; k = k + 1) begin : g_trow
      for (j = 0; j < 4; j = j + 1) begin : g_tcol
        if (j == k) begin : g_diag
          assign t_1[k][j] = {{MANT_W{1'b0}}, fac_1_reg[FAC_T_LSB+k*MANT_W+:MANT_W]};
        end else if (j < k) begin : g_off
          assign t_1[k][j] = fac_1_reg[FAC_T_LSB+4*MANT_W+off_index(k, j)*CPLX_W+:CPLX_W];
        end else begin : g_zero
          assign t_1[k][j] = {CPLX_W{1'b0}};
        end
      end
    end
  endgenerate

  assign texp_1 = fac_1_reg[FAC_TEXP_LSB+:EXP_W];
  assign rexp_1 = fac_1_reg[FAC_REXP_LSB+:EXP_W];

  // whitening G = T H, two layers a cycle
  wire [8*DOT_W-1:0] g_half;

  generate
    for (k = 0; k < 4; k = k + 1) begin : g_grow
      for (l = 0; l < 2; l = l + 1) begin : g_gcol

        wire [4*CPLX_W-1:0] h_col;

        assign h_col = second_1_reg ? h_1_reg[(l+2)*4*CPLX_W+:4*CPLX_W] :
            h_1_reg[l*4*CPLX_W+:4*CPLX_W];

        fi_eq_cdot #(
            .CONJ_B(0)
        ) u_dot (
            .aclk(aclk),
            .a   ({t_1[k][3], t_1[k][2], t_1[k][1], t_1[k][0]}),
            .b   (h_col),
            .sum (g_half[(k*2+l)*DOT_W+:DOT_W])
        );
      end
    end
  endgenerate

  wire [16*DOT_W-1:0] g_whole;

  fi_eq_gather #(
      .W(8 * DOT_W)
  ) u_g_gather (
      .aclk     (aclk),
      .aresetn  (aresetn),
      .in_first (start_g),
      .in_second(second_g),
      .in_data  (g_half),
      .out_valid(g_valid),
      .out_data (g_whole)
  );

  // G normalized two layers a cycle
  wire [8*CPLX_W-1:0] g_norm_half;
  /* verilator lint_off UNUSEDSIGNAL */  // G waits in halves
  wire [16*CPLX_W-1:0] g_norm_whole;
  /* verilator lint_on UNUSEDSIGNAL */
  wire signed [7:0] g_delta;

  fi_eq_bnorm_fold #(
      .N    (32),
      .W    (SUM_W),
      .TRUNC(0)
  ) u_gnorm (
      .aclk     (aclk),
      .aresetn  (aresetn),
      .in_first (g_valid),
      .in_second(second_gn),
      .in_data  (g_whole),
      .out_half (g_norm_half),
      .out_data (g_norm_whole),
      .out_delta(g_delta)
  );

  // factor and token fields wait for the normalized G
  localparam SIDE_P_W = 4 * MANT_W + 4 + 3 * EXP_W + META_W + TPACK_W;
  wire [SIDE_P_W-1:0] side_p;

  fi_eq_dline #(
      .W(SIDE_P_W),
      .N(P_AT - G_AT)
  ) u_side_p (
      .aclk(aclk),
      .aresetn(aresetn),
      .in_data({
        fac_1_reg[FAC_T_LSB+:TPACK_W],
        meta_1_reg,
        hexp_1_reg,
        rexp_1,
        texp_1,
        fac_1_reg[FAC_PARITY_LSB+:4],
        fac_1_reg[FAC_RECIP_LSB+:4*MANT_W]
      }),
      .out_data(side_p)
  );

  wire [4*MANT_W-1:0] recip_p;
  wire [3:0] parity_p;
  wire signed [EXP_W-1:0] texp_p;
  wire signed [EXP_W-1:0] rexp_p;
  wire signed [EXP_W-1:0] hexp_p;
  wire [META_W-1:0] meta_p;
  wire [TPACK_W-1:0] tpack_p;
  wire signed [EXP_W-1:0] gexp_p;

  assign recip_p  = side_p[0+:4*MANT_W];
  assign parity_p = side_p[4*MANT_W+:4];
  assign texp_p   = side_p[4*MANT_W+4+:EXP_W];
  assign rexp_p   = side_p[4*MANT_W+4+EXP_W+:EXP_W];
  assign hexp_p   = side_p[4*MANT_W+4+2*EXP_W+:EXP_W];
  assign meta_p   = side_p[4*MANT_W+4+3*EXP_W+:META_W];
  assign tpack_p  = side_p[4*MANT_W+4+3*EXP_W+META_W+:TPACK_W];
  assign gexp_p   = texp_p + {{(EXP_W - 8) {g_delta[7]}}, g_delta};

  // scaling P = M G, two layers a cycle
  reg  [         3:0] parity_mul_reg;
  wire [8*CPLX_W-1:0] p_half;

  always @(posedge aclk) begin
    parity_mul_reg <= parity_p;
  end

  generate
    for (k = 0; k < 4; k = k + 1) begin : g_prow
      for (l = 0; l < 2; l = l + 1) begin : g_pcol

        wire [CPLX_W-1:0] g_entry;

        assign g_entry = g_norm_half[(k*2+l)*CPLX_W+:CPLX_W];

        reg signed [2*MANT_W:0] pm_re_reg;
        reg signed [2*MANT_W:0] pm_im_reg;

        always @(posedge aclk) begin
          pm_re_reg <= $signed(g_entry[0+:MANT_W]) * $signed({1'b0, recip_p[k*MANT_W+:MANT_W]});
          pm_im_reg <= $signed(
              g_entry[MANT_W+:MANT_W]
          ) * $signed(
              {1'b0, recip_p[k*MANT_W+:MANT_W]}
          );
        end

        wire signed [2*MANT_W+1:0] round_re;
        wire signed [2*MANT_W+1:0] round_im;
        /* verilator lint_off UNUSEDSIGNAL */  // the low bits are rounded away
        wire signed [2*MANT_W+1:0] scaled_re;
        wire signed [2*MANT_W+1:0] scaled_im;
        /* verilator lint_on UNUSEDSIGNAL */

        assign round_re  = parity_mul_reg[k] ? ({pm_re_reg[2*MANT_W], pm_re_reg} + 34'sd16384) :
            ({pm_re_reg[2*MANT_W], pm_re_reg} + 34'sd32768);
        assign round_im  = parity_mul_reg[k] ? ({pm_im_reg[2*MANT_W], pm_im_reg} + 34'sd16384) :
            ({pm_im_reg[2*MANT_W], pm_im_reg} + 34'sd32768);
        assign scaled_re = parity_mul_reg[k] ? (round_re >>> 15) : (round_re >>> 16);
        assign scaled_im = parity_mul_reg[k] ? (round_im >>> 15) : (round_im >>> 16);

        reg [CPLX_W-1:0] p_reg;

        always @(posedge aclk) begin
          if (scaled_re > 34'sd32767) begin
            p_reg[0+:MANT_W] <= 16'sh7fff;
          end else if (scaled_re < -34'sd32768) begin
            p_reg[0+:MANT_W] <= 16'sh8000;
          end else begin
            p_reg[0+:MANT_W] <= scaled_re[MANT_W-1:0];
          end
          if (scaled_im > 34'sd32767) begin
            p_reg[MANT_W+:MANT_W] <= 16'sh7fff;
          end else if (scaled_im < -34'sd32768) begin
            p_reg[MANT_W+:MANT_W] <= 16'sh8000;
          end else begin
            p_reg[MANT_W+:MANT_W] <= scaled_im[MANT_W-1:0];
          end
        end

        assign p_half[(k*2+l)*CPLX_W+:CPLX_W] = p_reg;

      end
    end
  endgenerate

  wire                 p_valid;
  wire [16*CPLX_W-1:0] p_whole;
  wire [16*CPLX_W-1:0] p_bq;

  fi_eq_gather #(
      .W(8 * CPLX_W)
  ) u_p_gather (
      .aclk     (aclk),
      .aresetn  (aresetn),
      .in_first (start_p_out),
      .in_second(second_p_out),
      .in_data  (p_half),
      .out_valid(p_valid),
      .out_data (p_whole)
  );

  generate
    for (k = 0; k < 4; k = k + 1) begin : g_pmap
      for (l = 0; l < 4; l = l + 1) begin : g_pmap_col
        assign p_bq[(k*4+l)*CPLX_W+:CPLX_W] = p_whole[((l/2)*8+k*2+(l%2))*CPLX_W+:CPLX_W];
      end
    end
  endgenerate

  // G waits for P in halves, layers 0 and 1 one cycle ahead of layers 2 and 3
  wire [8*CPLX_W-1:0] g_wait_half;
  reg  [8*CPLX_W-1:0] g_last_reg;
  wire [ TPACK_W-1:0] tpack_bq;

  fi_eq_dline #(
      .W(8 * CPLX_W),
      .N(BQ_AT - P_AT - 1)
  ) u_g_wait (
      .aclk    (aclk),
      .aresetn (aresetn),
      .in_data (g_norm_half),
      .out_data(g_wait_half)
  );

  always @(posedge aclk) begin
    g_last_reg <= g_wait_half;
  end

  fi_eq_dline #(
      .W(TPACK_W),
      .N(BQ_AT - P_AT)
  ) u_t_wait (
      .aclk    (aclk),
      .aresetn (aresetn),
      .in_data (tpack_p),
      .out_data(tpack_bq)
  );

  wire [CPLX_W-1:0] t_bq[0:3][0:3];

  generate
    for (k = 0; k < 4; k = k + 1) begin : g_tbq_row
      for (j = 0; j < 4; j = j + 1) begin : g_tbq_col
        if (j == k) begin : g_diag
          assign t_bq[k][j] = {{MANT_W{1'b0}}, tpack_bq[k*MANT_W+:MANT_W]};
        end else if (j < k) begin : g_off
          assign t_bq[k][j] = tpack_bq[4*MANT_W+off_index(k, j)*CPLX_W+:CPLX_W];
        end else begin : g_zero
          assign t_bq[k][j] = {CPLX_W{1'b0}};
        end
      end
    end
  endgenerate

  // exponents of B and Q, formed while the products run
  reg signed [EXP_W-1:0] texp_e1_reg;
  reg signed [EXP_W-1:0] gexp_e1_reg;
  reg [META_W-1:0] meta_e1_reg;
  reg signed [EXP_W-1:0] bpart_e1_reg;
  reg signed [EXP_W-1:0] qpart_e1_reg;
  reg signed [EXP_W-1:0] bexp_e2_reg;
  reg signed [EXP_W-1:0] qbase_e2_reg;
  reg [META_W-1:0] meta_e2_reg;
  reg signed [EXP_W-1:0] lam_top_e3_reg;
  reg signed [EXP_W-1:0] lam_base_e3_reg;
  reg signed [EXP_W-1:0] aexp_base_e3_reg;

  always @(posedge aclk) begin
    texp_e1_reg      <= texp_p;
    gexp_e1_reg      <= gexp_p;
    meta_e1_reg      <= meta_p;
    bpart_e1_reg     <= 12'sd2 * hexp_p - rexp_p + 12'sd16;
    qpart_e1_reg     <= hexp_p - rexp_p + 12'sd16;
    bexp_e2_reg      <= bpart_e1_reg + 12'sd2 * gexp_e1_reg;
    qbase_e2_reg     <= qpart_e1_reg + gexp_e1_reg + texp_e1_reg;
    meta_e2_reg      <= meta_e1_reg;
    lam_top_e3_reg   <= 12'sd1 - bexp_e2_reg;
    lam_base_e3_reg  <= 12'sd14 - bexp_e2_reg;
    aexp_base_e3_reg <= bexp_e2_reg - 12'sd14;
  end

  fi_eq_dline #(
      .W(EXP_W + META_W),
      .N(OUT_AT - P_AT - 2)
  ) u_meta_out (
      .aclk    (aclk),
      .aresetn (aresetn),
      .in_data ({meta_e2_reg, qbase_e2_reg}),
      .out_data({out_meta, out_qbase})
  );

  fi_eq_dline #(
      .W(3 * EXP_W),
      .N(OUT_AT - P_AT - 2)
  ) u_lam_out (
      .aclk    (aclk),
      .aresetn (aresetn),
      .in_data ({aexp_base_e3_reg, lam_base_e3_reg, lam_top_e3_reg}),
      .out_data(out_lam)
  );

  // gram B = G^H P, lower triangle, five entries a cycle

  wire [5*DOT_W-1:0] b_half;

  generate
    for (s = 0; s < 5; s = s + 1) begin : g_bslot

      // first half (0,0) (1,0) (1,1) (2,0) (2,1), second half (2,2) (3,0) (3,1) (3,2) (3,3)
      localparam integer L0 = (s < 3) ? ((s == 0) ? 0 : 1) : 2;
      localparam integer J0 = (s == 0) ? 0 : ((s == 1) ? 0 : ((s == 2) ? 1 : ((s == 3) ? 0 : 1)));
      localparam integer L1 = (s == 0) ? 2 : 3;
      localparam integer J1 = (s == 0) ? 2 : s - 1;

      wire [4*CPLX_W-1:0] p_col;
      wire [4*CPLX_W-1:0] g_col;

      for (k = 0; k < 4; k = k + 1) begin : g_term
        assign p_col[k*CPLX_W+:CPLX_W] = second_bq ? p_bq[(k*4+J1)*CPLX_W+:CPLX_W] :
            p_bq[(k*4+J0)*CPLX_W+:CPLX_W];
        if (L0 < 2) begin : g_first_low
          assign g_col[k*CPLX_W+:CPLX_W] = second_bq ? g_last_reg[(k*2+L1-2)*CPLX_W+:CPLX_W] :
              g_last_reg[(k*2+L0)*CPLX_W+:CPLX_W];
        end else begin : g_first_high
          assign g_col[k*CPLX_W+:CPLX_W] = second_bq ? g_last_reg[(k*2+L1-2)*CPLX_W+:CPLX_W] :
              (four_bq ? g_wait_half[k*2*CPLX_W+:CPLX_W] : {CPLX_W{1'b0}});
        end
      end

      fi_eq_cdot #(
          .CONJ_B(1)
      ) u_dot (
          .aclk(aclk),
          .a   (p_col),
          .b   (g_col),
          .sum (b_half[s*DOT_W+:DOT_W])
      );

    end
  endgenerate

  // numerator Q = P^H T, two layers a cycle
  wire [8*DOT_W-1:0] q_half;

  generate
    for (l = 0; l < 2; l = l + 1) begin : g_qrow
      for (j = 0; j < 4; j = j + 1) begin : g_qcol

        wire [4*CPLX_W-1:0] p_row;

        for (k = 0; k < 4; k = k + 1) begin : g_term
          assign p_row[k*CPLX_W+:CPLX_W] = second_bq ? p_bq[(k*4+l+2)*CPLX_W+:CPLX_W] :
              p_bq[(k*4+l)*CPLX_W+:CPLX_W];
        end

        fi_eq_cdot #(
            .CONJ_B(1)
        ) u_qdot (
            .aclk(aclk),
            .a   ({t_bq[3][j], t_bq[2][j], t_bq[1][j], t_bq[0][j]}),
            .b   (p_row),
            .sum (q_half[(l*4+j)*DOT_W+:DOT_W])
        );
      end
    end
  endgenerate

  wire                b_valid;
  wire [10*DOT_W-1:0] b_whole;
  wire                q_valid;

  fi_eq_gather #(
      .W(5 * DOT_W)
  ) u_b_gather (
      .aclk     (aclk),
      .aresetn  (aresetn),
      .in_first (start_bq_out),
      .in_second(second_bq_out),
      .in_data  (b_half),
      .out_valid(b_valid),
      .out_data (b_whole)
  );

  fi_eq_gather #(
      .W(8 * DOT_W)
  ) u_q_gather (
      .aclk     (aclk),
      .aresetn  (aresetn),
      .in_first (start_bq_out),
      .in_second(second_bq_out),
      .in_data  (q_half),
      .out_valid(q_valid),
      .out_data (out_q)
  );

  fi_eq_vpipe #(
      .N(DOT_LAT)
  ) u_start_bq_out (
      .aclk     (aclk),
      .aresetn  (aresetn),
      .in_valid (p_valid),
      .out_valid(start_bq_out)
  );

  // B in row order (0,0) (1,0) (1,1) (2,0) (2,1) (2,2) (3,0) .. (3,3)
  assign out_b     = b_whole;
  assign out_valid = b_valid && q_valid;

endmodule
