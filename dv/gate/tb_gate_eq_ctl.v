`timescale 1ns / 10ps
`include "fi_defs.vh"
`include "fi_eq_fields.vh"
`include "fi_gate_idle.vh"

module tb_gate_eq_ctl;

  localparam UNIT = "fi_eq.u_ctl";

  reg aclk;
  reg aresetn;
  reg flush;
  reg wi_valid;
  reg [`FI_EQWI_W-1:0] wi;
  reg [`FI_NPAGE*`FI_HDR_W-1:0] page_hdr;
  reg rd_ready;
  reg rd_rvalid;
  reg [`FI_PAGE_WORD_W-1:0] rd_rdata;
  reg ti_set_ready;
  reg ti_rd_ready;
  reg ti_rsp_valid;
  reg [`FI_NLINK*`FI_CPLX_W-1:0] ti_rsp_h;
  reg [`FI_NLAYER*`FI_EXP_W-1:0] ti_rsp_exp;
  reg [`FI_COV_REC_W-1:0] ti_rsp_cov;
  reg ti_rsp_bstart;
  reg fac_made;
  reg fac_used;
  reg el_ready;
  reg elem_release;

  wire wi_ready;
  wire rd_valid;
  wire [`FI_PAGE_W-1:0] rd_page;
  wire [`FI_SC_W-1:0] rd_addr;
  wire ti_set_valid;
  wire [`FI_TISET_W-1:0] ti_set;
  wire ti_rd_valid;
  wire [`FI_SC_W-1:0] ti_rd_sc;
  wire fac_in_valid;
  wire [`FI_COV_REC_W-1:0] fac_in_cov;
  wire fac_in_irc;
  wire [5:0] fac_in_yexp;
  wire el_valid;
  wire [127:0] el_y;
  wire [511:0] el_h;
  wire [23:0] el_hexp;
  wire [19:0] el_yshift;
  wire [5:0] el_yexp;
  wire [2:0] el_rank;
  wire el_zf;
  wire el_pair;
  wire el_fail;
  wire el_bstart;
  wire [23:0] el_tags;
  wire busy;

  fi_eq_u_ctl dut (
      .aclk(aclk),
      .aresetn(aresetn),
      .flush(flush),
      .wi_valid(wi_valid),
      .wi_ready(wi_ready),
      .wi(wi),
      .page_hdr(page_hdr),
      .rd_valid(rd_valid),
      .rd_ready(rd_ready),
      .rd_page(rd_page),
      .rd_addr(rd_addr),
      .rd_rvalid(rd_rvalid),
      .rd_rdata(rd_rdata),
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
      .ti_rsp_bstart(ti_rsp_bstart),
      .fac_in_valid(fac_in_valid),
      .fac_in_cov(fac_in_cov),
      .fac_in_irc(fac_in_irc),
      .fac_in_yexp(fac_in_yexp),
      .fac_made(fac_made),
      .fac_used(fac_used),
      .el_valid(el_valid),
      .el_ready(el_ready),
      .el_y(el_y),
      .el_h(el_h),
      .el_hexp(el_hexp),
      .el_yshift(el_yshift),
      .el_yexp(el_yexp),
      .el_rank(el_rank),
      .el_zf(el_zf),
      .el_pair(el_pair),
      .el_fail(el_fail),
      .el_bstart(el_bstart),
      .el_tags(el_tags),
      .elem_release(elem_release),
      .busy(busy)
  );

  wire [6:0] watched = {
    `include "tb_gate_eq_ctl.ports"
  };

  // no port of this part leaves the block
  wire low_in_reset = 1'b0;

  task show_outputs;
    $display(
        "  wi_ready=%b rd_valid=%b ti_set_valid=%b ti_rd_valid=%b fac_in_valid=%b el_valid=%b busy=%b",
        wi_ready, rd_valid, ti_set_valid, ti_rd_valid, fac_in_valid, el_valid, busy);
  endtask

  `include "fi_gate_run.vh"

  initial begin
    flush = 1'b0;
    `FI_GATE_PAGE_READER_IDLE
    `FI_GATE_TINTERP_READER_IDLE
    fac_made = 1'b0;
    fac_used = 1'b0;
    el_ready = 1'b1;
    elem_release = 1'b0;

    reset_and_check;
  end

endmodule
