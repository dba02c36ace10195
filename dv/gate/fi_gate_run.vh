// Included by every testbench, which declares watched, the concatenation of the unit
// ports listed in dv/gate/<testbench>.ports (included as the body of that
// concatenation, and read by syn/gate_check.sh for the cone cut), and low_in_reset,
// ports of that list that must be low in reset.

localparam RESET_CYCLES = 16;
localparam CHECK_CYCLES = 64;
localparam WATCHDOG_CYCLES = 1000;

integer cycle;
integer errors;
integer checked;
integer unknown;

always #1.389 aclk = ~aclk;

// watchdog
always @(posedge aclk) begin
  if (cycle > WATCHDOG_CYCLES) begin
    $display("gate_check %0s: watchdog expired", UNIT);
    $display("gate_check %0s: FAILED", UNIT);
    $finish;
  end
end

// watched outputs known, idle ports low in reset
task check_known;
  input in_reset;
  begin
    checked = checked + 1;
    if (^watched === 1'bx) begin
      errors = errors + 1;
      unknown = unknown + 1;
      if (errors <= 10) begin
        $display("cycle %0d: unknown control output", cycle);
        show_outputs;
      end
    end
    if (in_reset && |low_in_reset !== 1'b0) begin
      errors = errors + 1;
      if (errors <= 10) begin
        $display("cycle %0d: port not idle in reset %b", cycle, low_in_reset);
      end
    end
  end
endtask

// reset from x, then idle
task reset_and_check;
  begin
    cycle = 0;
    errors = 0;
    checked = 0;
    unknown = 0;

    aclk = 1'b0;
    aresetn = 1'b0;

    // +no_reset holds aresetn high from the start, and the run must then fail
    if ($test$plusargs("no_reset")) begin
      aresetn = 1'b1;
    end

    repeat (RESET_CYCLES) begin
      @(posedge aclk);
      cycle = cycle + 1;
    end
    #0.5 check_known(1);
    @(negedge aclk) aresetn = 1'b1;

    repeat (CHECK_CYCLES) begin
      @(posedge aclk);
      cycle = cycle + 1;
      #0.5 check_known(0);
    end

    $display("gate_check %0s: %0d cycles checked, %0d errors, %0d with an unknown output", UNIT,
             checked, errors, unknown);
    if (errors == 0) begin
      $display("gate_check %0s: passed", UNIT);
    end else begin
      $display("gate_check %0s: FAILED", UNIT);
    end
    $finish;
  end
endtask
