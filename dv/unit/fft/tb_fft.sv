`timescale 1ns / 1ps
`include "fi_defs.vh"

module tb_fft;
  import fft_tb_pkg::*;

  logic aclk = 1'b0;
  always #5 aclk = ~aclk;

  fft_if vif (.aclk(aclk));

  fi_fft dut (
      .aclk              (aclk),
      .aresetn           (vif.aresetn),
      .flush             (vif.flush),
      .sv_valid          (vif.sv_valid),
      .sv_data           (vif.sv_data),
      .sv_index          (vif.sv_index),
      .tl_valid          (vif.tl_valid),
      .tl_event          (vif.tl_event),
      .clip_valid        (vif.clip_valid),
      .clip_flags        (vif.clip_flags),
      .clip_sym          (vif.clip_sym),
      .clip_slot         (vif.clip_slot),
      .page_free         (vif.page_free),
      .page_start_valid  (vif.page_start_valid),
      .page_start_page   (vif.page_start_page),
      .page_start_slot   (vif.page_start_slot),
      .page_start_sym    (vif.page_start_sym),
      .page_start_epoch  (vif.page_start_epoch),
      .page_written_valid(vif.page_written_valid),
      .page_written_page (vif.page_written_page),
      .page_drop_valid   (vif.page_drop_valid),
      .page_drop_slot    (vif.page_drop_slot),
      .page_drop_sym     (vif.page_drop_sym),
      .page_drop_epoch   (vif.page_drop_epoch),
      .events_room       (vif.events_room),
      .page_hdr          (vif.page_hdr),
      .ssb_rd_valid      (vif.rd_valid[`FI_RD_SSB]),
      .ssb_rd_ready      (vif.rd_ready[`FI_RD_SSB]),
      .ssb_rd_page       (vif.rd_page[`FI_RD_SSB*`FI_PAGE_W+:`FI_PAGE_W]),
      .ssb_rd_addr       (vif.rd_addr[`FI_RD_SSB*`FI_SC_W+:`FI_SC_W]),
      .ssb_rd_rvalid     (vif.rd_rvalid[`FI_RD_SSB]),
      .ssb_rd_rdata      (vif.rd_rdata[`FI_RD_SSB*`FI_PAGE_WORD_W+:`FI_PAGE_WORD_W]),
      .ls_rd_valid       (vif.rd_valid[`FI_RD_LS]),
      .ls_rd_ready       (vif.rd_ready[`FI_RD_LS]),
      .ls_rd_page        (vif.rd_page[`FI_RD_LS*`FI_PAGE_W+:`FI_PAGE_W]),
      .ls_rd_addr        (vif.rd_addr[`FI_RD_LS*`FI_SC_W+:`FI_SC_W]),
      .ls_rd_rvalid      (vif.rd_rvalid[`FI_RD_LS]),
      .ls_rd_rdata       (vif.rd_rdata[`FI_RD_LS*`FI_PAGE_WORD_W+:`FI_PAGE_WORD_W]),
      .eq_rd_valid       (vif.rd_valid[`FI_RD_EQ]),
      .eq_rd_ready       (vif.rd_ready[`FI_RD_EQ]),
      .eq_rd_page        (vif.rd_page[`FI_RD_EQ*`FI_PAGE_W+:`FI_PAGE_W]),
      .eq_rd_addr        (vif.rd_addr[`FI_RD_EQ*`FI_SC_W+:`FI_SC_W]),
      .eq_rd_rvalid      (vif.rd_rvalid[`FI_RD_EQ]),
      .eq_rd_rdata       (vif.rd_rdata[`FI_RD_EQ*`FI_PAGE_WORD_W+:`FI_PAGE_WORD_W])
  );

  initial begin
    FftEnv env;
    string cases;
    string dump;
    if (!$value$plusargs("cases=%s", cases)) cases = "build/fft/cases";
    if (!$value$plusargs("dump=%s", dump)) dump = "build/fft/dump.txt";
    env = new(vif, cases, dump);
    env.run();
    $finish;
  end

endmodule
