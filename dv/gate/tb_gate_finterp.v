`timescale 1ns / 10ps
`include "fi_defs.vh"
`include "fi_chest_defs.vh"
`include "fi_gate_idle.vh"

module tb_gate_finterp;

  localparam UNIT = "fi_finterp";

  reg aclk;
  reg aresetn;
  reg flush;
  reg coef_valid;
  reg [`FI_COEF_ADDR_W-1:0] coef_addr;
  reg [`FI_COEF_DATA_W-1:0] coef_data;
  reg comb_valid;
  reg [`FI_NLINK*`FI_CPLX_W-1:0] comb_data;
  reg comb_first;
  reg [31:0] comb_ctrl;
  reg row_ready;

  wire comb_ready;
  wire row_valid;
  wire [`FI_ENTRY_W-1:0] row_entry;
  wire [`FI_SC_W-1:0] row_sc;
  wire [`FI_NLINK*`FI_CPLX_W-1:0] row_h;
  wire row_last;
  wire [`FI_NLAYER*`FI_EXP_W-1:0] row_exp;
  wire [`FI_RSCALE_W-1:0] row_rscale;

  fi_finterp dut (
      .aclk(aclk),
      .aresetn(aresetn),
      .flush(flush),
      .coef_valid(coef_valid),
      .coef_addr(coef_addr),
      .coef_data(coef_data),
      .comb_valid(comb_valid),
      .comb_ready(comb_ready),
      .comb_data(comb_data),
      .comb_first(comb_first),
      .comb_ctrl(comb_ctrl),
      .row_valid(row_valid),
      .row_ready(row_ready),
      .row_entry(row_entry),
      .row_sc(row_sc),
      .row_h(row_h),
      .row_last(row_last),
      .row_exp(row_exp),
      .row_rscale(row_rscale)
  );

  // the row fields are read by fi_ls and fi_tinterp only with row_valid
  wire [1:0] watched = {
    `include "tb_gate_finterp.ports"
  };

  // no port of fi_finterp leaves the block
  wire low_in_reset = 1'b0;

  task show_outputs;
    $display("  comb_ready=%b row_valid=%b", comb_ready, row_valid);
  endtask

  `include "fi_gate_run.vh"

  initial begin
    flush = 1'b0;
    `FI_GATE_COEF_IDLE
    comb_valid = 1'b0;
    comb_data  = 'bx;
    comb_first = 1'bx;
    comb_ctrl  = 'bx;
    row_ready  = 1'b1;

    reset_and_check;
  end

endmodule
