module fi_eq_gather #(
    parameter W = 8
) (
    input  wire           aclk,
    input  wire           aresetn,
    input  wire           in_first,
    input  wire           in_second,
    input  wire [  W-1:0] in_data,
    output wire           out_valid,
    output wire [2*W-1:0] out_data
);

  // first half of a solve, held for its second half
  reg [W-1:0] first_reg;
  reg         take_reg;

  always @(posedge aclk) begin
    if (in_first) begin
      first_reg <= in_data;
    end
  end

  // A 2x2 solve has no second half. Its upper half is zero, as the layers
  // above the rank are.
  reg [2*W-1:0] whole_reg;
  reg           valid_reg;

  always @(posedge aclk) begin
    if (take_reg) begin
      whole_reg <= {in_second ? in_data : {W{1'b0}}, first_reg};
    end
  end

  always @(posedge aclk) begin
    if (!aresetn) begin
      take_reg  <= 1'b0;
      valid_reg <= 1'b0;
    end else begin
      take_reg  <= in_first;
      valid_reg <= take_reg;
    end
  end

  assign out_valid = valid_reg;
  assign out_data  = whole_reg;

endmodule
