`include "fi_defs.vh"

module fi_ls_cov (
    input  wire                     aclk,
    input  wire                     run,
    input  wire                     in_valid,
    input  wire                     in_total,
    input  wire [              7:0] in_bundle,
    input  wire [        16*48-1:0] in_sums,
    input  wire [             15:0] in_count,
    input  wire [              7:0] pscale,
    input  wire [    `FI_EXP_W-1:0] common_exp,
    output wire                     cov_valid,
    output wire [              7:0] cov_bundle,
    output wire [`FI_COV_REC_W-1:0] cov_rec,
    output wire                     total_valid,
    output wire [`FI_COV_REC_W-1:0] total_rec
);

  `include "fi_ls_tbl.vh"
  `include "fi_ls_len.vh"

  localparam NANT = `FI_NANT;
  localparam NFIELD = 16;
  localparam SUM_W = 48;
  localparam PROD_W = 33;
  localparam WIDE_W = SUM_W + 1;
  localparam STAGES = 12;

  // rnd(v, 1) saturated to 16 bits. The range is read from the high bits, so only a 17-bit add
  // remains.
  function automatic [15:0] round_sat;
    input [WIDE_W-1:0] value;
    reg high;
    reg low;
    /* verilator lint_off UNUSEDSIGNAL */  // the rounding bit is dropped
    reg [16:0] rounded;
    /* verilator lint_on UNUSEDSIGNAL */
    begin
      high = !value[WIDE_W-1] && ((|value[WIDE_W-2:16]) || (&value[15:0]));
      low = value[WIDE_W-1] && !((&value[WIDE_W-2:17]) && (value[16] || (&value[15:0])));
      rounded = value[16:0] + 17'd1;
      if (high) begin
        round_sat = 16'h7fff;
      end else if (low) begin
        round_sat = 16'h8000;
      end else begin
        round_sat = rounded[16:1];
      end
    end
  endfunction

  // control and metadata along the pipeline
  reg [  STAGES-1:0] valid_reg;
  reg [  STAGES-1:0] total_reg;
  reg [  STAGES-1:0] zero_reg;
  reg [8*STAGES-1:0] bundle_reg;

  always @(posedge aclk) begin
    if (!run) begin
      valid_reg <= {STAGES{1'b0}};
    end else begin
      valid_reg <= {valid_reg[STAGES-2:0], in_valid};
    end
    total_reg  <= {total_reg[STAGES-2:0], in_total};
    zero_reg   <= {zero_reg[STAGES-2:0], in_count == 16'd0};
    bundle_reg <= {bundle_reg[8*(STAGES-1)-1:0], in_bundle};
  end

  // c1: diagonal bits, count length, power scale squared. The diagonal sums are never
  // negative, so the length of their largest is the length of their or.
  reg     [NFIELD*SUM_W-1:0] c1_sums_reg;
  reg     [       SUM_W-1:0] c1_diag_reg;
  reg     [             4:0] c1_k_reg;
  reg     [            15:0] c1_count_reg;
  reg     [            15:0] c1_p2_reg;
  reg     [       SUM_W-1:0] diag_or;
  reg     [             5:0] count_length;
  integer                    f;
  integer                    f_1;
  integer                    f_2;
  integer                    f_3;
  integer                    f_4;
  integer                    f_5;

  always @(*) begin
    diag_or = {SUM_W{1'b0}};
    for (f = 0; f < NANT; f = f + 1) begin
      diag_or = diag_or | in_sums[SUM_W*f+:SUM_W];
    end
    count_length = join_lengths(byte_lengths({32'd0, in_count}));
  end

  always @(posedge aclk) begin
    c1_sums_reg  <= in_sums;
    c1_diag_reg  <= diag_or;
    c1_k_reg     <= (count_length == 6'd0) ? 5'd0 : count_length[4:0] - 5'd1;
    c1_count_reg <= in_count;
    c1_p2_reg    <= pscale * pscale;
  end

  // c2: byte lengths of the diagonal, table index of the count
  reg [NFIELD*SUM_W-1:0] c2_sums_reg;
  reg [            23:0] c2_lengths_reg;
  reg [             4:0] c2_k_reg;
  reg [             7:0] c2_j_reg;
  reg [            15:0] c2_p2_reg;
  /* verilator lint_off UNUSEDSIGNAL */  // only the eight bits below the leading one index the table
  reg [            23:0] n_wide;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(*) begin
    n_wide = {c1_count_reg, 8'd0} >> c1_k_reg;
  end

  always @(posedge aclk) begin
    c2_sums_reg    <= c1_sums_reg;
    c2_lengths_reg <= byte_lengths(c1_diag_reg);
    c2_k_reg       <= c1_k_reg;
    c2_j_reg       <= n_wide[7:0];
    c2_p2_reg      <= c1_p2_reg;
  end

  // c3: first normalization shift, reciprocal of the count
  reg [NFIELD*SUM_W-1:0] c3_sums_reg;
  reg [             5:0] c3_q1_reg;
  reg [             4:0] c3_k_reg;
  reg [            15:0] c3_recip_reg;
  reg [            15:0] c3_p2_reg;
  reg [             5:0] length1;

  always @(*) begin
    length1 = join_lengths(c2_lengths_reg);
  end

  always @(posedge aclk) begin
    c3_sums_reg  <= c2_sums_reg;
    c3_q1_reg    <= (length1 > 6'd15) ? length1 - 6'd15 : 6'd0;
    c3_k_reg     <= c2_k_reg;
    c3_recip_reg <= ls_recip(c2_j_reg);
    c3_p2_reg    <= c2_p2_reg;
  end

  // c4: shift by whole bytes, scale factor product
  reg [NFIELD*WIDE_W-1:0] c4_shift_reg;
  reg [              2:0] c4_fine_reg;
  reg [              5:0] c4_q1_reg;
  reg [              4:0] c4_k_reg;
  reg [             31:0] c4_factor_reg;

  always @(posedge aclk) begin
    for (f_1 = 0; f_1 < NFIELD; f_1 = f_1 + 1) begin
      c4_shift_reg[WIDE_W*f_1+:WIDE_W] <= $signed({c3_sums_reg[SUM_W*f_1+:SUM_W], 1'b0}) >>>
          {c3_q1_reg[5:3], 3'b000};
    end
    c4_fine_reg   <= c3_q1_reg[2:0];
    c4_q1_reg     <= c3_q1_reg;
    c4_k_reg      <= c3_k_reg;
    c4_factor_reg <= c3_p2_reg * c3_recip_reg;
  end

  // c5: remaining shift, rounded factor
  reg [NFIELD*WIDE_W-1:0] c5_shift_reg;
  reg [              5:0] c5_q1_reg;
  reg [              4:0] c5_k_reg;
  reg [             15:0] c5_factor_reg;
  /* verilator lint_off UNUSEDSIGNAL */  // rounded away
  reg [             31:0] factor_round;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(*) begin
    factor_round = c4_factor_reg + 32'd16384;
  end

  always @(posedge aclk) begin
    for (f_2 = 0; f_2 < NFIELD; f_2 = f_2 + 1) begin
      c5_shift_reg[WIDE_W*f_2+:WIDE_W] <= $signed(c4_shift_reg[WIDE_W*f_2+:WIDE_W]) >>> c4_fine_reg;
    end
    c5_q1_reg     <= c4_q1_reg;
    c5_k_reg      <= c4_k_reg;
    c5_factor_reg <= factor_round[30:15];
  end

  // c6: 16-bit fields
  reg [NFIELD*16-1:0] c6_small_reg;
  reg [          5:0] c6_q1_reg;
  reg [          4:0] c6_k_reg;
  reg [         15:0] c6_factor_reg;

  always @(posedge aclk) begin
    for (f_3 = 0; f_3 < NFIELD; f_3 = f_3 + 1) begin
      c6_small_reg[16*f_3+:16] <= round_sat(c5_shift_reg[WIDE_W*f_3+:WIDE_W]);
    end
    c6_q1_reg     <= c5_q1_reg;
    c6_k_reg      <= c5_k_reg;
    c6_factor_reg <= c5_factor_reg;
  end

  // c7: scaled fields
  reg [NFIELD*PROD_W-1:0] c7_prod_reg;
  reg [              5:0] c7_q1_reg;
  reg [              4:0] c7_k_reg;

  always @(posedge aclk) begin
    for (f_4 = 0; f_4 < NFIELD; f_4 = f_4 + 1) begin
      c7_prod_reg[PROD_W*f_4+:PROD_W] <= $signed(c6_small_reg[16*f_4+:16]) *
          $signed({1'b0, c6_factor_reg});
    end
    c7_q1_reg <= c6_q1_reg;
    c7_k_reg  <= c6_k_reg;
  end

  // c8: byte lengths of the scaled diagonal, again never negative
  reg [NFIELD*PROD_W-1:0] c8_prod_reg;
  reg [             23:0] c8_lengths_reg;
  reg [              5:0] c8_q1_reg;
  reg [              4:0] c8_k_reg;
  reg [       PROD_W-1:0] prod_or;

  always @(*) begin
    prod_or = {PROD_W{1'b0}};
    for (f_5 = 0; f_5 < NANT; f_5 = f_5 + 1) begin
      prod_or = prod_or | c7_prod_reg[PROD_W*f_5+:PROD_W];
    end
  end

  always @(posedge aclk) begin
    c8_prod_reg    <= c7_prod_reg;
    c8_lengths_reg <= byte_lengths({{(SUM_W - PROD_W) {1'b0}}, prod_or});
    c8_q1_reg      <= c7_q1_reg;
    c8_k_reg       <= c7_k_reg;
  end

  // c9: second normalization shift
  reg [NFIELD*PROD_W-1:0] c9_prod_reg;
  reg [              5:0] c9_q2_reg;
  reg [              5:0] c9_q1_reg;
  reg [              4:0] c9_k_reg;
  reg [              5:0] length2;

  always @(*) begin
    length2 = join_lengths(c8_lengths_reg);
  end

  always @(posedge aclk) begin
    c9_prod_reg <= c8_prod_reg;
    c9_q2_reg   <= (length2 > 6'd15) ? length2 - 6'd15 : 6'd0;
    c9_q1_reg   <= c8_q1_reg;
    c9_k_reg    <= c8_k_reg;
  end

  // c10: shifted products
  reg     [NFIELD*(PROD_W+1)-1:0] c10_shift_reg;
  reg     [                  8:0] c10_exp_reg;
  integer                         f_6;

  always @(posedge aclk) begin
    for (f_6 = 0; f_6 < NFIELD; f_6 = f_6 + 1) begin
      c10_shift_reg[(PROD_W+1)*f_6+:PROD_W+1] <=
          $signed({c9_prod_reg[PROD_W*f_6+:PROD_W], 1'b0}) >>> c9_q2_reg;
    end
    c10_exp_reg <= {{2{common_exp[`FI_EXP_W-1]}}, common_exp, 1'b0} - 9'd8 - {4'd0, c9_k_reg} +
        {3'd0, c9_q1_reg} + {3'd0, c9_q2_reg};
  end

  // c11: record fields and exponent
  reg     [NFIELD*16-1:0] c11_field_reg;
  reg     [          5:0] c11_exp_reg;
  integer                 f_7;

  always @(posedge aclk) begin
    for (f_7 = 0; f_7 < NFIELD; f_7 = f_7 + 1) begin
      c11_field_reg[16*f_7+:16] <= round_sat(
          {
            {(WIDE_W - PROD_W - 1) {c10_shift_reg[(PROD_W+1)*f_7+PROD_W]}},
            c10_shift_reg[(PROD_W+1)*f_7+:PROD_W+1]
          }
      );
    end
    if ($signed(c10_exp_reg) > 9'sd31) begin
      c11_exp_reg <= 6'd31;
    end else if ($signed(c10_exp_reg) < -9'sd32) begin
      c11_exp_reg <= 6'h20;
    end else begin
      c11_exp_reg <= c10_exp_reg[5:0];
    end
  end

  // c12: noise variance and record
  reg [`FI_COV_REC_W-1:0] c12_rec_reg;
  /* verilator lint_off UNUSEDSIGNAL */  // rounded away
  reg [             17:0] noise_sum;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(*) begin
    noise_sum = {2'd0, c11_field_reg[15:0]} + {2'd0, c11_field_reg[31:16]} +
        {2'd0, c11_field_reg[47:32]} + {2'd0, c11_field_reg[63:48]} + 18'd2;
  end

  always @(posedge aclk) begin
    if (zero_reg[STAGES-2]) begin
      c12_rec_reg <= {`FI_COV_REC_W{1'b0}};
    end else begin
      c12_rec_reg <= {noise_sum[17:2], c11_exp_reg, c11_field_reg};
    end
  end

  assign cov_valid = valid_reg[STAGES-1] && !total_reg[STAGES-1];
  assign cov_bundle = bundle_reg[8*(STAGES-1)+:8];
  assign cov_rec = c12_rec_reg;
  assign total_valid = valid_reg[STAGES-1] && total_reg[STAGES-1];
  assign total_rec = c12_rec_reg;

endmodule
