`timescale 1ns / 10ps
`include "fi_defs.vh"
`include "fi_gate_idle.vh"

module tb_gate_eq;

  localparam UNIT = "fi_eq";

  reg aclk;
  reg aresetn;
  reg flush;
  reg wi_valid;
  reg [`FI_EQWI_W-1:0] wi;
  reg rd_ready;
  reg rd_rvalid;
  reg [`FI_PAGE_WORD_W-1:0] rd_rdata;
  reg [`FI_NPAGE*`FI_HDR_W-1:0] page_hdr;
  reg ti_set_ready;
  reg ti_rd_ready;
  reg ti_rsp_valid;
  reg [`FI_NLINK*`FI_CPLX_W-1:0] ti_rsp_h;
  reg [`FI_NLAYER*`FI_EXP_W-1:0] ti_rsp_exp;
  reg [`FI_COV_REC_W-1:0] ti_rsp_cov;
  reg ti_rsp_bstart;
  reg m_eq_tready;
  reg rep_ready;

  wire idle;
  wire wi_ready;
  wire done_valid;
  wire [`FI_TAG_W-1:0] done_tag;
  wire rd_valid;
  wire [`FI_PAGE_W-1:0] rd_page;
  wire [`FI_SC_W-1:0] rd_addr;
  wire ti_set_valid;
  wire [`FI_TISET_W-1:0] ti_set;
  wire ti_rd_valid;
  wire [`FI_SC_W-1:0] ti_rd_sc;
  wire m_eq_tvalid;
  wire [`FI_EQ_TDATA_W-1:0] m_eq_tdata;
  wire [`FI_EQ_TUSER_W-1:0] m_eq_tuser;
  wire m_eq_tlast;
  wire rep_valid;
  wire [`FI_REP_W-1:0] rep_data;

  fi_eq dut (
      .aclk(aclk),
      .aresetn(aresetn),
      .flush(flush),
      .idle(idle),
      .wi_valid(wi_valid),
      .wi_ready(wi_ready),
      .wi(wi),
      .done_valid(done_valid),
      .done_tag(done_tag),
      .rd_valid(rd_valid),
      .rd_ready(rd_ready),
      .rd_page(rd_page),
      .rd_addr(rd_addr),
      .rd_rvalid(rd_rvalid),
      .rd_rdata(rd_rdata),
      .page_hdr(page_hdr),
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
      .m_eq_tvalid(m_eq_tvalid),
      .m_eq_tready(m_eq_tready),
      .m_eq_tdata(m_eq_tdata),
      .m_eq_tuser(m_eq_tuser),
      .m_eq_tlast(m_eq_tlast),
      .rep_valid(rep_valid),
      .rep_ready(rep_ready),
      .rep_data(rep_data)
  );

  wire [7:0] watched = {
    `include "tb_gate_eq.ports"
  };
  wire low_in_reset = m_eq_tvalid;

  task show_outputs;
    begin
      $display("  idle=%b wi_ready=%b done_valid=%b rd_valid=%b", idle, wi_ready, done_valid,
               rd_valid);
      $display("  ti_set_valid=%b ti_rd_valid=%b m_eq_tvalid=%b rep_valid=%b", ti_set_valid,
               ti_rd_valid, m_eq_tvalid, rep_valid);
    end
  endtask

  `include "fi_gate_run.vh"

  initial begin
    flush = 1'b0;
    `FI_GATE_PAGE_READER_IDLE
    `FI_GATE_TINTERP_READER_IDLE
    m_eq_tready = 1'b1;
    rep_ready   = 1'b1;

    reset_and_check;
  end

endmodule
