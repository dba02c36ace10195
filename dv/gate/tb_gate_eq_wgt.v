`timescale 1ns / 10ps
`include "fi_defs.vh"
`include "fi_eq_fields.vh"

module tb_gate_eq_wgt;

  localparam UNIT = "fi_eq.u_wgt";

  reg aclk;
  reg aresetn;
  reg in_valid;
  reg [`FI_NLAYER*`FI_EQ_MANT_W-1:0] in_recip;
  reg [`FI_NLAYER*`FI_EQ_EXP_W-1:0] in_exp;
  reg [`FI_NLAYER-1:0] in_clamp;
  reg [`FI_EQ_NOFF*`FI_EQ_X_CPLX_W-1:0] in_x;
  reg [`FI_NLINK*`FI_CPLX_W-1:0] in_q;
  reg [`FI_EQ_EXP_W-1:0] in_qexp;
  reg [`FI_EQ_EXP_W-1:0] in_aexp;
  reg [`FI_EQMETA_W-1:0] in_meta;

  wire out_valid;
  wire [`FI_NLINK*`FI_CPLX_W-1:0] out_w;
  wire [`FI_NLAYER*`FI_EQ_EXP_W-1:0] out_wexp;
  wire [`FI_NLAYER*`FI_EQ_SUM_W-1:0] out_mse;
  wire [`FI_NLAYER*`FI_EQ_EXP_W-1:0] out_mexp;
  wire [`FI_NLAYER-1:0] out_clamp;
  wire [`FI_EQMETA_W-1:0] out_meta;

  fi_eq_u_wgt dut (
      .aclk(aclk),
      .aresetn(aresetn),
      .in_valid(in_valid),
      .in_recip(in_recip),
      .in_exp(in_exp),
      .in_clamp(in_clamp),
      .in_x(in_x),
      .in_q(in_q),
      .in_qexp(in_qexp),
      .in_aexp(in_aexp),
      .in_meta(in_meta),
      .out_valid(out_valid),
      .out_w(out_w),
      .out_wexp(out_wexp),
      .out_mse(out_mse),
      .out_mexp(out_mexp),
      .out_clamp(out_clamp),
      .out_meta(out_meta)
  );

  wire [0:0] watched = {
    `include "tb_gate_eq_wgt.ports"
  };

  // no port of this part leaves the block
  wire low_in_reset = 1'b0;

  task show_outputs;
    $display("  out_valid=%b", out_valid);
  endtask

  `include "fi_gate_run.vh"

  initial begin
    in_valid = 1'b0;
    in_recip = 'bx;
    in_exp = 'bx;
    in_clamp = 'bx;
    in_x = 'bx;
    in_q = 'bx;
    in_qexp = 'bx;
    in_aexp = 'bx;
    in_meta = 'bx;

    reset_and_check;
  end

endmodule
