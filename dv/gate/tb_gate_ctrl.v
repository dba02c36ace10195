`timescale 1ns / 10ps
`include "fi_defs.vh"
`include "fi_gate_idle.vh"

module tb_gate_ctrl;

  localparam UNIT = "fi_ctrl";

  reg aclk;
  reg aresetn;
  reg s_axil_awvalid;
  reg [15:0] s_axil_awaddr;
  reg [2:0] s_axil_awprot;
  reg s_axil_wvalid;
  reg [31:0] s_axil_wdata;
  reg [3:0] s_axil_wstrb;
  reg s_axil_bready;
  reg s_axil_arvalid;
  reg [15:0] s_axil_araddr;
  reg [2:0] s_axil_arprot;
  reg s_axil_rready;
  reg m_meas_tready;
  reg ssb_idle;
  reg eq_idle;
  reg tl_valid;
  reg [`FI_TL_W-1:0] tl_event;
  reg tl_boundary;
  reg tl_running;
  reg [`FI_IDX_W-1:0] sv_index;
  reg lane_err;
  reg [15:0] slip_count;
  reg [15:0] insert_count;
  reg [`FI_PHASE_W-1:0] nco_phase;
  reg pwr_valid;
  reg [4*32-1:0] pwr;
  reg [4*16-1:0] clip_count;
  reg srch_busy;
  reg srch_done;
  reg [`FI_NPEAK*`FI_PEAK_W-1:0] srch_peaks;
  reg est_valid;
  reg [`FI_EST_W-1:0] est;
  reg [15:0] cpml_sco;
  reg [`FI_PHASE_W-1:0] afc_word;
  reg [15:0] tim_err;
  reg pil_cfo_valid;
  reg [15:0] pil_cfo;
  reg fpt_valid;
  reg [`FI_EPOCH_W-1:0] pil_epoch;
  reg [`FI_NEPOCH-1:0] loops_held;
  reg [15:0] fpt_timing;
  reg page_start_valid;
  reg [`FI_PAGE_W-1:0] page_start_page;
  reg [`FI_SLOT_W-1:0] page_start_slot;
  reg [`FI_SYM_W-1:0] page_start_sym;
  reg [`FI_EPOCH_W-1:0] page_start_epoch;
  reg page_written_valid;
  reg [`FI_PAGE_W-1:0] page_written_page;
  reg page_drop_valid;
  reg [`FI_SLOT_W-1:0] page_drop_slot;
  reg [`FI_SYM_W-1:0] page_drop_sym;
  reg [`FI_EPOCH_W-1:0] page_drop_epoch;
  reg ssb_wi_ready;
  reg ssb_done_valid;
  reg [`FI_TAG_W-1:0] ssb_done_tag;
  reg ls_wi_ready;
  reg ls_done_valid;
  reg [`FI_TAG_W-1:0] ls_done_tag;
  reg [`FI_ENTRY_W-1:0] ls_done_entry;
  reg eq_wi_ready;
  reg eq_done_valid;
  reg [`FI_TAG_W-1:0] eq_done_tag;
  reg srch_rep_valid;
  reg [`FI_REP_W-1:0] srch_rep_data;
  reg lp_rep_valid;
  reg [`FI_REP_W-1:0] lp_rep_data;
  reg ssb_rep_valid;
  reg [`FI_REP_W-1:0] ssb_rep_data;
  reg ls_rep_valid;
  reg [`FI_REP_W-1:0] ls_rep_data;
  reg eq_rep_valid;
  reg [`FI_REP_W-1:0] eq_rep_data;

  wire s_axil_awready;
  wire s_axil_wready;
  wire s_axil_bvalid;
  wire [1:0] s_axil_bresp;
  wire s_axil_arready;
  wire s_axil_rvalid;
  wire [31:0] s_axil_rdata;
  wire [1:0] s_axil_rresp;
  wire irq_event;
  wire irq_error;
  wire m_meas_tvalid;
  wire [31:0] m_meas_tdata;
  wire m_meas_tlast;
  wire flush;
  wire cfg_scs;
  wire [`FI_FFT_LOG2_W-1:0] cfg_fft_log2;
  wire [`FI_PRB_W-1:0] cfg_n_prb;
  wire [`FI_BACKOFF_W-1:0] cfg_backoff;
  wire [15:0] cfg_afc_gain;
  wire [15:0] cfg_tim_gain;
  wire [1:0] cfg_loop_en;
  wire [`FI_PHASE_W-1:0] cfg_carrier_step;
  wire [5:0] cfg_cpml_win;
  wire [15:0] cfg_gate;
  wire [11:0] cfg_clip_thr;
  wire [4:0] cfg_pwr_log2win;
  wire [`FI_PHASE_W-1:0] cfg_ssb_mix;
  wire place_valid;
  wire [`FI_IDX_W-1:0] place_index;
  wire [`FI_SYM_W-1:0] place_sym;
  wire [`FI_SLOT_W-1:0] place_slot;
  wire [`FI_EPOCH_W-1:0] place_epoch;
  wire renum_valid;
  wire [`FI_SLOT_W-1:0] renum_slot;
  wire fw_nco_valid;
  wire [`FI_PHASE_W-1:0] fw_nco_word;
  wire tl_stop;
  wire srch_start;
  wire [23:0] srch_window;
  wire cpml_acq_start;
  wire [3:0] cpml_acq_log2n;
  wire [`FI_NPAGE-1:0] page_free;
  wire ssb_wi_valid;
  wire [`FI_SSBWI_W-1:0] ssb_wi;
  wire ls_wi_valid;
  wire [`FI_LSWI_W-1:0] ls_wi;
  wire eq_wi_valid;
  wire [`FI_EQWI_W-1:0] eq_wi;
  wire coef_valid;
  wire [`FI_COEF_ADDR_W-1:0] coef_addr;
  wire [`FI_COEF_DATA_W-1:0] coef_data;
  wire srch_rep_ready;
  wire lp_rep_ready;
  wire ssb_rep_ready;
  wire ls_rep_ready;
  wire eq_rep_ready;

  fi_ctrl dut (
      .aclk(aclk),
      .aresetn(aresetn),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_awaddr(s_axil_awaddr),
      .s_axil_awprot(s_axil_awprot),
      .s_axil_wvalid(s_axil_wvalid),
      .s_axil_wready(s_axil_wready),
      .s_axil_wdata(s_axil_wdata),
      .s_axil_wstrb(s_axil_wstrb),
      .s_axil_bvalid(s_axil_bvalid),
      .s_axil_bready(s_axil_bready),
      .s_axil_bresp(s_axil_bresp),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_araddr(s_axil_araddr),
      .s_axil_arprot(s_axil_arprot),
      .s_axil_rvalid(s_axil_rvalid),
      .s_axil_rready(s_axil_rready),
      .s_axil_rdata(s_axil_rdata),
      .s_axil_rresp(s_axil_rresp),
      .irq_event(irq_event),
      .irq_error(irq_error),
      .m_meas_tvalid(m_meas_tvalid),
      .m_meas_tready(m_meas_tready),
      .m_meas_tdata(m_meas_tdata),
      .m_meas_tlast(m_meas_tlast),
      .flush(flush),
      .ssb_idle(ssb_idle),
      .eq_idle(eq_idle),
      .cfg_scs(cfg_scs),
      .cfg_fft_log2(cfg_fft_log2),
      .cfg_n_prb(cfg_n_prb),
      .cfg_backoff(cfg_backoff),
      .cfg_afc_gain(cfg_afc_gain),
      .cfg_tim_gain(cfg_tim_gain),
      .cfg_loop_en(cfg_loop_en),
      .cfg_carrier_step(cfg_carrier_step),
      .cfg_cpml_win(cfg_cpml_win),
      .cfg_gate(cfg_gate),
      .cfg_clip_thr(cfg_clip_thr),
      .cfg_pwr_log2win(cfg_pwr_log2win),
      .cfg_ssb_mix(cfg_ssb_mix),
      .place_valid(place_valid),
      .place_index(place_index),
      .place_sym(place_sym),
      .place_slot(place_slot),
      .place_epoch(place_epoch),
      .renum_valid(renum_valid),
      .renum_slot(renum_slot),
      .fw_nco_valid(fw_nco_valid),
      .fw_nco_word(fw_nco_word),
      .tl_stop(tl_stop),
      .tl_valid(tl_valid),
      .tl_event(tl_event),
      .tl_boundary(tl_boundary),
      .tl_running(tl_running),
      .sv_index(sv_index),
      .lane_err(lane_err),
      .slip_count(slip_count),
      .insert_count(insert_count),
      .nco_phase(nco_phase),
      .pwr_valid(pwr_valid),
      .pwr(pwr),
      .clip_count(clip_count),
      .srch_start(srch_start),
      .srch_window(srch_window),
      .srch_busy(srch_busy),
      .srch_done(srch_done),
      .srch_peaks(srch_peaks),
      .est_valid(est_valid),
      .est(est),
      .cpml_sco(cpml_sco),
      .cpml_acq_start(cpml_acq_start),
      .cpml_acq_log2n(cpml_acq_log2n),
      .afc_word(afc_word),
      .tim_err(tim_err),
      .pil_cfo_valid(pil_cfo_valid),
      .pil_cfo(pil_cfo),
      .fpt_valid(fpt_valid),
      .pil_epoch(pil_epoch),
      .loops_held(loops_held),
      .fpt_timing(fpt_timing),
      .page_free(page_free),
      .page_start_valid(page_start_valid),
      .page_start_page(page_start_page),
      .page_start_slot(page_start_slot),
      .page_start_sym(page_start_sym),
      .page_start_epoch(page_start_epoch),
      .page_written_valid(page_written_valid),
      .page_written_page(page_written_page),
      .page_drop_valid(page_drop_valid),
      .page_drop_slot(page_drop_slot),
      .page_drop_sym(page_drop_sym),
      .page_drop_epoch(page_drop_epoch),
      .ssb_wi_valid(ssb_wi_valid),
      .ssb_wi_ready(ssb_wi_ready),
      .ssb_wi(ssb_wi),
      .ssb_done_valid(ssb_done_valid),
      .ssb_done_tag(ssb_done_tag),
      .ls_wi_valid(ls_wi_valid),
      .ls_wi_ready(ls_wi_ready),
      .ls_wi(ls_wi),
      .ls_done_valid(ls_done_valid),
      .ls_done_tag(ls_done_tag),
      .ls_done_entry(ls_done_entry),
      .eq_wi_valid(eq_wi_valid),
      .eq_wi_ready(eq_wi_ready),
      .eq_wi(eq_wi),
      .eq_done_valid(eq_done_valid),
      .eq_done_tag(eq_done_tag),
      .coef_valid(coef_valid),
      .coef_addr(coef_addr),
      .coef_data(coef_data),
      .srch_rep_valid(srch_rep_valid),
      .srch_rep_ready(srch_rep_ready),
      .srch_rep_data(srch_rep_data),
      .lp_rep_valid(lp_rep_valid),
      .lp_rep_ready(lp_rep_ready),
      .lp_rep_data(lp_rep_data),
      .ssb_rep_valid(ssb_rep_valid),
      .ssb_rep_ready(ssb_rep_ready),
      .ssb_rep_data(ssb_rep_data),
      .ls_rep_valid(ls_rep_valid),
      .ls_rep_ready(ls_rep_ready),
      .ls_rep_data(ls_rep_data),
      .eq_rep_valid(eq_rep_valid),
      .eq_rep_ready(eq_rep_ready),
      .eq_rep_data(eq_rep_data)
  );

  localparam CONFIG_W = 1 + `FI_FFT_LOG2_W + `FI_PRB_W + `FI_BACKOFF_W + 2 * `FI_PHASE_W + 101;

  // the 14 handshakes, the 10 request valids, page_free and the configuration fields;
  // srch_window and cpml_acq_log2n carry register fields, as cfg_* do
  wire [24+`FI_NPAGE+CONFIG_W-1:0] watched = {
    `include "tb_gate_ctrl.ports"
  };
  wire [7:0] low_in_reset = {
    s_axil_awready,
    s_axil_wready,
    s_axil_arready,
    s_axil_bvalid,
    s_axil_rvalid,
    m_meas_tvalid,
    irq_event,
    irq_error
  };

  task show_outputs;
    begin
      $display("  low_in_reset=%b page_free=%b", low_in_reset, page_free);
      $display("  watched=%b", watched);
    end
  endtask

  `include "fi_gate_run.vh"

  initial begin
    // every flop starts unknown, the valids are low, the readies and idle
    // flags high, and every data word stays unknown throughout
    s_axil_awvalid = 1'b0;
    s_axil_awaddr = 'bx;
    s_axil_awprot = 'bx;
    s_axil_wvalid = 1'b0;
    s_axil_wdata = 'bx;
    s_axil_wstrb = 'bx;
    s_axil_bready = 1'b1;
    s_axil_arvalid = 1'b0;
    s_axil_araddr = 'bx;
    s_axil_arprot = 'bx;
    s_axil_rready = 1'b1;
    m_meas_tready = 1'b1;
    ssb_idle = 1'b1;
    eq_idle = 1'b1;
    `FI_GATE_TL_IDLE
    tl_boundary = 1'b0;
    tl_running = 1'b0;
    sv_index = 'bx;
    lane_err = 1'b0;
    slip_count = 'bx;
    insert_count = 'bx;
    nco_phase = 'bx;
    pwr_valid = 1'b0;
    pwr = 'bx;
    clip_count = 'bx;
    srch_busy = 1'b0;
    srch_done = 1'b0;
    srch_peaks = 'bx;
    `FI_GATE_EST_IDLE
    cpml_sco = 'bx;
    afc_word = 'bx;
    tim_err  = 'bx;
    `FI_GATE_PILOT_EST_IDLE
    loops_held = {`FI_NEPOCH{1'b0}};
    page_start_valid = 1'b0;
    page_start_page = 'bx;
    page_start_slot = 'bx;
    page_start_sym = 'bx;
    page_start_epoch = 'bx;
    page_written_valid = 1'b0;
    page_written_page = 'bx;
    page_drop_valid = 1'b0;
    page_drop_slot = 'bx;
    page_drop_sym = 'bx;
    page_drop_epoch = 'bx;
    ssb_wi_ready = 1'b1;
    ssb_done_valid = 1'b0;
    ssb_done_tag = 'bx;
    ls_wi_ready = 1'b1;
    ls_done_valid = 1'b0;
    ls_done_tag = 'bx;
    ls_done_entry = 'bx;
    eq_wi_ready = 1'b1;
    eq_done_valid = 1'b0;
    eq_done_tag = 'bx;
    srch_rep_valid = 1'b0;
    srch_rep_data = 'bx;
    lp_rep_valid = 1'b0;
    lp_rep_data = 'bx;
    ssb_rep_valid = 1'b0;
    ssb_rep_data = 'bx;
    ls_rep_valid = 1'b0;
    ls_rep_data = 'bx;
    eq_rep_valid = 1'b0;
    eq_rep_data = 'bx;

    reset_and_check;
  end

endmodule
