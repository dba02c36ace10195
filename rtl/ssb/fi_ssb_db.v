module fi_ssb_db (
    input  wire [35:0] product,
    output wire [15:0] db
);

  // rounding by 2^18 and saturation of the decibel product
  /* verilator lint_off UNUSEDSIGNAL */  // the rounded fraction is dropped
  wire signed [35:0] rounded;
  /* verilator lint_on UNUSEDSIGNAL */

  assign rounded = $signed(product) + 36'sd131072;

  fi_ssb_sat #(
      .IN_W (18),
      .OUT_W(16)
  ) u_sat (
      .in_data (rounded[35:18]),
      .out_data(db)
  );

endmodule
