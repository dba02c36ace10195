`timescale 1ns / 10ps
`include "fi_defs.vh"
`include "fi_gate_idle.vh"

module tb_gate_tinterp;

  localparam UNIT = "fi_tinterp";

  reg aclk;
  reg aresetn;
  reg flush;
  reg coef_valid;
  reg [`FI_COEF_ADDR_W-1:0] coef_addr;
  reg [`FI_COEF_DATA_W-1:0] coef_data;
  reg row_valid;
  reg row_ready;
  reg [`FI_ENTRY_W-1:0] row_entry;
  reg [`FI_SC_W-1:0] row_sc;
  reg [`FI_NLINK*`FI_CPLX_W-1:0] row_h;
  reg [`FI_NLAYER*`FI_EXP_W-1:0] row_exp;
  reg cov_valid;
  reg [`FI_ENTRY_W-1:0] cov_entry;
  reg [7:0] cov_bundle;
  reg [`FI_COV_REC_W-1:0] cov_rec;
  reg ti_set_valid;
  reg [`FI_TISET_W-1:0] ti_set;
  reg ti_rd_valid;
  reg [`FI_SC_W-1:0] ti_rd_sc;

  wire ti_set_ready;
  wire ti_rd_ready;
  wire ti_rsp_valid;
  wire [`FI_NLINK*`FI_CPLX_W-1:0] ti_rsp_h;
  wire [`FI_NLAYER*`FI_EXP_W-1:0] ti_rsp_exp;
  wire [`FI_COV_REC_W-1:0] ti_rsp_cov;
  wire ti_rsp_bstart;

  fi_tinterp dut (
      .aclk(aclk),
      .aresetn(aresetn),
      .flush(flush),
      .coef_valid(coef_valid),
      .coef_addr(coef_addr),
      .coef_data(coef_data),
      .row_valid(row_valid),
      .row_ready(row_ready),
      .row_entry(row_entry),
      .row_sc(row_sc),
      .row_h(row_h),
      .row_exp(row_exp),
      .cov_valid(cov_valid),
      .cov_entry(cov_entry),
      .cov_bundle(cov_bundle),
      .cov_rec(cov_rec),
      .ti_set_valid(ti_set_valid),
      .ti_set_ready(ti_set_ready),
      .ti_set(ti_set),
      .ti_rd_valid(ti_rd_valid),
      .ti_rd_ready(ti_rd_ready),
      .ti_rd_sc(ti_rd_sc),
      .ti_rsp_valid(ti_rsp_valid),
      .ti_rsp_h(ti_rsp_h),
      .ti_rsp_exp(ti_rsp_exp),
      .ti_rsp_cov(ti_rsp_cov),
      .ti_rsp_bstart(ti_rsp_bstart)
  );

  wire [2:0] watched = {
    `include "tb_gate_tinterp.ports"
  };

  // no port of fi_tinterp leaves the block
  wire low_in_reset = 1'b0;

  task show_outputs;
    $display("  ti_set_ready=%b ti_rd_ready=%b ti_rsp_valid=%b", ti_set_ready, ti_rd_ready,
             ti_rsp_valid);
  endtask

  `include "fi_gate_run.vh"

  initial begin
    flush = 1'b0;
    `FI_GATE_COEF_IDLE
    row_valid = 1'b0;
    row_ready = 1'b1;
    row_entry = 'bx;
    row_sc = 'bx;
    row_h = 'bx;
    row_exp = 'bx;
    cov_valid = 1'b0;
    cov_entry = 'bx;
    cov_bundle = 'bx;
    cov_rec = 'bx;
    ti_set_valid = 1'b0;
    ti_set = 'bx;
    ti_rd_valid = 1'b0;
    ti_rd_sc = 'bx;

    reset_and_check;
  end

endmodule
