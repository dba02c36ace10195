module fi_ssb_log2 (
    input  wire        aclk,
    /* verilator lint_off UNUSEDSIGNAL */  // bit 15 of a mantissa is always set
    input  wire [15:0] in_mant,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire [12:0] out_log
);

  // log2(mant / 2^15) in Q0.12 for mant in [2^15, 2^16)

  `include "fi_ssb_log2_tbl.vh"

  // segment and slope
  reg  [12:0] base_1_reg;
  reg  [ 7:0] slope_1_reg;
  reg  [ 9:0] frac_1_reg;

  wire [12:0] low;
  /* verilator lint_off UNUSEDSIGNAL */  // neighbouring entries differ by less than 256
  wire [12:0] high;
  /* verilator lint_on UNUSEDSIGNAL */

  assign low  = ssb_log2_entry({1'b0, in_mant[14:10]});
  assign high = ssb_log2_entry({1'b0, in_mant[14:10]} + 6'd1);

  always @(posedge aclk) begin
    base_1_reg  <= low;
    slope_1_reg <= high[7:0] - low[7:0];
    frac_1_reg  <= in_mant[9:0];
  end

  // interpolation product
  reg [12:0] base_2_reg;
  reg [17:0] prod_2_reg;

  always @(posedge aclk) begin
    base_2_reg <= base_1_reg;
    prod_2_reg <= slope_1_reg * frac_1_reg;
  end

  // rounded sum
  reg  [12:0] log_3_reg;
  /* verilator lint_off UNUSEDSIGNAL */  // the fraction is rounded away
  wire [17:0] prod_round;
  /* verilator lint_on UNUSEDSIGNAL */

  assign prod_round = prod_2_reg + 18'd512;

  always @(posedge aclk) begin
    log_3_reg <= base_2_reg + {5'd0, prod_round[17:10]};
  end

  assign out_log = log_3_reg;

endmodule
