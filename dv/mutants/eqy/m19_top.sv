module m19_top #(
    parameter W = 257,
    parameter N = 16
) (
    input  logic         aclk,
    input  logic         aresetn,
    input  logic         in_valid,
    input  logic [W-1:0] in_data,
    output logic [W-1:0] out_data
);

  // A word is compared only with the valid of its own stage chain, as
  // fi_eq_load keeps it, because words read before the line refills after a
  // reset are never used. The chain starts from its power-up state.
  logic [N-1:0] valid_reg = '0;
  logic [W-1:0] line_data;

  always_ff @(posedge aclk) begin
    if (!aresetn) valid_reg <= '0;
    else valid_reg <= {valid_reg[N-2:0], in_valid};
  end

  fi_eq_dline #(
      .W(W),
      .N(N)
  ) u_line (
      .aclk    (aclk),
      .aresetn (aresetn),
      .in_data (in_data),
      .out_data(line_data)
  );

  assign out_data = valid_reg[N-1] ? line_data : '0;

endmodule
