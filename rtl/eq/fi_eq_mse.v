`include "fi_eq_fields.vh"

module fi_eq_mse (
    input  wire                                   aclk,
    input  wire                                   aresetn,
    input  wire                                   in_valid,
    input  wire                                   in_four,
    input  wire [2*`FI_EQ_NOFF*`FI_EQ_MANT_W-1:0] in_n,
    input  wire [               `FI_EQ_EXP_W-1:0] in_nexp,
    input  wire [   `FI_NLAYER*`FI_EQ_MANT_W-1:0] in_recip,
    input  wire [    `FI_NLAYER*`FI_EQ_EXP_W-1:0] in_exp,
    input  wire [                 `FI_NLAYER-1:0] in_active,
    output wire                                   out_second,
    output wire [          `FI_EQ_MSE_HALF_W-1:0] out_half
);

  localparam MANT_W = `FI_EQ_MANT_W;
  localparam EXP_W = `FI_EQ_EXP_W;
  localparam SUM_W = `FI_EQ_SUM_W;
  localparam TERM_W = 34;
  localparam SH_W = 12;
  localparam LANES = 3;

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

  genvar n;

  // The rows of a 4x4 solve take two cycles, rows 0 and 3 in the first and
  // rows 1 and 2 in the second, so that the three lanes of N terms serve
  // both. A 2x2 solve takes rows 0 and 1 in one cycle. Slot A holds row 0,
  // then row 1, and slot B row 3 or row 1, then row 2. Lane 2 belongs to
  // slot A in the first cycle and to slot B in the second.
  reg [10:2] second_reg;

  always @(posedge aclk) begin
    if (!aresetn) begin
      second_reg <= 9'd0;
    end else begin
      second_reg <= {second_reg[9:2], in_valid && in_four};
    end
  end

  wire signed [EXP_W-1:0] nexp_2;
  wire [4*MANT_W-1:0] recip_2;
  wire [4*EXP_W-1:0] rexp_2;
  wire [3:0] active_2;

  assign nexp_2   = in_nexp;
  assign recip_2  = in_recip;
  assign rexp_2   = in_exp;
  assign active_2 = in_active;

  // squared terms of N, (1,0) (2,0) (3,0) and then (2,1) (3,1) (3,2)
  reg [2*MANT_W-1:0] nsq_re_3_reg[0:LANES-1];
  reg [2*MANT_W-1:0] nsq_im_3_reg[0:LANES-1];
  reg [2*MANT_W:0] nsq_4_reg[0:LANES-1];
  reg [MANT_W-1:0] nsq_mant_5_reg[0:LANES-1];
  reg signed [EXP_W-1:0] nsq_exp_5_reg[0:LANES-1];
  reg nsq_zero_5_reg[0:LANES-1];

  generate
    for (n = 0; n < LANES; n = n + 1) begin : g_square

      wire signed [MANT_W-1:0] n_re;
      wire signed [MANT_W-1:0] n_im;

      assign n_re = second_reg[2] ? in_n[2*(n+LANES)*MANT_W+:MANT_W] : in_n[2*n*MANT_W+:MANT_W];
      assign n_im = second_reg[2] ? in_n[(2*(n+LANES)+1)*MANT_W+:MANT_W] : in_n[(2*n+1)*MANT_W+:MANT_W];

      always @(posedge aclk) begin
        nsq_re_3_reg[n] <= n_re * n_re;
        nsq_im_3_reg[n] <= n_im * n_im;
        nsq_4_reg[n]    <= {1'b0, nsq_re_3_reg[n]} + {1'b0, nsq_im_3_reg[n]};
      end

    end
  endgenerate

  wire [EXP_W-1:0] nexp_4;

  fi_eq_dline #(
      .W(EXP_W),
      .N(2)
  ) u_nexp4 (
      .aclk    (aclk),
      .aresetn (aresetn),
      .in_data (nexp_2),
      .out_data(nexp_4)
  );

  reg [7:0] nsq_bits[0:LANES-1];
  /* verilator lint_off UNUSEDSIGNAL */  // only 16 bits below the top are kept
  reg [2*MANT_W:0] nsq_down[0:LANES-1];
  /* verilator lint_on UNUSEDSIGNAL */

  always @(*) begin : nsq_bits_loop
    integer a;
    for (a = 0; a < LANES; a = a + 1) begin
      nsq_bits[a] = bit_length({{(SUM_W - 2 * MANT_W - 1) {1'b0}}, nsq_4_reg[a]});
      nsq_down[a] = nsq_4_reg[a] >> (nsq_bits[a] - 8'd16);
    end
  end

  always @(posedge aclk) begin : nsq_mant_loop
    integer a;
    for (a = 0; a < LANES; a = a + 1) begin
      if (nsq_bits[a] >= 8'd16) begin
        nsq_mant_5_reg[a] <= nsq_down[a][MANT_W-1:0];
      end else begin
        nsq_mant_5_reg[a] <= nsq_4_reg[a][MANT_W-1:0] << (8'd16 - nsq_bits[a]);
      end
      nsq_exp_5_reg[a]  <= $signed({4'd0, nsq_bits[a]}) - 12'sd16 + 12'sd2 * $signed(nexp_4);
      nsq_zero_5_reg[a] <= (nsq_4_reg[a] == {(2 * MANT_W + 1) {1'b0}});
    end
  end

  wire [4*MANT_W-1:0] recip_5;
  wire [4*EXP_W-1:0] rexp_5;
  wire [3:0] active_5;

  fi_eq_dline #(
      .W(4 * MANT_W + 4 * EXP_W + 4),
      .N(3)
  ) u_side5 (
      .aclk    (aclk),
      .aresetn (aresetn),
      .in_data ({active_2, rexp_2, recip_2}),
      .out_data({active_5, rexp_5, recip_5})
  );

  // stage 6: terms, stage 7: largest exponent, stage 8: aligned, 9 and 10: sums
  reg [2*MANT_W-1:0] mterm_6_reg[0:LANES-1];
  reg signed [EXP_W-1:0] mexp_6_reg[0:LANES-1];
  reg mkeep_6_reg[0:LANES-1];
  reg [2*MANT_W-1:0] dterm_6_reg[0:1];
  reg signed [EXP_W-1:0] dexp_6_reg[0:1];

  generate
    for (n = 0; n < LANES; n = n + 1) begin : g_term

      localparam [1:0] K_FIRST = n + 1;
      localparam [1:0] K_SECOND = (n == 2) ? 3 : n + 2;

      wire [1:0] k;

      assign k = second_reg[5] ? K_SECOND : K_FIRST;

      always @(posedge aclk) begin
        mterm_6_reg[n] <= nsq_mant_5_reg[n] * recip_5[k*MANT_W+:MANT_W];
        mexp_6_reg[n]  <= nsq_exp_5_reg[n] + $signed(rexp_5[k*EXP_W+:EXP_W]);
        mkeep_6_reg[n] <= active_5[k] && !nsq_zero_5_reg[n];
      end

    end
  endgenerate

  wire [1:0] row_a;
  wire [1:0] row_b;

  assign row_a = second_reg[5] ? 2'd1 : 2'd0;
  assign row_b = second_reg[5] ? 2'd2 : (active_5[2] ? 2'd3 : 2'd1);

  always @(posedge aclk) begin
    dterm_6_reg[0] <= {recip_5[row_a*MANT_W+:MANT_W], {MANT_W{1'b0}}};
    dterm_6_reg[1] <= {recip_5[row_b*MANT_W+:MANT_W], {MANT_W{1'b0}}};
    dexp_6_reg[0]  <= $signed(rexp_5[row_a*EXP_W+:EXP_W]) - 12'sd16;
    dexp_6_reg[1]  <= $signed(rexp_5[row_b*EXP_W+:EXP_W]) - 12'sd16;
  end

  // lane 2 counted in one slot only
  wire keep_a2;
  wire keep_b2;

  assign keep_a2 = mkeep_6_reg[2] && !second_reg[6];
  assign keep_b2 = mkeep_6_reg[2] && second_reg[6];

  reg signed [EXP_W-1:0] vmax_next[0:1];

  always @(*) begin
    vmax_next[0] = dexp_6_reg[0];
    if (mkeep_6_reg[0] && (mexp_6_reg[0] > vmax_next[0])) begin
      vmax_next[0] = mexp_6_reg[0];
    end
    if (mkeep_6_reg[1] && (mexp_6_reg[1] > vmax_next[0])) begin
      vmax_next[0] = mexp_6_reg[1];
    end
    if (keep_a2 && (mexp_6_reg[2] > vmax_next[0])) begin
      vmax_next[0] = mexp_6_reg[2];
    end
    vmax_next[1] = dexp_6_reg[1];
    if (keep_b2 && (mexp_6_reg[2] > vmax_next[1])) begin
      vmax_next[1] = mexp_6_reg[2];
    end
  end

  reg [2*MANT_W-1:0] mterm_7_reg[0:LANES-1];
  reg signed [SH_W-1:0] mshift_7_reg[0:LANES-1];
  reg mkeep_7_reg[0:LANES-1];
  reg [2*MANT_W-1:0] dterm_7_reg[0:1];
  reg signed [SH_W-1:0] dshift_7_reg[0:1];
  reg signed [EXP_W-1:0] vmax_7_reg[0:1];

  always @(posedge aclk) begin : vmax_loop
    integer a;
    for (a = 0; a < 2; a = a + 1) begin
      vmax_7_reg[a]   <= vmax_next[a];
      dterm_7_reg[a]  <= dterm_6_reg[a];
      dshift_7_reg[a] <= dexp_6_reg[a] - vmax_next[a];
    end
    for (a = 0; a < LANES; a = a + 1) begin
      mterm_7_reg[a] <= mterm_6_reg[a];
      mkeep_7_reg[a] <= mkeep_6_reg[a];
    end
    mshift_7_reg[0] <= mexp_6_reg[0] - vmax_next[0];
    mshift_7_reg[1] <= mexp_6_reg[1] - vmax_next[0];
    mshift_7_reg[2] <= mexp_6_reg[2] - (second_reg[6] ? vmax_next[1] : vmax_next[0]);
  end

  wire [LANES*TERM_W-1:0] mterm_aligned;
  wire [2*TERM_W-1:0] dterm_aligned;

  generate
    for (n = 0; n < LANES; n = n + 1) begin : g_malign
      fi_eq_shsat #(
          .IN_W (2 * MANT_W + 1),
          .OUT_W(TERM_W),
          .SH_W (SH_W)
      ) u_align (
          .in_data ({1'b0, mterm_7_reg[n]}),
          .shift   (mshift_7_reg[n]),
          .out_data(mterm_aligned[n*TERM_W+:TERM_W])
      );
    end

    for (n = 0; n < 2; n = n + 1) begin : g_dalign
      fi_eq_shsat #(
          .IN_W (2 * MANT_W + 1),
          .OUT_W(TERM_W),
          .SH_W (SH_W)
      ) u_align (
          .in_data ({1'b0, dterm_7_reg[n]}),
          .shift   (dshift_7_reg[n]),
          .out_data(dterm_aligned[n*TERM_W+:TERM_W])
      );
    end
  endgenerate

  reg [TERM_W-1:0] mterm_8_reg[0:LANES-1];
  reg [TERM_W-1:0] dterm_8_reg[0:1];
  reg signed [EXP_W-1:0] vmax_8_reg[0:1];
  reg [TERM_W:0] mpair_9_reg[0:2];
  reg signed [EXP_W-1:0] vmax_9_reg[0:1];
  reg [SUM_W-1:0] mse_10_reg[0:1];
  reg signed [EXP_W-1:0] vmax_10_reg[0:1];

  always @(posedge aclk) begin : mterm_loop
    integer a;
    for (a = 0; a < LANES; a = a + 1) begin
      mterm_8_reg[a] <= mkeep_7_reg[a] ? mterm_aligned[a*TERM_W+:TERM_W] : {TERM_W{1'b0}};
    end
    for (a = 0; a < 2; a = a + 1) begin
      dterm_8_reg[a] <= dterm_aligned[a*TERM_W+:TERM_W];
      vmax_8_reg[a]  <= vmax_7_reg[a];
      vmax_9_reg[a]  <= vmax_8_reg[a];
      vmax_10_reg[a] <= vmax_9_reg[a];
    end
    mpair_9_reg[0] <= {1'b0, dterm_8_reg[0]} + {1'b0, mterm_8_reg[0]};
    mpair_9_reg[1] <= {1'b0, mterm_8_reg[1]} + (second_reg[8] ? {(TERM_W + 1) {1'b0}} : {1'b0, mterm_8_reg[2]});
    mpair_9_reg[2] <= {1'b0, dterm_8_reg[1]} + (second_reg[8] ? {1'b0, mterm_8_reg[2]} : {(TERM_W + 1) {1'b0}});
    mse_10_reg[0] <= {1'b0, mpair_9_reg[0]} + {1'b0, mpair_9_reg[1]};
    mse_10_reg[1] <= {1'b0, mpair_9_reg[2]};
  end

  // sums and their exponents, slot A then slot B
  assign out_half   = {vmax_10_reg[1], vmax_10_reg[0], mse_10_reg[1], mse_10_reg[0]};
  assign out_second = second_reg[10];

endmodule
