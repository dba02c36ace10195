`include "fi_defs.vh"
`include "fi_chest_defs.vh"

module fi_irx (
    input wire aclk,
    input wire aresetn,

    input  wire        s_rx0_tvalid,
    output wire        s_rx0_tready,
    input  wire [31:0] s_rx0_tdata,
    input  wire        s_rx1_tvalid,
    output wire        s_rx1_tready,
    input  wire [31:0] s_rx1_tdata,
    input  wire        s_rx2_tvalid,
    output wire        s_rx2_tready,
    input  wire [31:0] s_rx2_tdata,
    input  wire        s_rx3_tvalid,
    output wire        s_rx3_tready,
    input  wire [31:0] s_rx3_tdata,

    input  wire        s_axil_awvalid,
    output wire        s_axil_awready,
    input  wire [15:0] s_axil_awaddr,
    input  wire [ 2:0] s_axil_awprot,
    input  wire        s_axil_wvalid,
    output wire        s_axil_wready,
    input  wire [31:0] s_axil_wdata,
    input  wire [ 3:0] s_axil_wstrb,
    output wire        s_axil_bvalid,
    input  wire        s_axil_bready,
    output wire [ 1:0] s_axil_bresp,
    input  wire        s_axil_arvalid,
    output wire        s_axil_arready,
    input  wire [15:0] s_axil_araddr,
    input  wire [ 2:0] s_axil_arprot,
    output wire        s_axil_rvalid,
    input  wire        s_axil_rready,
    output wire [31:0] s_axil_rdata,
    output wire [ 1:0] s_axil_rresp,

    output wire irq_event,
    output wire irq_error,

    output wire                      m_eq_tvalid,
    input  wire                      m_eq_tready,
    output wire [`FI_EQ_TDATA_W-1:0] m_eq_tdata,
    output wire [`FI_EQ_TUSER_W-1:0] m_eq_tuser,
    output wire                      m_eq_tlast,

    output wire                        m_pbch_tvalid,
    input  wire                        m_pbch_tready,
    output wire [`FI_PBCH_TDATA_W-1:0] m_pbch_tdata,
    output wire [`FI_PBCH_TUSER_W-1:0] m_pbch_tuser,
    output wire                        m_pbch_tlast,

    output wire        m_meas_tvalid,
    input  wire        m_meas_tready,
    output wire [31:0] m_meas_tdata,
    output wire        m_meas_tlast
);

  // datapath flush
  wire                            flush;
  wire                            ssb_idle;
  wire                            eq_idle;

  // active configuration
  wire                            cfg_scs;
  wire [      `FI_FFT_LOG2_W-1:0] cfg_fft_log2;
  wire [           `FI_PRB_W-1:0] cfg_n_prb;
  wire [       `FI_BACKOFF_W-1:0] cfg_backoff;
  wire [                    15:0] cfg_afc_gain;
  wire [                    15:0] cfg_tim_gain;
  wire [                     1:0] cfg_loop_en;
  wire [         `FI_PHASE_W-1:0] cfg_carrier_step;
  wire [                     5:0] cfg_cpml_win;
  wire [                    15:0] cfg_gate;
  wire [                    11:0] cfg_clip_thr;
  wire [                     4:0] cfg_pwr_log2win;
  wire [         `FI_PHASE_W-1:0] cfg_ssb_mix;

  // timeline commands
  wire                            place_valid;
  wire [           `FI_IDX_W-1:0] place_index;
  wire [           `FI_SYM_W-1:0] place_sym;
  wire [          `FI_SLOT_W-1:0] place_slot;
  wire [         `FI_EPOCH_W-1:0] place_epoch;
  wire                            renum_valid;
  wire [          `FI_SLOT_W-1:0] renum_slot;
  wire                            fw_nco_valid;
  wire [         `FI_PHASE_W-1:0] fw_nco_word;
  wire                            tl_stop;

  // timeline
  wire                            tl_valid;
  wire [            `FI_TL_W-1:0] tl_event;
  wire                            tl_boundary;
  wire                            tl_running;

  // ingress commands and status
  wire                            nco_valid;
  wire [         `FI_PHASE_W-1:0] nco_word;
  wire                            nco_immediate;
  wire [           `FI_IDX_W-1:0] nco_index;
  wire                            slip_valid;
  wire                            slip_insert;
  wire [           `FI_IDX_W-1:0] slip_index;
  wire                            lane_err;
  wire [                    15:0] slip_count;
  wire [                    15:0] insert_count;
  wire [         `FI_PHASE_W-1:0] nco_phase;
  wire                            pwr_valid;
  wire [                4*32-1:0] pwr;
  wire [                4*16-1:0] clip_count;
  wire                            clip_valid;
  wire [                     3:0] clip_flags;
  wire [           `FI_SYM_W-1:0] clip_sym;
  wire [          `FI_SLOT_W-1:0] clip_slot;

  // sample vectors
  wire                            sv_valid;
  wire [           `FI_VEC_W-1:0] sv_data;
  wire [           `FI_IDX_W-1:0] sv_index;

  // search
  wire                            srch_start;
  wire [                    23:0] srch_window;
  wire                            srch_busy;
  wire                            srch_done;
  wire [`FI_NPEAK*`FI_PEAK_W-1:0] srch_peaks;

  // cp ml estimates
  wire                            est_valid;
  wire [           `FI_EST_W-1:0] est;
  wire [                    15:0] cpml_sco;
  wire                            cpml_acq_start;
  wire [                     3:0] cpml_acq_log2n;
  wire                            acq_valid;
  wire [           `FI_ACQ_W-1:0] acq_data;

  // loops
  wire [         `FI_PHASE_W-1:0] afc_word;
  wire [                    15:0] tim_err;
  wire                            pil_cfo_valid;
  wire [                    15:0] pil_cfo;
  wire                            fpt_valid;
  wire [                    15:0] fpt_timing;
  wire [           `FI_SYM_W-1:0] pil_sym;
  wire [          `FI_SLOT_W-1:0] pil_slot;
  wire [           `FI_SYM_W-1:0] pil_first;
  wire [         `FI_EPOCH_W-1:0] pil_epoch;
  wire [          `FI_NEPOCH-1:0] loops_held;

  // page ring
  wire [           `FI_NPAGE-1:0] page_free;
  wire                            page_start_valid;
  wire [          `FI_PAGE_W-1:0] page_start_page;
  wire [          `FI_SLOT_W-1:0] page_start_slot;
  wire [           `FI_SYM_W-1:0] page_start_sym;
  wire [         `FI_EPOCH_W-1:0] page_start_epoch;
  wire                            page_written_valid;
  wire [          `FI_PAGE_W-1:0] page_written_page;
  wire                            page_drop_valid;
  wire [          `FI_SLOT_W-1:0] page_drop_slot;
  wire [           `FI_SYM_W-1:0] page_drop_sym;
  wire [         `FI_EPOCH_W-1:0] page_drop_epoch;
  wire                            fft_room;
  wire                            cpml_room;
  wire [ `FI_NPAGE*`FI_HDR_W-1:0] page_hdr;

  // page read ports
  wire                            ssb_rd_valid;
  wire                            ssb_rd_ready;
  wire [          `FI_PAGE_W-1:0] ssb_rd_page;
  wire [            `FI_SC_W-1:0] ssb_rd_addr;
  wire                            ssb_rd_rvalid;
  wire [     `FI_PAGE_WORD_W-1:0] ssb_rd_rdata;
  wire                            ls_rd_valid;
  wire                            ls_rd_ready;
  wire [          `FI_PAGE_W-1:0] ls_rd_page;
  wire [            `FI_SC_W-1:0] ls_rd_addr;
  wire                            ls_rd_rvalid;
  wire [     `FI_PAGE_WORD_W-1:0] ls_rd_rdata;
  wire                            eq_rd_valid;
  wire                            eq_rd_ready;
  wire [          `FI_PAGE_W-1:0] eq_rd_page;
  wire [            `FI_SC_W-1:0] eq_rd_addr;
  wire                            eq_rd_rvalid;
  wire [     `FI_PAGE_WORD_W-1:0] eq_rd_rdata;

  // work items
  wire                            ssb_wi_valid;
  wire                            ssb_wi_ready;
  wire [         `FI_SSBWI_W-1:0] ssb_wi;
  wire                            ssb_done_valid;
  wire [           `FI_TAG_W-1:0] ssb_done_tag;
  wire                            ls_wi_valid;
  wire                            ls_wi_ready;
  wire [          `FI_LSWI_W-1:0] ls_wi;
  wire                            ls_done_valid;
  wire [           `FI_TAG_W-1:0] ls_done_tag;
  wire [         `FI_ENTRY_W-1:0] ls_done_entry;
  wire                            eq_wi_valid;
  wire                            eq_wi_ready;
  wire [          `FI_EQWI_W-1:0] eq_wi;
  wire                            eq_done_valid;
  wire [           `FI_TAG_W-1:0] eq_done_tag;

  // coefficient loads
  wire                            coef_valid;
  wire [     `FI_COEF_ADDR_W-1:0] coef_addr;
  wire [     `FI_COEF_DATA_W-1:0] coef_data;

  // reports
  wire                            srch_rep_valid;
  wire                            srch_rep_ready;
  wire [           `FI_REP_W-1:0] srch_rep_data;
  wire                            lp_rep_valid;
  wire                            lp_rep_ready;
  wire [           `FI_REP_W-1:0] lp_rep_data;
  wire                            ssb_rep_valid;
  wire                            ssb_rep_ready;
  wire [           `FI_REP_W-1:0] ssb_rep_data;
  wire                            ls_rep_valid;
  wire                            ls_rep_ready;
  wire [           `FI_REP_W-1:0] ls_rep_data;
  wire                            eq_rep_valid;
  wire                            eq_rep_ready;
  wire [           `FI_REP_W-1:0] eq_rep_data;

  // pilots
  wire                            pil_setup_valid;
  wire                            pil_setup_ready;
  wire [       3*`FI_CINIT_W-1:0] pil_setup_cinit;
  wire [                    15:0] pil_setup_start;
  wire [                    15:0] pil_setup_pattern;
  wire [                    23:0] pil_setup_ports;
  wire [            `FI_SC_W-1:0] pil_setup_nsc;
  wire [           `FI_PIL_W-1:0] pil_data;
  wire                            pil_valid;
  wire                            pil_ready;

  // comb to frequency filter
  wire                            comb_valid;
  wire                            comb_ready;
  wire [`FI_NLINK*`FI_CPLX_W-1:0] comb_data;
  wire                            comb_first;
  wire [                    31:0] comb_ctrl;

  // filtered rows
  wire                            row_valid;
  wire [         `FI_ENTRY_W-1:0] row_entry;
  wire [            `FI_SC_W-1:0] row_sc;
  wire [`FI_NLINK*`FI_CPLX_W-1:0] row_h;
  wire                            row_last;
  wire                            row_ready;
  wire [        `FI_RSCALE_W-1:0] row_rscale;
  wire [`FI_NLAYER*`FI_EXP_W-1:0] row_exp;

  // bundle covariance
  wire                            cov_valid;
  wire [         `FI_ENTRY_W-1:0] cov_entry;
  wire [                     7:0] cov_bundle;
  wire [       `FI_COV_REC_W-1:0] cov_rec;

  // estimate reads
  wire                            ti_set_valid;
  wire                            ti_set_ready;
  wire [         `FI_TISET_W-1:0] ti_set;
  wire                            ti_rd_valid;
  wire                            ti_rd_ready;
  wire [            `FI_SC_W-1:0] ti_rd_sc;
  wire                            ti_rsp_valid;
  wire [`FI_NLINK*`FI_CPLX_W-1:0] ti_rsp_h;
  wire [`FI_NLAYER*`FI_EXP_W-1:0] ti_rsp_exp;
  wire [       `FI_COV_REC_W-1:0] ti_rsp_cov;
  wire                            ti_rsp_bstart;

  fi_ingress u_ingress (
      .aclk           (aclk),
      .aresetn        (aresetn),
      .flush          (flush),
      .s_rx0_tvalid   (s_rx0_tvalid),
      .s_rx0_tready   (s_rx0_tready),
      .s_rx0_tdata    (s_rx0_tdata),
      .s_rx1_tvalid   (s_rx1_tvalid),
      .s_rx1_tready   (s_rx1_tready),
      .s_rx1_tdata    (s_rx1_tdata),
      .s_rx2_tvalid   (s_rx2_tvalid),
      .s_rx2_tready   (s_rx2_tready),
      .s_rx2_tdata    (s_rx2_tdata),
      .s_rx3_tvalid   (s_rx3_tvalid),
      .s_rx3_tready   (s_rx3_tready),
      .s_rx3_tdata    (s_rx3_tdata),
      .nco_valid      (nco_valid),
      .nco_word       (nco_word),
      .nco_immediate  (nco_immediate),
      .nco_index      (nco_index),
      .slip_valid     (slip_valid),
      .slip_insert    (slip_insert),
      .slip_index     (slip_index),
      .tl_valid       (tl_valid),
      .tl_event       (tl_event),
      .cfg_clip_thr   (cfg_clip_thr),
      .cfg_pwr_log2win(cfg_pwr_log2win),
      .sv_valid       (sv_valid),
      .sv_data        (sv_data),
      .sv_index       (sv_index),
      .clip_valid     (clip_valid),
      .clip_flags     (clip_flags),
      .clip_sym       (clip_sym),
      .clip_slot      (clip_slot),
      .lane_err       (lane_err),
      .slip_count     (slip_count),
      .insert_count   (insert_count),
      .nco_phase      (nco_phase),
      .pwr_valid      (pwr_valid),
      .pwr            (pwr),
      .clip_count     (clip_count)
  );

  fi_search u_search (
      .aclk        (aclk),
      .aresetn     (aresetn),
      .flush       (flush),
      .sv_valid    (sv_valid),
      .sv_data     (sv_data),
      .sv_index    (sv_index),
      .cfg_scs     (cfg_scs),
      .cfg_fft_log2(cfg_fft_log2),
      .cfg_ssb_mix (cfg_ssb_mix),
      .srch_start  (srch_start),
      .srch_window (srch_window),
      .srch_busy   (srch_busy),
      .srch_done   (srch_done),
      .srch_peaks  (srch_peaks),
      .rep_valid   (srch_rep_valid),
      .rep_ready   (srch_rep_ready),
      .rep_data    (srch_rep_data)
  );

  fi_cpml u_cpml (
      .aclk        (aclk),
      .aresetn     (aresetn),
      .flush       (flush),
      .sv_valid    (sv_valid),
      .sv_data     (sv_data),
      .sv_index    (sv_index),
      .slip_valid  (slip_valid),
      .slip_insert (slip_insert),
      .tl_valid    (tl_valid),
      .tl_event    (tl_event),
      .cfg_cpml_win(cfg_cpml_win),
      .cfg_gate    (cfg_gate),
      .acq_start   (cpml_acq_start),
      .acq_log2n   (cpml_acq_log2n),
      .est_valid   (est_valid),
      .est         (est),
      .sco         (cpml_sco),
      .events_room (cpml_room),
      .acq_valid   (acq_valid),
      .acq_data    (acq_data)
  );

  fi_loops u_loops (
      .aclk            (aclk),
      .aresetn         (aresetn),
      .flush           (flush),
      .sv_valid        (sv_valid),
      .sv_index        (sv_index),
      .est_valid       (est_valid),
      .est             (est),
      .acq_valid       (acq_valid),
      .acq_data        (acq_data),
      .pil_cfo_valid   (pil_cfo_valid),
      .pil_cfo         (pil_cfo),
      .fpt_valid       (fpt_valid),
      .fpt_timing      (fpt_timing),
      .pil_sym         (pil_sym),
      .pil_slot        (pil_slot),
      .pil_first       (pil_first),
      .pil_epoch       (pil_epoch),
      .cfg_scs         (cfg_scs),
      .cfg_fft_log2    (cfg_fft_log2),
      .cfg_n_prb       (cfg_n_prb),
      .cfg_backoff     (cfg_backoff),
      .cfg_afc_gain    (cfg_afc_gain),
      .cfg_tim_gain    (cfg_tim_gain),
      .cfg_loop_en     (cfg_loop_en),
      .cfg_carrier_step(cfg_carrier_step),
      .place_valid     (place_valid),
      .place_index     (place_index),
      .place_sym       (place_sym),
      .place_slot      (place_slot),
      .renum_valid     (renum_valid),
      .renum_slot      (renum_slot),
      .fw_nco_valid    (fw_nco_valid),
      .fw_nco_word     (fw_nco_word),
      .tl_stop         (tl_stop),
      .events_room     (fft_room && cpml_room),
      .tl_valid        (tl_valid),
      .tl_event        (tl_event),
      .tl_boundary     (tl_boundary),
      .tl_running      (tl_running),
      .nco_valid       (nco_valid),
      .nco_word        (nco_word),
      .nco_immediate   (nco_immediate),
      .nco_index       (nco_index),
      .slip_valid      (slip_valid),
      .slip_insert     (slip_insert),
      .slip_index      (slip_index),
      .afc_word        (afc_word),
      .tim_err         (tim_err),
      .rep_valid       (lp_rep_valid),
      .rep_ready       (lp_rep_ready),
      .rep_data        (lp_rep_data),
      .held_epochs     (loops_held)
  );

  fi_fft u_fft (
      .aclk              (aclk),
      .aresetn           (aresetn),
      .flush             (flush),
      .sv_valid          (sv_valid),
      .sv_data           (sv_data),
      .sv_index          (sv_index),
      .tl_valid          (tl_valid),
      .tl_event          (tl_event),
      .clip_valid        (clip_valid),
      .clip_flags        (clip_flags),
      .clip_sym          (clip_sym),
      .clip_slot         (clip_slot),
      .page_free         (page_free),
      .page_start_valid  (page_start_valid),
      .page_start_page   (page_start_page),
      .page_start_slot   (page_start_slot),
      .page_start_sym    (page_start_sym),
      .page_start_epoch  (page_start_epoch),
      .page_written_valid(page_written_valid),
      .page_written_page (page_written_page),
      .page_drop_valid   (page_drop_valid),
      .page_drop_slot    (page_drop_slot),
      .page_drop_sym     (page_drop_sym),
      .page_drop_epoch   (page_drop_epoch),
      .events_room       (fft_room),
      .page_hdr          (page_hdr),
      .ssb_rd_valid      (ssb_rd_valid),
      .ssb_rd_ready      (ssb_rd_ready),
      .ssb_rd_page       (ssb_rd_page),
      .ssb_rd_addr       (ssb_rd_addr),
      .ssb_rd_rvalid     (ssb_rd_rvalid),
      .ssb_rd_rdata      (ssb_rd_rdata),
      .ls_rd_valid       (ls_rd_valid),
      .ls_rd_ready       (ls_rd_ready),
      .ls_rd_page        (ls_rd_page),
      .ls_rd_addr        (ls_rd_addr),
      .ls_rd_rvalid      (ls_rd_rvalid),
      .ls_rd_rdata       (ls_rd_rdata),
      .eq_rd_valid       (eq_rd_valid),
      .eq_rd_ready       (eq_rd_ready),
      .eq_rd_page        (eq_rd_page),
      .eq_rd_addr        (eq_rd_addr),
      .eq_rd_rvalid      (eq_rd_rvalid),
      .eq_rd_rdata       (eq_rd_rdata)
  );

  fi_ssb u_ssb (
      .aclk         (aclk),
      .aresetn      (aresetn),
      .flush        (flush),
      .idle         (ssb_idle),
      .wi_valid     (ssb_wi_valid),
      .wi_ready     (ssb_wi_ready),
      .wi           (ssb_wi),
      .done_valid   (ssb_done_valid),
      .done_tag     (ssb_done_tag),
      .rd_valid     (ssb_rd_valid),
      .rd_ready     (ssb_rd_ready),
      .rd_page      (ssb_rd_page),
      .rd_addr      (ssb_rd_addr),
      .rd_rvalid    (ssb_rd_rvalid),
      .rd_rdata     (ssb_rd_rdata),
      .page_hdr     (page_hdr),
      .m_pbch_tvalid(m_pbch_tvalid),
      .m_pbch_tready(m_pbch_tready),
      .m_pbch_tdata (m_pbch_tdata),
      .m_pbch_tuser (m_pbch_tuser),
      .m_pbch_tlast (m_pbch_tlast),
      .rep_valid    (ssb_rep_valid),
      .rep_ready    (ssb_rep_ready),
      .rep_data     (ssb_rep_data)
  );

  fi_pilot u_pilot (
      .aclk         (aclk),
      .aresetn      (aresetn),
      .flush        (flush),
      .setup_valid  (pil_setup_valid),
      .setup_ready  (pil_setup_ready),
      .setup_cinit  (pil_setup_cinit),
      .setup_start  (pil_setup_start),
      .setup_pattern(pil_setup_pattern),
      .setup_ports  (pil_setup_ports),
      .setup_nsc    (pil_setup_nsc),
      .pil_valid    (pil_valid),
      .pil_ready    (pil_ready),
      .pil_data     (pil_data)
  );

  fi_ls u_ls (
      .aclk             (aclk),
      .aresetn          (aresetn),
      .flush            (flush),
      .wi_valid         (ls_wi_valid),
      .wi_ready         (ls_wi_ready),
      .wi               (ls_wi),
      .done_valid       (ls_done_valid),
      .done_tag         (ls_done_tag),
      .done_entry       (ls_done_entry),
      .rd_valid         (ls_rd_valid),
      .rd_ready         (ls_rd_ready),
      .rd_page          (ls_rd_page),
      .rd_addr          (ls_rd_addr),
      .rd_rvalid        (ls_rd_rvalid),
      .rd_rdata         (ls_rd_rdata),
      .page_hdr         (page_hdr),
      .pil_setup_valid  (pil_setup_valid),
      .pil_setup_ready  (pil_setup_ready),
      .pil_setup_cinit  (pil_setup_cinit),
      .pil_setup_start  (pil_setup_start),
      .pil_setup_pattern(pil_setup_pattern),
      .pil_setup_ports  (pil_setup_ports),
      .pil_setup_nsc    (pil_setup_nsc),
      .pil_valid        (pil_valid),
      .pil_ready        (pil_ready),
      .pil_data         (pil_data),
      .comb_valid       (comb_valid),
      .comb_ready       (comb_ready),
      .comb_data        (comb_data),
      .comb_first       (comb_first),
      .comb_ctrl        (comb_ctrl),
      .row_valid        (row_valid),
      .row_ready        (row_ready),
      .row_sc           (row_sc),
      .row_h            (row_h),
      .row_last         (row_last),
      .row_rscale       (row_rscale),
      .cov_valid        (cov_valid),
      .cov_entry        (cov_entry),
      .cov_bundle       (cov_bundle),
      .cov_rec          (cov_rec),
      .pil_cfo_valid    (pil_cfo_valid),
      .pil_cfo          (pil_cfo),
      .fpt_valid        (fpt_valid),
      .fpt_timing       (fpt_timing),
      .pil_sym          (pil_sym),
      .pil_slot         (pil_slot),
      .pil_first        (pil_first),
      .pil_epoch        (pil_epoch),
      .place_valid      (place_valid),
      .place_epoch      (place_epoch),
      .rep_valid        (ls_rep_valid),
      .rep_ready        (ls_rep_ready),
      .rep_data         (ls_rep_data)
  );

  fi_finterp u_finterp (
      .aclk      (aclk),
      .aresetn   (aresetn),
      .flush     (flush),
      .coef_valid(coef_valid),
      .coef_addr (coef_addr),
      .coef_data (coef_data),
      .comb_valid(comb_valid),
      .comb_ready(comb_ready),
      .comb_data (comb_data),
      .comb_first(comb_first),
      .comb_ctrl (comb_ctrl),
      .row_valid (row_valid),
      .row_ready (row_ready),
      .row_entry (row_entry),
      .row_sc    (row_sc),
      .row_h     (row_h),
      .row_last  (row_last),
      .row_exp   (row_exp),
      .row_rscale(row_rscale)
  );

  fi_tinterp u_tinterp (
      .aclk         (aclk),
      .aresetn      (aresetn),
      .flush        (flush),
      .coef_valid   (coef_valid),
      .coef_addr    (coef_addr),
      .coef_data    (coef_data),
      .row_valid    (row_valid),
      .row_ready    (row_ready),
      .row_entry    (row_entry),
      .row_sc       (row_sc),
      .row_h        (row_h),
      .row_exp      (row_exp),
      .cov_valid    (cov_valid),
      .cov_entry    (cov_entry),
      .cov_bundle   (cov_bundle),
      .cov_rec      (cov_rec),
      .ti_set_valid (ti_set_valid),
      .ti_set_ready (ti_set_ready),
      .ti_set       (ti_set),
      .ti_rd_valid  (ti_rd_valid),
      .ti_rd_ready  (ti_rd_ready),
      .ti_rd_sc     (ti_rd_sc),
      .ti_rsp_valid (ti_rsp_valid),
      .ti_rsp_h     (ti_rsp_h),
      .ti_rsp_exp   (ti_rsp_exp),
      .ti_rsp_cov   (ti_rsp_cov),
      .ti_rsp_bstart(ti_rsp_bstart)
  );

  fi_eq u_eq (
      .aclk         (aclk),
      .aresetn      (aresetn),
      .flush        (flush),
      .idle         (eq_idle),
      .wi_valid     (eq_wi_valid),
      .wi_ready     (eq_wi_ready),
      .wi           (eq_wi),
      .done_valid   (eq_done_valid),
      .done_tag     (eq_done_tag),
      .rd_valid     (eq_rd_valid),
      .rd_ready     (eq_rd_ready),
      .rd_page      (eq_rd_page),
      .rd_addr      (eq_rd_addr),
      .rd_rvalid    (eq_rd_rvalid),
      .rd_rdata     (eq_rd_rdata),
      .page_hdr     (page_hdr),
      .ti_set_valid (ti_set_valid),
      .ti_set_ready (ti_set_ready),
      .ti_set       (ti_set),
      .ti_rd_valid  (ti_rd_valid),
      .ti_rd_ready  (ti_rd_ready),
      .ti_rd_sc     (ti_rd_sc),
      .ti_rsp_valid (ti_rsp_valid),
      .ti_rsp_h     (ti_rsp_h),
      .ti_rsp_exp   (ti_rsp_exp),
      .ti_rsp_cov   (ti_rsp_cov),
      .ti_rsp_bstart(ti_rsp_bstart),
      .m_eq_tvalid  (m_eq_tvalid),
      .m_eq_tready  (m_eq_tready),
      .m_eq_tdata   (m_eq_tdata),
      .m_eq_tuser   (m_eq_tuser),
      .m_eq_tlast   (m_eq_tlast),
      .rep_valid    (eq_rep_valid),
      .rep_ready    (eq_rep_ready),
      .rep_data     (eq_rep_data)
  );

  fi_ctrl u_ctrl (
      .aclk              (aclk),
      .aresetn           (aresetn),
      .s_axil_awvalid    (s_axil_awvalid),
      .s_axil_awready    (s_axil_awready),
      .s_axil_awaddr     (s_axil_awaddr),
      .s_axil_awprot     (s_axil_awprot),
      .s_axil_wvalid     (s_axil_wvalid),
      .s_axil_wready     (s_axil_wready),
      .s_axil_wdata      (s_axil_wdata),
      .s_axil_wstrb      (s_axil_wstrb),
      .s_axil_bvalid     (s_axil_bvalid),
      .s_axil_bready     (s_axil_bready),
      .s_axil_bresp      (s_axil_bresp),
      .s_axil_arvalid    (s_axil_arvalid),
      .s_axil_arready    (s_axil_arready),
      .s_axil_araddr     (s_axil_araddr),
      .s_axil_arprot     (s_axil_arprot),
      .s_axil_rvalid     (s_axil_rvalid),
      .s_axil_rready     (s_axil_rready),
      .s_axil_rdata      (s_axil_rdata),
      .s_axil_rresp      (s_axil_rresp),
      .irq_event         (irq_event),
      .irq_error         (irq_error),
      .m_meas_tvalid     (m_meas_tvalid),
      .m_meas_tready     (m_meas_tready),
      .m_meas_tdata      (m_meas_tdata),
      .m_meas_tlast      (m_meas_tlast),
      .flush             (flush),
      .ssb_idle          (ssb_idle),
      .eq_idle           (eq_idle),
      .cfg_scs           (cfg_scs),
      .cfg_fft_log2      (cfg_fft_log2),
      .cfg_n_prb         (cfg_n_prb),
      .cfg_backoff       (cfg_backoff),
      .cfg_afc_gain      (cfg_afc_gain),
      .cfg_tim_gain      (cfg_tim_gain),
      .cfg_loop_en       (cfg_loop_en),
      .cfg_carrier_step  (cfg_carrier_step),
      .cfg_cpml_win      (cfg_cpml_win),
      .cfg_gate          (cfg_gate),
      .cfg_clip_thr      (cfg_clip_thr),
      .cfg_pwr_log2win   (cfg_pwr_log2win),
      .cfg_ssb_mix       (cfg_ssb_mix),
      .place_valid       (place_valid),
      .place_index       (place_index),
      .place_sym         (place_sym),
      .place_slot        (place_slot),
      .place_epoch       (place_epoch),
      .renum_valid       (renum_valid),
      .renum_slot        (renum_slot),
      .fw_nco_valid      (fw_nco_valid),
      .fw_nco_word       (fw_nco_word),
      .tl_stop           (tl_stop),
      .tl_valid          (tl_valid),
      .tl_event          (tl_event),
      .tl_boundary       (tl_boundary),
      .tl_running        (tl_running),
      .sv_index          (sv_index),
      .lane_err          (lane_err),
      .slip_count        (slip_count),
      .insert_count      (insert_count),
      .nco_phase         (nco_phase),
      .pwr_valid         (pwr_valid),
      .pwr               (pwr),
      .clip_count        (clip_count),
      .srch_start        (srch_start),
      .srch_window       (srch_window),
      .srch_busy         (srch_busy),
      .srch_done         (srch_done),
      .srch_peaks        (srch_peaks),
      .est_valid         (est_valid),
      .est               (est),
      .cpml_sco          (cpml_sco),
      .cpml_acq_start    (cpml_acq_start),
      .cpml_acq_log2n    (cpml_acq_log2n),
      .pil_cfo_valid     (pil_cfo_valid),
      .pil_cfo           (pil_cfo),
      .fpt_valid         (fpt_valid),
      .fpt_timing        (fpt_timing),
      .pil_epoch         (pil_epoch),
      .loops_held        (loops_held),
      .afc_word          (afc_word),
      .tim_err           (tim_err),
      .page_free         (page_free),
      .page_start_valid  (page_start_valid),
      .page_start_page   (page_start_page),
      .page_start_slot   (page_start_slot),
      .page_start_sym    (page_start_sym),
      .page_start_epoch  (page_start_epoch),
      .page_written_valid(page_written_valid),
      .page_written_page (page_written_page),
      .page_drop_valid   (page_drop_valid),
      .page_drop_slot    (page_drop_slot),
      .page_drop_sym     (page_drop_sym),
      .page_drop_epoch   (page_drop_epoch),
      .ssb_wi_valid      (ssb_wi_valid),
      .ssb_wi_ready      (ssb_wi_ready),
      .ssb_wi            (ssb_wi),
      .ssb_done_valid    (ssb_done_valid),
      .ssb_done_tag      (ssb_done_tag),
      .ls_wi_valid       (ls_wi_valid),
      .ls_wi_ready       (ls_wi_ready),
      .ls_wi             (ls_wi),
      .ls_done_valid     (ls_done_valid),
      .ls_done_tag       (ls_done_tag),
      .ls_done_entry     (ls_done_entry),
      .eq_wi_valid       (eq_wi_valid),
      .eq_wi_ready       (eq_wi_ready),
      .eq_wi             (eq_wi),
      .eq_done_valid     (eq_done_valid),
      .eq_done_tag       (eq_done_tag),
      .coef_valid        (coef_valid),
      .coef_addr         (coef_addr),
      .coef_data         (coef_data),
      .srch_rep_valid    (srch_rep_valid),
      .srch_rep_ready    (srch_rep_ready),
      .srch_rep_data     (srch_rep_data),
      .lp_rep_valid      (lp_rep_valid),
      .lp_rep_ready      (lp_rep_ready),
      .lp_rep_data       (lp_rep_data),
      .ssb_rep_valid     (ssb_rep_valid),
      .ssb_rep_ready     (ssb_rep_ready),
      .ssb_rep_data      (ssb_rep_data),
      .ls_rep_valid      (ls_rep_valid),
      .ls_rep_ready      (ls_rep_ready),
      .ls_rep_data       (ls_rep_data),
      .eq_rep_valid      (eq_rep_valid),
      .eq_rep_ready      (eq_rep_ready),
      .eq_rep_data       (eq_rep_data)
  );

endmodule
