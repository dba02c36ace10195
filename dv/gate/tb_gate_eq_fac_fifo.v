`timescale 1ns / 10ps
`include "fi_defs.vh"
`include "fi_eq_fields.vh"
`include "fi_gate_idle.vh"

module tb_gate_eq_fac_fifo;

  localparam UNIT = "fi_eq.u_fac_fifo";

  reg aclk;
  reg aresetn;
  reg s_valid;
  reg [`FI_EQFAC_W-1:0] s_data;
  reg m_ready;

  wire s_ready;
  wire m_valid;
  wire [`FI_EQFAC_W-1:0] m_data;
  wire [4:0] count;

  fi_eq_u_fac_fifo dut (
      .aclk(aclk),
      .aresetn(aresetn),
      .s_valid(s_valid),
      .s_ready(s_ready),
      .s_data(s_data),
      .m_valid(m_valid),
      .m_ready(m_ready),
      .m_data(m_data),
      .count(count)
  );

  wire [6:0] watched = {
    `include "tb_gate_eq_fac_fifo.ports"
  };

  // no port of this part leaves the block
  wire low_in_reset = 1'b0;

  task show_outputs;
    $display("  s_ready=%b m_valid=%b count=%h", s_ready, m_valid, count);
  endtask

  `include "fi_gate_run.vh"

  initial begin
    `FI_GATE_FIFO_IDLE

    reset_and_check;
  end

endmodule
