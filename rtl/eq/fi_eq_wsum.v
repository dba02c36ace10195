`include "fi_eq_fields.vh"

module fi_eq_wsum (
    input  wire                                       aclk,
    input  wire                                       aresetn,
    input  wire                                       in_valid,
    input  wire [           `FI_NLINK*`FI_CPLX_W-1:0] in_u,
    input  wire [(2*`FI_EQ_NOFF+1)*`FI_EQ_MANT_W-1:0] in_n,
    input  wire [                     `FI_NLAYER-1:0] in_active,
    input  wire [        `FI_NLAYER*`FI_EQ_EXP_W-1:0] in_uexp,
    input  wire [        `FI_NLAYER*`FI_EQ_EXP_W-1:0] in_emax,
    output wire [           `FI_NLINK*`FI_CPLX_W-1:0] out_w,
    output wire [                   `FI_NLAYER*8-1:0] out_delta
);

  localparam MANT_W = `FI_EQ_MANT_W;
  localparam EXP_W = `FI_EQ_EXP_W;
  localparam CPLX_W = `FI_CPLX_W;
  localparam SUM_W = `FI_EQ_SUM_W;
  localparam DOT_W = `FI_EQ_DOT_W;
  localparam NORM_LAT = 2;
  localparam TERM_W = 34;
  localparam SH_W = 12;
  localparam WSUM_LAT = 5;

  function automatic integer off_index;
    input integer row;
    input integer col;
    begin
      off_index = row - 1 + ((col == 0) ? 0 : col + 1);
    end
  endfunction

  genvar i;
  genvar j;
  genvar s;

  // phases
  reg  second_w;
  wire start_w_out;
  wire second_w_out;
  wire second_w_late;

  always @(posedge aclk) begin
    if (!aresetn) begin
      second_w <= 1'b0;
    end else begin
      second_w <= in_valid && in_active[2];
    end
  end

  fi_eq_vpipe #(
      .N(WSUM_LAT)
  ) u_start_w_out (
      .aclk     (aclk),
      .aresetn  (aresetn),
      .in_valid (in_valid),
      .out_valid(start_w_out)
  );

  fi_eq_vpipe #(
      .N(WSUM_LAT)
  ) u_second_w_out (
      .aclk     (aclk),
      .aresetn  (aresetn),
      .in_valid (second_w),
      .out_valid(second_w_out)
  );

  wire [16*CPLX_W-1:0] u_whole;
  wire [3:0] active_w;
  wire signed [EXP_W-1:0] uexp_w[0:3];
  wire signed [EXP_W-1:0] emax_w[0:3];

  assign u_whole  = in_u;
  assign active_w = in_active;

  generate
    for (i = 0; i < 4; i = i + 1) begin : g_exp
      assign uexp_w[i] = in_uexp[i*EXP_W+:EXP_W];
      assign emax_w[i] = in_emax[i*EXP_W+:EXP_W];
    end
  endgenerate

  wire [CPLX_W-1:0] n_w[0:3][0:3];
  generate
    for (i = 0; i < 4; i = i + 1) begin : g_nwrow
      for (j = 0; j < 4; j = j + 1) begin : g_nwcol
        if (j < i) begin : g_off
          assign n_w[i][j] = in_n[(1+2*off_index(i, j))*MANT_W+:CPLX_W];
        end else if (j == i) begin : g_unit
          assign n_w[i][j] = {{MANT_W{1'b0}}, in_n[0+:MANT_W]};
        end else begin : g_zero
          assign n_w[i][j] = {CPLX_W{1'b0}};
        end
      end
    end
  endgenerate

  // W = N^H U in five products a column. The first cycle gives row 0 and
  // row 3 (row 1 for a 2x2 solve), the second rows 1 and 2.
  wire [4*2*DOT_W-1:0] w_part;

  generate
    for (j = 0; j < 4; j = j + 1) begin : g_wcol

      wire [5*TERM_W-1:0] term_re;
      wire [5*TERM_W-1:0] term_im;

      for (s = 0; s < 5; s = s + 1) begin : g_slot

        // row and product of each slot in the two cycles
        localparam integer I0 = 0;
        localparam integer K0 = (s < 4) ? s : 3;
        localparam integer I1 = (s < 3) ? 1 : 2;
        localparam integer K1 = (s < 3) ? s + 1 : s - 1;

        wire        [CPLX_W-1:0] u_op;
        wire        [CPLX_W-1:0] n_op;
        wire signed [ EXP_W-1:0] uexp_op;
        wire signed [ EXP_W-1:0] emax_op;
        wire                     keep_op;

        if (s < 4) begin : g_row0
          assign u_op    = second_w ? u_whole[(K1*4+j)*CPLX_W+:CPLX_W] : u_whole[(K0*4+j)*CPLX_W+:CPLX_W];
          assign n_op = second_w ? n_w[K1][I1] : n_w[K0][I0];
          assign uexp_op = second_w ? uexp_w[K1] : uexp_w[K0];
          assign emax_op = second_w ? emax_w[I1] : emax_w[I0];
          assign keep_op = second_w ? ((K1 == I1) || active_w[K1]) : ((K0 == I0) || active_w[K0]);
        end else begin : g_row3
          // a 2x2 solve puts row 1 here, as it has no second cycle
          wire narrow;

          assign narrow = !active_w[2];
          assign u_op    = second_w ? u_whole[(3*4+j)*CPLX_W+:CPLX_W] :
              (narrow ? u_whole[(1*4+j)*CPLX_W+:CPLX_W] : u_whole[(3*4+j)*CPLX_W+:CPLX_W]);
          assign n_op = second_w ? n_w[3][2] : (narrow ? n_w[1][1] : n_w[3][3]);
          assign uexp_op = second_w ? uexp_w[3] : (narrow ? uexp_w[1] : uexp_w[3]);
          assign emax_op = second_w ? emax_w[2] : (narrow ? emax_w[1] : emax_w[3]);
          assign keep_op = second_w ? active_w[3] : 1'b1;
        end

        reg signed [2*MANT_W-1:0] rr_reg;
        reg signed [2*MANT_W-1:0] ii_reg;
        reg signed [2*MANT_W-1:0] ri_reg;
        reg signed [2*MANT_W-1:0] ir_reg;
        reg signed [SH_W-1:0] shift_m_reg;
        reg keep_m_reg;

        always @(posedge aclk) begin
          rr_reg      <= $signed(u_op[0+:MANT_W]) * $signed(n_op[0+:MANT_W]);
          ii_reg      <= $signed(u_op[MANT_W+:MANT_W]) * $signed(n_op[MANT_W+:MANT_W]);
          ri_reg      <= $signed(u_op[0+:MANT_W]) * $signed(n_op[MANT_W+:MANT_W]);
          ir_reg      <= $signed(u_op[MANT_W+:MANT_W]) * $signed(n_op[0+:MANT_W]);
          shift_m_reg <= uexp_op - emax_op;
          keep_m_reg  <= keep_op;
        end

        reg signed [2*MANT_W:0] p_re_reg;
        reg signed [2*MANT_W:0] p_im_reg;
        reg signed [SH_W-1:0] shift_p_reg;
        reg keep_p_reg;

        always @(posedge aclk) begin
          p_re_reg    <= rr_reg + ii_reg;
          p_im_reg    <= ir_reg - ri_reg;
          shift_p_reg <= shift_m_reg;
          keep_p_reg  <= keep_m_reg;
        end

        wire signed [TERM_W-1:0] al_re;
        wire signed [TERM_W-1:0] al_im;

        fi_eq_shsat #(
            .IN_W (2 * MANT_W + 1),
            .OUT_W(TERM_W),
            .SH_W (SH_W)
        ) u_align_re (
            .in_data (p_re_reg),
            .shift   (shift_p_reg),
            .out_data(al_re)
        );

        fi_eq_shsat #(
            .IN_W (2 * MANT_W + 1),
            .OUT_W(TERM_W),
            .SH_W (SH_W)
        ) u_align_im (
            .in_data (p_im_reg),
            .shift   (shift_p_reg),
            .out_data(al_im)
        );

        reg [TERM_W-1:0] t_re_reg;
        reg [TERM_W-1:0] t_im_reg;

        always @(posedge aclk) begin
          t_re_reg <= keep_p_reg ? al_re : {TERM_W{1'b0}};
          t_im_reg <= keep_p_reg ? al_im : {TERM_W{1'b0}};
        end

        assign term_re[s*TERM_W+:TERM_W] = t_re_reg;
        assign term_im[s*TERM_W+:TERM_W] = t_im_reg;

      end

      reg signed [TERM_W:0] pair_re_reg[0:2];
      reg signed [TERM_W:0] pair_im_reg[0:2];

      always @(posedge aclk) begin
        pair_re_reg[0] <= $signed(term_re[0+:TERM_W]) + $signed(term_re[TERM_W+:TERM_W]);
        pair_im_reg[0] <= $signed(term_im[0+:TERM_W]) + $signed(term_im[TERM_W+:TERM_W]);
        if (second_w_late) begin
          pair_re_reg[1] <= {term_re[3*TERM_W-1], term_re[2*TERM_W+:TERM_W]};
          pair_im_reg[1] <= {term_im[3*TERM_W-1], term_im[2*TERM_W+:TERM_W]};
          pair_re_reg[2] <= $signed(term_re[3*TERM_W+:TERM_W]) + $signed(term_re[4*TERM_W+:TERM_W]);
          pair_im_reg[2] <= $signed(term_im[3*TERM_W+:TERM_W]) + $signed(term_im[4*TERM_W+:TERM_W]);
        end else begin
          pair_re_reg[1] <= $signed(term_re[2*TERM_W+:TERM_W]) + $signed(term_re[3*TERM_W+:TERM_W]);
          pair_im_reg[1] <= $signed(term_im[2*TERM_W+:TERM_W]) + $signed(term_im[3*TERM_W+:TERM_W]);
          pair_re_reg[2] <= {term_re[5*TERM_W-1], term_re[4*TERM_W+:TERM_W]};
          pair_im_reg[2] <= {term_im[5*TERM_W-1], term_im[4*TERM_W+:TERM_W]};
        end
      end

      reg signed [SUM_W-1:0] a_re_reg;
      reg signed [SUM_W-1:0] a_im_reg;
      reg signed [SUM_W-1:0] b_re_reg;
      reg signed [SUM_W-1:0] b_im_reg;

      always @(posedge aclk) begin
        a_re_reg <= pair_re_reg[0] + pair_re_reg[1];
        a_im_reg <= pair_im_reg[0] + pair_im_reg[1];
        b_re_reg <= {pair_re_reg[2][TERM_W], pair_re_reg[2]};
        b_im_reg <= {pair_im_reg[2][TERM_W], pair_im_reg[2]};
      end

      assign w_part[j*2*DOT_W+:2*DOT_W] = {b_im_reg, b_re_reg, a_im_reg, a_re_reg};

    end
  endgenerate

  fi_eq_vpipe #(
      .N(WSUM_LAT - 2)
  ) u_second_w_late (
      .aclk     (aclk),
      .aresetn  (aresetn),
      .in_valid (second_w),
      .out_valid(second_w_late)
  );

  // Rows are normalized as they come, each a set of its own, and gathered
  // after. A 2x2 solve gives rows 2 and 3 zero with the delta of a zero row.
  localparam signed [7:0] ZERO_DELTA = -8'sd15;

  wire [4*DOT_W-1:0] set_a;
  wire [4*DOT_W-1:0] set_b;

  generate
    for (j = 0; j < 4; j = j + 1) begin : g_set
      assign set_a[j*DOT_W+:DOT_W] = w_part[j*2*DOT_W+:DOT_W];
      assign set_b[j*DOT_W+:DOT_W] = w_part[j*2*DOT_W+DOT_W+:DOT_W];
    end
  endgenerate

  wire [4*CPLX_W-1:0] norm_a;
  wire [4*CPLX_W-1:0] norm_b;
  wire [7:0] delta_a;
  wire [7:0] delta_b;

  fi_eq_bnorm #(
      .N    (8),
      .W    (SUM_W),
      .TRUNC(0)
  ) u_norm_a (
      .aclk     (aclk),
      .in_data  (set_a),
      .out_data (norm_a),
      .out_delta(delta_a)
  );

  fi_eq_bnorm #(
      .N    (8),
      .W    (SUM_W),
      .TRUNC(0)
  ) u_norm_b (
      .aclk     (aclk),
      .in_data  (set_b),
      .out_data (norm_b),
      .out_delta(delta_b)
  );

  wire take_n;
  wire second_n;

  fi_eq_vpipe #(
      .N(NORM_LAT + 1)
  ) u_take_n (
      .aclk     (aclk),
      .aresetn  (aresetn),
      .in_valid (start_w_out),
      .out_valid(take_n)
  );

  fi_eq_vpipe #(
      .N(NORM_LAT)
  ) u_second_n (
      .aclk     (aclk),
      .aresetn  (aresetn),
      .in_valid (second_w_out),
      .out_valid(second_n)
  );

  reg [ 8*CPLX_W-1:0] w_first_reg;
  reg [       16-1:0] delta_first_reg;
  reg [16*CPLX_W-1:0] w_whole_reg;
  reg [      4*8-1:0] delta_whole_reg;

  always @(posedge aclk) begin
    w_first_reg     <= {norm_b, norm_a};
    delta_first_reg <= {delta_b, delta_a};
  end

  always @(posedge aclk) begin
    if (take_n) begin
      w_whole_reg[0+:4*CPLX_W] <= w_first_reg[0+:4*CPLX_W];
      delta_whole_reg[0+:8] <= delta_first_reg[0+:8];
      if (second_n) begin
        w_whole_reg[4*CPLX_W+:4*CPLX_W] <= norm_a;
        w_whole_reg[8*CPLX_W+:4*CPLX_W] <= norm_b;
        w_whole_reg[12*CPLX_W+:4*CPLX_W] <= w_first_reg[4*CPLX_W+:4*CPLX_W];
        delta_whole_reg[8+:8] <= delta_a;
        delta_whole_reg[16+:8] <= delta_b;
        delta_whole_reg[24+:8] <= delta_first_reg[8+:8];
      end else begin
        w_whole_reg[4*CPLX_W+:4*CPLX_W] <= w_first_reg[4*CPLX_W+:4*CPLX_W];
        w_whole_reg[8*CPLX_W+:8*CPLX_W] <= {(8 * CPLX_W) {1'b0}};
        delta_whole_reg[8+:8] <= delta_first_reg[8+:8];
        delta_whole_reg[16+:16] <= {ZERO_DELTA, ZERO_DELTA};
      end
    end
  end

  assign out_w     = w_whole_reg;
  assign out_delta = delta_whole_reg;

endmodule
