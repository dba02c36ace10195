module fi_eq_vsum (
    input  wire             aclk,
    input  wire             aresetn,
    input  wire             in_valid,
    input  wire             in_four,
    input  wire [13*16-1:0] in_n,
    input  wire [16*32-1:0] in_q,
    output wire             out_valid,
    output wire [16*72-1:0] out_v
);

  localparam MANT_W = 16;
  localparam CPLX_W = 32;
  localparam SUM_W = 36;
  localparam DOT_W = 2 * SUM_W;
  localparam TERM_W = 34;
  localparam PROD_LAT = 4;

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
  reg  second_v;
  wire start_v_out;
  wire second_v_out;
  wire second_v_out_early;
  wire v_valid;

  always @(posedge aclk) begin
    if (!aresetn) begin
      second_v <= 1'b0;
    end else begin
      second_v <= in_valid && in_four;
    end
  end

  fi_eq_vpipe #(
      .N(PROD_LAT)
  ) u_start_v_out (
      .aclk     (aclk),
      .aresetn  (aresetn),
      .in_valid (in_valid),
      .out_valid(start_v_out)
  );

  fi_eq_vpipe #(
      .N(PROD_LAT)
  ) u_second_v_out (
      .aclk     (aclk),
      .aresetn  (aresetn),
      .in_valid (second_v),
      .out_valid(second_v_out)
  );

  wire [16*CPLX_W-1:0] q_v;
  wire [CPLX_W-1:0] unit_v;
  wire [CPLX_W-1:0] n_v[0:3][0:3];

  assign q_v    = in_q;
  assign unit_v = {{MANT_W{1'b0}}, in_n[0+:MANT_W]};

  generate
    for (i = 0; i < 4; i = i + 1) begin : g_nrow
      for (j = 0; j < 4; j = j + 1) begin : g_ncol
        if (j < i) begin : g_off
          assign n_v[i][j] = in_n[(1+2*off_index(i, j))*MANT_W+:CPLX_W];
        end else if (j == i) begin : g_unit
          assign n_v[i][j] = unit_v;
        end else begin : g_zero
          assign n_v[i][j] = {CPLX_W{1'b0}};
        end
      end
    end
  endgenerate

  // V = N Q in five products a column. The first cycle gives rows 0 and 1
  // and half of row 3, the second row 2 and the rest of row 3.
  wire [4*3*SUM_W*2-1:0] v_part;

  generate
    for (j = 0; j < 4; j = j + 1) begin : g_vcol

      wire [5*TERM_W-1:0] term_re;
      wire [5*TERM_W-1:0] term_im;

      for (s = 0; s < 5; s = s + 1) begin : g_slot

        localparam integer R0 = (s == 0) ? 0 : ((s < 3) ? 1 : 3);
        localparam integer K0 = (s == 0) ? 0 : ((s == 1) ? 0 : ((s == 2) ? 1 : s - 3));
        localparam integer R1 = (s < 3) ? 2 : 3;
        localparam integer K1 = (s < 3) ? s : s - 1;

        wire [CPLX_W-1:0] n_op;
        wire [CPLX_W-1:0] q_op;

        assign n_op = second_v ? n_v[R1][K1] : n_v[R0][K0];
        assign q_op = second_v ? q_v[(K1*4+j)*CPLX_W+:CPLX_W] : q_v[(K0*4+j)*CPLX_W+:CPLX_W];

        reg signed [2*MANT_W-1:0] rr_reg;
        reg signed [2*MANT_W-1:0] ii_reg;
        reg signed [2*MANT_W-1:0] ri_reg;
        reg signed [2*MANT_W-1:0] ir_reg;

        always @(posedge aclk) begin
          rr_reg <= $signed(n_op[0+:MANT_W]) * $signed(q_op[0+:MANT_W]);
          ii_reg <= $signed(n_op[MANT_W+:MANT_W]) * $signed(q_op[MANT_W+:MANT_W]);
          ri_reg <= $signed(n_op[0+:MANT_W]) * $signed(q_op[MANT_W+:MANT_W]);
          ir_reg <= $signed(n_op[MANT_W+:MANT_W]) * $signed(q_op[0+:MANT_W]);
        end

        reg signed [2*MANT_W:0] t_re_reg;
        reg signed [2*MANT_W:0] t_im_reg;

        always @(posedge aclk) begin
          t_re_reg <= rr_reg - ii_reg;
          t_im_reg <= ir_reg + ri_reg;
        end

        assign term_re[s*TERM_W+:TERM_W] = {t_re_reg[2*MANT_W], t_re_reg};
        assign term_im[s*TERM_W+:TERM_W] = {t_im_reg[2*MANT_W], t_im_reg};

      end

      reg signed [TERM_W-1:0] first_re_reg;
      reg signed [TERM_W-1:0] first_im_reg;
      reg signed [TERM_W-1:0] mid_re_reg;
      reg signed [TERM_W-1:0] mid_im_reg;
      reg signed [TERM_W-1:0] last_re_reg;
      reg signed [TERM_W-1:0] last_im_reg;
      reg                     second_pair_reg;

      always @(posedge aclk) begin
        first_re_reg    <= $signed(term_re[0+:TERM_W]);
        first_im_reg    <= $signed(term_im[0+:TERM_W]);
        mid_re_reg      <= $signed(term_re[TERM_W+:TERM_W]) + $signed(term_re[2*TERM_W+:TERM_W]);
        mid_im_reg      <= $signed(term_im[TERM_W+:TERM_W]) + $signed(term_im[2*TERM_W+:TERM_W]);
        last_re_reg     <= $signed(term_re[3*TERM_W+:TERM_W]) + $signed(term_re[4*TERM_W+:TERM_W]);
        last_im_reg     <= $signed(term_im[3*TERM_W+:TERM_W]) + $signed(term_im[4*TERM_W+:TERM_W]);
        second_pair_reg <= second_v_out_early;
      end

      reg signed [SUM_W-1:0] a_re_reg;
      reg signed [SUM_W-1:0] a_im_reg;
      reg signed [SUM_W-1:0] b_re_reg;
      reg signed [SUM_W-1:0] b_im_reg;
      reg signed [SUM_W-1:0] c_re_reg;
      reg signed [SUM_W-1:0] c_im_reg;

      always @(posedge aclk) begin
        if (second_pair_reg) begin
          a_re_reg <= {{2{first_re_reg[TERM_W-1]}}, first_re_reg} + {{2{mid_re_reg[TERM_W-1]}}, mid_re_reg};
          a_im_reg <= {{2{first_im_reg[TERM_W-1]}}, first_im_reg} + {{2{mid_im_reg[TERM_W-1]}}, mid_im_reg};
        end else begin
          a_re_reg <= {{2{first_re_reg[TERM_W-1]}}, first_re_reg};
          a_im_reg <= {{2{first_im_reg[TERM_W-1]}}, first_im_reg};
        end
        b_re_reg <= {{2{mid_re_reg[TERM_W-1]}}, mid_re_reg};
        b_im_reg <= {{2{mid_im_reg[TERM_W-1]}}, mid_im_reg};
        c_re_reg <= {{2{last_re_reg[TERM_W-1]}}, last_re_reg};
        c_im_reg <= {{2{last_im_reg[TERM_W-1]}}, last_im_reg};
      end

      assign v_part[j*3*DOT_W+:3*DOT_W] = {
        c_im_reg, c_re_reg, b_im_reg, b_re_reg, a_im_reg, a_re_reg
      };

    end
  endgenerate

  // rows 0, 1 and the first half of row 3 wait for the second cycle
  fi_eq_vpipe #(
      .N(PROD_LAT - 2)
  ) u_second_v_early (
      .aclk     (aclk),
      .aresetn  (aresetn),
      .in_valid (second_v),
      .out_valid(second_v_out_early)
  );

  reg [4*3*DOT_W-1:0] v_first_reg;
  reg                 v_take_reg;
  reg [ 16*DOT_W-1:0] v_whole_reg;
  reg                 v_valid_reg;

  always @(posedge aclk) begin
    if (start_v_out) begin
      v_first_reg <= v_part;
    end
  end

  always @(posedge aclk) begin : v_whole_loop
    integer c;
    if (v_take_reg) begin
      for (c = 0; c < 4; c = c + 1) begin
        v_whole_reg[(0*4+c)*DOT_W+:DOT_W] <= v_first_reg[(c*3+0)*DOT_W+:DOT_W];
        v_whole_reg[(1*4+c)*DOT_W+:DOT_W] <= v_first_reg[(c*3+1)*DOT_W+:DOT_W];
        if (second_v_out) begin
          v_whole_reg[(2*4+c)*DOT_W+:DOT_W] <= v_part[(c*3+0)*DOT_W+:DOT_W];
          v_whole_reg[(3*4+c)*DOT_W+:SUM_W] <= $signed(
              v_first_reg[(c*3+2)*DOT_W+:SUM_W]
          ) + $signed(
              v_part[(c*3+2)*DOT_W+:SUM_W]
          );
          v_whole_reg[(3*4+c)*DOT_W+SUM_W+:SUM_W] <= $signed(
              v_first_reg[(c*3+2)*DOT_W+SUM_W+:SUM_W]
          ) + $signed(
              v_part[(c*3+2)*DOT_W+SUM_W+:SUM_W]
          );
        end else begin
          v_whole_reg[(2*4+c)*DOT_W+:DOT_W] <= {DOT_W{1'b0}};
          v_whole_reg[(3*4+c)*DOT_W+:DOT_W] <= {DOT_W{1'b0}};
        end
      end
    end
  end

  always @(posedge aclk) begin
    if (!aresetn) begin
      v_take_reg  <= 1'b0;
      v_valid_reg <= 1'b0;
    end else begin
      v_take_reg  <= start_v_out;
      v_valid_reg <= v_take_reg;
    end
  end

  assign v_valid   = v_valid_reg;

  assign out_valid = v_valid;
  assign out_v     = v_whole_reg;

endmodule
