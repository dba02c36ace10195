module fi_eq_wgt (
    input  wire             aclk,
    input  wire             aresetn,
    input  wire             in_valid,
    input  wire [ 4*16-1:0] in_recip,
    input  wire [ 4*12-1:0] in_exp,
    input  wire [      3:0] in_clamp,
    input  wire [ 6*64-1:0] in_x,
    input  wire [16*32-1:0] in_q,
    input  wire [     11:0] in_qexp,
    input  wire [     11:0] in_aexp,
    input  wire [      5:0] in_meta,
    output wire             out_valid,
    output wire [16*32-1:0] out_w,
    output wire [ 4*12-1:0] out_wexp,
    output wire [ 4*36-1:0] out_mse,
    output wire [ 4*12-1:0] out_mexp,
    output wire [      3:0] out_clamp,
    output wire [      5:0] out_meta
);

  localparam MANT_W = 16;
  localparam EXP_W = 12;
  localparam CPLX_W = 32;
  localparam X_W = 32;
  localparam SUM_W = 36;
  localparam TERM_W = 34;
  localparam SH_W = 12;
  localparam NORM_LAT = 2;
  localparam LAT = 17;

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

  genvar i;
  genvar j;
  genvar k;

  // stages 1 and 2: N with its unit diagonal in one block
  wire [13*MANT_W-1:0] n_norm;
  wire signed [7:0] n_delta;

  fi_eq_bnorm #(
      .N    (13),
      .W    (X_W),
      .TRUNC(0)
  ) u_nnorm (
      .aclk     (aclk),
      .in_data  ({in_x, 32'h0040_0000}),
      .out_data (n_norm),
      .out_delta(n_delta)
  );

  localparam SIDE2_W = 16 * CPLX_W + 4 * MANT_W + 4 * EXP_W + 4 + 2 * EXP_W + 6;
  wire [SIDE2_W-1:0] side_2;

  fi_eq_dline #(
      .W(SIDE2_W),
      .N(NORM_LAT)
  ) u_side2 (
      .aclk    (aclk),
      .aresetn (aresetn),
      .in_data ({in_meta, in_aexp, in_qexp, in_clamp, in_exp, in_recip, in_q}),
      .out_data(side_2)
  );

  wire [16*CPLX_W-1:0] q_2;
  wire [4*MANT_W-1:0] recip_2;
  wire [4*EXP_W-1:0] rexp_2;
  wire [CPLX_W-1:0] unit_2;
  wire signed [EXP_W-1:0] nexp_2;
  wire [CPLX_W-1:0] n_2[0:3][0:3];
  wire [3:0] active_2;

  assign q_2     = side_2[0+:16*CPLX_W];
  assign recip_2 = side_2[16*CPLX_W+:4*MANT_W];
  assign rexp_2  = side_2[16*CPLX_W+4*MANT_W+:4*EXP_W];
  assign unit_2  = {{MANT_W{1'b0}}, n_norm[0+:MANT_W]};
  assign nexp_2  = {{(EXP_W - 8) {n_delta[7]}}, n_delta} - 12'sd22;

  generate
    for (i = 0; i < 4; i = i + 1) begin : g_nrow
      for (j = 0; j < 4; j = j + 1) begin : g_ncol
        if (j < i) begin : g_off
          assign n_2[i][j] = n_norm[(1+2*off_index(i, j))*MANT_W+:CPLX_W];
        end else if (j == i) begin : g_unit
          assign n_2[i][j] = unit_2;
        end else begin : g_zero
          assign n_2[i][j] = {CPLX_W{1'b0}};
        end
      end
      assign active_2[i] = (side_2[SIDE2_W-6+:3] > i);
    end
  endgenerate

  // stages 3 to 6: V = N Q
  wire [16*2*SUM_W-1:0] v_sum;

  generate
    for (i = 0; i < 4; i = i + 1) begin : g_vrow
      for (j = 0; j < 4; j = j + 1) begin : g_vcol
        fi_eq_cdot #(
            .CONJ_B(0)
        ) u_dot (
            .aclk(aclk),
            .a({n_2[i][3], n_2[i][2], n_2[i][1], n_2[i][0]}),
            .b({
              q_2[(3*4+j)*CPLX_W+:CPLX_W],
              q_2[(2*4+j)*CPLX_W+:CPLX_W],
              q_2[(1*4+j)*CPLX_W+:CPLX_W],
              q_2[(0*4+j)*CPLX_W+:CPLX_W]
            }),
            .sum(v_sum[(i*4+j)*2*SUM_W+:2*SUM_W])
        );
      end
    end
  endgenerate

  // stages 7 and 8: rows normalized
  wire [16*CPLX_W-1:0] v_norm;
  wire [4*8-1:0] v_delta;

  generate
    for (i = 0; i < 4; i = i + 1) begin : g_vnorm
      fi_eq_bnorm #(
          .N    (8),
          .W    (SUM_W),
          .TRUNC(0)
      ) u_norm (
          .aclk     (aclk),
          .in_data  (v_sum[i*4*2*SUM_W+:4*2*SUM_W]),
          .out_data (v_norm[i*4*CPLX_W+:4*CPLX_W]),
          .out_delta(v_delta[i*8+:8])
      );
    end
  endgenerate

  localparam SIDE8_W = 4 * MANT_W + 4 * EXP_W + 13 * MANT_W + 4;
  wire [SIDE8_W-1:0] side_8;

  fi_eq_dline #(
      .W(SIDE8_W),
      .N(6)
  ) u_side8 (
      .aclk    (aclk),
      .aresetn (aresetn),
      .in_data ({active_2, n_norm, rexp_2, recip_2}),
      .out_data(side_8)
  );

  wire [4*MANT_W-1:0] recip_8;
  wire [ 4*EXP_W-1:0] rexp_8;

  assign recip_8 = side_8[0+:4*MANT_W];
  assign rexp_8  = side_8[4*MANT_W+:4*EXP_W];

  // stages 9 and 10: U = E^-1 V
  reg [16*CPLX_W-1:0] u_10_reg;
  reg signed [EXP_W-1:0] uexp_9_reg[0:3];
  reg signed [EXP_W-1:0] uexp_10_reg[0:3];

  generate
    for (i = 0; i < 4; i = i + 1) begin : g_urow
      for (j = 0; j < 4; j = j + 1) begin : g_ucol

        reg signed [2*MANT_W:0] um_re_reg;
        reg signed [2*MANT_W:0] um_im_reg;

        always @(posedge aclk) begin
          um_re_reg <= $signed(
              v_norm[(i*4+j)*CPLX_W+:MANT_W]
          ) * $signed(
              {1'b0, recip_8[i*MANT_W+:MANT_W]}
          );
          um_im_reg <= $signed(
              v_norm[(i*4+j)*CPLX_W+MANT_W+:MANT_W]
          ) * $signed(
              {1'b0, recip_8[i*MANT_W+:MANT_W]}
          );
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

        always @(posedge aclk) begin
          if (scaled_re > 34'sd32767) begin
            u_10_reg[(i*4+j)*CPLX_W+:MANT_W] <= 16'sh7fff;
          end else if (scaled_re < -34'sd32768) begin
            u_10_reg[(i*4+j)*CPLX_W+:MANT_W] <= 16'sh8000;
          end else begin
            u_10_reg[(i*4+j)*CPLX_W+:MANT_W] <= scaled_re[MANT_W-1:0];
          end
          if (scaled_im > 34'sd32767) begin
            u_10_reg[(i*4+j)*CPLX_W+MANT_W+:MANT_W] <= 16'sh7fff;
          end else if (scaled_im < -34'sd32768) begin
            u_10_reg[(i*4+j)*CPLX_W+MANT_W+:MANT_W] <= 16'sh8000;
          end else begin
            u_10_reg[(i*4+j)*CPLX_W+MANT_W+:MANT_W] <= scaled_im[MANT_W-1:0];
          end
        end

      end

      always @(posedge aclk) begin
        uexp_9_reg[i] <= {{(EXP_W - 8) {v_delta[i*8+7]}}, v_delta[i*8+:8]} + $signed(
            rexp_8[i*EXP_W+:EXP_W]
        ) + 12'sd15;
        uexp_10_reg[i] <= uexp_9_reg[i];
      end
    end
  endgenerate

  // N, unit and activity at stage 10
  localparam SIDE10_W = MANT_W + 12 * MANT_W + 4;
  wire [SIDE10_W-1:0] side_10;

  fi_eq_dline #(
      .W(SIDE10_W),
      .N(2)
  ) u_side10 (
      .aclk    (aclk),
      .aresetn (aresetn),
      .in_data (side_8[4*MANT_W+4*EXP_W+:SIDE10_W]),
      .out_data(side_10)
  );

  wire signed [MANT_W-1:0] unit_10;
  wire [12*MANT_W-1:0] noff_10;
  wire [3:0] active_10;

  assign unit_10   = side_10[0+:MANT_W];
  assign noff_10   = side_10[MANT_W+:12*MANT_W];
  assign active_10 = side_10[13*MANT_W+:4];

  // stage 11: row exponents E and products of W = N^H U
  reg signed [EXP_W-1:0] emax_11_reg[0:3];
  reg signed [EXP_W-1:0] uexp_11_reg[0:3];
  reg [3:0] active_11_reg;

  reg signed [EXP_W-1:0] emax_next[0:3];

  always @(*) begin : emax_next_loop
    integer a;
    integer b;
    for (a = 0; a < 4; a = a + 1) begin
      emax_next[a] = uexp_10_reg[a];
      for (b = a + 1; b < 4; b = b + 1) begin
        if (active_10[b] && (uexp_10_reg[b] > emax_next[a])) begin
          emax_next[a] = uexp_10_reg[b];
        end
      end
    end
  end

  always @(posedge aclk) begin : emax_loop
    integer a;
    for (a = 0; a < 4; a = a + 1) begin
      emax_11_reg[a] <= emax_next[a];
      uexp_11_reg[a] <= uexp_10_reg[a];
    end
    active_11_reg <= active_10;
  end

  wire [16*2*SUM_W-1:0] w_sum;

  generate
    for (i = 0; i < 4; i = i + 1) begin : g_wrow
      for (j = 0; j < 4; j = j + 1) begin : g_wcol

        wire [4*TERM_W-1:0] term_re;
        wire [4*TERM_W-1:0] term_im;

        for (k = 0; k < 4; k = k + 1) begin : g_term
          if (k >= i) begin : g_used

            wire signed [MANT_W-1:0] u_re;
            wire signed [MANT_W-1:0] u_im;
            wire signed [MANT_W-1:0] n_re;
            wire signed [MANT_W-1:0] n_im;

            assign u_re = u_10_reg[(k*4+j)*CPLX_W+:MANT_W];
            assign u_im = u_10_reg[(k*4+j)*CPLX_W+MANT_W+:MANT_W];

            if (k == i) begin : g_unit
              assign n_re = unit_10;
              assign n_im = {MANT_W{1'b0}};
            end else begin : g_off
              assign n_re = noff_10[2*off_index(k, i)*MANT_W+:MANT_W];
              assign n_im = noff_10[(2*off_index(k, i)+1)*MANT_W+:MANT_W];
            end

            reg signed [2*MANT_W-1:0] rr_reg;
            reg signed [2*MANT_W-1:0] ii_reg;
            reg signed [2*MANT_W-1:0] ri_reg;
            reg signed [2*MANT_W-1:0] ir_reg;

            always @(posedge aclk) begin
              rr_reg <= u_re * n_re;
              ii_reg <= u_im * n_im;
              ri_reg <= u_re * n_im;
              ir_reg <= u_im * n_re;
            end

            reg signed [2*MANT_W:0] p_re_reg;
            reg signed [2*MANT_W:0] p_im_reg;
            reg signed [SH_W-1:0] shift_12_reg;
            reg keep_12_reg;

            always @(posedge aclk) begin
              p_re_reg     <= rr_reg + ii_reg;
              p_im_reg     <= ir_reg - ri_reg;
              shift_12_reg <= uexp_11_reg[k] - emax_11_reg[i];
              keep_12_reg  <= (k == i) || active_11_reg[k];
            end

            wire signed [TERM_W-1:0] al_re;
            wire signed [TERM_W-1:0] al_im;

            fi_eq_shsat #(
                .IN_W (2 * MANT_W + 1),
                .OUT_W(TERM_W),
                .SH_W (SH_W)
            ) u_align_re (
                .in_data (p_re_reg),
                .shift   (shift_12_reg),
                .out_data(al_re)
            );

            fi_eq_shsat #(
                .IN_W (2 * MANT_W + 1),
                .OUT_W(TERM_W),
                .SH_W (SH_W)
            ) u_align_im (
                .in_data (p_im_reg),
                .shift   (shift_12_reg),
                .out_data(al_im)
            );

            reg [TERM_W-1:0] t_re_reg;
            reg [TERM_W-1:0] t_im_reg;

            always @(posedge aclk) begin
              t_re_reg <= keep_12_reg ? al_re : {TERM_W{1'b0}};
              t_im_reg <= keep_12_reg ? al_im : {TERM_W{1'b0}};
            end

            assign term_re[k*TERM_W+:TERM_W] = t_re_reg;
            assign term_im[k*TERM_W+:TERM_W] = t_im_reg;

          end else begin : g_unused
            assign term_re[k*TERM_W+:TERM_W] = {TERM_W{1'b0}};
            assign term_im[k*TERM_W+:TERM_W] = {TERM_W{1'b0}};
          end
        end

        reg signed [ TERM_W:0] pair_re_reg  [0:1];
        reg signed [ TERM_W:0] pair_im_reg  [0:1];
        reg signed [SUM_W-1:0] total_re_reg;
        reg signed [SUM_W-1:0] total_im_reg;

        always @(posedge aclk) begin
          pair_re_reg[0] <= $signed(term_re[0+:TERM_W]) + $signed(term_re[TERM_W+:TERM_W]);
          pair_re_reg[1] <= $signed(term_re[2*TERM_W+:TERM_W]) + $signed(term_re[3*TERM_W+:TERM_W]);
          pair_im_reg[0] <= $signed(term_im[0+:TERM_W]) + $signed(term_im[TERM_W+:TERM_W]);
          pair_im_reg[1] <= $signed(term_im[2*TERM_W+:TERM_W]) + $signed(term_im[3*TERM_W+:TERM_W]);
          total_re_reg <= pair_re_reg[0] + pair_re_reg[1];
          total_im_reg <= pair_im_reg[0] + pair_im_reg[1];
        end

        assign w_sum[(i*4+j)*2*SUM_W+:2*SUM_W] = {total_im_reg, total_re_reg};

      end
    end
  endgenerate

  // stages 16 and 17: weight rows normalized
  wire [16*CPLX_W-1:0] w_norm;
  wire [4*8-1:0] w_delta;

  generate
    for (i = 0; i < 4; i = i + 1) begin : g_wnorm
      fi_eq_bnorm #(
          .N    (8),
          .W    (SUM_W),
          .TRUNC(0)
      ) u_norm (
          .aclk     (aclk),
          .in_data  (w_sum[i*4*2*SUM_W+:4*2*SUM_W]),
          .out_data (w_norm[i*4*CPLX_W+:4*CPLX_W]),
          .out_delta(w_delta[i*8+:8])
      );
    end
  endgenerate

  // mean square error, diag(A^-1), ready at stage 10
  wire [4*SUM_W+4*EXP_W-1:0] mse_pack_10;

  fi_eq_mse u_mse (
      .aclk     (aclk),
      .aresetn  (aresetn),
      .in_n     (n_norm),
      .in_nexp  (nexp_2),
      .in_recip (recip_2),
      .in_exp   (rexp_2),
      .in_active(active_2),
      .out_mse  (mse_pack_10)
  );

  // side fields to the end
  localparam SIDE17_W = 4 * SUM_W + 4 * EXP_W;
  wire [SIDE17_W-1:0] side_17;
  fi_eq_dline #(
      .W(SIDE17_W),
      .N(LAT - 10)
  ) u_side17 (
      .aclk    (aclk),
      .aresetn (aresetn),
      .in_data (mse_pack_10),
      .out_data(side_17)
  );

  localparam META_W = 4 + 6 + EXP_W;
  wire [META_W-1:0] meta_17;

  fi_eq_dline #(
      .W(META_W),
      .N(LAT - 2)
  ) u_meta17 (
      .aclk(aclk),
      .aresetn(aresetn),
      .in_data({
        side_2[SIDE2_W-6-EXP_W+:EXP_W], side_2[SIDE2_W-6-2*EXP_W-4+:4], side_2[SIDE2_W-6+:6]
      }),
      .out_data(meta_17)
  );



  wire signed [EXP_W-1:0] aexp_17;

  assign aexp_17 = meta_17[10+:EXP_W];

  // weight exponents without the row normalization, formed while the products run
  reg signed [EXP_W-1:0] wpart_3_reg;
  reg signed [7:0] ndelta_3_reg;
  reg signed [EXP_W-1:0] wbase_4_reg;
  reg signed [EXP_W-1:0] wrow_12_reg[0:3];
  wire signed [EXP_W-1:0] wbase_11;
  wire [4*EXP_W-1:0] wrow_12;
  wire [4*EXP_W-1:0] wrow_17;

  always @(posedge aclk) begin
    wpart_3_reg <= $signed(
        side_2[SIDE2_W-6-2*EXP_W+:EXP_W]
    ) - $signed(
        side_2[SIDE2_W-6-EXP_W+:EXP_W]
    ) - 12'sd44;
    ndelta_3_reg <= n_delta;
    wbase_4_reg <= wpart_3_reg + 12'sd2 * {{(EXP_W - 8) {ndelta_3_reg[7]}}, ndelta_3_reg};
  end

  fi_eq_dline #(
      .W(EXP_W),
      .N(7)
  ) u_wbase11 (
      .aclk    (aclk),
      .aresetn (aresetn),
      .in_data (wbase_4_reg),
      .out_data(wbase_11)
  );

  generate
    for (i = 0; i < 4; i = i + 1) begin : g_wrow_exp
      always @(posedge aclk) begin
        wrow_12_reg[i] <= wbase_11 + emax_11_reg[i];
      end
      assign wrow_12[i*EXP_W+:EXP_W] = wrow_12_reg[i];
    end
  endgenerate

  fi_eq_dline #(
      .W(4 * EXP_W),
      .N(LAT - 12)
  ) u_wrow17 (
      .aclk    (aclk),
      .aresetn (aresetn),
      .in_data (wrow_12),
      .out_data(wrow_17)
  );

  // stage 18: weight record
  reg [16*CPLX_W-1:0] w_18_reg;
  reg [4*EXP_W-1:0] wexp_18_reg;
  reg [4*SUM_W-1:0] mse_18_reg;
  reg [4*EXP_W-1:0] mexp_18_reg;
  reg [3:0] clamp_18_reg;
  reg [5:0] meta_18_reg;

  always @(posedge aclk) begin : w_loop
    integer a;
    w_18_reg <= w_norm;
    for (a = 0; a < 4; a = a + 1) begin
      wexp_18_reg[a*EXP_W+:EXP_W] <= $signed(
          wrow_17[a*EXP_W+:EXP_W]
      ) + {{(EXP_W - 8) {w_delta[a*8+7]}}, w_delta[a*8+:8]};
      mexp_18_reg[a*EXP_W+:EXP_W] <= $signed(side_17[4*SUM_W+a*EXP_W+:EXP_W]) - aexp_17;
    end
    mse_18_reg   <= side_17[0+:4*SUM_W];
    clamp_18_reg <= meta_17[6+:4];
    meta_18_reg  <= meta_17[0+:6];
  end

  wire valid_17;
  reg  valid_18_reg;

  fi_eq_vpipe #(
      .N(LAT)
  ) u_valid (
      .aclk     (aclk),
      .aresetn  (aresetn),
      .in_valid (in_valid),
      .out_valid(valid_17)
  );

  always @(posedge aclk) begin
    if (!aresetn) begin
      valid_18_reg <= 1'b0;
    end else begin
      valid_18_reg <= valid_17;
    end
  end

  assign out_valid = valid_18_reg;
  assign out_w     = w_18_reg;
  assign out_wexp  = wexp_18_reg;
  assign out_mse   = mse_18_reg;
  assign out_mexp  = mexp_18_reg;
  assign out_clamp = clamp_18_reg;
  assign out_meta  = meta_18_reg;

endmodule
