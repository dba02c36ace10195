module m06_miter (
    input logic               aclk,
    input logic               aresetn,
    input logic               start,
    input logic signed [31:0] a,
    input logic signed [11:0] k
);

  logic               gold_busy;
  logic               gate_busy;
  logic signed [43:0] gold_product;
  logic signed [43:0] gate_product;
  logic               started = 1'b0;
  logic               init = 1'b1;

  fi_loops_mul u_gold (
      .aclk   (aclk),
      .aresetn(aresetn),
      .start  (start),
      .a      (a),
      .k      (k),
      .busy   (gold_busy),
      .product(gold_product)
  );

  fi_loops_mul_m06 u_gate (
      .aclk   (aclk),
      .aresetn(aresetn),
      .start  (start),
      .a      (a),
      .k      (k),
      .busy   (gate_busy),
      .product(gate_product)
  );

  always_ff @(posedge aclk) begin
    init <= 1'b0;
    if (!aresetn) started <= 1'b0;
    else if (start) started <= 1'b1;
  end

  always_comb if (init) assume (!aresetn);

  // fi_loops reads busy and the product only after a start since reset (a_mul_order in
  // fi_loops_sva), so the two copies must agree from then on
  always_comb
    if (started && aresetn) begin
      assert (gold_busy == gate_busy);
      assert (gold_product == gate_product);
    end

endmodule
