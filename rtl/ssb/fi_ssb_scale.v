module fi_ssb_scale (
    input  wire [34:0] value,
    input  wire [ 6:0] shift,
    output wire [19:0] result
);

  // arithmetic shift right by a signed amount, left when negative, then
  // saturation to 20 bits
  localparam WIDE_W = 49;

  wire signed [WIDE_W-1:0] wide;
  wire signed [WIDE_W-1:0] moved;

  assign wide  = {{(WIDE_W - 35) {value[34]}}, value};
  assign moved = shift[6] ? (wide <<< (~shift + 1'b1)) : (wide >>> shift);

  fi_ssb_sat #(
      .IN_W (WIDE_W),
      .OUT_W(20)
  ) u_sat (
      .in_data (moved),
      .out_data(result)
  );

endmodule
