`include "fi_defs.vh"

module fi_ls_corr (
    input  wire                       aclk,
    input  wire                       run,
    input  wire                       start,
    input  wire                       unit_valid,
    input  wire                       unit_first,
    input  wire [`FI_PAGE_WORD_W-1:0] unit_data,
    input  wire [               31:0] unit_phasor,
    output wire [               47:0] corr_re,
    output wire [               47:0] corr_im,
    output wire [               47:0] corr2_re,
    output wire [               47:0] corr2_im,
    output wire [               47:0] corr1s_re,
    output wire [               47:0] corr1s_im,
    output wire [               47:0] cross0_re,
    output wire [               47:0] cross0_im,
    output wire [               47:0] cross1_re,
    output wire [               47:0] cross1_im,
    output wire [               47:0] power,
    output wire [               11:0] unit_count
);

  localparam NANT = `FI_NANT;
  localparam WORD_W = `FI_PAGE_WORD_W;
  localparam SUM_W = 48;
  localparam STORE_W = 10;

  integer c_8;
  integer c_9;
  integer c_10;

  // saturation reads the high bits, so the rounding add before it is the only carry chain
  function automatic [15:0] clip16;
    input [32:0] value;
    begin
      if (value[32:15] == {18{value[15]}}) begin
        clip16 = value[15:0];
      end else begin
        clip16 = value[32] ? 16'h8000 : 16'h7fff;
      end
    end
  endfunction

  // control of the measurement stages and the sums
  reg               m1_valid_reg;
  reg               m2_valid_reg;
  reg               m3_valid_reg;
  reg               m4_valid_reg;
  reg               m5_valid_reg;
  reg               m1_pair1_reg;
  reg               m1_pair2_reg;
  reg               m2_pair1_reg;
  reg               m2_pair2_reg;
  reg               m4_lag_reg;
  reg               m5_lag_reg;

  reg  [WORD_W-1:0] prev1_reg;
  reg  [WORD_W-1:0] prev2_reg;
  reg  [       1:0] run0_reg;
  reg  [      10:0] number_reg;
  reg  [      11:0] total_reg;
  wire              stored;

  assign stored = !number_reg[10];

  // m1: products
  reg                  m1_first_reg;
  reg  [         10:0] m1_number_reg;
  reg  [4*NANT*32-1:0] m1_lag1_prod_reg;
  reg  [4*NANT*32-1:0] m1_lag2_prod_reg;
  reg  [4*NANT*32-1:0] m1_orig_prod_reg;
  reg  [NANT*2*32-1:0] m1_pow_reg;
  reg  [4*NANT*32-1:0] lag1_next;
  reg  [4*NANT*32-1:0] lag2_next;
  reg  [4*NANT*32-1:0] orig_next;
  reg  [NANT*2*32-1:0] pow_next;
  wire [         15:0] unit_cos;
  wire [         15:0] unit_sin;

  assign unit_cos = unit_phasor[15:0];
  assign unit_sin = unit_phasor[31:16];

  function automatic [4*32-1:0] conj_product;
    input [31:0] first;
    input [31:0] second;
    begin
      conj_product[31:0]   = $signed(first[15:0]) * $signed(second[15:0]);
      conj_product[63:32]  = $signed(first[31:16]) * $signed(second[31:16]);
      conj_product[95:64]  = $signed(first[31:16]) * $signed(second[15:0]);
      conj_product[127:96] = $signed(first[15:0]) * $signed(second[31:16]);
    end
  endfunction

  always @(*) begin
    for (c_8 = 0; c_8 < NANT; c_8 = c_8 + 1) begin
      lag1_next[128*c_8+:128] = conj_product(unit_data[32*c_8+:32], prev1_reg[32*c_8+:32]);
      lag2_next[128*c_8+:128] = conj_product(unit_data[32*c_8+:32], prev2_reg[32*c_8+:32]);
      orig_next[128*c_8+:32] = $signed(unit_data[32*c_8+:16]) * $signed(unit_cos);
      orig_next[128*c_8+32+:32] = $signed(unit_data[32*c_8+16+:16]) * $signed(unit_sin);
      orig_next[128*c_8+64+:32] = $signed(unit_data[32*c_8+16+:16]) * $signed(unit_cos);
      orig_next[128*c_8+96+:32] = $signed(unit_data[32*c_8+:16]) * $signed(unit_sin);
      pow_next[64*c_8+:32] = $signed(unit_data[32*c_8+:16]) * $signed(unit_data[32*c_8+:16]);
      pow_next[64*c_8+32+:32] = $signed(unit_data[32*c_8+16+:16]) *
          $signed(unit_data[32*c_8+16+:16]);
    end
  end

  always @(posedge aclk) begin
    m1_lag1_prod_reg <= lag1_next;
    m1_lag2_prod_reg <= lag2_next;
    m1_orig_prod_reg <= orig_next;
    m1_pow_reg       <= pow_next;
    m1_number_reg    <= number_reg;
    m1_first_reg     <= unit_first;
    if (unit_valid) begin
      prev1_reg <= unit_data;
      prev2_reg <= prev1_reg;
    end
  end

  // m2: sums and the original-domain unit
  reg [      35:0] m2_lag1_re_reg;
  reg [      35:0] m2_lag1_im_reg;
  reg [      35:0] m2_lag2_re_reg;
  reg [      35:0] m2_lag2_im_reg;
  reg [      35:0] m2_pow_reg;
  reg [WORD_W-1:0] m2_orig_reg;
  reg [      10:0] m2_number_reg;
  reg              m2_first_reg;
  reg [      35:0] lag1_re;
  reg [      35:0] lag1_im;
  reg [      35:0] lag2_re;
  reg [      35:0] lag2_im;
  reg [      35:0] pow_sum;
  reg [WORD_W-1:0] orig_value;
  reg [      32:0] orig_sum;
  reg [      32:0] orig_round;

  function automatic [35:0] widen32;
    input [31:0] value;
    begin
      widen32 = {{4{value[31]}}, value};
    end
  endfunction

  always @(*) begin
    lag1_re = 36'd0;
    lag1_im = 36'd0;
    lag2_re = 36'd0;
    lag2_im = 36'd0;
    pow_sum = 36'd0;
    for (c_9 = 0; c_9 < NANT; c_9 = c_9 + 1) begin
      lag1_re = lag1_re + widen32(m1_lag1_prod_reg[128*c_9+:32]) +
          widen32(m1_lag1_prod_reg[128*c_9+32+:32]);
      lag1_im = lag1_im + widen32(m1_lag1_prod_reg[128*c_9+64+:32]) -
          widen32(m1_lag1_prod_reg[128*c_9+96+:32]);
      lag2_re = lag2_re + widen32(m1_lag2_prod_reg[128*c_9+:32]) +
          widen32(m1_lag2_prod_reg[128*c_9+32+:32]);
      lag2_im = lag2_im + widen32(m1_lag2_prod_reg[128*c_9+64+:32]) -
          widen32(m1_lag2_prod_reg[128*c_9+96+:32]);
      pow_sum = pow_sum + {4'd0, m1_pow_reg[64*c_9+:32]} + {4'd0, m1_pow_reg[64*c_9+32+:32]};
      orig_sum = {m1_orig_prod_reg[128*c_9+31], m1_orig_prod_reg[128*c_9+:32]} +
          {m1_orig_prod_reg[128*c_9+63], m1_orig_prod_reg[128*c_9+32+:32]};
      orig_round = $signed(orig_sum + 33'd8192) >>> 14;
      orig_value[32*c_9+:16] = clip16(orig_round);
      orig_sum = {m1_orig_prod_reg[128*c_9+95], m1_orig_prod_reg[128*c_9+64+:32]} -
          {m1_orig_prod_reg[128*c_9+127], m1_orig_prod_reg[128*c_9+96+:32]};
      orig_round = $signed(orig_sum + 33'd8192) >>> 14;
      orig_value[32*c_9+16+:16] = clip16(orig_round);
    end
  end

  always @(posedge aclk) begin
    m2_lag1_re_reg <= lag1_re;
    m2_lag1_im_reg <= lag1_im;
    m2_lag2_re_reg <= lag2_re;
    m2_lag2_im_reg <= lag2_im;
    m2_pow_reg     <= pow_sum;
    m2_orig_reg    <= orig_value;
    m2_number_reg  <= m1_number_reg;
    m2_first_reg   <= m1_first_reg;
  end

  // m3: unit store, read before written, so the previous symbol's unit returns
  wire [WORD_W-1:0] prev_unit;
  reg  [WORD_W-1:0] m3_orig_reg;
  reg               m3_first_reg;

  fi_ram_1r1w #(
      .WIDTH (WORD_W),
      .DEPTH (1 << STORE_W),
      .ADDR_W(STORE_W)
  ) u_store (
      .aclk   (aclk),
      .wr_en  (m2_valid_reg && !m2_number_reg[10]),
      .wr_addr(m2_number_reg[STORE_W-1:0]),
      .wr_data(m2_orig_reg),
      .rd_en  (m2_valid_reg && !m2_number_reg[10]),
      .rd_addr(m2_number_reg[STORE_W-1:0]),
      .rd_data(prev_unit)
  );

  always @(posedge aclk) begin
    m3_orig_reg  <= m2_orig_reg;
    m3_first_reg <= m2_first_reg;
  end

  // m4: products with the previous symbol, m5: sums
  reg [   WORD_W-1:0] before_reg;
  reg [4*NANT*32-1:0] m4_x0_reg;
  reg [4*NANT*32-1:0] m4_x1_reg;
  reg [4*NANT*32-1:0] x0_next;
  reg [4*NANT*32-1:0] x1_next;
  reg [         35:0] m5_x0_re_reg;
  reg [         35:0] m5_x0_im_reg;
  reg [         35:0] m5_x1_re_reg;
  reg [         35:0] m5_x1_im_reg;
  reg [         35:0] x0_re;
  reg [         35:0] x0_im;
  reg [         35:0] x1_re;
  reg [         35:0] x1_im;

  always @(*) begin
    for (c_10 = 0; c_10 < NANT; c_10 = c_10 + 1) begin
      x0_next[128*c_10+:128] = conj_product(m3_orig_reg[32*c_10+:32], prev_unit[32*c_10+:32]);
      x1_next[128*c_10+:128] = conj_product(m3_orig_reg[32*c_10+:32], before_reg[32*c_10+:32]);
    end
    x0_re = 36'd0;
    x0_im = 36'd0;
    x1_re = 36'd0;
    x1_im = 36'd0;
    for (c_10 = 0; c_10 < NANT; c_10 = c_10 + 1) begin
      x0_re = x0_re + widen32(m4_x0_reg[128*c_10+:32]) + widen32(m4_x0_reg[128*c_10+32+:32]);
      x0_im = x0_im + widen32(m4_x0_reg[128*c_10+64+:32]) - widen32(m4_x0_reg[128*c_10+96+:32]);
      x1_re = x1_re + widen32(m4_x1_reg[128*c_10+:32]) + widen32(m4_x1_reg[128*c_10+32+:32]);
      x1_im = x1_im + widen32(m4_x1_reg[128*c_10+64+:32]) - widen32(m4_x1_reg[128*c_10+96+:32]);
    end
  end

  always @(posedge aclk) begin
    m4_x0_reg    <= x0_next;
    m4_x1_reg    <= x1_next;
    m5_x0_re_reg <= x0_re;
    m5_x0_im_reg <= x0_im;
    m5_x1_re_reg <= x1_re;
    m5_x1_im_reg <= x1_im;
    if (m3_valid_reg) begin
      before_reg <= prev_unit;
    end
  end

  always @(posedge aclk) begin
    if (!run || start) begin
      m1_valid_reg <= 1'b0;
      m2_valid_reg <= 1'b0;
      m3_valid_reg <= 1'b0;
      m4_valid_reg <= 1'b0;
      m5_valid_reg <= 1'b0;
      m1_pair1_reg <= 1'b0;
      m1_pair2_reg <= 1'b0;
      m2_pair1_reg <= 1'b0;
      m2_pair2_reg <= 1'b0;
      m4_lag_reg   <= 1'b0;
      m5_lag_reg   <= 1'b0;
      run0_reg     <= 2'd0;
      number_reg   <= 11'd0;
      total_reg    <= 12'd0;
    end else begin
      m1_valid_reg <= unit_valid;
      m1_pair1_reg <= unit_valid && stored && !unit_first;
      m1_pair2_reg <= unit_valid && stored && !unit_first && (run0_reg == 2'd2);
      m2_valid_reg <= m1_valid_reg;
      m2_pair1_reg <= m1_pair1_reg;
      m2_pair2_reg <= m1_pair2_reg;
      m3_valid_reg <= m2_valid_reg && !m2_number_reg[10];
      m4_valid_reg <= m3_valid_reg;
      m4_lag_reg   <= m3_valid_reg && !m3_first_reg;
      m5_valid_reg <= m4_valid_reg;
      m5_lag_reg   <= m4_lag_reg;

      if (unit_valid) begin
        number_reg <= stored ? number_reg + 11'd1 : number_reg;
        total_reg  <= total_reg + 12'd1;
        if (unit_first) begin
          run0_reg <= 2'd1;
        end else if (run0_reg != 2'd2) begin
          run0_reg <= run0_reg + 2'd1;
        end
      end
    end
  end

  // measurement sums
  wire [11*SUM_W-1:0] sum_terms;
  wire [        10:0] sum_enable;
  wire [11*SUM_W-1:0] sums;
  wire                sum_clear;

  assign sum_clear = !run || start;
  assign sum_terms = {
    {{(SUM_W - 36) {m2_lag1_im_reg[35]}}, m2_lag1_im_reg},
    {{(SUM_W - 36) {m2_lag1_re_reg[35]}}, m2_lag1_re_reg},
    {{(SUM_W - 36) {1'b0}}, m2_pow_reg},
    {{(SUM_W - 36) {m5_x1_im_reg[35]}}, m5_x1_im_reg},
    {{(SUM_W - 36) {m5_x1_re_reg[35]}}, m5_x1_re_reg},
    {{(SUM_W - 36) {m5_x0_im_reg[35]}}, m5_x0_im_reg},
    {{(SUM_W - 36) {m5_x0_re_reg[35]}}, m5_x0_re_reg},
    {{(SUM_W - 36) {m2_lag2_im_reg[35]}}, m2_lag2_im_reg},
    {{(SUM_W - 36) {m2_lag2_re_reg[35]}}, m2_lag2_re_reg},
    {{(SUM_W - 36) {m2_lag1_im_reg[35]}}, m2_lag1_im_reg},
    {{(SUM_W - 36) {m2_lag1_re_reg[35]}}, m2_lag1_re_reg}
  };
  assign sum_enable = {
    m2_pair2_reg,
    m2_pair2_reg,
    m2_valid_reg,
    m5_lag_reg,
    m5_lag_reg,
    m5_valid_reg,
    m5_valid_reg,
    m2_pair2_reg,
    m2_pair2_reg,
    m2_pair1_reg,
    m2_pair1_reg
  };

  genvar k;
  generate
    for (k = 0; k < 11; k = k + 1) begin : g_sum
      fi_ls_acc #(
          .WIDTH(SUM_W),
          .LOW_W(SUM_W / 2)
      ) u_acc (
          .aclk   (aclk),
          .clear  (sum_clear),
          .restart(1'b0),
          .enable (sum_enable[k]),
          .addend (sum_terms[SUM_W*k+:SUM_W]),
          .sum    (sums[SUM_W*k+:SUM_W])
      );
    end
  endgenerate

  assign corr_re    = sums[0+:SUM_W];
  assign corr_im    = sums[SUM_W+:SUM_W];
  assign corr2_re   = sums[2*SUM_W+:SUM_W];
  assign corr2_im   = sums[3*SUM_W+:SUM_W];
  assign cross0_re  = sums[4*SUM_W+:SUM_W];
  assign cross0_im  = sums[5*SUM_W+:SUM_W];
  assign cross1_re  = sums[6*SUM_W+:SUM_W];
  assign cross1_im  = sums[7*SUM_W+:SUM_W];
  assign power      = sums[8*SUM_W+:SUM_W];
  assign corr1s_re  = sums[9*SUM_W+:SUM_W];
  assign corr1s_im  = sums[10*SUM_W+:SUM_W];
  assign unit_count = total_reg;

endmodule
