module fi_eq_log2 (
    input  wire        aclk,
    input  wire [15:0] in_mant,
    output wire [12:0] out_log
);

  `include "fi_eq_log2_tbl.vh"

  // stage 1: segment and its slope
  reg  [12:0] base_1_reg;
  reg  [ 7:0] slope_1_reg;
  reg  [ 9:0] frac_1_reg;

  wire [12:0] low;
  /* verilator lint_off UNUSEDSIGNAL */  // neighbouring entries differ by less than 256
  wire [12:0] high;
  /* verilator lint_on UNUSEDSIGNAL */

  assign low  = log2_table({1'b0, in_mant[14:10]});
  assign high = log2_table({1'b0, in_mant[14:10]} + 6'd1);

  always @(posedge aclk) begin
    base_1_reg  <= low;
    slope_1_reg <= high[7:0] - low[7:0];
    frac_1_reg  <= in_mant[9:0];
  end

  // stage 2: interpolation product
  reg [12:0] base_2_reg;
  reg [17:0] prod_2_reg;

  always @(posedge aclk) begin
    base_2_reg <= base_1_reg;
    prod_2_reg <= slope_1_reg * frac_1_reg;
  end

  // stage 3: sum, rounded
  reg  [12:0] log_3_reg;
  /* verilator lint_off UNUSEDSIGNAL */  // the fraction is rounded away
  wire [17:0] prod_round;
  /* verilator lint_on UNUSEDSIGNAL */

  assign prod_round = prod_2_reg + 18'd512;

  always @(posedge aclk) begin
    log_3_reg <= base_2_reg + {5'd0, prod_round[17:10]};
  end

  assign out_log = log_3_reg;

  /* verilator lint_off UNUSEDSIGNAL */  // the leading one of the mantissa is implied
  wire unused_lead;
  /* verilator lint_on UNUSEDSIGNAL */
  assign unused_lead = in_mant[15];

endmodule
