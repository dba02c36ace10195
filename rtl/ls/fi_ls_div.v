module fi_ls_div (
    input  wire        aclk,
    input  wire        run,
    input  wire        start,
    input  wire [63:0] numerator,
    input  wire [63:0] denominator,
    output wire        done,
    output wire [31:0] quotient
);

  localparam STEPS = 32;
  localparam LOW_W = 33;
  localparam HIGH_W = 65 - LOW_W;

  reg              busy_reg;
  reg              check_reg;
  reg              half_reg;
  reg              done_reg;
  reg              full_reg;
  reg  [      5:0] step_reg;
  reg  [     31:0] shift_reg;
  reg  [     63:0] den_reg;
  reg  [     63:0] rem_reg;
  reg  [     31:0] quot_reg;
  reg  [LOW_W-1:0] low_reg;
  reg              borrow_reg;

  wire [     64:0] trial;
  wire [  LOW_W:0] low_diff;
  /* verilator lint_off UNUSEDSIGNAL */  // the top remainder bit is always clear when taken
  wire [ HIGH_W:0] high_diff;
  /* verilator lint_on UNUSEDSIGNAL */
  wire             take;
  wire             overflow;

  // The quotient saturates at 32 bits, so the high half of the numerator only needs a compare
  // and the division runs over the low half. Each quotient bit takes two cycles, one for each
  // half of the trial subtraction.
  assign trial = {rem_reg, shift_reg[31]};
  assign low_diff = {1'b0, trial[LOW_W-1:0]} - {1'b0, den_reg[LOW_W-1:0]};
  assign high_diff = {1'b0, trial[64:LOW_W]} - {2'b00, den_reg[63:LOW_W]} -
      {{HIGH_W{1'b0}}, borrow_reg};
  assign take = !high_diff[HIGH_W];
  assign overflow = (den_reg == 64'd0) || ((den_reg[63:32] == 32'd0) &&
      (rem_reg[31:0] >= den_reg[31:0]));

  always @(posedge aclk) begin
    if (!run) begin
      busy_reg  <= 1'b0;
      check_reg <= 1'b0;
      half_reg  <= 1'b0;
      done_reg  <= 1'b0;
    end else begin
      done_reg <= 1'b0;
      if (start) begin
        busy_reg  <= 1'b1;
        check_reg <= 1'b1;
        half_reg  <= 1'b0;
        step_reg  <= 6'd0;
        shift_reg <= numerator[31:0];
        den_reg   <= denominator;
        rem_reg   <= {32'd0, numerator[63:32]};
        quot_reg  <= 32'd0;
      end else if (check_reg) begin
        check_reg <= 1'b0;
        full_reg  <= overflow;
        if (overflow) begin
          busy_reg <= 1'b0;
          done_reg <= 1'b1;
        end
      end else if (busy_reg) begin
        half_reg <= !half_reg;
        if (!half_reg) begin
          low_reg    <= low_diff[LOW_W-1:0];
          borrow_reg <= low_diff[LOW_W];
        end else begin
          shift_reg <= {shift_reg[30:0], 1'b0};
          rem_reg   <= take ? {high_diff[HIGH_W-2:0], low_reg} : trial[63:0];
          quot_reg  <= {quot_reg[30:0], take};
          step_reg  <= step_reg + 6'd1;
          if (step_reg == STEPS - 1) begin
            busy_reg <= 1'b0;
            done_reg <= 1'b1;
          end
        end
      end
    end
  end

  assign done = done_reg;
  assign quotient = full_reg ? 32'hffffffff : quot_reg;

endmodule
