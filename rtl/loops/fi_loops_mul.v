module fi_loops_mul #(
    parameter A_W = 32,
    parameter K_W = 12
) (
    input  wire                      aclk,
    input  wire                      aresetn,
    input  wire                      start,
    input  wire signed [    A_W-1:0] a,
    input  wire signed [    K_W-1:0] k,
    output wire                      busy,
    output wire signed [A_W+K_W-1:0] product
);

  localparam P_W = A_W + K_W;
  localparam COUNT_W = 4;
  localparam [COUNT_W-1:0] LAST = K_W - 1;

  reg                      mul_busy_reg;
  reg        [COUNT_W-1:0] mul_count_reg;
  reg signed [    P_W-1:0] mul_acc_reg;
  reg signed [    P_W-1:0] mul_a_reg;
  reg        [    K_W-1:0] mul_k_reg;

  // one bit of k per cycle, the sign bit of k subtracts
  always @(posedge aclk) begin
    if (!aresetn) begin
      mul_busy_reg <= 1'b0;
    end else if (start) begin
      mul_busy_reg <= 1'b1;
    end else if (mul_busy_reg && mul_count_reg == LAST) begin
      mul_busy_reg <= 1'b0;
    end
  end

  always @(posedge aclk) begin
    if (start) begin
      mul_acc_reg   <= {P_W{1'b0}};
      mul_a_reg     <= {{K_W{a[A_W-1]}}, a};
      mul_k_reg     <= k;
      mul_count_reg <= {COUNT_W{1'b0}};
    end else if (mul_busy_reg) begin
      if (mul_k_reg[0]) begin
        mul_acc_reg <= (mul_count_reg == LAST) ? mul_acc_reg - mul_a_reg : mul_acc_reg + mul_a_reg;
      end
      mul_a_reg     <= mul_a_reg <<< 1;
      mul_k_reg     <= {1'b0, mul_k_reg[K_W-1:1]};
      mul_count_reg <= mul_count_reg + 1'b1;
    end
  end

  assign busy    = mul_busy_reg;
  assign product = mul_acc_reg;

endmodule
