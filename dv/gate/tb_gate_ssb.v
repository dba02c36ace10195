`timescale 1ns / 10ps
`include "fi_defs.vh"
`include "fi_gate_idle.vh"

module tb_gate_ssb;

  localparam UNIT = "fi_ssb";

  reg aclk;
  reg aresetn;
  reg flush;
  reg wi_valid;
  reg [`FI_SSBWI_W-1:0] wi;
  reg rd_ready;
  reg rd_rvalid;
  reg [`FI_PAGE_WORD_W-1:0] rd_rdata;
  reg [`FI_NPAGE*`FI_HDR_W-1:0] page_hdr;
  reg m_pbch_tready;
  reg rep_ready;

  wire idle;
  wire wi_ready;
  wire done_valid;
  wire [`FI_TAG_W-1:0] done_tag;
  wire rd_valid;
  wire [`FI_PAGE_W-1:0] rd_page;
  wire [`FI_SC_W-1:0] rd_addr;
  wire m_pbch_tvalid;
  wire [`FI_PBCH_TDATA_W-1:0] m_pbch_tdata;
  wire [`FI_PBCH_TUSER_W-1:0] m_pbch_tuser;
  wire m_pbch_tlast;
  wire rep_valid;
  wire [`FI_REP_W-1:0] rep_data;

  fi_ssb dut (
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
      .m_pbch_tvalid(m_pbch_tvalid),
      .m_pbch_tready(m_pbch_tready),
      .m_pbch_tdata(m_pbch_tdata),
      .m_pbch_tuser(m_pbch_tuser),
      .m_pbch_tlast(m_pbch_tlast),
      .rep_valid(rep_valid),
      .rep_ready(rep_ready),
      .rep_data(rep_data)
  );

  wire [5:0] watched = {
    `include "tb_gate_ssb.ports"
  };
  wire low_in_reset = m_pbch_tvalid;

  task show_outputs;
    $display("  idle=%b wi_ready=%b done_valid=%b rd_valid=%b m_pbch_tvalid=%b rep_valid=%b", idle,
             wi_ready, done_valid, rd_valid, m_pbch_tvalid, rep_valid);
  endtask

  `include "fi_gate_run.vh"

  initial begin
    flush = 1'b0;
    `FI_GATE_PAGE_READER_IDLE
    m_pbch_tready = 1'b1;
    rep_ready = 1'b1;

    reset_and_check;
  end

endmodule
