module fi_eq_mse (
    input  wire                 aclk,
    input  wire                 aresetn,
    input  wire [    13*16-1:0] in_n,
    input  wire [         11:0] in_nexp,
    input  wire [     4*16-1:0] in_recip,
    input  wire [     4*12-1:0] in_exp,
    input  wire [          3:0] in_active,
    output wire [4*36+4*12-1:0] out_mse
);

  localparam MANT_W = 16;
  localparam EXP_W = 12;
  localparam SUM_W = 36;
  localparam TERM_W = 34;
  localparam SH_W = 12;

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
  genvar k;

  wire [13*MANT_W-1:0] n_norm;
  wire signed [EXP_W-1:0] nexp_2;
  wire [4*MANT_W-1:0] recip_2;
  wire [4*EXP_W-1:0] rexp_2;
  wire [3:0] active_2;

  assign n_norm   = in_n;
  assign nexp_2   = in_nexp;
  assign recip_2  = in_recip;
  assign rexp_2   = in_exp;
  assign active_2 = in_active;

  // squared terms of N
  reg [2*MANT_W-1:0] nsq_re_3_reg[0:5];
  reg [2*MANT_W-1:0] nsq_im_3_reg[0:5];
  reg [2*MANT_W:0] nsq_4_reg[0:5];
  reg [MANT_W-1:0] nsq_mant_5_reg[0:5];
  reg signed [EXP_W-1:0] nsq_exp_5_reg[0:5];
  reg nsq_zero_5_reg[0:5];

  always @(posedge aclk) begin : nsq_re_loop
    integer a;
    for (a = 0; a < 6; a = a + 1) begin
      nsq_re_3_reg[a] <= $signed(
          n_norm[(1+2*a)*MANT_W+:MANT_W]
      ) * $signed(
          n_norm[(1+2*a)*MANT_W+:MANT_W]
      );
      nsq_im_3_reg[a] <= $signed(
          n_norm[(2+2*a)*MANT_W+:MANT_W]
      ) * $signed(
          n_norm[(2+2*a)*MANT_W+:MANT_W]
      );
      nsq_4_reg[a] <= {1'b0, nsq_re_3_reg[a]} + {1'b0, nsq_im_3_reg[a]};
    end
  end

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

  reg [7:0] nsq_bits[0:5];
  /* verilator lint_off UNUSEDSIGNAL */  // only 16 bits below the top are kept
  reg [2*MANT_W:0] nsq_down[0:5];
  /* verilator lint_on UNUSEDSIGNAL */

  always @(*) begin : nsq_bits_loop
    integer a;
    for (a = 0; a < 6; a = a + 1) begin
      nsq_bits[a] = bit_length({{(SUM_W - 2 * MANT_W - 1) {1'b0}}, nsq_4_reg[a]});
      nsq_down[a] = nsq_4_reg[a] >> (nsq_bits[a] - 8'd16);
    end
  end

  always @(posedge aclk) begin : nsq_mant_loop
    integer a;
    for (a = 0; a < 6; a = a + 1) begin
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
  reg [2*MANT_W-1:0] mterm_6_reg[0:3][0:3];
  reg signed [EXP_W-1:0] mexp_6_reg[0:3][0:3];
  reg mkeep_6_reg[0:3][0:3];

  always @(posedge aclk) begin : mterm_loop
    integer a;
    integer b;
    for (a = 0; a < 4; a = a + 1) begin
      for (b = 0; b < 4; b = b + 1) begin
        if (b > a) begin
          mterm_6_reg[a][b] <= nsq_mant_5_reg[b-1+((a==0)?0 : a+1)] * recip_5[b*MANT_W+:MANT_W];
          mexp_6_reg[a][b] <= nsq_exp_5_reg[b-1+((a==0)?0 : a+1)] + $signed(rexp_5[b*EXP_W+:EXP_W]);
          mkeep_6_reg[a][b] <= active_5[b] && !nsq_zero_5_reg[b-1+((a==0)?0 : a+1)];
        end else begin
          // the lower triangle repeats the diagonal term and is dropped by its keep flag
          mterm_6_reg[a][b] <= {recip_5[a*MANT_W+:MANT_W], {MANT_W{1'b0}}};
          mexp_6_reg[a][b]  <= $signed(rexp_5[a*EXP_W+:EXP_W]) - 12'sd16;
          mkeep_6_reg[a][b] <= (b == a);
        end
      end
    end
  end

  reg signed [EXP_W-1:0] vmax_next[0:3];

  always @(*) begin : vmax_next_loop
    integer a;
    integer b;
    for (a = 0; a < 4; a = a + 1) begin
      vmax_next[a] = mexp_6_reg[a][a];
      for (b = a + 1; b < 4; b = b + 1) begin
        if (mkeep_6_reg[a][b] && (mexp_6_reg[a][b] > vmax_next[a])) begin
          vmax_next[a] = mexp_6_reg[a][b];
        end
      end
    end
  end

  reg [2*MANT_W-1:0] mterm_7_reg[0:3][0:3];
  reg signed [SH_W-1:0] mshift_7_reg[0:3][0:3];
  reg mkeep_7_reg[0:3][0:3];
  reg signed [EXP_W-1:0] vmax_7_reg[0:3];

  always @(posedge aclk) begin : vmax_loop
    integer a;
    integer b;
    for (a = 0; a < 4; a = a + 1) begin
      vmax_7_reg[a] <= vmax_next[a];
      for (b = 0; b < 4; b = b + 1) begin
        mterm_7_reg[a][b]  <= mterm_6_reg[a][b];
        mshift_7_reg[a][b] <= mexp_6_reg[a][b] - vmax_next[a];
        mkeep_7_reg[a][b]  <= mkeep_6_reg[a][b];
      end
    end
  end

  wire [4*4*TERM_W-1:0] mterm_aligned;

  generate
    for (i = 0; i < 4; i = i + 1) begin : g_mrow
      for (k = 0; k < 4; k = k + 1) begin : g_mterm
        fi_eq_shsat #(
            .IN_W (2 * MANT_W + 1),
            .OUT_W(TERM_W),
            .SH_W (SH_W)
        ) u_align (
            .in_data ({1'b0, mterm_7_reg[i][k]}),
            .shift   (mshift_7_reg[i][k]),
            .out_data(mterm_aligned[(i*4+k)*TERM_W+:TERM_W])
        );
      end
    end
  endgenerate

  reg [TERM_W-1:0] mterm_8_reg[0:3][0:3];
  reg signed [EXP_W-1:0] vmax_8_reg[0:3];
  reg [TERM_W:0] mpair_9_reg[0:3][0:1];
  reg signed [EXP_W-1:0] vmax_9_reg[0:3];
  reg [SUM_W-1:0] mse_10_reg[0:3];
  reg signed [EXP_W-1:0] vmax_10_reg[0:3];

  always @(posedge aclk) begin : mterm_loop_2
    integer a;
    integer b;
    for (a = 0; a < 4; a = a + 1) begin
      for (b = 0; b < 4; b = b + 1) begin
        mterm_8_reg[a][b] <= mkeep_7_reg[a][b] ? mterm_aligned[(a*4+b)*TERM_W+:TERM_W] : {TERM_W{1'b0}};
      end
      vmax_8_reg[a]     <= vmax_7_reg[a];
      mpair_9_reg[a][0] <= {1'b0, mterm_8_reg[a][0]} + {1'b0, mterm_8_reg[a][1]};
      mpair_9_reg[a][1] <= {1'b0, mterm_8_reg[a][2]} + {1'b0, mterm_8_reg[a][3]};
      vmax_9_reg[a]     <= vmax_8_reg[a];
      mse_10_reg[a]     <= {1'b0, mpair_9_reg[a][0]} + {1'b0, mpair_9_reg[a][1]};
      vmax_10_reg[a]    <= vmax_9_reg[a];
    end
  end

  // sums and their exponents
  wire [4*SUM_W+4*EXP_W-1:0] mse_pack_10;

  generate
    for (i = 0; i < 4; i = i + 1) begin : g_mpack
      assign mse_pack_10[i*SUM_W+:SUM_W] = mse_10_reg[i];
      assign mse_pack_10[4*SUM_W+i*EXP_W+:EXP_W] = vmax_10_reg[i];
    end
  endgenerate

  assign out_mse = mse_pack_10;

endmodule
