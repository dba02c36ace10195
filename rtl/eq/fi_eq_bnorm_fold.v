`include "fi_eq_fields.vh"

module fi_eq_bnorm_fold #(
    parameter N     = 2,
    parameter W     = 34,
    parameter TRUNC = 0
) (
    input  wire                                aclk,
    input  wire                                aresetn,
    input  wire                                in_first,
    input  wire                                in_second,
    input  wire        [              N*W-1:0] in_data,
    output wire        [N*`FI_EQ_MANT_W/2-1:0] out_half,
    output wire        [  N*`FI_EQ_MANT_W-1:0] out_data,
    output wire signed [                  7:0] out_delta
);

  localparam MANT_W = `FI_EQ_MANT_W;
  localparam HALF = N / 2;
  localparam DROP = W - MANT_W;
  localparam WIDE_W = W + 1;
  localparam signed [WIDE_W-1:0] ROUND = (DROP > 0) ? (1 <<< (DROP - 1)) : 0;
  localparam signed [WIDE_W-1:0] MANT_MAX = (1 <<< (MANT_W - 1)) - 1;
  localparam signed [WIDE_W-1:0] MANT_MIN = -(1 <<< (MANT_W - 1));

  localparam [7:0] ALL_ZERO = W - 1;

  // number of leading zeros of the magnitude bits, W - 1 when all are zero
  function automatic [7:0] lead_zeros;
    input [W-2:0] bits;
    integer b;
    reg found;
    begin
      lead_zeros = ALL_ZERO;
      found = 1'b0;
      for (b = W - 2; b >= 0; b = b - 1) begin
        if (!found && bits[b]) begin
          lead_zeros = ALL_ZERO - 8'd1 - b[7:0];
          found = 1'b1;
        end
      end
    end
  endfunction

  // The upper half of the set is shifted in the cycle after the lower half,
  // marked by in_second, and in_data must hold for that cycle. Without a
  // second cycle the upper half must be zero, and it leaves as zero.
  reg second_2_reg;
  reg second_3_reg;

  always @(posedge aclk) begin
    if (!aresetn) begin
      second_2_reg <= 1'b0;
      second_3_reg <= 1'b0;
    end else begin
      second_2_reg <= in_second;
      second_3_reg <= second_2_reg;
    end
  end

  // stage 1: redundant sign bits of the whole set, one half of it
  reg [HALF*W-1:0] half_1_reg;
  reg [       7:0] lrs_1_reg;
  reg [     W-2:0] magnitude_or;

  always @(*) begin : magnitude_or_loop
    integer n;
    magnitude_or = {(W - 1) {1'b0}};
    for (n = 0; n < N; n = n + 1) begin
      magnitude_or = magnitude_or | (in_data[n*W+:W-1] ^ {(W - 1) {in_data[n*W+W-1]}});
    end
  end

  always @(posedge aclk) begin
    half_1_reg <= in_second ? in_data[HALF*W+:HALF*W] : in_data[0+:HALF*W];
    if (in_first) begin
      lrs_1_reg <= lead_zeros(magnitude_or);
    end
  end

  // stage 2: shift, round or truncate, saturate
  reg        [HALF*MANT_W-1:0] half_2_reg;
  reg signed [            7:0] delta_2_reg;

  genvar g;
  generate
    for (g = 0; g < HALF; g = g + 1) begin : g_member

      wire signed [     W-1:0] member;
      wire signed [     W-1:0] shifted;
      wire signed [WIDE_W-1:0] rounded;
      /* verilator lint_off UNUSEDSIGNAL */  // the low bits are dropped
      wire signed [WIDE_W-1:0] scaled;
      /* verilator lint_on UNUSEDSIGNAL */
      reg signed  [MANT_W-1:0] mant;

      assign member  = half_1_reg[g*W+:W];
      assign shifted = member <<< lrs_1_reg;
      assign rounded = {shifted[W-1], shifted} + ROUND;
      assign scaled  = rounded >>> DROP;

      always @(*) begin
        if (TRUNC != 0) begin
          mant = shifted[W-1-:MANT_W];
        end else if (scaled > MANT_MAX) begin
          mant = MANT_MAX[MANT_W-1:0];
        end else if (scaled < MANT_MIN) begin
          mant = MANT_MIN[MANT_W-1:0];
        end else begin
          mant = scaled[MANT_W-1:0];
        end
      end

      always @(posedge aclk) begin
        half_2_reg[g*MANT_W+:MANT_W] <= mant;
      end

    end
  endgenerate

  always @(posedge aclk) begin
    delta_2_reg <= DROP[7:0] - lrs_1_reg;
  end

  // stage 3: both halves
  reg [HALF*MANT_W-1:0] low_3_reg;

  always @(posedge aclk) begin
    low_3_reg <= half_2_reg;
  end

  assign out_half  = half_2_reg;
  assign out_data  = {second_3_reg ? half_2_reg : {(HALF * MANT_W) {1'b0}}, low_3_reg};
  assign out_delta = delta_2_reg;

endmodule
