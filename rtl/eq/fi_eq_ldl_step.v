module fi_eq_ldl_step #(
    parameter K = 0
) (
    input  wire                aclk,
    input  wire                aresetn,
    input  wire                in_valid,
    input  wire                in_second,
    input  wire        [497:0] in_beat,
    input  wire signed [ 33:0] in_floor,
    output wire                out_valid,
    output wire                out_second,
    output wire        [497:0] out_beat,
    output wire signed [ 33:0] out_floor,
    output wire        [ 15:0] out_recip,
    output wire signed [ 11:0] out_exp,
    output wire                out_clamp
);

  localparam S_W = 34;
  localparam X_W = 32;
  localparam MANT_W = 16;
  localparam EXP_W = 12;
  localparam OPER_W = 2 * MANT_W;
  localparam BEAT_W = 3 * S_W + 3 * 2 * S_W + 3 * 2 * X_W;
  localparam O_LSB = 3 * S_W;
  localparam X_LSB = O_LSB + 3 * 2 * S_W;
  localparam PIV_LAT = 7;
  localparam NORM_LAT = 2;
  localparam STEP_LAT = 13;
  localparam SUB_AT = 12;
  localparam PROD_AT = 9;

  // The first beat carries rows 0 to 2 and the second row 3, each as three
  // diagonal, three lower and three inverse-factor slots. Row 3 puts its
  // diagonal in slot 2 and S30 to S32, X30 to X32 in slots 0 to 2.
  function automatic [S_W-1:0] diag_slot;
    input [BEAT_W-1:0] beat;
    input integer n;
    begin
      diag_slot = beat[n*S_W+:S_W];
    end
  endfunction

  function automatic [2*S_W-1:0] off_slot;
    input [BEAT_W-1:0] beat;
    input integer n;
    begin
      off_slot = beat[O_LSB+n*2*S_W+:2*S_W];
    end
  endfunction

  function automatic [2*X_W-1:0] x_slot;
    input [BEAT_W-1:0] beat;
    input integer n;
    begin
      x_slot = beat[X_LSB+n*2*X_W+:2*X_W];
    end
  endfunction

  // pivot reciprocal, from the first beat only
  wire                     piv_valid;
  wire        [MANT_W-1:0] piv_recip;
  wire signed [ EXP_W-1:0] piv_exp;
  wire                     piv_clamp;

  fi_eq_piv u_piv (
      .aclk     (aclk),
      .aresetn  (aresetn),
      .in_valid (in_valid),
      .in_pivot (diag_slot(in_beat, K)),
      .in_floor (in_floor),
      .out_valid(piv_valid),
      .out_recip(piv_recip),
      .out_exp  (piv_exp),
      .out_clamp(piv_clamp)
  );

  fi_eq_dline #(
      .W(MANT_W + EXP_W + 1),
      .N(STEP_LAT - PIV_LAT)
  ) u_piv_out (
      .aclk    (aclk),
      .aresetn (aresetn),
      .in_data ({piv_clamp, piv_exp, piv_recip}),
      .out_data({out_clamp, out_exp, out_recip})
  );

  // the second beat uses the pivot of the first
  reg         [MANT_W-1:0] recip_hold_reg;
  reg signed  [ EXP_W-1:0] exp_hold_reg;
  wire                     second_piv;
  wire        [MANT_W-1:0] recip_now;
  wire signed [ EXP_W-1:0] exp_now;

  always @(posedge aclk) begin
    if (piv_valid) begin
      recip_hold_reg <= piv_recip;
      exp_hold_reg   <= piv_exp;
    end
  end

  assign recip_now = second_piv ? recip_hold_reg : piv_recip;
  assign exp_now   = second_piv ? exp_hold_reg : piv_exp;

  fi_eq_vpipe #(
      .N(PIV_LAT)
  ) u_second_piv (
      .aclk     (aclk),
      .aresetn  (aresetn),
      .in_valid (in_second),
      .out_valid(second_piv)
  );

  fi_eq_vpipe #(
      .N(STEP_LAT)
  ) u_valid (
      .aclk     (aclk),
      .aresetn  (aresetn),
      .in_valid (in_valid),
      .out_valid(out_valid)
  );

  fi_eq_vpipe #(
      .N(STEP_LAT)
  ) u_second (
      .aclk     (aclk),
      .aresetn  (aresetn),
      .in_valid (in_second),
      .out_valid(out_second)
  );

  fi_eq_dline #(
      .W(S_W),
      .N(STEP_LAT)
  ) u_floor (
      .aclk    (aclk),
      .aresetn (aresetn),
      .in_data (in_floor),
      .out_data(out_floor)
  );

  wire second_prod;
  wire second_sub;

  fi_eq_vpipe #(
      .N(PROD_AT)
  ) u_second_prod (
      .aclk     (aclk),
      .aresetn  (aresetn),
      .in_valid (in_second),
      .out_valid(second_prod)
  );

  fi_eq_vpipe #(
      .N(SUB_AT)
  ) u_second_sub (
      .aclk     (aclk),
      .aresetn  (aresetn),
      .in_valid (in_second),
      .out_valid(second_sub)
  );

  // beat carried to the subtract stage
  wire [BEAT_W-1:0] beat_sub;

  fi_eq_dline #(
      .W(BEAT_W),
      .N(SUB_AT)
  ) u_state (
      .aclk    (aclk),
      .aresetn (aresetn),
      .in_data (in_beat),
      .out_data(beat_sub)
  );

  // Column units. Unit 0 takes row K+1 of the first beat (row 2 for K = 1)
  // and row 3 of the second, unit 1 takes row 2 of the first beat at K = 0.
  localparam NCOL = (K == 0) ? 2 : 1;
  localparam integer COL0_FIRST = (K == 0) ? 0 : 2;

  wire        [ 2*S_W-1:0] col_in  [0:1];
  wire        [OPER_W-1:0] oper    [0:1];
  wire signed [ EXP_W-1:0] oper_exp[0:1];
  wire        [OPER_W-1:0] lcol    [0:1];
  wire signed [ EXP_W-1:0] lcol_exp[0:1];
  wire        [ 2*X_W-1:0] xcol    [0:1];

  assign col_in[0] = in_second ? off_slot(in_beat, K) : off_slot(in_beat, COL0_FIRST);
  assign col_in[1] = off_slot(in_beat, 1);

  genvar u;
  generate
    for (u = 0; u < NCOL; u = u + 1) begin : g_col
      fi_eq_ldl_col u_col (
          .aclk        (aclk),
          .aresetn     (aresetn),
          .in_s        (col_in[u]),
          .piv_recip   (recip_now),
          .piv_exp     (exp_now),
          .out_oper    (oper[u]),
          .out_oper_exp(oper_exp[u]),
          .out_l       (lcol[u]),
          .out_l_exp   (lcol_exp[u]),
          .out_xcol    (xcol[u])
      );
    end
    if (NCOL == 1) begin : g_one_col
      assign oper[1]     = {OPER_W{1'b0}};
      assign oper_exp[1] = {EXP_W{1'b0}};
      assign lcol[1]     = {OPER_W{1'b0}};
      assign lcol_exp[1] = {EXP_W{1'b0}};
      assign xcol[1]     = {(2 * X_W) {1'b0}};
      /* verilator lint_off UNUSEDSIGNAL */  // one column unit from K = 1
      wire unused_col;
      /* verilator lint_on UNUSEDSIGNAL */
      assign unused_col = ^col_in[1];
    end
  endgenerate

  // operands of the first beat, kept for row 3
  /* verilator lint_off UNUSEDSIGNAL */  // the last step needs no operand of the first beat
  reg [OPER_W-1:0] oper_hold_reg[0:1];
  reg signed [EXP_W-1:0] oper_exp_hold_reg[0:1];
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge aclk) begin : oper_hold_loop
    integer n;
    if (!second_prod) begin
      for (n = 0; n < 2; n = n + 1) begin
        oper_hold_reg[n]     <= oper[n];
        oper_exp_hold_reg[n] <= oper_exp[n];
      end
    end
  end

  // operands of row K of the inverse factor, first beat only
  localparam NXOP = K;
  wire [OPER_W-1:0] xoper[0:1];
  wire signed [EXP_W-1:0] xoper_exp[0:1];

  generate
    for (u = 0; u < 2; u = u + 1) begin : g_xoper
      if (u < NXOP) begin : g_active

        wire [OPER_W-1:0] xoper_norm;
        wire signed [7:0] xoper_delta;
        wire [OPER_W-1:0] xoper_now;
        wire signed [EXP_W-1:0] xoper_exp_now;

        // X10 for K = 1, X20 and X21 for K = 2
        fi_eq_bnorm #(
            .N    (2),
            .W    (X_W),
            .TRUNC(1)
        ) u_xoper (
            .aclk     (aclk),
            .in_data  (x_slot(in_beat, (K == 1) ? 0 : u + 1)),
            .out_data (xoper_norm),
            .out_delta(xoper_delta)
        );

        fi_eq_dline #(
            .W(OPER_W + EXP_W),
            .N(PROD_AT - NORM_LAT)
        ) u_xoper_wait (
            .aclk    (aclk),
            .aresetn (aresetn),
            .in_data ({{{(EXP_W - 8) {xoper_delta[7]}}, xoper_delta} - 12'sd22, xoper_norm}),
            .out_data({xoper_exp_now, xoper_now})
        );

        reg [OPER_W-1:0] xoper_hold_reg;
        reg signed [EXP_W-1:0] xoper_exp_hold_reg;

        always @(posedge aclk) begin
          if (!second_prod) begin
            xoper_hold_reg     <= xoper_now;
            xoper_exp_hold_reg <= xoper_exp_now;
          end
        end

        assign xoper[u]     = second_prod ? xoper_hold_reg : xoper_now;
        assign xoper_exp[u] = second_prod ? xoper_exp_hold_reg : xoper_exp_now;

      end else begin : g_idle
        assign xoper[u]     = {OPER_W{1'b0}};
        assign xoper_exp[u] = {EXP_W{1'b0}};
      end
    end
  endgenerate

  // Schur products L[i] conj(o[j]), first beat and second beat
  //   K = 0: (1,1) (3,1), (2,1) (3,2), (2,2) (3,3)
  //   K = 1: (2,2) (3,2), none (3,3)
  //   K = 2: none (3,3)
  localparam NSCHUR = 3 - K;

  wire [OPER_W-1:0] schur_l[0:2];
  wire signed [EXP_W-1:0] schur_l_exp[0:2];
  wire [OPER_W-1:0] schur_o[0:2];
  wire signed [EXP_W-1:0] schur_o_exp[0:2];
  wire [2*S_W-1:0] schur_term[0:2];

  generate
    if (K == 0) begin : g_schur0
      assign schur_l[0]     = lcol[0];
      assign schur_l_exp[0] = lcol_exp[0];
      assign schur_o[0]     = second_prod ? oper_hold_reg[0] : oper[0];
      assign schur_o_exp[0] = second_prod ? oper_exp_hold_reg[0] : oper_exp[0];
      assign schur_l[1]     = second_prod ? lcol[0] : lcol[1];
      assign schur_l_exp[1] = second_prod ? lcol_exp[0] : lcol_exp[1];
      assign schur_o[1]     = second_prod ? oper_hold_reg[1] : oper[0];
      assign schur_o_exp[1] = second_prod ? oper_exp_hold_reg[1] : oper_exp[0];
      assign schur_l[2]     = second_prod ? lcol[0] : lcol[1];
      assign schur_l_exp[2] = second_prod ? lcol_exp[0] : lcol_exp[1];
      assign schur_o[2]     = second_prod ? oper[0] : oper[1];
      assign schur_o_exp[2] = second_prod ? oper_exp[0] : oper_exp[1];
    end else if (K == 1) begin : g_schur1
      assign schur_l[0]     = lcol[0];
      assign schur_l_exp[0] = lcol_exp[0];
      assign schur_o[0]     = second_prod ? oper_hold_reg[0] : oper[0];
      assign schur_o_exp[0] = second_prod ? oper_exp_hold_reg[0] : oper_exp[0];
      assign schur_l[1]     = lcol[0];
      assign schur_l_exp[1] = lcol_exp[0];
      assign schur_o[1]     = oper[0];
      assign schur_o_exp[1] = oper_exp[0];
      assign schur_l[2]     = {OPER_W{1'b0}};
      assign schur_l_exp[2] = {EXP_W{1'b0}};
      assign schur_o[2]     = {OPER_W{1'b0}};
      assign schur_o_exp[2] = {EXP_W{1'b0}};
    end else begin : g_schur2
      assign schur_l[0]     = lcol[0];
      assign schur_l_exp[0] = lcol_exp[0];
      assign schur_o[0]     = oper[0];
      assign schur_o_exp[0] = oper_exp[0];
      assign schur_l[1]     = {OPER_W{1'b0}};
      assign schur_l_exp[1] = {EXP_W{1'b0}};
      assign schur_o[1]     = {OPER_W{1'b0}};
      assign schur_o_exp[1] = {EXP_W{1'b0}};
      assign schur_l[2]     = {OPER_W{1'b0}};
      assign schur_l_exp[2] = {EXP_W{1'b0}};
      assign schur_o[2]     = {OPER_W{1'b0}};
      assign schur_o_exp[2] = {EXP_W{1'b0}};
    end

    for (u = 0; u < 3; u = u + 1) begin : g_schur
      if (u < NSCHUR) begin : g_active
        fi_eq_ldl_prod #(
            .OUT_W (S_W),
            .CONJ  (1),
            .OFFSET(16)
        ) u_prod (
            .aclk    (aclk),
            .in_l    (schur_l[u]),
            .in_l_exp(schur_l_exp[u]),
            .in_o    (schur_o[u]),
            .in_o_exp(schur_o_exp[u]),
            .out_term(schur_term[u])
        );
      end else begin : g_idle
        assign schur_term[u] = {(2 * S_W) {1'b0}};
        /* verilator lint_off UNUSEDSIGNAL */  // later steps need fewer products
        wire unused_schur;
        /* verilator lint_on UNUSEDSIGNAL */
        assign unused_schur = ^{schur_l[u], schur_l_exp[u], schur_o[u], schur_o_exp[u]};
      end
    end
  endgenerate

  // inverse-factor products L[i] ox[j]
  //   K = 1: (2,0) (3,0)
  //   K = 2: none (3,0), none (3,1)
  wire [2*X_W-1:0] x_term[0:1];

  generate
    for (u = 0; u < 2; u = u + 1) begin : g_xprod
      if (u < NXOP) begin : g_active
        fi_eq_ldl_prod #(
            .OUT_W (X_W),
            .CONJ  (0),
            .OFFSET(22)
        ) u_prod (
            .aclk    (aclk),
            .in_l    (lcol[0]),
            .in_l_exp(lcol_exp[0]),
            .in_o    (xoper[u]),
            .in_o_exp(xoper_exp[u]),
            .out_term(x_term[u])
        );
      end else begin : g_idle
        assign x_term[u] = {(2 * X_W) {1'b0}};
        /* verilator lint_off UNUSEDSIGNAL */  // the first step has no such column
        wire unused_xprod;
        /* verilator lint_on UNUSEDSIGNAL */
        assign unused_xprod = ^{xoper[u], xoper_exp[u]};
      end
    end
  endgenerate

  // subtract stage
  function automatic [S_W-1:0] sub_s;
    input [S_W-1:0] value;
    input [S_W-1:0] term;
    reg signed [S_W:0] d;
    begin
      d = $signed({value[S_W-1], value}) - $signed({term[S_W-1], term});
      if (d > $signed({2'b00, {(S_W - 1) {1'b1}}})) begin
        sub_s = {1'b0, {(S_W - 1) {1'b1}}};
      end else if (d < $signed({2'b11, {(S_W - 1) {1'b0}}})) begin
        sub_s = {1'b1, {(S_W - 1) {1'b0}}};
      end else begin
        sub_s = d[S_W-1:0];
      end
    end
  endfunction

  function automatic [X_W-1:0] sub_x;
    input [X_W-1:0] value;
    input [X_W-1:0] term;
    reg signed [X_W:0] d;
    begin
      d = $signed({value[X_W-1], value}) - $signed({term[X_W-1], term});
      if (d > 33'sh0_7fff_ffff) begin
        sub_x = 32'sh7fff_ffff;
      end else if (d < -33'sh0_8000_0000) begin
        sub_x = -32'sh8000_0000;
      end else begin
        sub_x = d[X_W-1:0];
      end
    end
  endfunction

  function automatic [2*S_W-1:0] sub_off;
    input [2*S_W-1:0] value;
    input [2*S_W-1:0] term;
    begin
      sub_off = {sub_s(value[S_W+:S_W], term[S_W+:S_W]), sub_s(value[0+:S_W], term[0+:S_W])};
    end
  endfunction

  function automatic [2*X_W-1:0] sub_xc;
    input [2*X_W-1:0] value;
    input [2*X_W-1:0] term;
    begin
      sub_xc = {sub_x(value[X_W+:X_W], term[X_W+:X_W]), sub_x(value[0+:X_W], term[0+:X_W])};
    end
  endfunction

  reg [BEAT_W-1:0] beat_next;

  always @(*) begin
    beat_next = beat_sub;
    if (K == 0) begin
      if (!second_sub) begin
        beat_next[1*S_W+:S_W] = sub_s(diag_slot(beat_sub, 1), schur_term[0][0+:S_W]);
        beat_next[2*S_W+:S_W] = sub_s(diag_slot(beat_sub, 2), schur_term[2][0+:S_W]);
        beat_next[O_LSB+2*2*S_W+:2*S_W] = sub_off(off_slot(beat_sub, 2), schur_term[1]);
        beat_next[X_LSB+0*2*X_W+:2*X_W] = xcol[0];
        beat_next[X_LSB+1*2*X_W+:2*X_W] = xcol[1];
      end else begin
        beat_next[O_LSB+1*2*S_W+:2*S_W] = sub_off(off_slot(beat_sub, 1), schur_term[0]);
        beat_next[O_LSB+2*2*S_W+:2*S_W] = sub_off(off_slot(beat_sub, 2), schur_term[1]);
        beat_next[2*S_W+:S_W] = sub_s(diag_slot(beat_sub, 2), schur_term[2][0+:S_W]);
        beat_next[X_LSB+0*2*X_W+:2*X_W] = xcol[0];
      end
    end else if (K == 1) begin
      if (!second_sub) begin
        beat_next[2*S_W+:S_W] = sub_s(diag_slot(beat_sub, 2), schur_term[0][0+:S_W]);
        beat_next[X_LSB+1*2*X_W+:2*X_W] = sub_xc(x_slot(beat_sub, 1), x_term[0]);
        beat_next[X_LSB+2*2*X_W+:2*X_W] = xcol[0];
      end else begin
        beat_next[O_LSB+2*2*S_W+:2*S_W] = sub_off(off_slot(beat_sub, 2), schur_term[0]);
        beat_next[2*S_W+:S_W] = sub_s(diag_slot(beat_sub, 2), schur_term[1][0+:S_W]);
        beat_next[X_LSB+0*2*X_W+:2*X_W] = sub_xc(x_slot(beat_sub, 0), x_term[0]);
        beat_next[X_LSB+1*2*X_W+:2*X_W] = xcol[0];
      end
    end else begin
      if (second_sub) begin
        beat_next[2*S_W+:S_W] = sub_s(diag_slot(beat_sub, 2), schur_term[0][0+:S_W]);
        beat_next[X_LSB+0*2*X_W+:2*X_W] = sub_xc(x_slot(beat_sub, 0), x_term[0]);
        beat_next[X_LSB+1*2*X_W+:2*X_W] = sub_xc(x_slot(beat_sub, 1), x_term[1]);
        beat_next[X_LSB+2*2*X_W+:2*X_W] = xcol[0];
      end
    end
  end

  reg [BEAT_W-1:0] beat_out_reg;

  always @(posedge aclk) begin
    beat_out_reg <= beat_next;
  end

  assign out_beat = beat_out_reg;

endmodule
