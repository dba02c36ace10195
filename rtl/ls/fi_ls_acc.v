module fi_ls_acc #(
    parameter WIDTH = 48,
    parameter LOW_W = 24
) (
    input  wire             aclk,
    input  wire             clear,
    input  wire             restart,
    input  wire             enable,
    input  wire [WIDTH-1:0] addend,
    output wire [WIDTH-1:0] sum
);

  localparam HIGH_W = WIDTH - LOW_W;

  // The carry out of the low half reaches the high half one cycle later, so each add is half
  // the width. A restart drops the old sum and starts from this cycle's addend.
  reg  [ LOW_W-1:0] low_reg;
  reg               carry_reg;
  reg  [HIGH_W-1:0] high_reg;
  reg  [ WIDTH-1:0] sum_reg;

  wire [ LOW_W-1:0] low_base;
  wire              carry_base;
  wire [HIGH_W-1:0] high_base;
  wire [ WIDTH-1:0] term;
  wire [   LOW_W:0] low_next;

  assign low_base   = restart ? {LOW_W{1'b0}} : low_reg;
  assign carry_base = !restart && carry_reg;
  assign high_base  = restart ? {HIGH_W{1'b0}} : high_reg;
  assign term       = enable ? addend : {WIDTH{1'b0}};
  assign low_next   = {1'b0, low_base} + {1'b0, term[LOW_W-1:0]};

  always @(posedge aclk) begin
    if (clear) begin
      low_reg   <= {LOW_W{1'b0}};
      carry_reg <= 1'b0;
      high_reg  <= {HIGH_W{1'b0}};
      sum_reg   <= {WIDTH{1'b0}};
    end else begin
      low_reg   <= low_next[LOW_W-1:0];
      carry_reg <= low_next[LOW_W];
      high_reg  <= high_base + term[WIDTH-1:LOW_W] + {{(HIGH_W - 1) {1'b0}}, carry_base};
      sum_reg   <= {high_reg + {{(HIGH_W - 1) {1'b0}}, carry_reg}, low_reg};
    end
  end

  // the sum of everything added up to two cycles before
  assign sum = sum_reg;

endmodule
