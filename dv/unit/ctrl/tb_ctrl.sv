`timescale 1ns / 1ps
`include "fi_defs.vh"

module tb_ctrl;
  import ctrl_tb_pkg::*;

  localparam int WATCHDOG_CYCLES = 400000;

  logic aclk = 0;
  always #5 aclk = ~aclk;

  ctrl_if vif (.aclk(aclk));

  always @(posedge aclk) vif.cycle <= vif.cycle + 1;

  fi_ctrl dut (
      .aclk              (aclk),
      .aresetn           (vif.aresetn),
      .s_axil_awvalid    (vif.s_axil_awvalid),
      .s_axil_awready    (vif.s_axil_awready),
      .s_axil_awaddr     (vif.s_axil_awaddr),
      .s_axil_awprot     (vif.s_axil_awprot),
      .s_axil_wvalid     (vif.s_axil_wvalid),
      .s_axil_wready     (vif.s_axil_wready),
      .s_axil_wdata      (vif.s_axil_wdata),
      .s_axil_wstrb      (vif.s_axil_wstrb),
      .s_axil_bvalid     (vif.s_axil_bvalid),
      .s_axil_bready     (vif.s_axil_bready),
      .s_axil_bresp      (vif.s_axil_bresp),
      .s_axil_arvalid    (vif.s_axil_arvalid),
      .s_axil_arready    (vif.s_axil_arready),
      .s_axil_araddr     (vif.s_axil_araddr),
      .s_axil_arprot     (vif.s_axil_arprot),
      .s_axil_rvalid     (vif.s_axil_rvalid),
      .s_axil_rready     (vif.s_axil_rready),
      .s_axil_rdata      (vif.s_axil_rdata),
      .s_axil_rresp      (vif.s_axil_rresp),
      .irq_event         (vif.irq_event),
      .irq_error         (vif.irq_error),
      .m_meas_tvalid     (vif.m_meas_tvalid),
      .m_meas_tready     (vif.m_meas_tready),
      .m_meas_tdata      (vif.m_meas_tdata),
      .m_meas_tlast      (vif.m_meas_tlast),
      .flush             (vif.flush),
      .ssb_idle          (vif.ssb_idle),
      .eq_idle           (vif.eq_idle),
      .cfg_scs           (vif.cfg_scs),
      .cfg_fft_log2      (vif.cfg_fft_log2),
      .cfg_n_prb         (vif.cfg_n_prb),
      .cfg_backoff       (vif.cfg_backoff),
      .cfg_afc_gain      (vif.cfg_afc_gain),
      .cfg_tim_gain      (vif.cfg_tim_gain),
      .cfg_loop_en       (vif.cfg_loop_en),
      .cfg_carrier_step  (vif.cfg_carrier_step),
      .cfg_cpml_win      (vif.cfg_cpml_win),
      .cfg_gate          (vif.cfg_gate),
      .cfg_clip_thr      (vif.cfg_clip_thr),
      .cfg_pwr_log2win   (vif.cfg_pwr_log2win),
      .cfg_ssb_mix       (vif.cfg_ssb_mix),
      .place_valid       (vif.place_valid),
      .place_index       (vif.place_index),
      .place_sym         (vif.place_sym),
      .place_slot        (vif.place_slot),
      .place_epoch       (vif.place_epoch),
      .renum_valid       (vif.renum_valid),
      .renum_slot        (vif.renum_slot),
      .fw_nco_valid      (vif.fw_nco_valid),
      .fw_nco_word       (vif.fw_nco_word),
      .tl_stop           (vif.tl_stop),
      .tl_valid          (vif.tl_valid),
      .tl_event          (vif.tl_event),
      .tl_boundary       (vif.tl_boundary),
      .tl_running        (vif.tl_running),
      .sv_index          (vif.sv_index),
      .lane_err          (vif.lane_err),
      .slip_count        (vif.slip_count),
      .insert_count      (vif.insert_count),
      .nco_phase         (vif.nco_phase),
      .pwr_valid         (vif.pwr_valid),
      .pwr               (vif.pwr),
      .clip_count        (vif.clip_count),
      .srch_start        (vif.srch_start),
      .srch_window       (vif.srch_window),
      .srch_busy         (vif.srch_busy),
      .srch_done         (vif.srch_done),
      .srch_peaks        (vif.srch_peaks),
      .est_valid         (vif.est_valid),
      .est               (vif.est),
      .cpml_sco          (vif.cpml_sco),
      .cpml_acq_start    (vif.cpml_acq_start),
      .cpml_acq_log2n    (vif.cpml_acq_log2n),
      .afc_word          (vif.afc_word),
      .tim_err           (vif.tim_err),
      .pil_cfo_valid     (vif.pil_cfo_valid),
      .pil_cfo           (vif.pil_cfo),
      .fpt_valid         (vif.fpt_valid),
      .fpt_timing        (vif.fpt_timing),
      .pil_epoch         (vif.pil_epoch),
      .loops_held        (vif.loops_held),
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
      .ssb_wi_valid      (vif.ssb_wi_valid),
      .ssb_wi_ready      (vif.ssb_wi_ready),
      .ssb_wi            (vif.ssb_wi),
      .ssb_done_valid    (vif.ssb_done_valid),
      .ssb_done_tag      (vif.ssb_done_tag),
      .ls_wi_valid       (vif.ls_wi_valid),
      .ls_wi_ready       (vif.ls_wi_ready),
      .ls_wi             (vif.ls_wi),
      .ls_done_valid     (vif.ls_done_valid),
      .ls_done_tag       (vif.ls_done_tag),
      .ls_done_entry     (vif.ls_done_entry),
      .eq_wi_valid       (vif.eq_wi_valid),
      .eq_wi_ready       (vif.eq_wi_ready),
      .eq_wi             (vif.eq_wi),
      .eq_done_valid     (vif.eq_done_valid),
      .eq_done_tag       (vif.eq_done_tag),
      .coef_valid        (vif.coef_valid),
      .coef_addr         (vif.coef_addr),
      .coef_data         (vif.coef_data),
      .srch_rep_valid    (vif.srch_rep_valid),
      .srch_rep_ready    (vif.srch_rep_ready),
      .srch_rep_data     (vif.srch_rep_data),
      .lp_rep_valid      (vif.lp_rep_valid),
      .lp_rep_ready      (vif.lp_rep_ready),
      .lp_rep_data       (vif.lp_rep_data),
      .ssb_rep_valid     (vif.ssb_rep_valid),
      .ssb_rep_ready     (vif.ssb_rep_ready),
      .ssb_rep_data      (vif.ssb_rep_data),
      .ls_rep_valid      (vif.ls_rep_valid),
      .ls_rep_ready      (vif.ls_rep_ready),
      .ls_rep_data       (vif.ls_rep_data),
      .eq_rep_valid      (vif.eq_rep_valid),
      .eq_rep_ready      (vif.eq_rep_ready),
      .eq_rep_data       (vif.eq_rep_data)
  );

  // cycle watchdog
  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge aclk);
    $display("FAIL watchdog expired after %0d cycles", WATCHDOG_CYCLES);
    $display("ctrl: 0 passed, 1 failed");
    $finish;
  end

  ctrl_test test;

  initial begin
    vif.cycle = 0;
    test = new(vif);
    test.run_all();
    $display("ctrl: %0d passed, %0d failed", test.score.passed, test.score.failed);
    $finish;
  end

endmodule
