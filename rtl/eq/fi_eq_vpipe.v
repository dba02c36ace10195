module fi_eq_vpipe #(
    parameter N = 1
) (
    input  wire aclk,
    input  wire aresetn,
    input  wire in_valid,
    output wire out_valid
);

  generate
    if (N == 0) begin : g_wire

      assign out_valid = in_valid;

      /* verilator lint_off UNUSEDSIGNAL */  // a zero-length pipe needs no clock
      wire unused_clock;
      /* verilator lint_on UNUSEDSIGNAL */
      assign unused_clock = aclk ^ aresetn;

    end else if (N == 1) begin : g_one

      reg valid_reg;

      always @(posedge aclk) begin
        if (!aresetn) begin
          valid_reg <= 1'b0;
        end else begin
          valid_reg <= in_valid;
        end
      end

      assign out_valid = valid_reg;

    end else begin : g_flop

      reg [N-1:0] valid_reg;

      always @(posedge aclk) begin
        if (!aresetn) begin
          valid_reg <= {N{1'b0}};
        end else begin
          valid_reg <= {valid_reg[N-2:0], in_valid};
        end
      end

      assign out_valid = valid_reg[N-1];

    end
  endgenerate

endmodule
