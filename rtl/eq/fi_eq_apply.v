`include "fi_eq_fields.vh"

module fi_eq_apply (
    input  wire                    aclk,
    input  wire                    aresetn,
    input  wire                    w_valid,
    input  wire [       16*32-1:0] w_data,
    input  wire [        4*12-1:0] w_exp,
    input  wire [        4*36-1:0] w_mse,
    input  wire [        4*12-1:0] w_mexp,
    input  wire [             3:0] w_clamp,
    input  wire [             5:0] w_meta,
    input  wire                    side_valid,
    input  wire [`FI_EQSIDE_W-1:0] side_data,
    output wire                    side_ready,
    output wire                    out_valid,
    output wire [  `FI_EQEL_W-1:0] out_elem
);

  localparam MANT_W = 16;
  localparam EXP_W = 12;
  localparam CPLX_W = 32;
  localparam SUM_W = 36;
  localparam LAYER_W = 65;
  localparam REC_W = 16 * CPLX_W + 4 * EXP_W + 4 * SUM_W + 4 * EXP_W + 4 + 6;
  localparam DOT_LAT = 4;
  localparam signed [EXP_W-1:0] FLOOR_EXP = -12'sd26;
  localparam signed [EXP_W-1:0] CLAMP_EXP = -12'sd25;
  localparam [MANT_W-1:0] SINR_MIN = 16'h8000;
  localparam [16:0] DB_SCALE = 17'd49321;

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

  wire                    valid_7;
  wire                    valid_15;
  wire signed [      7:0] yexp_7;

  // the second element of a pair reuses the weights of the first
  reg         [REC_W-1:0] rec_hold_reg;
  reg                     second_reg;

  wire        [REC_W-1:0] rec_in;
  wire        [REC_W-1:0] rec_now;
  wire                    take;

  assign rec_in     = {w_meta, w_clamp, w_mexp, w_mse, w_exp, w_data};
  assign rec_now    = w_valid ? rec_in : rec_hold_reg;
  assign take       = w_valid || second_reg;
  assign side_ready = take;

  always @(posedge aclk) begin
    if (w_valid) begin
      rec_hold_reg <= rec_in;
    end
  end

  always @(posedge aclk) begin
    if (!aresetn) begin
      second_reg <= 1'b0;
    end else begin
      second_reg <= w_valid && w_meta[5];
    end
  end

  // stage 1: element with its weights
  reg                    valid_1_reg;
  reg [       REC_W-1:0] rec_1_reg;
  reg [`FI_EQSIDE_W-1:0] side_1_reg;

  always @(posedge aclk) begin
    rec_1_reg  <= rec_now;
    side_1_reg <= side_data;
  end

  wire [16*CPLX_W-1:0] w_1;

  assign w_1 = rec_1_reg[0+:16*CPLX_W];

  // stages 2 to 5: x = W y and g = Re(W h)
  wire [4*2*SUM_W-1:0] x_sum;
  wire [  4*SUM_W-1:0] g_sum;

  genvar i;
  generate
    for (i = 0; i < 4; i = i + 1) begin : g_layer

      fi_eq_cdot #(
          .CONJ_B(0)
      ) u_x (
          .aclk(aclk),
          .a   (w_1[i*4*CPLX_W+:4*CPLX_W]),
          .b   (side_1_reg[0+:4*CPLX_W]),
          .sum (x_sum[i*2*SUM_W+:2*SUM_W])
      );

      /* verilator lint_off UNUSEDSIGNAL */  // only the real part is the gain
      wire [2*SUM_W-1:0] g_both;
      /* verilator lint_on UNUSEDSIGNAL */

      fi_eq_cdot #(
          .CONJ_B(0)
      ) u_g (
          .aclk(aclk),
          .a   (w_1[i*4*CPLX_W+:4*CPLX_W]),
          .b   (side_1_reg[128+i*4*CPLX_W+:4*CPLX_W]),
          .sum (g_both)
      );

      assign g_sum[i*SUM_W+:SUM_W] = g_both[0+:SUM_W];

    end
  endgenerate

  // record and element fields at stage 5
  localparam KEEP_W = 4 * EXP_W + 4 * SUM_W + 4 * EXP_W + 4 + 6 + 8 + 8 + 24;
  wire [KEEP_W-1:0] keep_5;

  fi_eq_dline #(
      .W(KEEP_W),
      .N(DOT_LAT)
  ) u_keep5 (
      .aclk    (aclk),
      .aresetn (aresetn),
      .in_data ({side_1_reg[640+:40], rec_1_reg[16*CPLX_W+:REC_W-16*CPLX_W]}),
      .out_data(keep_5)
  );

  wire [4*EXP_W-1:0] wexp_5;
  wire [4*SUM_W-1:0] mse_5;
  wire [4*EXP_W-1:0] mexp_5;
  wire [3:0] clamp_5;
  wire [5:0] meta_5;
  wire signed [7:0] yexp_5;
  wire signed [7:0] hexp_5;
  wire [23:0] tags_5;

  assign wexp_5  = keep_5[0+:4*EXP_W];
  assign mse_5   = keep_5[4*EXP_W+:4*SUM_W];
  assign mexp_5  = keep_5[4*EXP_W+4*SUM_W+:4*EXP_W];
  assign clamp_5 = keep_5[8*EXP_W+4*SUM_W+:4];
  assign meta_5  = keep_5[8*EXP_W+4*SUM_W+4+:6];
  assign yexp_5  = keep_5[8*EXP_W+4*SUM_W+10+:8];
  assign hexp_5  = keep_5[8*EXP_W+4*SUM_W+18+:8];
  assign tags_5  = keep_5[8*EXP_W+4*SUM_W+26+:24];

  // x normalized by truncation (stages 6 and 7)
  wire [4*CPLX_W-1:0] x_norm;
  wire [4*8-1:0] x_delta;

  generate
    for (i = 0; i < 4; i = i + 1) begin : g_xnorm
      fi_eq_bnorm #(
          .N    (2),
          .W    (SUM_W),
          .TRUNC(1)
      ) u_norm (
          .aclk     (aclk),
          .in_data  (x_sum[i*2*SUM_W+:2*SUM_W]),
          .out_data (x_norm[i*CPLX_W+:CPLX_W]),
          .out_delta(x_delta[i*8+:8])
      );
    end
  endgenerate

  // gain (stage 6: leading bits, stage 7: mantissa and floor)
  reg [SUM_W-1:0] g_6_reg[0:3];
  reg [7:0] glrs_6_reg[0:3];
  reg signed [EXP_W-1:0] gexp_base_6_reg[0:3];
  reg [MANT_W-1:0] vmant_6_reg[0:3];
  reg signed [EXP_W-1:0] vexp_6_reg[0:3];

  reg [7:0] g_bits[0:3];
  reg [7:0] v_bits[0:3];
  /* verilator lint_off UNUSEDSIGNAL */  // only 16 bits below the top are kept
  reg [SUM_W-1:0] v_down[0:3];
  /* verilator lint_on UNUSEDSIGNAL */


  always @(*) begin : g_bits_loop
    integer a;
    for (a = 0; a < 4; a = a + 1) begin
      g_bits[a] = bit_length(g_sum[a*SUM_W+:SUM_W] ^ {SUM_W{g_sum[a*SUM_W+SUM_W-1]}});
      v_bits[a] = bit_length(mse_5[a*SUM_W+:SUM_W]);
      v_down[a] = mse_5[a*SUM_W+:SUM_W] >> (v_bits[a] - 8'd16);
    end
  end

  always @(posedge aclk) begin : g_loop
    integer a;
    for (a = 0; a < 4; a = a + 1) begin
      g_6_reg[a]         <= g_sum[a*SUM_W+:SUM_W];
      glrs_6_reg[a]      <= 8'd35 - g_bits[a];
      gexp_base_6_reg[a] <= $signed(wexp_5[a*EXP_W+:EXP_W]) + {{(EXP_W - 8) {hexp_5[7]}}, hexp_5};
      if (v_bits[a] >= 8'd16) begin
        vmant_6_reg[a] <= v_down[a][MANT_W-1:0];
      end else begin
        vmant_6_reg[a] <= mse_5[a*SUM_W+:MANT_W] << (8'd16 - v_bits[a]);
      end
      vexp_6_reg[a] <= $signed({4'd0, v_bits[a]}) - 12'sd1 + $signed(mexp_5[a*EXP_W+:EXP_W]);
    end
  end

  reg [MANT_W-1:0] gmant_7_reg[0:3];
  reg signed [EXP_W-1:0] gexp_7_reg[0:3];
  reg under_7_reg[0:3];
  reg [MANT_W-1:0] vmant_7_reg[0:3];
  reg signed [EXP_W-1:0] vexp_7_reg[0:3];

  reg [SUM_W-1:0] g_shifted[0:3];
  reg signed [EXP_W-1:0] g_exp_now[0:3];

  always @(*) begin : g_shifted_loop
    integer a;
    for (a = 0; a < 4; a = a + 1) begin
      g_shifted[a] = g_6_reg[a] << glrs_6_reg[a];
      g_exp_now[a] = 12'sd19 - $signed({4'd0, glrs_6_reg[a]}) + gexp_base_6_reg[a];
    end
  end

  always @(posedge aclk) begin : gmant_loop
    integer a;
    for (a = 0; a < 4; a = a + 1) begin
      if ($signed(g_6_reg[a]) <= 0 || g_exp_now[a] <= FLOOR_EXP) begin
        gmant_7_reg[a] <= 16'h8000;
        gexp_7_reg[a]  <= CLAMP_EXP;
        under_7_reg[a] <= 1'b1;
      end else begin
        gmant_7_reg[a] <= g_shifted[a][SUM_W-2-:MANT_W];
        gexp_7_reg[a]  <= g_exp_now[a];
        under_7_reg[a] <= 1'b0;
      end
      vmant_7_reg[a] <= vmant_6_reg[a];
      vexp_7_reg[a]  <= vexp_6_reg[a];
    end
  end

  // reciprocal of the gain (stages 8 to 12) and logarithms (stages 8 to 10)
  wire [4*MANT_W-1:0] grecip_12;
  wire [4*13-1:0] glog_10;
  wire [4*13-1:0] vlog_10;
  /* verilator lint_off UNUSEDSIGNAL */  // the valid of the reciprocal follows the element pipe
  wire [3:0] recip_valid;
  /* verilator lint_on UNUSEDSIGNAL */

  generate
    for (i = 0; i < 4; i = i + 1) begin : g_recip

      fi_recip #(
          .W(MANT_W)
      ) u_recip (
          .aclk     (aclk),
          .aresetn  (aresetn),
          .in_valid (valid_7),
          .in_mant  (gmant_7_reg[i]),
          .out_valid(recip_valid[i]),
          .out_mant (grecip_12[i*MANT_W+:MANT_W])
      );

      fi_eq_log2 u_glog (
          .aclk   (aclk),
          .in_mant(gmant_7_reg[i]),
          .out_log(glog_10[i*13+:13])
      );

      fi_eq_log2 u_vlog (
          .aclk   (aclk),
          .in_mant(vmant_7_reg[i]),
          .out_log(vlog_10[i*13+:13])
      );

    end
  endgenerate

  // exponents and flags wait for the logarithms
  localparam LOGSIDE_W = 4 * EXP_W + 4 * EXP_W + 4;
  wire [LOGSIDE_W-1:0] logside_10;
  wire [4*EXP_W-1:0] gexp_pack_7;
  wire [4*EXP_W-1:0] vexp_pack_7;
  wire [3:0] under_pack_7;

  generate
    for (i = 0; i < 4; i = i + 1) begin : g_pack7
      assign gexp_pack_7[i*EXP_W+:EXP_W] = gexp_7_reg[i];
      assign vexp_pack_7[i*EXP_W+:EXP_W] = vexp_7_reg[i];
      assign under_pack_7[i] = under_7_reg[i];
    end
  endgenerate

  fi_eq_dline #(
      .W(LOGSIDE_W),
      .N(3)
  ) u_logside (
      .aclk    (aclk),
      .aresetn (aresetn),
      .in_data ({under_pack_7, vexp_pack_7, gexp_pack_7}),
      .out_data(logside_10)
  );

  localparam META_W = 4 + 6;
  wire [META_W-1:0] meta_10;

  fi_eq_dline #(
      .W(META_W),
      .N(5)
  ) u_meta10 (
      .aclk    (aclk),
      .aresetn (aresetn),
      .in_data ({meta_5, clamp_5}),
      .out_data(meta_10)
  );

  // stage 11: logarithms of the gain and the MSE in Q.12, stage 12: their difference
  localparam L_W = 26;
  reg signed [L_W-1:0] lgain_11_reg[0:3];
  reg signed [L_W-1:0] lmse_11_reg[0:3];
  reg zf_11_reg;
  reg ill_11_reg[0:3];
  reg signed [L_W-1:0] l2_12_reg[0:3];
  reg ill_12_reg[0:3];
  wire signed [L_W-1:0] log_mse[0:3];
  wire signed [L_W-1:0] log_gain[0:3];

  generate
    for (i = 0; i < 4; i = i + 1) begin : g_logint
      assign log_mse[i] = {
        {(L_W - EXP_W - 12) {logside_10[4*EXP_W+i*EXP_W+EXP_W-1]}},
        logside_10[4*EXP_W+i*EXP_W+:EXP_W],
        12'd0
      };
      assign log_gain[i] = {
        {(L_W - EXP_W - 12) {logside_10[i*EXP_W+EXP_W-1]}}, logside_10[i*EXP_W+:EXP_W], 12'd0
      };
    end
  endgenerate

  always @(posedge aclk) begin : l2_loop
    integer a;
    zf_11_reg <= meta_10[4+3];
    for (a = 0; a < 4; a = a + 1) begin
      lgain_11_reg[a] <= log_gain[a] + 26'sd61440 + $signed({13'd0, glog_10[a*13+:13]});
      lmse_11_reg[a]  <= log_mse[a] + $signed({13'd0, vlog_10[a*13+:13]});
      if (meta_10[4+3]) begin
        ill_11_reg[a] <= meta_10[a] || logside_10[8*EXP_W+a];
      end else begin
        ill_11_reg[a] <= logside_10[8*EXP_W+a];
      end
      if (zf_11_reg) begin
        l2_12_reg[a] <= -lmse_11_reg[a];
      end else begin
        l2_12_reg[a] <= lgain_11_reg[a] - lmse_11_reg[a];
      end
      ill_12_reg[a] <= ill_11_reg[a];
    end
  end

  // stage 13: products with the dB scale, stage 14: rounded sum, stage 15: saturated
  localparam DB_W = L_W + 31;
  reg signed [L_W+17:0] db_hi_13_reg[0:3];
  reg [28:0] db_lo_13_reg[0:3];
  reg ill_13_reg[0:3];
  reg signed [DB_W-1:0] db_14_reg[0:3];
  reg ill_14_reg[0:3];

  wire signed [L_W+17:0] db_int[0:3];
  /* verilator lint_off UNUSEDSIGNAL */  // the fraction bits are rounded away
  wire signed [DB_W-1:0] db_scaled[0:3];
  /* verilator lint_on UNUSEDSIGNAL */
  reg [MANT_W-1:0] sinr_sat[0:3];

  generate
    for (i = 0; i < 4; i = i + 1) begin : g_db
      assign db_int[i]    = $signed({{18{l2_12_reg[i][L_W-1]}}, l2_12_reg[i]}) >>> 12;
      assign db_scaled[i] = db_14_reg[i] >>> 18;
    end
  endgenerate

  always @(posedge aclk) begin : db_hi_loop
    integer a;
    for (a = 0; a < 4; a = a + 1) begin
      db_hi_13_reg[a] <= db_int[a] * $signed({1'b0, DB_SCALE});
      db_lo_13_reg[a] <= l2_12_reg[a][11:0] * DB_SCALE[15:0];
      ill_13_reg[a] <= ill_12_reg[a];
      db_14_reg[a]    <= {{(DB_W - L_W - 30) {db_hi_13_reg[a][L_W+17]}}, db_hi_13_reg[a], 12'd0} +
          $signed(
          {28'd0, db_lo_13_reg[a]}
      ) + (57'sd1 <<< 17);
      ill_14_reg[a] <= ill_13_reg[a];
    end
  end

  always @(*) begin : sinr_loop
    integer a;
    for (a = 0; a < 4; a = a + 1) begin
      if (ill_14_reg[a]) begin
        sinr_sat[a] = SINR_MIN;
      end else if (db_scaled[a] > 57'sd32767) begin
        sinr_sat[a] = 16'h7fff;
      end else if (db_scaled[a] < -57'sd32768) begin
        sinr_sat[a] = SINR_MIN;
      end else begin
        sinr_sat[a] = db_scaled[a][MANT_W-1:0];
      end
    end
  end

  // output exponent, formed while the reciprocal runs
  wire [4*EXP_W-1:0] wexp_7;
  reg signed [EXP_W-1:0] oexp_part_8_reg[0:3];
  reg signed [EXP_W-1:0] oexp_gap_8_reg[0:3];
  reg [4*EXP_W-1:0] oexp_9_reg;

  fi_eq_dline #(
      .W(4 * EXP_W + 8),
      .N(2)
  ) u_wexp7 (
      .aclk    (aclk),
      .aresetn (aresetn),
      .in_data ({yexp_5, wexp_5}),
      .out_data({yexp_7, wexp_7})
  );

  always @(posedge aclk) begin : oexp_loop
    integer a;
    for (a = 0; a < 4; a = a + 1) begin
      oexp_part_8_reg[a] <= $signed(
          wexp_7[a*EXP_W+:EXP_W]
      ) + $signed(
          {{(EXP_W - 8) {yexp_7[7]}}, yexp_7}
      ) - 12'sd15;
      oexp_gap_8_reg[a] <= $signed(
          {{(EXP_W - 8) {x_delta[a*8+7]}}, x_delta[a*8+:8]}
      ) - gexp_7_reg[a];
      oexp_9_reg[a*EXP_W+:EXP_W] <= oexp_part_8_reg[a] + oexp_gap_8_reg[a];
    end
  end

  // unbiased output (stage 13: product, stage 14: rounded)
  wire [4*CPLX_W-1:0] xside_12;
  wire [ 4*EXP_W-1:0] oexp_13;

  fi_eq_dline #(
      .W(4 * CPLX_W),
      .N(5)
  ) u_xside (
      .aclk    (aclk),
      .aresetn (aresetn),
      .in_data (x_norm),
      .out_data(xside_12)
  );

  fi_eq_dline #(
      .W(4 * EXP_W),
      .N(4)
  ) u_oexp (
      .aclk    (aclk),
      .aresetn (aresetn),
      .in_data (oexp_9_reg),
      .out_data(oexp_13)
  );

  reg signed [2*MANT_W:0] out_re_13_reg[0:3];
  reg signed [2*MANT_W:0] out_im_13_reg[0:3];

  always @(posedge aclk) begin : out_re_loop
    integer a;
    for (a = 0; a < 4; a = a + 1) begin
      out_re_13_reg[a] <= $signed(
          xside_12[a*CPLX_W+:MANT_W]
      ) * $signed(
          {1'b0, grecip_12[a*MANT_W+:MANT_W]}
      );
      out_im_13_reg[a] <= $signed(
          xside_12[a*CPLX_W+MANT_W+:MANT_W]
      ) * $signed(
          {1'b0, grecip_12[a*MANT_W+:MANT_W]}
      );
    end
  end

  wire signed [2*MANT_W+1:0] round_re[0:3];
  wire signed [2*MANT_W+1:0] round_im[0:3];
  /* verilator lint_off UNUSEDSIGNAL */  // the low bits are rounded away
  wire signed [2*MANT_W+1:0] scaled_re[0:3];
  wire signed [2*MANT_W+1:0] scaled_im[0:3];
  /* verilator lint_on UNUSEDSIGNAL */
  reg [MANT_W-1:0] sat_re_14_reg[0:3];
  reg [MANT_W-1:0] sat_im_14_reg[0:3];
  reg [EXP_W-1:0] oexp_14_reg[0:3];

  generate
    for (i = 0; i < 4; i = i + 1) begin : g_round
      assign round_re[i]  = {out_re_13_reg[i][2*MANT_W], out_re_13_reg[i]} + 34'sd16384;
      assign round_im[i]  = {out_im_13_reg[i][2*MANT_W], out_im_13_reg[i]} + 34'sd16384;
      assign scaled_re[i] = round_re[i] >>> 15;
      assign scaled_im[i] = round_im[i] >>> 15;
    end
  endgenerate

  always @(posedge aclk) begin : sat_re_loop
    integer a;
    for (a = 0; a < 4; a = a + 1) begin
      if (scaled_re[a] > 34'sd32767) begin
        sat_re_14_reg[a] <= 16'h7fff;
      end else if (scaled_re[a] < -34'sd32768) begin
        sat_re_14_reg[a] <= 16'h8000;
      end else begin
        sat_re_14_reg[a] <= scaled_re[a][MANT_W-1:0];
      end
      if (scaled_im[a] > 34'sd32767) begin
        sat_im_14_reg[a] <= 16'h7fff;
      end else if (scaled_im[a] < -34'sd32768) begin
        sat_im_14_reg[a] <= 16'h8000;
      end else begin
        sat_im_14_reg[a] <= scaled_im[a][MANT_W-1:0];
      end
      oexp_14_reg[a] <= oexp_13[a*EXP_W+:EXP_W];
    end
  end

  // fields of the element at stage 15
  wire [23:0] tags_14;
  wire [2:0] rank_14;
  wire fail_14;

  fi_eq_dline #(
      .W(24 + 3),
      .N(9)
  ) u_tags14 (
      .aclk    (aclk),
      .aresetn (aresetn),
      .in_data ({meta_5[2:0], tags_5}),
      .out_data({rank_14, tags_14})
  );

  assign fail_14 = tags_14[`FI_EQT_FAIL];

  reg [`FI_EQEL_W-1:0] elem_15_reg;

  always @(posedge aclk) begin : elem_loop
    integer a;
    for (a = 0; a < 4; a = a + 1) begin
      if (fail_14) begin
        elem_15_reg[a*LAYER_W+:LAYER_W] <= {1'b0, {MANT_W{1'b0}}, SINR_MIN, {(2 * MANT_W) {1'b0}}};
      end else begin
        elem_15_reg[a*LAYER_W+:LAYER_W] <= {
          ill_14_reg[a],
          {{(MANT_W - EXP_W) {oexp_14_reg[a][EXP_W-1]}}, oexp_14_reg[a]},
          sinr_sat[a],
          sat_im_14_reg[a],
          sat_re_14_reg[a]
        };
      end
    end
    elem_15_reg[`FI_EQEL_TAGS_LSB+:`FI_EQT_W] <= tags_14;
    elem_15_reg[`FI_EQEL_RANK_LSB+:`FI_EQMETA_RANK_W] <= rank_14;
  end

  // valid chain
  always @(posedge aclk) begin
    if (!aresetn) begin
      valid_1_reg <= 1'b0;
    end else begin
      valid_1_reg <= take;
    end
  end

  fi_eq_vpipe #(
      .N(6)
  ) u_valid7 (
      .aclk     (aclk),
      .aresetn  (aresetn),
      .in_valid (valid_1_reg),
      .out_valid(valid_7)
  );

  fi_eq_vpipe #(
      .N(8)
  ) u_valid15 (
      .aclk     (aclk),
      .aresetn  (aresetn),
      .in_valid (valid_7),
      .out_valid(valid_15)
  );

  assign out_valid = valid_15;
  assign out_elem  = elem_15_reg;

  /* verilator lint_off UNUSEDSIGNAL */  // the side queue is never empty here, its checker asserts so
  wire unused_side_valid;
  /* verilator lint_on UNUSEDSIGNAL */
  assign unused_side_valid = side_valid;

endmodule
