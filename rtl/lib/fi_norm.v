module fi_norm #(
    parameter W       = 32,
    parameter SHIFT_W = 5
) (
    input  wire                      aclk,
    input  wire                      aresetn,
    input  wire                      in_valid,
    input  wire signed [      W-1:0] in_data,
    output wire                      out_valid,
    output wire signed [      W-1:0] out_data,
    output wire        [SHIFT_W-1:0] out_shift
);

  localparam GROUP_W = 8;
  localparam GROUP_COUNT_W = 3;
  localparam NGROUP = (W + GROUP_W - 1) / GROUP_W;
  localparam PAD_W = NGROUP * GROUP_W;
  localparam COUNT_W = SHIFT_W + 1;

  // stage 1: bits that differ from the sign, split into groups
  reg                                   valid_1_reg;
  reg signed [                   W-1:0] data_1_reg;
  reg        [              NGROUP-1:0] group_any_1_reg;
  reg        [NGROUP*GROUP_COUNT_W-1:0] group_lead_1_reg;

  // stage 2: shift amount
  reg                                   valid_2_reg;
  reg signed [                   W-1:0] data_2_reg;
  reg        [             SHIFT_W-1:0] shift_2_reg;

  // stage 3: shifted data
  reg                                   valid_3_reg;
  reg signed [                   W-1:0] data_3_reg;
  reg        [             SHIFT_W-1:0] shift_3_reg;

  /* verilator lint_off UNUSEDSIGNAL */  // the top bit never differs from the sign
  wire       [               PAD_W-1:0] differ;
  /* verilator lint_on UNUSEDSIGNAL */
  reg        [              NGROUP-1:0] group_any;
  reg        [NGROUP*GROUP_COUNT_W-1:0] group_lead;
  /* verilator lint_off UNUSEDSIGNAL */  // a count of W wraps to the right shift
  reg        [             COUNT_W-1:0] lead_zero;
  /* verilator lint_on UNUSEDSIGNAL */
  reg        [             SHIFT_W-1:0] shift_amount;

  integer                               g;
  integer                               b;
  integer                               group;

  // the pad bits below the input are ones, so an all-sign input counts W
  // leading bits and shifts by W - 1
  generate
    if (PAD_W > W) begin : g_pad
      assign differ = {in_data ^ {W{in_data[W-1]}}, {(PAD_W - W) {1'b1}}};
    end else begin : g_nopad
      assign differ = in_data ^ {W{in_data[W-1]}};
    end
  endgenerate

  // leading bits above each group
  wire [NGROUP*COUNT_W-1:0] group_base;

  genvar base_index;
  generate
    for (base_index = 0; base_index < NGROUP; base_index = base_index + 1) begin : g_base
      localparam integer BASE = (NGROUP - 1 - base_index) * GROUP_W;
      assign group_base[base_index*COUNT_W+:COUNT_W] = BASE[COUNT_W-1:0];
    end
  endgenerate

  // leading zeros within each group
  always @(*) begin
    for (g = 0; g < NGROUP; g = g + 1) begin
      group_any[g] = |differ[g*GROUP_W+:GROUP_W];
      group_lead[g*GROUP_COUNT_W+:GROUP_COUNT_W] = {GROUP_COUNT_W{1'b0}};
      for (b = 0; b < GROUP_W; b = b + 1) begin
        if (differ[g*GROUP_W+b]) begin
          group_lead[g*GROUP_COUNT_W+:GROUP_COUNT_W] = GROUP_W[GROUP_COUNT_W-1:0] - 1'b1 - b[GROUP_COUNT_W-1:0];
        end
      end
    end
  end

  always @(posedge aclk) begin
    data_1_reg       <= in_data;
    group_any_1_reg  <= group_any;
    group_lead_1_reg <= group_lead;
  end

  // first group, from the top, with a differing bit
  always @(*) begin
    lead_zero = PAD_W[COUNT_W-1:0];
    for (group = 0; group < NGROUP; group = group + 1) begin
      if (group_any_1_reg[group]) begin
        lead_zero = group_base[group*COUNT_W+:COUNT_W] + {{(COUNT_W - GROUP_COUNT_W) {1'b0}},
                                     group_lead_1_reg[group*GROUP_COUNT_W+:GROUP_COUNT_W]};
      end
    end
    shift_amount = lead_zero[SHIFT_W-1:0] - 1'b1;
  end

  always @(posedge aclk) begin
    data_2_reg  <= data_1_reg;
    shift_2_reg <= shift_amount;
  end

  always @(posedge aclk) begin
    data_3_reg  <= data_2_reg <<< shift_2_reg;
    shift_3_reg <= shift_2_reg;
  end

  always @(posedge aclk) begin
    if (!aresetn) begin
      valid_1_reg <= 1'b0;
      valid_2_reg <= 1'b0;
      valid_3_reg <= 1'b0;
    end else begin
      valid_1_reg <= in_valid;
      valid_2_reg <= valid_1_reg;
      valid_3_reg <= valid_2_reg;
    end
  end

  assign out_valid = valid_3_reg;
  assign out_data  = data_3_reg;
  assign out_shift = shift_3_reg;

endmodule
