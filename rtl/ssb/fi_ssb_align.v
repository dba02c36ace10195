`include "fi_defs.vh"

module fi_ssb_align (
    input  wire [`FI_VEC_W-1:0] in_data,
    input  wire [         23:0] shifts,
    output wire [`FI_VEC_W-1:0] out_data
);

  // rounding shift of every antenna onto the common exponent
  localparam IQ_W = `FI_IQ_W;

  genvar c;
  generate
    for (c = 0; c < 2 * `FI_NANT; c = c + 1) begin : g_comp
      wire        [   5:0] amount;
      wire signed [IQ_W:0] wide;
      wire signed [IQ_W:0] rounded;
      /* verilator lint_off UNUSEDSIGNAL */  // a shift of at least one leaves 16 bits
      wire signed [IQ_W:0] moved;
      /* verilator lint_on UNUSEDSIGNAL */

      assign amount = shifts[6*(c/2)+:6];
      assign wide = {in_data[IQ_W*c+IQ_W-1], in_data[IQ_W*c+:IQ_W]};
      assign rounded = wide + ((amount == 6'd0) ? 17'sd0 : $signed(17'd1 << (amount - 1'b1)));
      assign moved = rounded >>> amount;
      assign out_data[IQ_W*c+:IQ_W] = (amount > 6'd16) ? {IQ_W{1'b0}} : moved[IQ_W-1:0];
    end
  endgenerate

endmodule
