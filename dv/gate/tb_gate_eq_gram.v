`timescale 1ns / 10ps
`include "fi_defs.vh"
`include "fi_eq_fields.vh"

module tb_gate_eq_gram;

  localparam UNIT = "fi_eq.u_gram";

  reg aclk;
  reg aresetn;
  reg in_valid;
  reg [`FI_EQTOK_W-1:0] in_tok;
  reg [`FI_EQFAC_W-1:0] fac_data;

  wire fac_pop;
  wire out_valid;
  wire [`FI_EQ_NTRI*`FI_EQ_DOT_W-1:0] out_b;
  wire [`FI_NLINK*`FI_EQ_DOT_W-1:0] out_q;
  wire [`FI_EQMETA_W-1:0] out_meta;
  wire [`FI_EQ_EXP_W-1:0] out_qbase;
  wire [`FI_EQ_LAM_W-1:0] out_lam;

  fi_eq_u_gram dut (
      .aclk(aclk),
      .aresetn(aresetn),
      .in_valid(in_valid),
      .in_tok(in_tok),
      .fac_data(fac_data),
      .fac_pop(fac_pop),
      .out_valid(out_valid),
      .out_b(out_b),
      .out_q(out_q),
      .out_meta(out_meta),
      .out_qbase(out_qbase),
      .out_lam(out_lam)
  );

  wire [1:0] watched = {
    `include "tb_gate_eq_gram.ports"
  };

  // no port of this part leaves the block
  wire low_in_reset = 1'b0;

  task show_outputs;
    $display("  out_valid=%b fac_pop=%b", out_valid, fac_pop);
  endtask

  `include "fi_gate_run.vh"

  initial begin
    in_valid = 1'b0;
    in_tok   = 'bx;
    fac_data = 'bx;

    reset_and_check;
  end

endmodule
