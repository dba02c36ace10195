module fi_ls_div (
    input  wire        aclk,
    input  wire        run,
    input  wire        start,
    input  wire [63:0] numerator,
    input  wire [63:0] denominator,
    output wire        done,
    output wire [31:0] quotient
);

  localparam STEPS = 64;

  reg         busy_reg;
  reg         done_reg;
  reg  [ 6:0] step_reg;
  reg  [63:0] shift_reg;
  reg  [63:0] den_reg;
  reg  [63:0] rem_reg;
  reg  [63:0] quot_reg;

  wire [64:0] trial;
  /* verilator lint_off UNUSEDSIGNAL */  // only the sign and the remainder bits are kept
  wire [65:0] diff;
  /* verilator lint_on UNUSEDSIGNAL */
  wire        take;

  // restoring division, one quotient bit a cycle
  assign trial = {rem_reg, shift_reg[63]};
  assign diff  = {1'b0, trial} - {2'b00, den_reg};
  assign take  = !diff[65];

  always @(posedge aclk) begin
    if (!run) begin
      busy_reg <= 1'b0;
      done_reg <= 1'b0;
    end else begin
      done_reg <= 1'b0;
      if (start) begin
        busy_reg  <= 1'b1;
        step_reg  <= 7'd0;
        shift_reg <= numerator;
        den_reg   <= denominator;
        rem_reg   <= 64'd0;
        quot_reg  <= 64'd0;
      end else if (busy_reg) begin
        shift_reg <= {shift_reg[62:0], 1'b0};
        rem_reg   <= take ? diff[63:0] : trial[63:0];
        quot_reg  <= {quot_reg[62:0], take};
        step_reg  <= step_reg + 7'd1;
        if (step_reg == STEPS - 1) begin
          busy_reg <= 1'b0;
          done_reg <= 1'b1;
        end
      end
    end
  end

  // a zero divisor or a quotient past 32 bits saturates
  assign done = done_reg;
  assign quotient = ((den_reg == 64'd0) || (quot_reg[63:32] != 32'd0)) ? 32'hffffffff :
      quot_reg[31:0];

endmodule
