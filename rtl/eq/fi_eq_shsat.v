module fi_eq_shsat #(
    parameter IN_W  = 33,
    parameter OUT_W = 34,
    parameter SH_W  = 8
) (
    input  wire signed [ IN_W-1:0] in_data,
    input  wire signed [ SH_W-1:0] shift,
    output reg signed  [OUT_W-1:0] out_data
);

  // exact value of in_data * 2^shift, rounded half up for right shifts and
  // saturated to OUT_W bits, for every shift the port can carry
  localparam LEFT_W = IN_W + OUT_W + 1;
  localparam RIGHT_W = IN_W + 1;
  localparam signed [LEFT_W-1:0] ONE = 1;
  localparam signed [RIGHT_W-1:0] HALF_ONE = 1;
  localparam signed [LEFT_W-1:0] OUT_MAX = (ONE <<< (OUT_W - 1)) - ONE;
  localparam signed [LEFT_W-1:0] OUT_MIN = -(ONE <<< (OUT_W - 1));
  localparam [SH_W-1:0] IN_LIMIT = IN_W[SH_W-1:0];
  localparam [SH_W-1:0] OUT_LIMIT = OUT_W[SH_W-1:0];

  reg signed [ LEFT_W-1:0] wide;
  reg signed [RIGHT_W-1:0] narrow;
  reg        [   SH_W-1:0] amount;

  always @(*) begin
    wide   = {LEFT_W{1'b0}};
    narrow = {RIGHT_W{1'b0}};
    amount = shift[SH_W-1] ? -shift : shift;
    if (!shift[SH_W-1]) begin
      if (amount > OUT_LIMIT) begin
        wide = (in_data > 0) ? OUT_MAX + ONE : ((in_data < 0) ? OUT_MIN - ONE : {LEFT_W{1'b0}});
      end else begin
        wide = $signed({{(LEFT_W - IN_W) {in_data[IN_W-1]}}, in_data}) <<< amount;
      end
    end else if (amount < IN_LIMIT) begin
      // a rounded right shift needs only one bit more than the input
      narrow = ($signed({in_data[IN_W-1], in_data}) + (HALF_ONE <<< (amount - 1))) >>> amount;
      wide   = {{(LEFT_W - RIGHT_W) {narrow[RIGHT_W-1]}}, narrow};
    end

    if (wide > OUT_MAX) begin
      out_data = OUT_MAX[OUT_W-1:0];
    end else if (wide < OUT_MIN) begin
      out_data = OUT_MIN[OUT_W-1:0];
    end else begin
      out_data = wide[OUT_W-1:0];
    end
  end

endmodule
