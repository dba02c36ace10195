localparam RESET_CYCLES = 16;
localparam CHECK_CYCLES = 64;
localparam WATCHDOG_CYCLES = 1000;

integer cycle;
integer errors;
integer checked;

always #1.389 aclk = ~aclk;

// watchdog
always @(posedge aclk) begin
  if (cycle > WATCHDOG_CYCLES) begin
    $display("gate_check %0s: watchdog expired", UNIT);
    $display("gate_check %0s: FAILED", UNIT);
    $finish;
  end
end

// reset from x, then idle, checking every cycle with the bench's check_known
task reset_and_check;
  begin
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

    $display("gate_check %0s: %0d cycles checked, %0d errors", UNIT, checked, errors);
    if (errors == 0) begin
      $display("gate_check %0s: passed", UNIT);
    end else begin
      $display("gate_check %0s: FAILED", UNIT);
    end
    $finish;
  end
endtask
