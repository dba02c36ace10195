module fi_ls_sqrt (
    input  wire        aclk,
    input  wire        run,
    input  wire        start,
    input  wire [63:0] value,
    output wire        done,
    output wire [31:0] root
);

  localparam STEPS = 32;

  reg         busy_reg;
  reg         done_reg;
  reg  [ 5:0] step_reg;
  reg  [63:0] shift_reg;
  reg  [33:0] rem_reg;
  reg  [31:0] root_reg;

  wire [35:0] trial;
  wire [35:0] test;
  /* verilator lint_off UNUSEDSIGNAL */  // only the sign and the remainder bits are kept
  wire [35:0] diff;
  /* verilator lint_on UNUSEDSIGNAL */
  wire        take;

  // digit by digit, two input bits and one root bit a cycle
  assign trial = {rem_reg, shift_reg[63:62]};
  assign test  = {2'b00, root_reg, 2'b01};
  assign diff  = trial - test;
  assign take  = (trial >= test);

  always @(posedge aclk) begin
    if (!run) begin
      busy_reg <= 1'b0;
      done_reg <= 1'b0;
    end else begin
      done_reg <= 1'b0;
      if (start) begin
        busy_reg  <= 1'b1;
        step_reg  <= 6'd0;
        shift_reg <= value;
        rem_reg   <= 34'd0;
        root_reg  <= 32'd0;
      end else if (busy_reg) begin
        shift_reg <= {shift_reg[61:0], 2'b00};
        rem_reg   <= take ? diff[33:0] : trial[33:0];
        root_reg  <= {root_reg[30:0], take};
        step_reg  <= step_reg + 6'd1;
        if (step_reg == STEPS - 1) begin
          busy_reg <= 1'b0;
          done_reg <= 1'b1;
        end
      end
    end
  end

  assign done = done_reg;
  assign root = root_reg;

endmodule
