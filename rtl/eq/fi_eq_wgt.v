`include "fi_eq_fields.vh"

module fi_eq_wgt (
    input  wire                                   aclk,
    input  wire                                   aresetn,
    input  wire                                   in_valid,
    input  wire [   `FI_NLAYER*`FI_EQ_MANT_W-1:0] in_recip,
    input  wire [    `FI_NLAYER*`FI_EQ_EXP_W-1:0] in_exp,
    input  wire [                 `FI_NLAYER-1:0] in_clamp,
    input  wire [`FI_EQ_NOFF*`FI_EQ_X_CPLX_W-1:0] in_x,
    input  wire [       `FI_NLINK*`FI_CPLX_W-1:0] in_q,
    input  wire [               `FI_EQ_EXP_W-1:0] in_qexp,
    input  wire [               `FI_EQ_EXP_W-1:0] in_aexp,
    input  wire [               `FI_EQMETA_W-1:0] in_meta,
    output wire                                   out_valid,
    output wire [       `FI_NLINK*`FI_CPLX_W-1:0] out_w,
    output wire [    `FI_NLAYER*`FI_EQ_EXP_W-1:0] out_wexp,
    output wire [    `FI_NLAYER*`FI_EQ_SUM_W-1:0] out_mse,
    output wire [    `FI_NLAYER*`FI_EQ_EXP_W-1:0] out_mexp,
    output wire [                 `FI_NLAYER-1:0] out_clamp,
    output wire [               `FI_EQMETA_W-1:0] out_meta
);

  localparam MANT_W = `FI_EQ_MANT_W;
  localparam EXP_W = `FI_EQ_EXP_W;
  localparam CPLX_W = `FI_CPLX_W;
  localparam X_W = `FI_EQ_X_W;
  localparam SUM_W = `FI_EQ_SUM_W;
  localparam DOT_W = `FI_EQ_DOT_W;
  localparam META_W = `FI_EQMETA_W;
  localparam HALF_W = `FI_EQ_MSE_HALF_W;
  localparam NORM_LAT = 2;
  localparam MSE_LAT = 8;
  localparam PROD_LAT = 4;
  localparam SCALE_LAT = 2;
  localparam GATHER_LAT = 2;
  localparam WSUM_LAT = 5;

  // stage numbers, each folded unit taking two rows a cycle
  localparam V_AT = 1 + NORM_LAT;
  localparam U_AT = V_AT + PROD_LAT + GATHER_LAT + NORM_LAT;
  localparam W_AT = U_AT + SCALE_LAT + GATHER_LAT;
  localparam WN_AT = W_AT + WSUM_LAT + GATHER_LAT;
  localparam LAT = WN_AT + NORM_LAT;

  function automatic integer off_index;
    input integer row;
    input integer col;
    begin
      off_index = row - 1 + ((col == 0) ? 0 : col + 1);
    end
  endfunction

  genvar i;
  genvar j;

  // stage 1: the solve, held for both halves
  reg                                   start_1_reg;
  reg                                   second_1_reg;
  reg [`FI_EQ_NOFF*`FI_EQ_X_CPLX_W-1:0] x_1_reg;
  reg [                  16*CPLX_W-1:0] q_1_reg;
  reg [                   4*MANT_W-1:0] recip_1_reg;
  reg [                    4*EXP_W-1:0] rexp_1_reg;
  reg [                            3:0] clamp_1_reg;
  reg [                      EXP_W-1:0] qexp_1_reg;
  reg [                      EXP_W-1:0] aexp_1_reg;
  reg [                     META_W-1:0] meta_1_reg;

  always @(posedge aclk) begin
    if (in_valid) begin
      x_1_reg     <= in_x;
      q_1_reg     <= in_q;
      recip_1_reg <= in_recip;
      rexp_1_reg  <= in_exp;
      clamp_1_reg <= in_clamp;
      qexp_1_reg  <= in_qexp;
      aexp_1_reg  <= in_aexp;
      meta_1_reg  <= in_meta;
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
  wire start_v;
  wire v_valid;
  wire start_u;
  wire second_vn;
  wire second_u;
  wire start_u_out;
  wire second_u_out;
  wire u_valid;

  fi_eq_vpipe #(
      .N(V_AT - 1)
  ) u_start_v (
      .aclk     (aclk),
      .aresetn  (aresetn),
      .in_valid (start_1_reg),
      .out_valid(start_v)
  );

  fi_eq_vpipe #(
      .N(NORM_LAT)
  ) u_start_u (
      .aclk     (aclk),
      .aresetn  (aresetn),
      .in_valid (v_valid),
      .out_valid(start_u)
  );

  fi_eq_vpipe #(
      .N(U_AT - 1 - NORM_LAT)
  ) u_second_vn (
      .aclk     (aclk),
      .aresetn  (aresetn),
      .in_valid (second_1_reg),
      .out_valid(second_vn)
  );

  fi_eq_vpipe #(
      .N(NORM_LAT)
  ) u_second_u (
      .aclk     (aclk),
      .aresetn  (aresetn),
      .in_valid (second_vn),
      .out_valid(second_u)
  );

  fi_eq_vpipe #(
      .N(SCALE_LAT)
  ) u_start_u_out (
      .aclk     (aclk),
      .aresetn  (aresetn),
      .in_valid (start_u),
      .out_valid(start_u_out)
  );

  fi_eq_vpipe #(
      .N(SCALE_LAT)
  ) u_second_u_out (
      .aclk     (aclk),
      .aresetn  (aresetn),
      .in_valid (second_u),
      .out_valid(second_u_out)
  );

  // N with its unit diagonal in one block
  wire [13*MANT_W-1:0] n_norm;
  wire signed [7:0] n_delta;

  fi_eq_bnorm #(
      .N    (13),
      .W    (X_W),
      .TRUNC(0)
  ) u_nnorm (
      .aclk     (aclk),
      .in_data  ({x_1_reg, 32'h0040_0000}),
      .out_data (n_norm),
      .out_delta(n_delta)
  );

  localparam SIDE_V_W = 16 * CPLX_W + 4 * MANT_W + 4 * EXP_W + 4 + 2 * EXP_W + META_W;
  wire [SIDE_V_W-1:0] side_v;

  fi_eq_dline #(
      .W(SIDE_V_W),
      .N(V_AT - 1)
  ) u_side_v (
      .aclk(aclk),
      .aresetn(aresetn),
      .in_data({meta_1_reg, aexp_1_reg, qexp_1_reg, clamp_1_reg, rexp_1_reg, recip_1_reg, q_1_reg}),
      .out_data(side_v)
  );

  wire [16*CPLX_W-1:0] q_v;
  wire [4*MANT_W-1:0] recip_v;
  wire [4*EXP_W-1:0] rexp_v;
  wire signed [EXP_W-1:0] nexp_v;
  wire [3:0] active_v;

  assign q_v     = side_v[0+:16*CPLX_W];
  assign recip_v = side_v[16*CPLX_W+:4*MANT_W];
  assign rexp_v  = side_v[16*CPLX_W+4*MANT_W+:4*EXP_W];
  assign nexp_v  = {{(EXP_W - 8) {n_delta[7]}}, n_delta} - 12'sd22;

  generate
    for (i = 0; i < 4; i = i + 1) begin : g_active
      assign active_v[i] = (side_v[SIDE_V_W-META_W+:3] > i);
    end
  endgenerate

  // V = N Q
  wire [16*DOT_W-1:0] v_whole;

  fi_eq_vsum u_vsum (
      .aclk     (aclk),
      .aresetn  (aresetn),
      .in_valid (start_v),
      .in_four  (active_v[2]),
      .in_n     (n_norm),
      .in_q     (q_v),
      .out_valid(v_valid),
      .out_v    (v_whole)
  );

  // rows normalized, rows 0 and 1 in the first cycle and rows 2 and 3 in the second
  wire [8*CPLX_W-1:0] v_norm_half;
  wire [2*8-1:0] v_delta_half;

  generate
    for (i = 0; i < 2; i = i + 1) begin : g_vnorm

      wire [4*DOT_W-1:0] v_row;

      assign v_row = second_vn ? v_whole[(i+2)*4*DOT_W+:4*DOT_W] : v_whole[i*4*DOT_W+:4*DOT_W];

      fi_eq_bnorm #(
          .N    (8),
          .W    (SUM_W),
          .TRUNC(0)
      ) u_norm (
          .aclk     (aclk),
          .in_data  (v_row),
          .out_data (v_norm_half[i*4*CPLX_W+:4*CPLX_W]),
          .out_delta(v_delta_half[i*8+:8])
      );

    end
  endgenerate

  localparam SIDE_U_W = 4 * MANT_W + 4 * EXP_W;
  wire [SIDE_U_W-1:0] side_u;

  fi_eq_dline #(
      .W(SIDE_U_W),
      .N(U_AT - V_AT)
  ) u_side_u (
      .aclk    (aclk),
      .aresetn (aresetn),
      .in_data ({rexp_v, recip_v}),
      .out_data(side_u)
  );

  wire [4*MANT_W-1:0] recip_u;
  wire [ 4*EXP_W-1:0] rexp_u;

  assign recip_u = side_u[0+:4*MANT_W];
  assign rexp_u  = side_u[4*MANT_W+:4*EXP_W];

  // U = E^-1 V, two rows a cycle
  wire [8*CPLX_W-1:0] u_half;

  generate
    for (i = 0; i < 2; i = i + 1) begin : g_urow

      wire [MANT_W-1:0] recip_row;

      assign recip_row = second_u ? recip_u[(i+2)*MANT_W+:MANT_W] : recip_u[i*MANT_W+:MANT_W];

      for (j = 0; j < 4; j = j + 1) begin : g_ucol

        wire [CPLX_W-1:0] v_entry;

        assign v_entry = v_norm_half[(i*4+j)*CPLX_W+:CPLX_W];

        reg signed [2*MANT_W:0] um_re_reg;
        reg signed [2*MANT_W:0] um_im_reg;

        always @(posedge aclk) begin
          um_re_reg <= $signed(v_entry[0+:MANT_W]) * $signed({1'b0, recip_row});
          um_im_reg <= $signed(v_entry[MANT_W+:MANT_W]) * $signed({1'b0, recip_row});
        end

        wire signed [2*MANT_W+1:0] round_re;
        wire signed [2*MANT_W+1:0] round_im;
        /* verilator lint_off UNUSEDSIGNAL */  // the low bits are rounded away
        wire signed [2*MANT_W+1:0] scaled_re;
        wire signed [2*MANT_W+1:0] scaled_im;
        /* verilator lint_on UNUSEDSIGNAL */

        assign round_re  = {um_re_reg[2*MANT_W], um_re_reg} + 34'sd16384;
        assign round_im  = {um_im_reg[2*MANT_W], um_im_reg} + 34'sd16384;
        assign scaled_re = round_re >>> 15;
        assign scaled_im = round_im >>> 15;

        reg [CPLX_W-1:0] u_reg;

        always @(posedge aclk) begin
          if (scaled_re > 34'sd32767) begin
            u_reg[0+:MANT_W] <= 16'sh7fff;
          end else if (scaled_re < -34'sd32768) begin
            u_reg[0+:MANT_W] <= 16'sh8000;
          end else begin
            u_reg[0+:MANT_W] <= scaled_re[MANT_W-1:0];
          end
          if (scaled_im > 34'sd32767) begin
            u_reg[MANT_W+:MANT_W] <= 16'sh7fff;
          end else if (scaled_im < -34'sd32768) begin
            u_reg[MANT_W+:MANT_W] <= 16'sh8000;
          end else begin
            u_reg[MANT_W+:MANT_W] <= scaled_im[MANT_W-1:0];
          end
        end

        assign u_half[(i*4+j)*CPLX_W+:CPLX_W] = u_reg;

      end
    end
  endgenerate

  wire [16*CPLX_W-1:0] u_whole;

  fi_eq_gather #(
      .W(8 * CPLX_W)
  ) u_u_gather (
      .aclk     (aclk),
      .aresetn  (aresetn),
      .in_first (start_u_out),
      .in_second(second_u_out),
      .in_data  (u_half),
      .out_valid(u_valid),
      .out_data (u_whole)
  );

  // Row exponents of U. Rows 2 and 3 come one cycle after rows 0 and 1 and
  // skip the first stage. Every row holds its exponent for two cycles, as the
  // weight products of a 4x4 solve take it in both. A 2x2 solve gives rows 2
  // and 3 the delta of a zero row.
  localparam signed [7:0] ZERO_DELTA = -8'sd15;

  reg signed [EXP_W-1:0] uexp_reg[0:3][0:W_AT-U_AT-2];
  reg after_u_reg;

  always @(posedge aclk) begin
    if (!aresetn) begin
      after_u_reg <= 1'b0;
    end else begin
      after_u_reg <= second_u;
    end
  end

  always @(posedge aclk) begin : uexp_loop
    integer a;
    integer d;
    for (a = 0; a < 2; a = a + 1) begin
      if (!second_u) begin
        uexp_reg[a][0] <= {{(EXP_W - 8) {v_delta_half[a*8+7]}}, v_delta_half[a*8+:8]} +
            $signed(rexp_u[a*EXP_W+:EXP_W]) + 12'sd15;
      end
      uexp_reg[a][1] <= uexp_reg[a][0];
      if (second_u) begin
        uexp_reg[a+2][1] <= {{(EXP_W - 8) {v_delta_half[a*8+7]}}, v_delta_half[a*8+:8]} +
            $signed(rexp_u[(a+2)*EXP_W+:EXP_W]) + 12'sd15;
      end else if (!after_u_reg) begin
        uexp_reg[a+2][1] <= {{(EXP_W - 8) {ZERO_DELTA[7]}}, ZERO_DELTA} +
            $signed(rexp_u[(a+2)*EXP_W+:EXP_W]) + 12'sd15;
      end
    end
    for (a = 0; a < 4; a = a + 1) begin
      for (d = 2; d < W_AT - U_AT - 1; d = d + 1) begin
        uexp_reg[a][d] <= uexp_reg[a][d-1];
      end
    end
  end

  // N, unit and activity at the weight products
  localparam SIDE_W_W = 13 * MANT_W + 4;
  wire [SIDE_W_W-1:0] side_w;

  fi_eq_dline #(
      .W(SIDE_W_W),
      .N(W_AT - V_AT)
  ) u_side_w (
      .aclk    (aclk),
      .aresetn (aresetn),
      .in_data ({active_v, n_norm}),
      .out_data(side_w)
  );

  wire [3:0] active_w;

  assign active_w = side_w[13*MANT_W+:4];

  // row exponents E, the largest over the active rows at or below each row
  reg signed [EXP_W-1:0] emax_reg[0:3];
  reg signed [EXP_W-1:0] uexp_w_reg[0:3];
  wire [3:0] active_e;

  fi_eq_dline #(
      .W(4),
      .N(W_AT - V_AT - 1)
  ) u_active_e (
      .aclk    (aclk),
      .aresetn (aresetn),
      .in_data (active_v),
      .out_data(active_e)
  );

  reg signed [EXP_W-1:0] emax_next[0:3];

  always @(*) begin : emax_next_loop
    integer a;
    integer b;
    for (a = 0; a < 4; a = a + 1) begin
      emax_next[a] = uexp_reg[a][W_AT-U_AT-2];
      for (b = a + 1; b < 4; b = b + 1) begin
        if (active_e[b] && (uexp_reg[b][W_AT-U_AT-2] > emax_next[a])) begin
          emax_next[a] = uexp_reg[b][W_AT-U_AT-2];
        end
      end
    end
  end

  always @(posedge aclk) begin : emax_loop
    integer a;
    for (a = 0; a < 4; a = a + 1) begin
      emax_reg[a]   <= emax_next[a];
      uexp_w_reg[a] <= uexp_reg[a][W_AT-U_AT-2];
    end
  end

  // W = N^H U, rows normalized
  wire [16*CPLX_W-1:0] w_norm;
  wire [      4*8-1:0] w_delta;
  wire [  4*EXP_W-1:0] uexp_w;
  wire [  4*EXP_W-1:0] emax_w;

  generate
    for (i = 0; i < 4; i = i + 1) begin : g_wexp
      assign uexp_w[i*EXP_W+:EXP_W] = uexp_w_reg[i];
      assign emax_w[i*EXP_W+:EXP_W] = emax_reg[i];
    end
  endgenerate

  fi_eq_wsum u_wsum (
      .aclk     (aclk),
      .aresetn  (aresetn),
      .in_valid (u_valid),
      .in_u     (u_whole),
      .in_n     (side_w[0+:13*MANT_W]),
      .in_active(active_w),
      .in_uexp  (uexp_w),
      .in_emax  (emax_w),
      .out_w    (w_norm),
      .out_delta(w_delta)
  );

  // mean square error, diag(A^-1), two rows a cycle
  wire              mse_second;
  wire [HALF_W-1:0] mse_half;

  fi_eq_mse u_mse (
      .aclk      (aclk),
      .aresetn   (aresetn),
      .in_valid  (start_v),
      .in_four   (active_v[2]),
      .in_n      (n_norm[MANT_W+:2*`FI_EQ_NOFF*MANT_W]),
      .in_nexp   (nexp_v),
      .in_recip  (recip_v),
      .in_exp    (rexp_v),
      .in_active (active_v),
      .out_second(mse_second),
      .out_half  (mse_half)
  );

  // the halves wait for the weights in a line of half width
  wire              end_second;
  wire [HALF_W-1:0] end_half;

  fi_eq_dline #(
      .W(1 + HALF_W),
      .N(LAT - 1 - V_AT - MSE_LAT)
  ) u_side_end (
      .aclk    (aclk),
      .aresetn (aresetn),
      .in_data ({mse_second, mse_half}),
      .out_data({end_second, end_half})
  );

  localparam TAIL_W = 4 + META_W + EXP_W;
  wire [TAIL_W-1:0] meta_end;

  fi_eq_dline #(
      .W(TAIL_W),
      .N(LAT - V_AT)
  ) u_meta_end (
      .aclk(aclk),
      .aresetn(aresetn),
      .in_data({
        side_v[SIDE_V_W-META_W-EXP_W+:EXP_W],
        side_v[SIDE_V_W-META_W-2*EXP_W-4+:4],
        side_v[SIDE_V_W-META_W+:META_W]
      }),
      .out_data(meta_end)
  );

  wire signed [EXP_W-1:0] aexp_end;

  assign aexp_end = meta_end[4+META_W+:EXP_W];

  // weight exponents without the row normalization, formed while the products run
  reg signed [EXP_W-1:0] wpart_reg;
  reg signed [7:0] ndelta_reg;
  reg signed [EXP_W-1:0] wbase_reg;
  reg signed [EXP_W-1:0] wrow_reg[0:3];
  wire signed [EXP_W-1:0] wbase_w;
  wire [4*EXP_W-1:0] wrow;
  wire [4*EXP_W-1:0] wrow_end;

  always @(posedge aclk) begin
    wpart_reg <= $signed(
        side_v[SIDE_V_W-META_W-2*EXP_W+:EXP_W]
    ) - $signed(
        side_v[SIDE_V_W-META_W-EXP_W+:EXP_W]
    ) - 12'sd44;
    ndelta_reg <= n_delta;
    wbase_reg <= wpart_reg + 12'sd2 * {{(EXP_W - 8) {ndelta_reg[7]}}, ndelta_reg};
  end

  fi_eq_dline #(
      .W(EXP_W),
      .N(W_AT - V_AT - 2)
  ) u_wbase (
      .aclk    (aclk),
      .aresetn (aresetn),
      .in_data (wbase_reg),
      .out_data(wbase_w)
  );

  generate
    for (i = 0; i < 4; i = i + 1) begin : g_wrow_exp
      always @(posedge aclk) begin
        wrow_reg[i] <= wbase_w + emax_reg[i];
      end
      assign wrow[i*EXP_W+:EXP_W] = wrow_reg[i];
    end
  endgenerate

  fi_eq_dline #(
      .W(4 * EXP_W),
      .N(LAT - W_AT - 1)
  ) u_wrow_end (
      .aclk    (aclk),
      .aresetn (aresetn),
      .in_data (wrow),
      .out_data(wrow_end)
  );

  // The first half holds rows 0 and 3 of a 4x4 solve and rows 0 and 1 of a
  // 2x2 solve, whose rows 2 and 3 leave as zero.
  reg [HALF_W-1:0] end_first_reg;
  reg [SUM_W-1:0] mse_row[0:3];
  reg signed [EXP_W-1:0] vmax_row[0:3];

  always @(posedge aclk) begin
    end_first_reg <= end_half;
  end

  always @(*) begin
    mse_row[0]  = end_first_reg[0+:SUM_W];
    vmax_row[0] = end_first_reg[2*SUM_W+:EXP_W];
    if (end_second) begin
      mse_row[1]  = end_half[0+:SUM_W];
      mse_row[2]  = end_half[SUM_W+:SUM_W];
      mse_row[3]  = end_first_reg[SUM_W+:SUM_W];
      vmax_row[1] = end_half[2*SUM_W+:EXP_W];
      vmax_row[2] = end_half[2*SUM_W+EXP_W+:EXP_W];
      vmax_row[3] = end_first_reg[2*SUM_W+EXP_W+:EXP_W];
    end else begin
      mse_row[1]  = end_first_reg[SUM_W+:SUM_W];
      mse_row[2]  = {SUM_W{1'b0}};
      mse_row[3]  = {SUM_W{1'b0}};
      vmax_row[1] = end_first_reg[2*SUM_W+EXP_W+:EXP_W];
      vmax_row[2] = {EXP_W{1'b0}};
      vmax_row[3] = {EXP_W{1'b0}};
    end
  end

  // weight record
  reg [16*CPLX_W-1:0] w_out_reg;
  reg [4*EXP_W-1:0] wexp_out_reg;
  reg [4*SUM_W-1:0] mse_out_reg;
  reg [4*EXP_W-1:0] mexp_out_reg;
  reg [3:0] clamp_out_reg;
  reg [META_W-1:0] meta_out_reg;

  always @(posedge aclk) begin : w_loop
    integer a;
    w_out_reg <= w_norm;
    for (a = 0; a < 4; a = a + 1) begin
      wexp_out_reg[a*EXP_W+:EXP_W] <= $signed(
          wrow_end[a*EXP_W+:EXP_W]
      ) + {{(EXP_W - 8) {w_delta[a*8+7]}}, w_delta[a*8+:8]};
      mse_out_reg[a*SUM_W+:SUM_W] <= mse_row[a];
      mexp_out_reg[a*EXP_W+:EXP_W] <= vmax_row[a] - aexp_end;
    end
    clamp_out_reg <= meta_end[META_W+:4];
    meta_out_reg  <= meta_end[0+:META_W];
  end

  wire valid_end;
  reg  valid_out_reg;

  fi_eq_vpipe #(
      .N(LAT - 1)
  ) u_valid_end (
      .aclk     (aclk),
      .aresetn  (aresetn),
      .in_valid (start_1_reg),
      .out_valid(valid_end)
  );

  always @(posedge aclk) begin
    if (!aresetn) begin
      valid_out_reg <= 1'b0;
    end else begin
      valid_out_reg <= valid_end;
    end
  end

  assign out_valid = valid_out_reg;
  assign out_w     = w_out_reg;
  assign out_wexp  = wexp_out_reg;
  assign out_mse   = mse_out_reg;
  assign out_mexp  = mexp_out_reg;
  assign out_clamp = clamp_out_reg;
  assign out_meta  = meta_out_reg;

endmodule
