`include "fi_eq_fields.vh"

module fi_eq_load (
    input  wire                                   aclk,
    input  wire                                   aresetn,
    input  wire                                   in_valid,
    input  wire [   `FI_EQ_NTRI*`FI_EQ_DOT_W-1:0] in_b,
    input  wire [     `FI_NLINK*`FI_EQ_DOT_W-1:0] in_q,
    input  wire [               `FI_EQMETA_W-1:0] in_meta,
    input  wire [               `FI_EQ_EXP_W-1:0] in_qbase,
    input  wire [               `FI_EQ_LAM_W-1:0] in_lam,
    output wire                                   out_valid,
    output wire [   `FI_NLAYER*`FI_EQ_MANT_W-1:0] out_recip,
    output wire [    `FI_NLAYER*`FI_EQ_EXP_W-1:0] out_exp,
    output wire [                 `FI_NLAYER-1:0] out_clamp,
    output wire [`FI_EQ_NOFF*`FI_EQ_X_CPLX_W-1:0] out_x,
    output wire [       `FI_NLINK*`FI_CPLX_W-1:0] out_q,
    output wire [               `FI_EQ_EXP_W-1:0] out_qexp,
    output wire [               `FI_EQ_EXP_W-1:0] out_aexp,
    output wire [               `FI_EQMETA_W-1:0] out_meta
);

  localparam MANT_W = `FI_EQ_MANT_W;
  localparam EXP_W = `FI_EQ_EXP_W;
  localparam CPLX_W = `FI_CPLX_W;
  localparam SUM_W = `FI_EQ_SUM_W;
  localparam DOT_W = `FI_EQ_DOT_W;
  localparam META_W = `FI_EQMETA_W;
  localparam S_W = `FI_EQ_S_W;
  localparam LANES = `FI_EQ_BEAT_OFF;
  localparam Q_W = `FI_NLINK * CPLX_W;
  localparam NORM_LAT = 2;
  localparam LDL_LAT = 47;
  localparam A_LAT = 7;
  localparam SIDE_LAT = A_LAT + LDL_LAT - NORM_LAT - 1;
  localparam FLOOR_SHIFT = 4;
  localparam [MANT_W-1:0] UNIT_DIAG = 16'h4000;
  localparam SIDE_W = Q_W + 2 * EXP_W + META_W;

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

  genvar l;
  genvar j;
  genvar n;

  // gram entries in row order
  wire [SUM_W-1:0] b_re[0:3][0:3];
  wire [SUM_W-1:0] b_im[0:3][0:3];

  generate
    for (l = 0; l < 4; l = l + 1) begin : g_brow
      for (j = 0; j < 4; j = j + 1) begin : g_bcol
        if (j <= l) begin : g_lower
          assign b_re[l][j] = in_b[(l*(l+1)/2+j)*DOT_W+:SUM_W];
          assign b_im[l][j] = in_b[(l*(l+1)/2+j)*DOT_W+SUM_W+:SUM_W];
        end else begin : g_upper
          assign b_re[l][j] = {SUM_W{1'b0}};
          assign b_im[l][j] = {SUM_W{1'b0}};
        end
      end
    end
  endgenerate

  wire [2:0] rank_1;
  wire zf_1;
  wire [3:0] active_1;
  wire [EXP_W+META_W-1:0] side_1;
  wire [`FI_EQ_LAM_W-1:0] side_2;

  assign side_1 = {in_meta, in_qbase};
  assign side_2 = in_lam;
  assign rank_1 = in_meta[`FI_EQMETA_RANK_LSB+:`FI_EQMETA_RANK_W];
  assign zf_1   = in_meta[`FI_EQMETA_ZF];

  generate
    for (l = 0; l < 4; l = l + 1) begin : g_active
      assign active_1[l] = (rank_1 > l);
    end
  endgenerate

  // A 4x4 solve brings the terms of row 3 of A one cycle after the rest, as
  // the LDL core takes them. B and Q hold for that cycle.
  reg second_1_reg;
  reg second_2_reg;

  always @(posedge aclk) begin
    if (!aresetn) begin
      second_1_reg <= 1'b0;
      second_2_reg <= 1'b0;
    end else begin
      second_1_reg <= in_valid && active_1[2];
      second_2_reg <= second_1_reg;
    end
  end

  // Q normalization
  wire [Q_W-1:0] q_4;
  wire signed [7:0] q_delta;
  /* verilator lint_off UNUSEDSIGNAL */  // Q leaves whole
  wire [Q_W/2-1:0] q_half;
  /* verilator lint_on UNUSEDSIGNAL */

  fi_eq_bnorm_fold #(
      .N    (2 * `FI_NLINK),
      .W    (SUM_W),
      .TRUNC(0)
  ) u_qnorm (
      .aclk     (aclk),
      .aresetn  (aresetn),
      .in_first (in_valid),
      .in_second(second_1_reg),
      .in_data  (in_q),
      .out_half (q_half),
      .out_data (q_4),
      .out_delta(q_delta)
  );

  // bit length of the active entries of B
  reg [SUM_W-1:0] magnitude_or;

  always @(*) begin : magnitude_or_loop
    integer a;
    integer c;
    magnitude_or = {SUM_W{1'b0}};
    for (a = 0; a < 4; a = a + 1) begin
      for (c = 0; c <= a; c = c + 1) begin
        if (active_1[a] && active_1[c]) begin
          magnitude_or = magnitude_or | (b_re[a][c] ^ {SUM_W{b_re[a][c][SUM_W-1]}});
          if (a != c) begin
            magnitude_or = magnitude_or | (b_im[a][c] ^ {SUM_W{b_im[a][c][SUM_W-1]}});
          end
        end
      end
    end
  end

  reg [7:0] b_bits_2_reg;
  reg [3:0] active_2_reg;
  reg zf_2_reg;

  always @(posedge aclk) begin
    b_bits_2_reg <= bit_length(magnitude_or);
    active_2_reg <= active_1;
    zf_2_reg     <= zf_1;
  end

  // The diagonal lanes carry the whole diagonal with the first cycle, because
  // the floor of the first pivot needs its trace. The lower lanes carry
  // (1,0) (2,0) (2,1) and then (3,0) (3,1) (3,2), zero where inactive.
  reg [SUM_W-1:0] diag_2_reg[0:3];
  reg [SUM_W-1:0] off_re_2_reg[0:LANES-1];
  reg [SUM_W-1:0] off_im_2_reg[0:LANES-1];

  always @(posedge aclk) begin : diag_2_loop
    integer a;
    for (a = 0; a < 4; a = a + 1) begin
      diag_2_reg[a] <= b_re[a][a];
    end
  end

  generate
    for (n = 0; n < LANES; n = n + 1) begin : g_lane_in

      localparam integer ROW = (n == 0) ? 1 : 2;
      localparam integer COL = (n == 2) ? 1 : 0;

      always @(posedge aclk) begin
        if (second_1_reg) begin
          off_re_2_reg[n] <= (active_2_reg[3] && active_2_reg[n]) ? b_re[3][n] : {SUM_W{1'b0}};
          off_im_2_reg[n] <= (active_2_reg[3] && active_2_reg[n]) ? b_im[3][n] : {SUM_W{1'b0}};
        end else begin
          off_re_2_reg[n] <= (active_1[ROW] && active_1[COL]) ? b_re[ROW][COL] : {SUM_W{1'b0}};
          off_im_2_reg[n] <= (active_1[ROW] && active_1[COL]) ? b_im[ROW][COL] : {SUM_W{1'b0}};
        end
      end

    end
  endgenerate

  // scale of A, the larger of the entries and the loading
  wire signed [EXP_W-1:0] lam_top_2;
  wire signed [EXP_W-1:0] lam_base_2;
  wire signed [EXP_W-1:0] aexp_base_2;
  wire signed [EXP_W-1:0] top;

  assign lam_top_2 = side_2[0+:EXP_W];
  assign lam_base_2 = side_2[EXP_W+:EXP_W];
  assign aexp_base_2 = side_2[2*EXP_W+:EXP_W];
  assign top = (!zf_2_reg && (lam_top_2 > $signed(
      {4'd0, b_bits_2_reg}
  ))) ? lam_top_2 : $signed(
      {4'd0, b_bits_2_reg}
  );

  reg [SUM_W-1:0] diag_3_reg[0:3];
  reg [SUM_W-1:0] off_re_3_reg[0:LANES-1];
  reg [SUM_W-1:0] off_im_3_reg[0:LANES-1];
  reg signed [EXP_W-1:0] shift_3_reg;
  reg signed [EXP_W-1:0] lam_exp_3_reg;
  reg signed [EXP_W-1:0] aexp_3_reg;
  reg [3:0] active_3_reg;
  reg zf_3_reg;

  always @(posedge aclk) begin : lane_3_loop
    integer a;
    for (a = 0; a < 4; a = a + 1) begin
      diag_3_reg[a] <= diag_2_reg[a];
    end
    for (a = 0; a < LANES; a = a + 1) begin
      off_re_3_reg[a] <= off_re_2_reg[a];
      off_im_3_reg[a] <= off_im_2_reg[a];
    end
    if (!second_2_reg) begin
      shift_3_reg <= 12'sd14 - top;
    end
    lam_exp_3_reg <= lam_base_2 - top;
    aexp_3_reg    <= aexp_base_2 + top;
    active_3_reg  <= active_2_reg;
    zf_3_reg      <= zf_2_reg;
  end

  // B rounded to the scale of A, loading decoded
  localparam AL_W = 20;

  reg signed [AL_W-1:0] al_diag_4_reg[0:3];
  reg signed [AL_W-1:0] al_re_4_reg[0:LANES-1];
  reg signed [AL_W-1:0] al_im_4_reg[0:LANES-1];
  reg signed [AL_W:0] lam_4_reg;
  reg [3:0] active_4_reg;

  generate
    for (l = 0; l < 4; l = l + 1) begin : g_diag_align

      wire signed [AL_W-1:0] al_diag;

      fi_eq_shsat #(
          .IN_W (SUM_W),
          .OUT_W(AL_W),
          .SH_W (EXP_W)
      ) u_diag (
          .in_data (diag_3_reg[l]),
          .shift   (shift_3_reg),
          .out_data(al_diag)
      );

      always @(posedge aclk) begin
        al_diag_4_reg[l] <= al_diag;
      end

    end

    for (n = 0; n < LANES; n = n + 1) begin : g_off_align

      wire signed [AL_W-1:0] al_re;
      wire signed [AL_W-1:0] al_im;

      fi_eq_shsat #(
          .IN_W (SUM_W),
          .OUT_W(AL_W),
          .SH_W (EXP_W)
      ) u_re (
          .in_data (off_re_3_reg[n]),
          .shift   (shift_3_reg),
          .out_data(al_re)
      );

      fi_eq_shsat #(
          .IN_W (SUM_W),
          .OUT_W(AL_W),
          .SH_W (EXP_W)
      ) u_im (
          .in_data (off_im_3_reg[n]),
          .shift   (shift_3_reg),
          .out_data(al_im)
      );

      always @(posedge aclk) begin
        al_re_4_reg[n] <= al_re;
        al_im_4_reg[n] <= al_im;
      end

    end
  endgenerate

  always @(posedge aclk) begin
    if (zf_3_reg || lam_exp_3_reg[EXP_W-1]) begin
      lam_4_reg <= {(AL_W + 1) {1'b0}};
    end else if (lam_exp_3_reg > 12'sd15) begin
      lam_4_reg <= 21'sd32768;
    end else begin
      lam_4_reg <= 21'sd1 <<< lam_exp_3_reg[3:0];
    end
    active_4_reg <= active_3_reg;
  end

  // A entries, loaded and saturated
  reg [  MANT_W-1:0] a_diag_5_reg [      0:3];
  reg [2*MANT_W-1:0] a_off_5_reg  [0:LANES-1];
  reg [         3:0] active_5_reg;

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

  always @(posedge aclk) begin : a_5_loop
    integer a;
    for (a = 0; a < 4; a = a + 1) begin
      if (!active_4_reg[a]) begin
        a_diag_5_reg[a] <= UNIT_DIAG;
      end else begin
        a_diag_5_reg[a] <= sat16({al_diag_4_reg[a][AL_W-1], al_diag_4_reg[a]} + lam_4_reg);
      end
    end
    for (a = 0; a < LANES; a = a + 1) begin
      a_off_5_reg[a] <= {
        sat16({al_im_4_reg[a][AL_W-1], al_im_4_reg[a]}),
        sat16({al_re_4_reg[a][AL_W-1], al_re_4_reg[a]})
      };
    end
    active_5_reg <= active_4_reg;
  end

  // trace of the active diagonal and the floor
  reg [4*MANT_W-1:0] a_diag_6_reg;
  reg [LANES*CPLX_W-1:0] a_off_6_reg;
  reg signed [MANT_W:0] pair_6_reg[0:1];
  reg [4*MANT_W-1:0] a_diag_7_reg;
  reg [LANES*CPLX_W-1:0] a_off_7_reg;
  reg signed [MANT_W+1:0] trace_7_reg;
  reg [4*MANT_W-1:0] a_diag_8_reg;
  reg [LANES*CPLX_W-1:0] a_off_8_reg;
  reg signed [S_W-1:0] floor_8_reg;

  reg signed [MANT_W-1:0] trace_term[0:3];

  always @(*) begin : trace_term_loop
    integer a;
    for (a = 0; a < 4; a = a + 1) begin
      trace_term[a] = active_5_reg[a] ? a_diag_5_reg[a] : {MANT_W{1'b0}};
    end
  end

  always @(posedge aclk) begin : a_6_loop
    integer a;
    for (a = 0; a < 4; a = a + 1) begin
      a_diag_6_reg[a*MANT_W+:MANT_W] <= a_diag_5_reg[a];
    end
    for (a = 0; a < LANES; a = a + 1) begin
      a_off_6_reg[a*CPLX_W+:CPLX_W] <= a_off_5_reg[a];
    end
    pair_6_reg[0] <= {trace_term[0][MANT_W-1], trace_term[0]} + {trace_term[1][MANT_W-1], trace_term[1]};
    pair_6_reg[1] <= {trace_term[2][MANT_W-1], trace_term[2]} + {trace_term[3][MANT_W-1], trace_term[3]};
    a_diag_7_reg <= a_diag_6_reg;
    a_off_7_reg <= a_off_6_reg;
    trace_7_reg <= {pair_6_reg[0][MANT_W], pair_6_reg[0]} + {pair_6_reg[1][MANT_W], pair_6_reg[1]};
    a_diag_8_reg <= a_diag_7_reg;
    a_off_8_reg <= a_off_7_reg;
    if (trace_7_reg <= 0) begin
      floor_8_reg <= 34'sd1;
    end else begin
      floor_8_reg <=
          $signed({{(S_W - MANT_W - 2 - FLOOR_SHIFT) {1'b0}}, trace_7_reg, {FLOOR_SHIFT{1'b0}}});
    end
  end

  // Q and exponents wait for the factorization
  reg signed [EXP_W-1:0] qexp_4_reg;
  reg signed [EXP_W-1:0] aexp_4_reg;
  reg [META_W-1:0] meta_4_reg;
  wire [META_W-1:0] meta_3;
  wire signed [EXP_W-1:0] qexp_3;
  wire [EXP_W+META_W-1:0] side_3;

  fi_eq_dline #(
      .W(EXP_W + META_W),
      .N(NORM_LAT)
  ) u_side15 (
      .aclk    (aclk),
      .aresetn (aresetn),
      .in_data (side_1),
      .out_data(side_3)
  );

  assign meta_3 = side_3[EXP_W+:META_W];
  assign qexp_3 = side_3[0+:EXP_W] + {{(EXP_W - 8) {q_delta[7]}}, q_delta};

  always @(posedge aclk) begin
    qexp_4_reg <= qexp_3;
    aexp_4_reg <= aexp_3_reg;
    meta_4_reg <= meta_3;
  end

  // valid chain
  wire valid_8;

  fi_eq_vpipe #(
      .N(A_LAT)
  ) u_valid_a (
      .aclk     (aclk),
      .aresetn  (aresetn),
      .in_valid (in_valid),
      .out_valid(valid_8)
  );

  wire four_8;

  fi_eq_dline #(
      .W(1),
      .N(A_LAT)
  ) u_four_8 (
      .aclk    (aclk),
      .aresetn (aresetn),
      .in_data (active_1[2]),
      .out_data(four_8)
  );

  fi_eq_ldl u_ldl (
      .aclk     (aclk),
      .aresetn  (aresetn),
      .in_valid (valid_8),
      .in_four  (four_8),
      .in_diag  (a_diag_8_reg),
      .in_off   (a_off_8_reg),
      .in_floor (floor_8_reg),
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
      .in_data ({meta_4_reg, aexp_4_reg, qexp_4_reg, q_4}),
      .out_data({out_meta, out_aexp, out_qexp, out_q})
  );

endmodule
