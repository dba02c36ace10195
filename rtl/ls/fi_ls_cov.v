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

  localparam NFIELD = 16;
  localparam SUM_W = 48;
  localparam PROD_W = 33;
  localparam STAGES = 12;

  function automatic [5:0] bit_length;
    input [SUM_W-1:0] value;
    integer b;
    begin
      bit_length = 6'd0;
      for (b = 0; b < SUM_W; b = b + 1) begin
        if (value[b]) begin
          bit_length = b[5:0] + 6'd1;
        end
      end
    end
  endfunction

  function automatic [SUM_W-1:0] larger;
    input [SUM_W-1:0] first;
    input [SUM_W-1:0] second;
    begin
      larger = ($signed(first) > $signed(second)) ? first : second;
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

  // f1: pairwise maxima, count normalization, power scale squared
  reg     [NFIELD*SUM_W-1:0] f1_sums_reg;
  reg     [       SUM_W-1:0] f1_max01_reg;
  reg     [       SUM_W-1:0] f1_max23_reg;
  reg     [             4:0] f1_k_reg;
  reg     [             7:0] f1_j_reg;
  reg     [            15:0] f1_p2_reg;
  reg     [             4:0] k_value;
  /* verilator lint_off UNUSEDSIGNAL */  // only the eight bits below the leading one index the table
  reg     [            23:0] n_wide;
  /* verilator lint_on UNUSEDSIGNAL */
  integer                    b;
  integer                    f_1;
  integer                    f_2;
  integer                    f_3;
  integer                    f_4;

  always @(*) begin
    k_value = 5'd0;
    for (b = 0; b < 16; b = b + 1) begin
      if (in_count[b]) begin
        k_value = b[4:0];
      end
    end
    n_wide = {in_count, 8'd0} >> k_value;
  end

  always @(posedge aclk) begin
    f1_sums_reg  <= in_sums;
    f1_max01_reg <= larger(in_sums[0+:SUM_W], in_sums[SUM_W+:SUM_W]);
    f1_max23_reg <= larger(in_sums[2*SUM_W+:SUM_W], in_sums[3*SUM_W+:SUM_W]);
    f1_k_reg     <= k_value;
    f1_j_reg     <= n_wide[7:0];
    f1_p2_reg    <= pscale * pscale;
  end

  // f2: largest diagonal, scale factor product
  reg [NFIELD*SUM_W-1:0] f2_sums_reg;
  reg [       SUM_W-1:0] f2_max_reg;
  reg [             4:0] f2_k_reg;
  reg [            31:0] f2_factor_reg;

  always @(posedge aclk) begin
    f2_sums_reg   <= f1_sums_reg;
    f2_max_reg    <= larger(f1_max01_reg, f1_max23_reg);
    f2_k_reg      <= f1_k_reg;
    f2_factor_reg <= f1_p2_reg * ls_recip(f1_j_reg);
  end

  // f3: first normalization shift, rounded factor
  reg [NFIELD*SUM_W-1:0] f3_sums_reg;
  reg [             5:0] f3_q1_reg;
  reg [             4:0] f3_k_reg;
  reg [            15:0] f3_factor_reg;
  reg [             5:0] length1;
  /* verilator lint_off UNUSEDSIGNAL */  // rounded away
  reg [            31:0] factor_round;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(*) begin
    length1 = bit_length(f2_max_reg);
    factor_round = f2_factor_reg + 32'd16384;
  end

  always @(posedge aclk) begin
    f3_sums_reg   <= f2_sums_reg;
    f3_q1_reg     <= (length1 > 6'd15) ? length1 - 6'd15 : 6'd0;
    f3_k_reg      <= f2_k_reg;
    f3_factor_reg <= factor_round[30:15];
  end

  // f4: shifted sums, one extra bit for rounding
  reg     [NFIELD*(SUM_W+1)-1:0] f4_shift_reg;
  reg     [                 5:0] f4_q1_reg;
  reg     [                 4:0] f4_k_reg;
  reg     [                15:0] f4_factor_reg;
  integer                        f;

  always @(posedge aclk) begin
    for (f = 0; f < NFIELD; f = f + 1) begin
      f4_shift_reg[(SUM_W+1)*f+:SUM_W+1] <= $signed({f3_sums_reg[SUM_W*f+:SUM_W], 1'b0}) >>>
          f3_q1_reg;
    end
    f4_q1_reg     <= f3_q1_reg;
    f4_k_reg      <= f3_k_reg;
    f4_factor_reg <= f3_factor_reg;
  end

  // f5: 16-bit fields
  reg [NFIELD*16-1:0] f5_small_reg;
  reg [          5:0] f5_q1_reg;
  reg [          4:0] f5_k_reg;
  reg [         15:0] f5_factor_reg;
  reg [      SUM_W:0] rounded;

  reg [NFIELD*16-1:0] small_next;

  always @(*) begin
    for (f_1 = 0; f_1 < NFIELD; f_1 = f_1 + 1) begin
      rounded = f4_shift_reg[(SUM_W+1)*f_1+:SUM_W+1] + {{SUM_W{1'b0}}, 1'b1};
      rounded = {rounded[SUM_W], rounded[SUM_W:1]};
      if ($signed(rounded) > 49'sd32767) begin
        small_next[16*f_1+:16] = 16'h7fff;
      end else if ($signed(rounded) < -49'sd32768) begin
        small_next[16*f_1+:16] = 16'h8000;
      end else begin
        small_next[16*f_1+:16] = rounded[15:0];
      end
    end
  end

  always @(posedge aclk) begin
    f5_small_reg  <= small_next;
    f5_q1_reg     <= f4_q1_reg;
    f5_k_reg      <= f4_k_reg;
    f5_factor_reg <= f4_factor_reg;
  end

  // f6: scaled fields
  reg [NFIELD*PROD_W-1:0] f6_prod_reg;
  reg [              5:0] f6_q1_reg;
  reg [              4:0] f6_k_reg;

  always @(posedge aclk) begin
    for (f_2 = 0; f_2 < NFIELD; f_2 = f_2 + 1) begin
      f6_prod_reg[PROD_W*f_2+:PROD_W] <= $signed(f5_small_reg[16*f_2+:16]) *
          $signed({1'b0, f5_factor_reg});
    end
    f6_q1_reg <= f5_q1_reg;
    f6_k_reg  <= f5_k_reg;
  end

  // f7, f8: largest scaled diagonal
  reg [NFIELD*PROD_W-1:0] f7_prod_reg;
  reg [       PROD_W-1:0] f7_max01_reg;
  reg [       PROD_W-1:0] f7_max23_reg;
  reg [              5:0] f7_q1_reg;
  reg [              4:0] f7_k_reg;
  reg [NFIELD*PROD_W-1:0] f8_prod_reg;
  reg [       PROD_W-1:0] f8_max_reg;
  reg [              5:0] f8_q1_reg;
  reg [              4:0] f8_k_reg;

  function automatic [PROD_W-1:0] larger_prod;
    input [PROD_W-1:0] first;
    input [PROD_W-1:0] second;
    begin
      larger_prod = ($signed(first) > $signed(second)) ? first : second;
    end
  endfunction

  always @(posedge aclk) begin
    f7_prod_reg  <= f6_prod_reg;
    f7_max01_reg <= larger_prod(f6_prod_reg[0+:PROD_W], f6_prod_reg[PROD_W+:PROD_W]);
    f7_max23_reg <= larger_prod(f6_prod_reg[2*PROD_W+:PROD_W], f6_prod_reg[3*PROD_W+:PROD_W]);
    f7_q1_reg    <= f6_q1_reg;
    f7_k_reg     <= f6_k_reg;
    f8_prod_reg  <= f7_prod_reg;
    f8_max_reg   <= larger_prod(f7_max01_reg, f7_max23_reg);
    f8_q1_reg    <= f7_q1_reg;
    f8_k_reg     <= f7_k_reg;
  end

  // f9: second normalization shift
  reg [NFIELD*PROD_W-1:0] f9_prod_reg;
  reg [              5:0] f9_q2_reg;
  reg [              5:0] f9_q1_reg;
  reg [              4:0] f9_k_reg;
  reg [              5:0] length2;

  always @(*) begin
    length2 = bit_length({{(SUM_W - PROD_W) {1'b0}}, f8_max_reg});
  end

  always @(posedge aclk) begin
    f9_prod_reg <= f8_prod_reg;
    f9_q2_reg   <= (length2 > 6'd15) ? length2 - 6'd15 : 6'd0;
    f9_q1_reg   <= f8_q1_reg;
    f9_k_reg    <= f8_k_reg;
  end

  // f10: shifted products
  reg [NFIELD*(PROD_W+1)-1:0] f10_shift_reg;
  reg [                  8:0] f10_exp_reg;

  always @(posedge aclk) begin
    for (f_3 = 0; f_3 < NFIELD; f_3 = f_3 + 1) begin
      f10_shift_reg[(PROD_W+1)*f_3+:PROD_W+1] <=
          $signed({f9_prod_reg[PROD_W*f_3+:PROD_W], 1'b0}) >>> f9_q2_reg;
    end
    f10_exp_reg <= {{2{common_exp[`FI_EXP_W-1]}}, common_exp, 1'b0} - 9'd8 - {4'd0, f9_k_reg} +
        {3'd0, f9_q1_reg} + {3'd0, f9_q2_reg};
  end

  // f11: record fields and exponent
  reg [NFIELD*16-1:0] f11_field_reg;
  reg [          5:0] f11_exp_reg;
  reg [     PROD_W:0] rounded2;

  reg [NFIELD*16-1:0] field_next;

  always @(*) begin
    for (f_4 = 0; f_4 < NFIELD; f_4 = f_4 + 1) begin
      rounded2 = f10_shift_reg[(PROD_W+1)*f_4+:PROD_W+1] + {{PROD_W{1'b0}}, 1'b1};
      rounded2 = {rounded2[PROD_W], rounded2[PROD_W:1]};
      if ($signed(rounded2) > 34'sd32767) begin
        field_next[16*f_4+:16] = 16'h7fff;
      end else if ($signed(rounded2) < -34'sd32768) begin
        field_next[16*f_4+:16] = 16'h8000;
      end else begin
        field_next[16*f_4+:16] = rounded2[15:0];
      end
    end
  end

  always @(posedge aclk) begin
    f11_field_reg <= field_next;
    if ($signed(f10_exp_reg) > 9'sd31) begin
      f11_exp_reg <= 6'd31;
    end else if ($signed(f10_exp_reg) < -9'sd32) begin
      f11_exp_reg <= 6'h20;
    end else begin
      f11_exp_reg <= f10_exp_reg[5:0];
    end
  end

  // f12: noise variance and record
  reg [`FI_COV_REC_W-1:0] f12_rec_reg;
  /* verilator lint_off UNUSEDSIGNAL */  // rounded away
  reg [             17:0] noise_sum;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(*) begin
    noise_sum = {2'd0, f11_field_reg[15:0]} + {2'd0, f11_field_reg[31:16]} +
        {2'd0, f11_field_reg[47:32]} + {2'd0, f11_field_reg[63:48]} + 18'd2;
  end

  always @(posedge aclk) begin
    if (zero_reg[STAGES-2]) begin
      f12_rec_reg <= {`FI_COV_REC_W{1'b0}};
    end else begin
      f12_rec_reg <= {noise_sum[17:2], f11_exp_reg, f11_field_reg};
    end
  end

  assign cov_valid = valid_reg[STAGES-1] && !total_reg[STAGES-1];
  assign cov_bundle = bundle_reg[8*(STAGES-1)+:8];
  assign cov_rec = f12_rec_reg;
  assign total_valid = valid_reg[STAGES-1] && total_reg[STAGES-1];
  assign total_rec = f12_rec_reg;

endmodule
