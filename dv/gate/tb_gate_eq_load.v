`timescale 1ns / 10ps
`include "fi_defs.vh"
`include "fi_eq_fields.vh"

module tb_gate_eq_load;

  localparam UNIT = "fi_eq.u_load";

  reg aclk;
  reg aresetn;
  reg in_valid;
  reg [`FI_EQ_NTRI*`FI_EQ_DOT_W-1:0] in_b;
  reg [`FI_NLINK*`FI_EQ_DOT_W-1:0] in_q;
  reg [`FI_EQMETA_W-1:0] in_meta;
  reg [`FI_EQ_EXP_W-1:0] in_qbase;
  reg [`FI_EQ_LAM_W-1:0] in_lam;

  wire out_valid;
  wire [`FI_NLAYER*`FI_EQ_MANT_W-1:0] out_recip;
  wire [`FI_NLAYER*`FI_EQ_EXP_W-1:0] out_exp;
  wire [`FI_NLAYER-1:0] out_clamp;
  wire [`FI_EQ_NOFF*`FI_EQ_X_CPLX_W-1:0] out_x;
  wire [`FI_NLINK*`FI_CPLX_W-1:0] out_q;
  wire [`FI_EQ_EXP_W-1:0] out_qexp;
  wire [`FI_EQ_EXP_W-1:0] out_aexp;
  wire [`FI_EQMETA_W-1:0] out_meta;

  fi_eq_u_load dut (
      .aclk(aclk),
      .aresetn(aresetn),
      .in_valid(in_valid),
      .in_b(in_b),
      .in_q(in_q),
      .in_meta(in_meta),
      .in_qbase(in_qbase),
      .in_lam(in_lam),
      .out_valid(out_valid),
      .out_recip(out_recip),
      .out_exp(out_exp),
      .out_clamp(out_clamp),
      .out_x(out_x),
      .out_q(out_q),
      .out_qexp(out_qexp),
      .out_aexp(out_aexp),
      .out_meta(out_meta)
  );

  wire [0:0] watched = {
    `include "tb_gate_eq_load.ports"
  };

  // no port of this part leaves the block
  wire low_in_reset = 1'b0;

  task show_outputs;
    $display("  out_valid=%b", out_valid);
  endtask

  `include "fi_gate_run.vh"

  initial begin
    in_valid = 1'b0;
    in_b = 'bx;
    in_q = 'bx;
    in_meta = 'bx;
    in_qbase = 'bx;
    in_lam = 'bx;

    reset_and_check;
  end

endmodule
