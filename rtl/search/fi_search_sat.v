module fi_search_sat #(
    parameter IN_W  = 20,
    parameter OUT_W = 16
) (
    input  wire [ IN_W-1:0] in_data,
    output wire [OUT_W-1:0] out_data
);

  wire high_ones;
  wire high_zeros;

  assign high_ones = &in_data[IN_W-1:OUT_W-1];
  assign high_zeros = ~|in_data[IN_W-1:OUT_W-1];

  assign out_data = (high_ones || high_zeros) ? in_data[OUT_W-1:0] :
      in_data[IN_W-1] ? {1'b1, {(OUT_W - 1) {1'b0}}} : {1'b0, {(OUT_W - 1) {1'b1}}};

endmodule
