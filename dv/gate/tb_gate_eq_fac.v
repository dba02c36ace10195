`timescale 1ns / 10ps
`include "fi_defs.vh"
`include "fi_eq_fields.vh"

module tb_gate_eq_fac;

  localparam UNIT = "fi_eq.u_fac";

  reg aclk;
  reg aresetn;
  reg in_valid;
  reg [`FI_COV_REC_W-1:0] in_cov;
  reg in_irc;
  reg [5:0] in_yexp;

  wire out_valid;
  wire [`FI_EQFAC_W-1:0] out_fac;

  fi_eq_u_fac dut (
      .aclk(aclk),
      .aresetn(aresetn),
      .in_valid(in_valid),
      .in_cov(in_cov),
      .in_irc(in_irc),
      .in_yexp(in_yexp),
      .out_valid(out_valid),
      .out_fac(out_fac)
  );

  wire [0:0] watched = {
    `include "tb_gate_eq_fac.ports"
  };

  // no port of this part leaves the block
  wire low_in_reset = 1'b0;

  task show_outputs;
    $display("  out_valid=%b", out_valid);
  endtask

  `include "fi_gate_run.vh"

  initial begin
    in_valid = 1'b0;
    in_cov   = 'bx;
    in_irc   = 1'bx;
    in_yexp  = 'bx;

    reset_and_check;
  end

endmodule
