`timescale 1ns / 10ps
`include "fi_defs.vh"
`include "fi_chest_defs.vh"

module tb_gate_pilot;

  localparam UNIT = "fi_pilot";

  reg aclk;
  reg aresetn;
  reg flush;
  reg setup_valid;
  reg [3*`FI_CINIT_W-1:0] setup_cinit;
  reg [15:0] setup_start;
  reg [15:0] setup_pattern;
  reg [23:0] setup_ports;
  reg [`FI_SC_W-1:0] setup_nsc;
  reg pil_ready;

  wire setup_ready;
  wire pil_valid;
  wire [`FI_PIL_W-1:0] pil_data;

  fi_pilot dut (
      .aclk(aclk),
      .aresetn(aresetn),
      .flush(flush),
      .setup_valid(setup_valid),
      .setup_ready(setup_ready),
      .setup_cinit(setup_cinit),
      .setup_start(setup_start),
      .setup_pattern(setup_pattern),
      .setup_ports(setup_ports),
      .setup_nsc(setup_nsc),
      .pil_valid(pil_valid),
      .pil_ready(pil_ready),
      .pil_data(pil_data)
  );

  wire [1:0] watched = {
    `include "tb_gate_pilot.ports"
  };

  // no port of fi_pilot leaves the block
  wire low_in_reset = 1'b0;

  task show_outputs;
    $display("  setup_ready=%b pil_valid=%b", setup_ready, pil_valid);
  endtask

  `include "fi_gate_run.vh"

  initial begin
    flush = 1'b0;
    setup_valid = 1'b0;
    setup_cinit = 'bx;
    setup_start = 'bx;
    setup_pattern = 'bx;
    setup_ports = 'bx;
    setup_nsc = 'bx;
    pil_ready = 1'b1;

    reset_and_check;
  end

endmodule
