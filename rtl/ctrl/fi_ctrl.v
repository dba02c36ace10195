`include "fi_defs.vh"

module fi_ctrl (
    input wire aclk,
    input wire aresetn,
    input wire s_axil_awvalid,
    output wire s_axil_awready,
    input wire [15:0] s_axil_awaddr,
    input wire [2:0] s_axil_awprot,
    input wire s_axil_wvalid,
    output wire s_axil_wready,
    input wire [31:0] s_axil_wdata,
    input wire [3:0] s_axil_wstrb,
    output wire s_axil_bvalid,
    input wire s_axil_bready,
    output wire [1:0] s_axil_bresp,
    input wire s_axil_arvalid,
    output wire s_axil_arready,
    input wire [15:0] s_axil_araddr,
    input wire [2:0] s_axil_arprot,
    output wire s_axil_rvalid,
    input wire s_axil_rready,
    output wire [31:0] s_axil_rdata,
    output wire [1:0] s_axil_rresp,
    output wire irq_event,
    output wire irq_error,
    output wire m_meas_tvalid,
    input wire m_meas_tready,
    output wire [31:0] m_meas_tdata,
    output wire m_meas_tlast,
    output wire flush,
    input wire ssb_idle,
    input wire eq_idle,
    output wire cfg_scs,
    output wire [`FI_FFT_LOG2_W-1:0] cfg_fft_log2,
    output wire [`FI_PRB_W-1:0] cfg_n_prb,
    output wire [`FI_BACKOFF_W-1:0] cfg_backoff,
    output wire [15:0] cfg_afc_gain,
    output wire [15:0] cfg_tim_gain,
    output wire [1:0] cfg_loop_en,
    output wire [`FI_PHASE_W-1:0] cfg_carrier_step,
    output wire [5:0] cfg_cpml_win,
    output wire [15:0] cfg_gate,
    output wire [11:0] cfg_clip_thr,
    output wire [4:0] cfg_pwr_log2win,
    output wire [`FI_PHASE_W-1:0] cfg_ssb_mix,
    output wire place_valid,
    output wire [`FI_IDX_W-1:0] place_index,
    output wire [`FI_SYM_W-1:0] place_sym,
    output wire [`FI_SLOT_W-1:0] place_slot,
    output wire [`FI_EPOCH_W-1:0] place_epoch,
    output wire renum_valid,
    output wire [`FI_SLOT_W-1:0] renum_slot,
    output wire fw_nco_valid,
    output wire [`FI_PHASE_W-1:0] fw_nco_word,
    output wire tl_stop,
    input wire tl_valid,
    input wire [`FI_TL_W-1:0] tl_event,
    input wire tl_boundary,
    input wire tl_running,
    input wire [`FI_IDX_W-1:0] sv_index,
    input wire lane_err,
    input wire [15:0] slip_count,
    input wire [15:0] insert_count,
    input wire [`FI_PHASE_W-1:0] nco_phase,
    input wire pwr_valid,
    input wire [4*32-1:0] pwr,
    input wire [4*16-1:0] clip_count,
    output wire srch_start,
    output wire [23:0] srch_window,
    input wire srch_busy,
    input wire srch_done,
    input wire [`FI_NPEAK*`FI_PEAK_W-1:0] srch_peaks,
    input wire est_valid,
    input wire [`FI_EST_W-1:0] est,
    input wire [15:0] cpml_sco,
    output wire cpml_acq_start,
    output wire [3:0] cpml_acq_log2n,
    input wire [`FI_PHASE_W-1:0] afc_word,
    input wire [15:0] tim_err,
    input wire pil_cfo_valid,
    input wire [15:0] pil_cfo,
    input wire fpt_valid,
    input wire [15:0] fpt_timing,
    input wire [`FI_EPOCH_W-1:0] pil_epoch,
    input wire [`FI_NEPOCH-1:0] loops_held,
    output wire [`FI_NPAGE-1:0] page_free,
    input wire page_start_valid,
    input wire [`FI_PAGE_W-1:0] page_start_page,
    input wire [`FI_SLOT_W-1:0] page_start_slot,
    input wire [`FI_SYM_W-1:0] page_start_sym,
    input wire [`FI_EPOCH_W-1:0] page_start_epoch,
    input wire page_written_valid,
    input wire [`FI_PAGE_W-1:0] page_written_page,
    input wire page_drop_valid,
    input wire [`FI_SLOT_W-1:0] page_drop_slot,
    input wire [`FI_SYM_W-1:0] page_drop_sym,
    input wire [`FI_EPOCH_W-1:0] page_drop_epoch,
    output wire ssb_wi_valid,
    input wire ssb_wi_ready,
    output wire [`FI_SSBWI_W-1:0] ssb_wi,
    input wire ssb_done_valid,
    input wire [`FI_TAG_W-1:0] ssb_done_tag,
    output wire ls_wi_valid,
    input wire ls_wi_ready,
    output wire [`FI_LSWI_W-1:0] ls_wi,
    input wire ls_done_valid,
    input wire [`FI_TAG_W-1:0] ls_done_tag,
    input wire [`FI_ENTRY_W-1:0] ls_done_entry,
    output wire eq_wi_valid,
    input wire eq_wi_ready,
    output wire [`FI_EQWI_W-1:0] eq_wi,
    input wire eq_done_valid,
    input wire [`FI_TAG_W-1:0] eq_done_tag,
    output wire coef_valid,
    output wire [`FI_COEF_ADDR_W-1:0] coef_addr,
    output wire [`FI_COEF_DATA_W-1:0] coef_data,
    input wire srch_rep_valid,
    output wire srch_rep_ready,
    input wire [`FI_REP_W-1:0] srch_rep_data,
    input wire lp_rep_valid,
    output wire lp_rep_ready,
    input wire [`FI_REP_W-1:0] lp_rep_data,
    input wire ssb_rep_valid,
    output wire ssb_rep_ready,
    input wire [`FI_REP_W-1:0] ssb_rep_data,
    input wire ls_rep_valid,
    output wire ls_rep_ready,
    input wire [`FI_REP_W-1:0] ls_rep_data,
    input wire eq_rep_valid,
    output wire eq_rep_ready,
    input wire [`FI_REP_W-1:0] eq_rep_data
);

  localparam NSRC = 6;

  // access protection is not checked, and the rest of the event is for other units
  wire unused_inputs = ^{s_axil_awprot, s_axil_arprot, tl_event[`FI_TL_NPRB_LSB-1:`FI_TL_SLOT_LSB+`FI_SLOT_W],
                         tl_event[`FI_TL_LOG2_LSB-1:0]};

  // placement hold
  wire place_hold;
  wire [`FI_EPOCH_W-1:0] epoch;

  // register access
  wire wr_valid;
  wire [15:0] wr_addr;
  wire [31:0] wr_data;
  wire wr_full;
  wire wr_done;
  wire wr_error;
  wire rd_valid;
  wire [15:0] rd_addr;
  wire [31:0] rd_data;
  wire rd_error;

  // commit
  wire [`FI_DESC_WORDS*32-1:0] desc;
  wire commit_valid;
  wire commit_done;
  wire commit_error;
  wire [4:0] commit_cause;
  wire [`FI_TAG_W-1:0] commit_tag;
  wire [4:0] check_cause;
  wire [`FI_TYPE_W-1:0] check_type;
  wire [`FI_SLOT_W-1:0] check_slot;
  wire [`FI_NSYM-1:0] check_need_ls;
  wire [`FI_NSYM-1:0] check_need_eq;
  wire [`FI_NSYM-1:0] check_need_ssb;
  wire [`FI_NSYM-1:0] check_need_hold;
  wire [`FI_SYM_W-1:0] check_first_sym;
  wire [`FI_MAX_RS*`FI_SYM_W-1:0] check_rs_sym;
  wire [2:0] check_rs_count;
  wire check_double;
  wire [1:0] check_tmode;
  wire check_extrap;
  wire [12:0] check_sc_end;
  wire load_valid;
  wire [`FI_TAG_W-1:0] load_tag;
  wire load_done;

  // job queue state
  wire hold_release_valid;
  wire [`FI_TAG_W-1:0] hold_release_tag;
  wire timeline_reset;
  wire [`FI_NJOB-1:0] hold_active;
  wire [`FI_NJOB-1:0] tag_busy;
  wire [2*`FI_NJOB-1:0] job_state;
  wire [`FI_NJOB-1:0] job_reserved;
  wire [`FI_NENTRY-1:0] entry_used;
  wire [4:0] queue_count;
  wire [2:0] entry_free_count;
  wire [4:0] page_free_count;
  wire job_end;
  wire job_failed;
  wire [4:0] retire_count;

  // work-item requests
  wire ls_req_valid;
  wire ls_req_ready;
  wire [`FI_TAG_W-1:0] ls_req_tag;
  wire [`FI_ENTRY_W-1:0] ls_req_entry;
  wire [`FI_PAGE_W-1:0] ls_req_page0;
  wire [`FI_PAGE_W-1:0] ls_req_page1;
  wire [`FI_SYM_W-1:0] ls_req_sym;
  wire [1:0] ls_req_rsidx;
  wire [`FI_TYPE_W-1:0] ls_req_type;
  wire eq_req_valid;
  wire eq_req_ready;
  wire [`FI_TAG_W-1:0] eq_req_tag;
  wire [`FI_PAGE_W-1:0] eq_req_page;
  wire eq_req_pvalid;
  wire [`FI_SYM_W-1:0] eq_req_sym;
  wire eq_req_last;
  wire eq_req_isrs;
  wire [2:0] eq_req_nent;
  wire [`FI_MAX_RS*`FI_ENTRY_W-1:0] eq_req_ent;
  wire [`FI_MAX_RS*`FI_SYM_W-1:0] eq_req_entsym;
  wire [`FI_MAX_RS-1:0] eq_req_entfail;
  wire ssb_req_valid;
  wire ssb_req_ready;
  wire [`FI_TAG_W-1:0] ssb_req_tag;
  wire [4*`FI_PAGE_W-1:0] ssb_req_pages;
  wire [`FI_SYM_W-1:0] ssb_req_first;
  wire [`FI_SLOT_W-1:0] ssb_req_slot;

  // records
  wire job_rep_valid;
  wire job_rep_ready;
  wire [`FI_REP_W-1:0] job_rep_data;
  wire [NSRC-1:0] src_ready;
  wire [1:0] meas_drop_count;
  wire cpml_capture;
  wire [31:0] cpml_count;
  wire [31:0] cpml_re;
  wire [31:0] cpml_im;
  wire [31:0] cpml_energy;
  wire err_drop_valid;
  wire [31:0] err_drop_info;
  wire err_commit_valid;
  wire [31:0] err_commit_info;
  wire err_lane_valid;
  wire err_arm_valid;
  wire err_bus_valid;
  wire [31:0] err_bus_info;
  wire [15:0] meas_limit;

  fi_ctrl_axil u_axil (
      .aclk          (aclk),
      .aresetn       (aresetn),
      .block         (flush),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_awaddr (s_axil_awaddr),
      .s_axil_wvalid (s_axil_wvalid),
      .s_axil_wready (s_axil_wready),
      .s_axil_wdata  (s_axil_wdata),
      .s_axil_wstrb  (s_axil_wstrb),
      .s_axil_bvalid (s_axil_bvalid),
      .s_axil_bready (s_axil_bready),
      .s_axil_bresp  (s_axil_bresp),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_araddr (s_axil_araddr),
      .s_axil_rvalid (s_axil_rvalid),
      .s_axil_rready (s_axil_rready),
      .s_axil_rdata  (s_axil_rdata),
      .s_axil_rresp  (s_axil_rresp),
      .wr_valid      (wr_valid),
      .wr_addr       (wr_addr),
      .wr_data       (wr_data),
      .wr_full       (wr_full),
      .wr_done       (wr_done),
      .wr_error      (wr_error),
      .rd_valid      (rd_valid),
      .rd_addr       (rd_addr),
      .rd_data       (rd_data),
      .rd_error      (rd_error)
  );

  fi_ctrl_regs u_regs (
      .aclk              (aclk),
      .aresetn           (aresetn),
      .wr_valid          (wr_valid),
      .wr_addr           (wr_addr),
      .wr_data           (wr_data),
      .wr_full           (wr_full),
      .wr_done           (wr_done),
      .wr_error          (wr_error),
      .rd_valid          (rd_valid),
      .rd_addr           (rd_addr),
      .rd_data           (rd_data),
      .rd_error          (rd_error),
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
      .place_hold        (place_hold),
      .renum_valid       (renum_valid),
      .renum_slot        (renum_slot),
      .fw_nco_valid      (fw_nco_valid),
      .fw_nco_word       (fw_nco_word),
      .tl_stop           (tl_stop),
      .srch_start        (srch_start),
      .srch_window       (srch_window),
      .cpml_acq_start    (cpml_acq_start),
      .cpml_acq_log2n    (cpml_acq_log2n),
      .coef_valid        (coef_valid),
      .coef_addr         (coef_addr),
      .coef_data         (coef_data),
      .tl_valid          (tl_valid),
      .tl_sym            (tl_event[`FI_TL_SYM_LSB+:`FI_SYM_W]),
      .tl_slot           (tl_event[`FI_TL_SLOT_LSB+:`FI_SLOT_W]),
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
      .srch_busy         (srch_busy),
      .srch_done         (srch_done),
      .srch_peaks        (srch_peaks),
      .est_valid         (est_valid),
      .est               (est),
      .cpml_sco          (cpml_sco),
      .afc_word          (afc_word),
      .tim_err           (tim_err),
      .pil_cfo_valid     (pil_cfo_valid),
      .pil_cfo           (pil_cfo),
      .fpt_valid         (fpt_valid),
      .fpt_timing        (fpt_timing),
      .page_drop_valid   (page_drop_valid),
      .page_drop_slot    (page_drop_slot),
      .page_drop_sym     (page_drop_sym),
      .desc              (desc),
      .commit_valid      (commit_valid),
      .commit_done       (commit_done),
      .commit_error      (commit_error),
      .commit_cause      (commit_cause),
      .commit_tag        (commit_tag),
      .hold_active       (hold_active),
      .hold_release_valid(hold_release_valid),
      .hold_release_tag  (hold_release_tag),
      .timeline_reset    (timeline_reset),
      .tag_busy          (tag_busy),
      .job_state         (job_state),
      .job_reserved      (job_reserved),
      .entry_used        (entry_used),
      .queue_count       (queue_count),
      .entry_free_count  (entry_free_count),
      .page_free         (page_free),
      .page_free_count   (page_free_count),
      .job_end           (job_end),
      .job_failed        (job_failed),
      .retire_count      (retire_count),
      .meas_drop_count   (meas_drop_count),
      .cpml_capture      (cpml_capture),
      .cpml_count        (cpml_count),
      .cpml_re           (cpml_re),
      .cpml_im           (cpml_im),
      .cpml_energy       (cpml_energy),
      .err_drop_valid    (err_drop_valid),
      .err_drop_info     (err_drop_info),
      .err_commit_valid  (err_commit_valid),
      .err_commit_info   (err_commit_info),
      .err_lane_valid    (err_lane_valid),
      .err_arm_valid     (err_arm_valid),
      .err_bus_valid     (err_bus_valid),
      .err_bus_info      (err_bus_info),
      .meas_limit        (meas_limit),
      .irq_event         (irq_event),
      .irq_error         (irq_error)
  );

  fi_ctrl_epoch u_epoch (
      .aclk            (aclk),
      .aresetn         (aresetn),
      .flush           (flush),
      .place_valid     (place_valid),
      .epoch           (epoch),
      .place_epoch     (place_epoch),
      .place_hold      (place_hold),
      .tl_valid        (tl_valid),
      .tl_epoch        (tl_event[`FI_TL_EPOCH_LSB+:`FI_EPOCH_W]),
      .page_start_valid(page_start_valid),
      .page_start_page (page_start_page),
      .page_start_epoch(page_start_epoch),
      .page_drop_valid (page_drop_valid),
      .page_drop_epoch (page_drop_epoch),
      .page_free       (page_free),
      .est_valid       (est_valid),
      .est_epoch       (est[`FI_EST_EPOCH_LSB+:`FI_EPOCH_W]),
      .pil_cfo_valid   (pil_cfo_valid),
      .fpt_valid       (fpt_valid),
      .pil_epoch       (pil_epoch),
      .loops_held      (loops_held)
  );

  fi_ctrl_check u_check (
      .aclk       (aclk),
      .aresetn    (aresetn),
      .desc       (desc[7*32-1:0]),
      .act_n_prb  (cfg_n_prb),
      .cause      (check_cause),
      .job_type   (check_type),
      .job_slot   (check_slot),
      .need_ls    (check_need_ls),
      .need_eq    (check_need_eq),
      .need_ssb   (check_need_ssb),
      .need_hold  (check_need_hold),
      .first_sym  (check_first_sym),
      .rs_sym     (check_rs_sym),
      .rs_count   (check_rs_count),
      .rs_double  (check_double),
      .time_mode  (check_tmode),
      .time_extrap(check_extrap),
      .sc_end     (check_sc_end)
  );

  fi_ctrl_jobs u_jobs (
      .aclk              (aclk),
      .aresetn           (aresetn),
      .flush             (flush),
      .commit_valid      (commit_valid),
      .check_cause       (check_cause),
      .check_type        (check_type),
      .check_slot        (check_slot),
      .check_need_ls     (check_need_ls),
      .check_need_eq     (check_need_eq),
      .check_need_ssb    (check_need_ssb),
      .check_need_hold   (check_need_hold),
      .check_first_sym   (check_first_sym),
      .check_rs_sym      (check_rs_sym),
      .check_rs_count    (check_rs_count),
      .check_double      (check_double),
      .check_tmode       (check_tmode),
      .check_extrap      (check_extrap),
      .check_sc_end      (check_sc_end),
      .act_scs           (cfg_scs),
      .act_fft_log2      (cfg_fft_log2),
      .commit_done       (commit_done),
      .commit_error      (commit_error),
      .commit_cause      (commit_cause),
      .commit_tag        (commit_tag),
      .load_valid        (load_valid),
      .load_tag          (load_tag),
      .load_done         (load_done),
      .hold_release_valid(hold_release_valid),
      .hold_release_tag  (hold_release_tag),
      .timeline_reset    (timeline_reset),
      .tl_valid          (tl_valid),
      .tl_scs            (tl_event[`FI_TL_SCS_LSB]),
      .tl_log2           (tl_event[`FI_TL_LOG2_LSB+:`FI_FFT_LOG2_W]),
      .tl_slot           (tl_event[`FI_TL_SLOT_LSB+:`FI_SLOT_W]),
      .tl_n_prb          (tl_event[`FI_TL_NPRB_LSB+:`FI_PRB_W]),
      .epoch             (epoch),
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
      .ssb_done_valid    (ssb_done_valid),
      .ssb_done_tag      (ssb_done_tag),
      .ls_done_valid     (ls_done_valid),
      .ls_done_tag       (ls_done_tag),
      .ls_done_entry     (ls_done_entry),
      .eq_done_valid     (eq_done_valid),
      .eq_done_tag       (eq_done_tag),
      .ls_req_valid      (ls_req_valid),
      .ls_req_ready      (ls_req_ready),
      .ls_req_tag        (ls_req_tag),
      .ls_req_entry      (ls_req_entry),
      .ls_req_page0      (ls_req_page0),
      .ls_req_page1      (ls_req_page1),
      .ls_req_sym        (ls_req_sym),
      .ls_req_rsidx      (ls_req_rsidx),
      .ls_req_type       (ls_req_type),
      .eq_req_valid      (eq_req_valid),
      .eq_req_ready      (eq_req_ready),
      .eq_req_tag        (eq_req_tag),
      .eq_req_page       (eq_req_page),
      .eq_req_pvalid     (eq_req_pvalid),
      .eq_req_sym        (eq_req_sym),
      .eq_req_last       (eq_req_last),
      .eq_req_isrs       (eq_req_isrs),
      .eq_req_nent       (eq_req_nent),
      .eq_req_ent        (eq_req_ent),
      .eq_req_entsym     (eq_req_entsym),
      .eq_req_entfail    (eq_req_entfail),
      .ssb_req_valid     (ssb_req_valid),
      .ssb_req_ready     (ssb_req_ready),
      .ssb_req_tag       (ssb_req_tag),
      .ssb_req_pages     (ssb_req_pages),
      .ssb_req_first     (ssb_req_first),
      .ssb_req_slot      (ssb_req_slot),
      .page_free         (page_free),
      .page_free_count   (page_free_count),
      .rep_valid         (job_rep_valid),
      .rep_ready         (job_rep_ready),
      .rep_data          (job_rep_data),
      .hold_active       (hold_active),
      .tag_busy          (tag_busy),
      .job_state         (job_state),
      .job_reserved      (job_reserved),
      .entry_used        (entry_used),
      .queue_count       (queue_count),
      .entry_free_count  (entry_free_count),
      .job_end           (job_end),
      .job_failed        (job_failed),
      .retire_count      (retire_count)
  );

  fi_ctrl_wi u_wi (
      .aclk          (aclk),
      .aresetn       (aresetn),
      .flush         (flush),
      .desc          (desc),
      .load_valid    (load_valid),
      .load_tag      (load_tag),
      .load_done     (load_done),
      .ls_req_valid  (ls_req_valid),
      .ls_req_ready  (ls_req_ready),
      .ls_req_tag    (ls_req_tag),
      .ls_req_entry  (ls_req_entry),
      .ls_req_page0  (ls_req_page0),
      .ls_req_page1  (ls_req_page1),
      .ls_req_sym    (ls_req_sym),
      .ls_req_rsidx  (ls_req_rsidx),
      .ls_req_type   (ls_req_type),
      .eq_req_valid  (eq_req_valid),
      .eq_req_ready  (eq_req_ready),
      .eq_req_tag    (eq_req_tag),
      .eq_req_page   (eq_req_page),
      .eq_req_pvalid (eq_req_pvalid),
      .eq_req_sym    (eq_req_sym),
      .eq_req_last   (eq_req_last),
      .eq_req_isrs   (eq_req_isrs),
      .eq_req_nent   (eq_req_nent),
      .eq_req_ent    (eq_req_ent),
      .eq_req_entsym (eq_req_entsym),
      .eq_req_entfail(eq_req_entfail),
      .ssb_req_valid (ssb_req_valid),
      .ssb_req_ready (ssb_req_ready),
      .ssb_req_tag   (ssb_req_tag),
      .ssb_req_pages (ssb_req_pages),
      .ssb_req_first (ssb_req_first),
      .ssb_req_slot  (ssb_req_slot),
      .ls_wi_valid   (ls_wi_valid),
      .ls_wi_ready   (ls_wi_ready),
      .ls_wi         (ls_wi),
      .eq_wi_valid   (eq_wi_valid),
      .eq_wi_ready   (eq_wi_ready),
      .eq_wi         (eq_wi),
      .ssb_wi_valid  (ssb_wi_valid),
      .ssb_wi_ready  (ssb_wi_ready),
      .ssb_wi        (ssb_wi)
  );

  fi_ctrl_meas #(
      .NSRC(NSRC)
  ) u_meas (
      .aclk(aclk),
      .aresetn(aresetn),
      .flush(flush),
      .src_valid({
        job_rep_valid, eq_rep_valid, ls_rep_valid, ssb_rep_valid, lp_rep_valid, srch_rep_valid
      }),
      .src_ready(src_ready),
      .src_data({job_rep_data, eq_rep_data, ls_rep_data, ssb_rep_data, lp_rep_data, srch_rep_data}),
      .err_drop_valid(err_drop_valid),
      .err_drop_info(err_drop_info),
      .err_commit_valid(err_commit_valid),
      .err_commit_info(err_commit_info),
      .err_lane_valid(err_lane_valid),
      .err_arm_valid(err_arm_valid),
      .err_bus_valid(err_bus_valid),
      .err_bus_info(err_bus_info),
      .keep_limit(meas_limit),
      .m_meas_tvalid(m_meas_tvalid),
      .m_meas_tready(m_meas_tready),
      .m_meas_tdata(m_meas_tdata),
      .m_meas_tlast(m_meas_tlast),
      .drop_count(meas_drop_count),
      .cpml_capture(cpml_capture),
      .cpml_count(cpml_count),
      .cpml_re(cpml_re),
      .cpml_im(cpml_im),
      .cpml_energy(cpml_energy)
  );

  assign srch_rep_ready = src_ready[0];
  assign lp_rep_ready   = src_ready[1];
  assign ssb_rep_ready  = src_ready[2];
  assign ls_rep_ready   = src_ready[3];
  assign eq_rep_ready   = src_ready[4];
  assign job_rep_ready  = src_ready[5];

endmodule
