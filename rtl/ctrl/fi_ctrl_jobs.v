`include "fi_defs.vh"

module fi_ctrl_jobs (
    input wire aclk,
    input wire aresetn,
    input wire flush,

    // commit decision
    input  wire                            commit_valid,
    input  wire [                     4:0] check_cause,
    input  wire [          `FI_TYPE_W-1:0] check_type,
    input  wire [          `FI_SLOT_W-1:0] check_slot,
    input  wire [            `FI_NSYM-1:0] check_need_ls,
    input  wire [            `FI_NSYM-1:0] check_need_eq,
    input  wire [            `FI_NSYM-1:0] check_need_ssb,
    input  wire [            `FI_NSYM-1:0] check_need_hold,
    input  wire [           `FI_SYM_W-1:0] check_first_sym,
    input  wire [`FI_MAX_RS*`FI_SYM_W-1:0] check_rs_sym,
    input  wire [                     2:0] check_rs_count,
    input  wire                            check_double,
    input  wire [                     1:0] check_tmode,
    input  wire                            check_extrap,
    input  wire [                    12:0] check_sc_end,
    input  wire                            act_scs,
    input  wire [      `FI_FFT_LOG2_W-1:0] act_fft_log2,
    output wire                            commit_done,
    output wire                            commit_error,
    output wire [                     4:0] commit_cause,
    output wire [           `FI_TAG_W-1:0] commit_tag,

    // descriptor load
    output wire                 load_valid,
    output wire [`FI_TAG_W-1:0] load_tag,
    input  wire                 load_done,

    // hold release, checked by the register block against hold_active
    input wire                 hold_release_valid,
    input wire [`FI_TAG_W-1:0] hold_release_tag,

    // timeline and page events
    input wire                      timeline_reset,
    input wire                      tl_valid,
    input wire                      tl_scs,
    input wire [`FI_FFT_LOG2_W-1:0] tl_log2,
    input wire [    `FI_SLOT_W-1:0] tl_slot,
    input wire [     `FI_PRB_W-1:0] tl_n_prb,
    input wire [   `FI_EPOCH_W-1:0] epoch,
    input wire                      page_start_valid,
    input wire [    `FI_PAGE_W-1:0] page_start_page,
    input wire [    `FI_SLOT_W-1:0] page_start_slot,
    input wire [     `FI_SYM_W-1:0] page_start_sym,
    input wire [   `FI_EPOCH_W-1:0] page_start_epoch,
    input wire                      page_written_valid,
    input wire [    `FI_PAGE_W-1:0] page_written_page,
    input wire                      page_drop_valid,
    input wire [    `FI_SLOT_W-1:0] page_drop_slot,
    input wire [     `FI_SYM_W-1:0] page_drop_sym,
    input wire [   `FI_EPOCH_W-1:0] page_drop_epoch,

    // unit completions
    input wire                   ssb_done_valid,
    input wire [  `FI_TAG_W-1:0] ssb_done_tag,
    input wire                   ls_done_valid,
    input wire [  `FI_TAG_W-1:0] ls_done_tag,
    input wire [`FI_ENTRY_W-1:0] ls_done_entry,
    input wire                   eq_done_valid,
    input wire [  `FI_TAG_W-1:0] eq_done_tag,

    // work-item requests to the builder
    output wire                   ls_req_valid,
    input  wire                   ls_req_ready,
    output wire [  `FI_TAG_W-1:0] ls_req_tag,
    output wire [`FI_ENTRY_W-1:0] ls_req_entry,
    output wire [ `FI_PAGE_W-1:0] ls_req_page0,
    output wire [ `FI_PAGE_W-1:0] ls_req_page1,
    output wire [  `FI_SYM_W-1:0] ls_req_sym,
    output wire [            1:0] ls_req_rsidx,
    output wire [ `FI_TYPE_W-1:0] ls_req_type,

    output wire                              eq_req_valid,
    input  wire                              eq_req_ready,
    output wire [             `FI_TAG_W-1:0] eq_req_tag,
    output wire [            `FI_PAGE_W-1:0] eq_req_page,
    output wire                              eq_req_pvalid,
    output wire [             `FI_SYM_W-1:0] eq_req_sym,
    output wire                              eq_req_last,
    output wire                              eq_req_isrs,
    output wire [                       2:0] eq_req_nent,
    output wire [`FI_MAX_RS*`FI_ENTRY_W-1:0] eq_req_ent,
    output wire [  `FI_MAX_RS*`FI_SYM_W-1:0] eq_req_entsym,
    output wire [            `FI_MAX_RS-1:0] eq_req_entfail,

    output wire                    ssb_req_valid,
    input  wire                    ssb_req_ready,
    output wire [   `FI_TAG_W-1:0] ssb_req_tag,
    output wire [4*`FI_PAGE_W-1:0] ssb_req_pages,
    output wire [   `FI_SYM_W-1:0] ssb_req_first,
    output wire [  `FI_SLOT_W-1:0] ssb_req_slot,

    // page ownership
    output wire [`FI_NPAGE-1:0] page_free,
    output wire [          4:0] page_free_count,

    // job status records
    output wire                 rep_valid,
    input  wire                 rep_ready,
    output wire [`FI_REP_W-1:0] rep_data,

    // readback and events
    output wire [  `FI_NJOB-1:0] hold_active,
    output wire [  `FI_NJOB-1:0] tag_busy,
    output wire [2*`FI_NJOB-1:0] job_state,
    output wire [  `FI_NJOB-1:0] job_reserved,
    output wire [`FI_NENTRY-1:0] entry_used,
    output wire [           4:0] queue_count,
    output wire [           2:0] entry_free_count,
    output wire                  job_end,
    output wire                  job_failed,
    output wire [           4:0] retire_count
);

  localparam NJOB = `FI_NJOB;
  localparam NSYM = `FI_NSYM;
  localparam NPAGE = `FI_NPAGE;
  localparam MAX_RS = `FI_MAX_RS;
  localparam TAG_W = `FI_TAG_W;
  localparam SYM_W = `FI_SYM_W;
  localparam SLOT_W = `FI_SLOT_W;
  localparam PAGE_W = `FI_PAGE_W;
  localparam ENTRY_W = `FI_ENTRY_W;
  localparam TYPE_W = `FI_TYPE_W;
  localparam EPOCH_W = `FI_EPOCH_W;
  localparam CAUSE_W = 5;

  localparam [CAUSE_W-1:0] CAUSE_NONE = 5'd0;
  localparam [CAUSE_W-1:0] CAUSE_LATE = 5'd11;

  localparam [3:0] OUTCOME_DONE = 4'd0;
  localparam [3:0] OUTCOME_LATE = 4'd1;
  localparam [3:0] OUTCOME_UNFIT = 4'd2;
  localparam [3:0] OUTCOME_FLUSHED = 4'd3;
  localparam [3:0] OUTCOME_FAILED = 4'd4;


  // per-job state
  reg [NJOB-1:0] valid_reg;
  reg [NJOB-1:0] ending_reg;
  reg [3:0] outcome_reg[0:NJOB-1];
  reg [NJOB-1:0] loaded_reg;
  reg [TYPE_W-1:0] type_reg[0:NJOB-1];
  reg [SLOT_W-1:0] slot_reg[0:NJOB-1];
  reg [NSYM-1:0] need_ls_reg[0:NJOB-1];
  reg [NSYM-1:0] need_eq_reg[0:NJOB-1];
  reg [NSYM-1:0] need_ssb_reg[0:NJOB-1];
  reg [NSYM-1:0] need_hold_reg[0:NJOB-1];
  reg [SYM_W-1:0] first_reg[0:NJOB-1];
  reg [MAX_RS*SYM_W-1:0] rs_sym_reg[0:NJOB-1];
  reg [2:0] rs_count_reg[0:NJOB-1];
  reg [NJOB-1:0] double_reg;
  reg [1:0] tmode_reg[0:NJOB-1];
  reg [NJOB-1:0] extrap_reg;
  reg [12:0] sc_end_reg[0:NJOB-1];
  reg [NJOB-1:0] scs_reg;
  reg [`FI_FFT_LOG2_W-1:0] log2_reg[0:NJOB-1];
  reg [NJOB-1:0] started_reg;
  reg [NSYM-1:0] sym_started_reg[0:NJOB-1];
  reg [NSYM-1:0] sym_dropped_reg[0:NJOB-1];
  reg [NSYM*PAGE_W-1:0] sym_page_reg[0:NJOB-1];
  reg [NJOB-1:0] trig_reg;
  reg [NJOB-1:0] resv_reg;
  reg [MAX_RS*ENTRY_W-1:0] ent_id_reg[0:NJOB-1];
  reg [MAX_RS-1:0] ls_sent_reg[0:NJOB-1];
  reg [MAX_RS-1:0] ls_fin_reg[0:NJOB-1];
  reg [NSYM-1:0] eq_sent_reg[0:NJOB-1];
  reg [NSYM-1:0] eq_fin_reg[0:NJOB-1];
  reg [NSYM-1:0] data_fail_reg[0:NJOB-1];
  reg [2:0] rs_fail_reg[0:NJOB-1];
  reg [NJOB-1:0] ssb_sent_reg;
  reg [NJOB-1:0] commit_older_reg[0:NJOB-1];
  reg [NJOB-1:0] trig_older_reg[0:NJOB-1];
  reg order_pending_reg;
  reg [TAG_W-1:0] order_tag_reg;

  // timeline position of the latest started symbol
  reg last_valid_reg;
  reg [SLOT_W-1:0] last_slot_reg;
  reg [SYM_W-1:0] last_sym_reg;

  // commit result
  reg commit_done_reg;
  reg commit_error_reg;
  reg [CAUSE_W-1:0] commit_cause_reg;
  reg [TAG_W-1:0] commit_tag_reg;
  reg load_pending_reg;
  reg [TAG_W-1:0] load_tag_reg;

  // records and events
  reg job_end_reg;
  reg job_failed_reg;
  reg [4:0] retire_count_reg;

  integer j;
  integer k;
  integer i;

  // page table
  wire [NPAGE-1:0] page_written_flags;
  wire [NPAGE*`FI_RCNT_W-1:0] unused_page_count;
  wire [NPAGE-1:0] release_ls0;
  wire [NPAGE-1:0] release_ls1;
  wire [NPAGE-1:0] release_fail;
  wire [NPAGE-1:0] release_eq;
  wire [NPAGE-1:0] release_ssb;
  wire [NPAGE-1:0] release_hold;
  wire [2*NPAGE-1:0] commit_amount;
  reg [2*NPAGE-1:0] commit_amount_reg;
  wire [5:0] start_amount;

  fi_ctrl_pages u_pages (
      .aclk         (aclk),
      .aresetn      (aresetn),
      .flush        (flush),
      .start_valid  (page_start_valid && !flush),
      .start_page   (page_start_page),
      .start_amount (start_amount),
      .written_valid(page_written_valid && !flush),
      .written_page (page_written_page),
      .commit_amount(commit_amount_reg),
      .release_ls0  (release_ls0),
      .release_ls1  (release_ls1),
      .release_fail (release_fail),
      .release_eq   (release_eq),
      .release_ssb  (release_ssb),
      .release_hold (release_hold),
      .page_free    (page_free),
      .page_written (page_written_flags),
      .page_count   (unused_page_count),
      .free_count   (page_free_count)
  );

  // page event of this cycle
  // A page of an event that fi_fft held across a placement carries the old epoch. It is kept out
  // of matching and retiring, so its page gets no reader and is freed once written.
  wire [EPOCH_W-1:0] event_epoch = page_drop_valid ? page_drop_epoch : page_start_epoch;
  wire event_current = event_epoch == epoch;
  wire event_valid = (page_start_valid || page_drop_valid) && event_current && !flush;
  wire event_drop = page_drop_valid;
  wire [SLOT_W-1:0] event_slot = page_drop_valid ? page_drop_slot : page_start_slot;
  wire [SYM_W-1:0] event_sym = page_drop_valid ? page_drop_sym : page_start_sym;

  // per-job classification
  reg [NJOB-1:0] active;
  reg [NJOB-1:0] is_rs_job;
  reg [NJOB-1:0] is_ssb_job;
  reg [NJOB-1:0] is_hold_job;
  reg [NJOB-1:0] releasing;
  wire [NJOB-1:0] retire_late;
  wire [NJOB-1:0] retire_unfit;
  wire [NJOB-1:0] counted;
  wire [NJOB-1:0] trig_event;
  wire [NJOB*NSYM-1:0] written_next_bus;
  reg [NSYM-1:0] sym_written[0:NJOB-1];
  reg [NJOB*`FI_FFT_LOG2_W-1:0] log2_bus;
  reg [NJOB*13-1:0] sc_end_bus;

  always @(*) begin
    for (j = 0; j < NJOB; j = j + 1) begin
      releasing[j] = hold_release_valid && (hold_release_tag == j[TAG_W-1:0]);
      active[j] = valid_reg[j] && !ending_reg[j];
      is_rs_job[j] = (type_reg[j] == `FI_JOB_PDSCH) || (type_reg[j] == `FI_JOB_PDCCH) ||
          (type_reg[j] == `FI_JOB_TRS);
      is_ssb_job[j] = (type_reg[j] == `FI_JOB_SSB);
      is_hold_job[j] = (type_reg[j] == `FI_JOB_HOLD);
      log2_bus[`FI_FFT_LOG2_W*j+:`FI_FFT_LOG2_W] = log2_reg[j];
      sc_end_bus[13*j+:13] = sc_end_reg[j];
    end
  end

  // dispatcher
  wire [NJOB-1:0] order_pending_mask = {{(NJOB - 1) {1'b0}}, order_pending_reg} << order_tag_reg;
  wire [NJOB-1:0] trig_visible = trig_reg & ~order_pending_mask;
  wire unused_done_tag = ^eq_done_tag;
  wire grant;
  wire [TAG_W-1:0] grant_tag;
  wire [MAX_RS*ENTRY_W-1:0] grant_entries;
  wire fail_found;
  wire [TAG_W-1:0] fail_tag;
  wire [1:0] fail_rsidx;
  wire lost_found;
  wire [TAG_W-1:0] lost_tag;
  wire ls_take;
  wire eq_take;
  wire [SYM_W-1:0] eq_take_sym;
  wire eq_take_failed;
  wire ssb_take;
  wire eq_done_take;
  wire [TAG_W-1:0] head_done_tag;
  wire [SYM_W-1:0] head_done_sym;
  wire [PAGE_W-1:0] head_done_page;
  wire head_done_pvalid;
  wire [1:0] ls_done_rsidx;
  reg [NJOB*TYPE_W-1:0] type_bus;
  reg [NJOB*SLOT_W-1:0] slot_bus;
  reg [NJOB*SYM_W-1:0] first_bus;
  reg [NJOB*MAX_RS*SYM_W-1:0] rs_sym_bus;
  reg [NJOB*3-1:0] rs_count_bus;
  reg [NJOB*2-1:0] tmode_bus;
  reg [NJOB*NSYM-1:0] need_ls_bus;
  reg [NJOB*NSYM-1:0] need_eq_bus;
  reg [NJOB*NSYM-1:0] need_ssb_bus;
  reg [NJOB*NSYM-1:0] need_hold_bus;
  reg [NJOB*NSYM-1:0] started_bus;
  reg [NJOB*NSYM-1:0] dropped_bus;
  reg [NJOB*NSYM-1:0] written_bus;
  reg [NJOB*NSYM*PAGE_W-1:0] page_bus;
  reg [NJOB*NJOB-1:0] trig_older_bus;
  reg [NJOB*NJOB-1:0] commit_older_bus;
  reg [NJOB*MAX_RS*ENTRY_W-1:0] ent_id_bus;
  reg [NJOB*MAX_RS-1:0] ls_sent_bus;
  reg [NJOB*NSYM-1:0] eq_sent_bus;

  always @(*) begin
    for (j = 0; j < NJOB; j = j + 1) begin
      type_bus[TYPE_W*j+:TYPE_W] = type_reg[j];
      slot_bus[SLOT_W*j+:SLOT_W] = slot_reg[j];
      first_bus[SYM_W*j+:SYM_W] = first_reg[j];
      rs_sym_bus[MAX_RS*SYM_W*j+:MAX_RS*SYM_W] = rs_sym_reg[j];
      rs_count_bus[3*j+:3] = rs_count_reg[j];
      tmode_bus[2*j+:2] = tmode_reg[j];
      need_ls_bus[NSYM*j+:NSYM] = need_ls_reg[j];
      need_eq_bus[NSYM*j+:NSYM] = need_eq_reg[j];
      need_ssb_bus[NSYM*j+:NSYM] = need_ssb_reg[j];
      need_hold_bus[NSYM*j+:NSYM] = need_hold_reg[j];
      started_bus[NSYM*j+:NSYM] = sym_started_reg[j];
      dropped_bus[NSYM*j+:NSYM] = sym_dropped_reg[j];
      written_bus[NSYM*j+:NSYM] = sym_written[j];
      page_bus[NSYM*PAGE_W*j+:NSYM*PAGE_W] = sym_page_reg[j];
      trig_older_bus[NJOB*j+:NJOB] = trig_older_reg[j];
      commit_older_bus[NJOB*j+:NJOB] = commit_older_reg[j];
      ent_id_bus[MAX_RS*ENTRY_W*j+:MAX_RS*ENTRY_W] = ent_id_reg[j];
      ls_sent_bus[MAX_RS*j+:MAX_RS] = ls_sent_reg[j];
      eq_sent_bus[NSYM*j+:NSYM] = eq_sent_reg[j];
    end
  end

  // page and timeline events against every job
  fi_ctrl_events u_events (
      .aclk               (aclk),
      .aresetn            (aresetn),
      .flush              (flush),
      .event_valid        (event_valid),
      .event_drop         (event_drop),
      .start_slot         (page_start_slot),
      .start_sym          (page_start_sym),
      .drop_slot          (page_drop_slot),
      .drop_sym           (page_drop_sym),
      .page_written_valid (page_written_valid),
      .page_written_page  (page_written_page),
      .page_written_flags (page_written_flags),
      .tl_valid           (tl_valid),
      .tl_scs             (tl_scs),
      .tl_log2            (tl_log2),
      .tl_slot            (tl_slot),
      .tl_n_prb           (tl_n_prb),
      .job_active         (active),
      .job_rs             (is_rs_job),
      .job_hold           (is_hold_job),
      .job_releasing      (releasing),
      .job_started        (started_reg),
      .job_trig           (trig_reg),
      .job_scs            (scs_reg),
      .job_log2_bus       (log2_bus),
      .job_sc_end_bus     (sc_end_bus),
      .job_slot_bus       (slot_bus),
      .job_first_bus      (first_bus),
      .job_rs_sym_bus     (rs_sym_bus),
      .job_need_ls_bus    (need_ls_bus),
      .job_need_eq_bus    (need_eq_bus),
      .job_need_ssb_bus   (need_ssb_bus),
      .job_need_hold_bus  (need_hold_bus),
      .job_sym_started_bus(started_bus),
      .job_dropped_bus    (dropped_bus),
      .job_page_bus       (page_bus),
      .retire_late        (retire_late),
      .retire_unfit       (retire_unfit),
      .counted            (counted),
      .trig_event         (trig_event),
      .written_next_bus   (written_next_bus),
      .start_amount       (start_amount)
  );

  fi_ctrl_dispatch u_dispatch (
      .aclk                (aclk),
      .aresetn             (aresetn),
      .flush               (flush),
      .job_active          (active),
      .job_ssb             (is_ssb_job),
      .job_trig            (trig_visible),
      .job_resv            (resv_reg),
      .job_loaded          (loaded_reg),
      .job_double          (double_reg),
      .job_extrap          (extrap_reg),
      .job_ssb_sent        (ssb_sent_reg),
      .job_type_bus        (type_bus),
      .job_slot_bus        (slot_bus),
      .job_first_bus       (first_bus),
      .job_rs_sym_bus      (rs_sym_bus),
      .job_rs_count_bus    (rs_count_bus),
      .job_tmode_bus       (tmode_bus),
      .job_need_ls_bus     (need_ls_bus),
      .job_need_eq_bus     (need_eq_bus),
      .job_need_ssb_bus    (need_ssb_bus),
      .job_started_bus     (started_bus),
      .job_dropped_bus     (dropped_bus),
      .job_written_bus     (written_bus),
      .job_page_bus        (page_bus),
      .job_trig_older_bus  (trig_older_bus),
      .job_commit_older_bus(commit_older_bus),
      .job_ent_id_bus      (ent_id_bus),
      .job_ls_sent_bus     (ls_sent_bus),
      .job_eq_sent_bus     (eq_sent_bus),
      .ls_done_valid       (ls_done_valid && !flush),
      .ls_done_entry       (ls_done_entry),
      .ls_done_rsidx       (ls_done_rsidx),
      .eq_done_valid       (eq_done_valid),
      .grant               (grant),
      .grant_tag           (grant_tag),
      .grant_entries       (grant_entries),
      .fail_found          (fail_found),
      .fail_tag            (fail_tag),
      .fail_rsidx          (fail_rsidx),
      .lost_found          (lost_found),
      .lost_tag            (lost_tag),
      .ls_take             (ls_take),
      .eq_take             (eq_take),
      .eq_take_sym         (eq_take_sym),
      .eq_take_failed      (eq_take_failed),
      .ssb_take            (ssb_take),
      .eq_done_take        (eq_done_take),
      .head_done_tag       (head_done_tag),
      .head_done_sym       (head_done_sym),
      .head_done_page      (head_done_page),
      .head_done_pvalid    (head_done_pvalid),
      .ls_req_valid        (ls_req_valid),
      .ls_req_ready        (ls_req_ready),
      .ls_req_tag          (ls_req_tag),
      .ls_req_entry        (ls_req_entry),
      .ls_req_page0        (ls_req_page0),
      .ls_req_page1        (ls_req_page1),
      .ls_req_sym          (ls_req_sym),
      .ls_req_rsidx        (ls_req_rsidx),
      .ls_req_type         (ls_req_type),
      .eq_req_valid        (eq_req_valid),
      .eq_req_ready        (eq_req_ready),
      .eq_req_tag          (eq_req_tag),
      .eq_req_page         (eq_req_page),
      .eq_req_pvalid       (eq_req_pvalid),
      .eq_req_sym          (eq_req_sym),
      .eq_req_last         (eq_req_last),
      .eq_req_isrs         (eq_req_isrs),
      .eq_req_nent         (eq_req_nent),
      .eq_req_ent          (eq_req_ent),
      .eq_req_entsym       (eq_req_entsym),
      .eq_req_entfail      (eq_req_entfail),
      .ssb_req_valid       (ssb_req_valid),
      .ssb_req_ready       (ssb_req_ready),
      .ssb_req_tag         (ssb_req_tag),
      .ssb_req_pages       (ssb_req_pages),
      .ssb_req_first       (ssb_req_first),
      .ssb_req_slot        (ssb_req_slot),
      .entry_used          (entry_used),
      .entry_free_count    (entry_free_count)
  );

  // commit decision
  wire accept;
  wire [TAG_W-1:0] new_tag;
  wire [CAUSE_W-1:0] decision_cause;
  wire [NSYM-1:0] new_started;
  wire [NSYM-1:0] new_dropped;
  wire [NSYM*PAGE_W-1:0] new_page_map;
  wire new_trig;
  reg [NJOB-1:0] hold_open;

  always @(*) begin
    for (j = 0; j < NJOB; j = j + 1) begin
      // a hold retiring late in this cycle claims nothing for the commit decided with it
      hold_open[j] = active[j] && is_hold_job[j] && !releasing[j] && !retire_late[j];
    end
  end

  fi_ctrl_commit u_commit (
      .flush             (flush),
      .commit_valid      (commit_valid),
      .check_cause       (check_cause),
      .check_slot        (check_slot),
      .check_need_ls     (check_need_ls),
      .check_need_eq     (check_need_eq),
      .check_need_ssb    (check_need_ssb),
      .check_need_hold   (check_need_hold),
      .check_first_rs    (check_rs_sym[SYM_W-1:0]),
      .tag_valid         (valid_reg),
      .hold_open         (hold_open),
      .job_slot_bus      (slot_bus),
      .job_need_hold_bus (need_hold_bus),
      .job_started_bus   (started_bus),
      .job_dropped_bus   (dropped_bus),
      .job_page_bus      (page_bus),
      .last_valid        (last_valid_reg),
      .last_slot         (last_slot_reg),
      .last_sym          (last_sym_reg),
      .event_valid       (event_valid),
      .event_drop        (event_drop),
      .start_slot        (page_start_slot),
      .start_sym         (page_start_sym),
      .drop_slot         (page_drop_slot),
      .drop_sym          (page_drop_sym),
      .page_start_page   (page_start_page),
      .page_written_flags(page_written_flags),
      .page_written_valid(page_written_valid && !flush),
      .page_written_page (page_written_page),
      .accept            (accept),
      .new_tag           (new_tag),
      .decision_cause    (decision_cause),
      .new_started       (new_started),
      .new_dropped       (new_dropped),
      .new_page_map      (new_page_map),
      .new_trig          (new_trig),
      .commit_amount     (commit_amount)
  );

  // job ends
  reg [  NJOB-1:0] finish_done;
  reg [  NJOB-1:0] ls_full_mask_ok;
  reg [MAX_RS-1:0] rs_full;

  always @(*) begin
    for (j = 0; j < NJOB; j = j + 1) begin
      rs_full = {MAX_RS{1'b0}};
      for (i = 0; i < MAX_RS; i = i + 1) begin
        rs_full[i] = (i < rs_count_reg[j]);
      end
      ls_full_mask_ok[j] = (ls_fin_reg[j] == rs_full);
      finish_done[j] = active[j] && is_rs_job[j] && resv_reg[j] && ls_full_mask_ok[j] &&
          (eq_fin_reg[j] == need_eq_reg[j]);
    end
  end

  // record selection
  wire rec_found;
  wire [TAG_W-1:0] rec_tag;
  wire [`FI_REP_W-1:0] rec_data;
  wire rec_failed;
  reg [NJOB*4-1:0] outcome_bus;
  reg [NJOB*3-1:0] rs_fail_bus;
  reg [NJOB*NSYM-1:0] data_fail_bus;

  always @(*) begin
    for (j = 0; j < NJOB; j = j + 1) begin
      outcome_bus[4*j+:4] = outcome_reg[j];
      rs_fail_bus[3*j+:3] = rs_fail_reg[j];
      data_fail_bus[NSYM*j+:NSYM] = data_fail_reg[j];
    end
  end

  fi_ctrl_record u_record (
      .job_valid        (valid_reg),
      .job_ending       (ending_reg),
      .job_outcome_bus  (outcome_bus),
      .job_type_bus     (type_bus),
      .job_slot_bus     (slot_bus),
      .job_rs_fail_bus  (rs_fail_bus),
      .job_data_fail_bus(data_fail_bus),
      .job_dropped_bus  (dropped_bus),
      .found            (rec_found),
      .tag              (rec_tag),
      .data             (rec_data),
      .failed           (rec_failed)
  );

  wire rec_take = rec_found && !flush && rep_ready;

  // page releases of this cycle
  fi_ctrl_release u_release (
      .flush             (flush),
      .job_double        (double_reg),
      .job_rs_sym_bus    (rs_sym_bus),
      .job_need_ssb_bus  (need_ssb_bus),
      .job_need_hold_bus (need_hold_bus),
      .job_started_bus   (started_bus),
      .job_dropped_bus   (dropped_bus),
      .job_page_bus      (page_bus),
      .ls_done_valid     (ls_done_valid),
      .ls_done_tag       (ls_done_tag),
      .ls_done_rsidx     (ls_done_rsidx),
      .fail_found        (fail_found),
      .fail_tag          (fail_tag),
      .fail_rsidx        (fail_rsidx),
      .eq_done_take      (eq_done_take),
      .head_done_pvalid  (head_done_pvalid),
      .head_done_page    (head_done_page),
      .ssb_done_valid    (ssb_done_valid),
      .ssb_done_tag      (ssb_done_tag),
      .lost_found        (lost_found),
      .lost_tag          (lost_tag),
      .hold_release_valid(hold_release_valid),
      .hold_release_tag  (hold_release_tag),
      .release_ls0       (release_ls0),
      .release_ls1       (release_ls1),
      .release_fail      (release_fail),
      .release_eq        (release_eq),
      .release_ssb       (release_ssb),
      .release_hold      (release_hold)
  );

  reg [4:0] retire_total;

  always @(*) begin
    retire_total = 5'd0;
    for (j = 0; j < NJOB; j = j + 1) begin
      retire_total = retire_total + {4'd0, retire_late[j] || retire_unfit[j]};
    end
  end

  // state update
  always @(posedge aclk) begin
    if (!aresetn) begin
      valid_reg <= {NJOB{1'b0}};
      ending_reg <= {NJOB{1'b0}};
      loaded_reg <= {NJOB{1'b0}};
      double_reg <= {NJOB{1'b0}};
      extrap_reg <= {NJOB{1'b0}};
      scs_reg <= {NJOB{1'b0}};
      started_reg <= {NJOB{1'b0}};
      trig_reg <= {NJOB{1'b0}};
      resv_reg <= {NJOB{1'b0}};
      ssb_sent_reg <= {NJOB{1'b0}};
      for (j = 0; j < NJOB; j = j + 1) begin
        outcome_reg[j] <= OUTCOME_DONE;
        type_reg[j] <= {TYPE_W{1'b0}};
        slot_reg[j] <= {SLOT_W{1'b0}};
        need_ls_reg[j] <= {NSYM{1'b0}};
        need_eq_reg[j] <= {NSYM{1'b0}};
        need_ssb_reg[j] <= {NSYM{1'b0}};
        need_hold_reg[j] <= {NSYM{1'b0}};
        first_reg[j] <= {SYM_W{1'b0}};
        rs_sym_reg[j] <= {(MAX_RS * SYM_W) {1'b0}};
        rs_count_reg[j] <= 3'd0;
        tmode_reg[j] <= 2'd0;
        sc_end_reg[j] <= 13'd0;
        log2_reg[j] <= {`FI_FFT_LOG2_W{1'b0}};
        sym_started_reg[j] <= {NSYM{1'b0}};
        sym_dropped_reg[j] <= {NSYM{1'b0}};
        sym_page_reg[j] <= {(NSYM * PAGE_W) {1'b0}};
        ent_id_reg[j] <= {(MAX_RS * ENTRY_W) {1'b0}};
        ls_sent_reg[j] <= {MAX_RS{1'b0}};
        ls_fin_reg[j] <= {MAX_RS{1'b0}};
        eq_sent_reg[j] <= {NSYM{1'b0}};
        eq_fin_reg[j] <= {NSYM{1'b0}};
        data_fail_reg[j] <= {NSYM{1'b0}};
        rs_fail_reg[j] <= 3'd0;
        commit_older_reg[j] <= {NJOB{1'b0}};
        trig_older_reg[j] <= {NJOB{1'b0}};
      end
    end else begin
      // page start or drop
      for (j = 0; j < NJOB; j = j + 1) begin
        if (counted[j]) begin
          started_reg[j] <= 1'b1;
          sym_started_reg[j][event_sym] <= 1'b1;
          if (event_drop) begin
            sym_dropped_reg[j][event_sym] <= 1'b1;
          end else begin
            sym_page_reg[j][PAGE_W*event_sym+:PAGE_W] <= page_start_page;
          end
        end
      end

      // A job triggered at its commit takes its place in the trigger order in the next cycle,
      // behind every job triggered so far. This keeps the commit decision out of the age
      // matrix update, and dispatch does not see the job until its row is written.
      if (order_pending_reg) begin
        for (k = 0; k < NJOB; k = k + 1) begin
          trig_older_reg[k][order_tag_reg] <= trig_reg[k] && (k[TAG_W-1:0] != order_tag_reg);
        end
        trig_older_reg[order_tag_reg] <= {NJOB{1'b0}};
      end

      // reservation triggers, younger than every earlier trigger
      for (j = 0; j < NJOB; j = j + 1) begin
        if (trig_event[j]) begin
          trig_reg[j] <= 1'b1;
          for (k = 0; k < NJOB; k = k + 1) begin
            if (trig_event[k]) begin
              trig_older_reg[k][j] <= commit_older_reg[k][j];
            end else begin
              trig_older_reg[k][j] <= trig_reg[k];
              trig_older_reg[j][k] <= 1'b0;
            end
          end
        end
      end

      // reservation grant
      if (grant) begin
        resv_reg[grant_tag] <= 1'b1;
        for (i = 0; i < MAX_RS; i = i + 1) begin
          ent_id_reg[grant_tag][ENTRY_W*i+:ENTRY_W] <= grant_entries[ENTRY_W*i+:ENTRY_W];
        end
      end

      // dispatch bookkeeping
      if (ls_take) begin
        ls_sent_reg[ls_req_tag][ls_req_rsidx] <= 1'b1;
      end
      if (fail_found && !flush) begin
        ls_sent_reg[fail_tag][fail_rsidx] <= 1'b1;
        ls_fin_reg[fail_tag][fail_rsidx]  <= 1'b1;
        rs_fail_reg[fail_tag]             <= rs_fail_reg[fail_tag] + 3'd1;
      end
      if (ls_done_valid && !flush) begin
        ls_fin_reg[ls_done_tag][ls_done_rsidx] <= 1'b1;
      end
      if (eq_take) begin
        eq_sent_reg[eq_req_tag][eq_take_sym] <= 1'b1;
        if (eq_take_failed) begin
          data_fail_reg[eq_req_tag][eq_take_sym] <= 1'b1;
        end
      end
      if (eq_done_take) begin
        eq_fin_reg[head_done_tag][head_done_sym] <= 1'b1;
      end
      if (ssb_take) begin
        ssb_sent_reg[ssb_req_tag] <= 1'b1;
      end
      if (lost_found && !flush) begin
        ssb_sent_reg[lost_tag] <= 1'b1;
      end
      if (load_done) begin
        loaded_reg[load_tag_reg] <= 1'b1;
      end

      // job ends
      for (j = 0; j < NJOB; j = j + 1) begin
        if (active[j]) begin
          if (flush) begin
            ending_reg[j]  <= 1'b1;
            outcome_reg[j] <= OUTCOME_FLUSHED;
          end else if (retire_late[j]) begin
            ending_reg[j]  <= 1'b1;
            outcome_reg[j] <= OUTCOME_LATE;
          end else if (retire_unfit[j]) begin
            ending_reg[j]  <= 1'b1;
            outcome_reg[j] <= OUTCOME_UNFIT;
          end else if (finish_done[j] || releasing[j] ||
                       (ssb_done_valid && (ssb_done_tag == j[TAG_W-1:0]))) begin
            ending_reg[j]  <= 1'b1;
            outcome_reg[j] <= OUTCOME_DONE;
          end else if (lost_found && (lost_tag == j[TAG_W-1:0])) begin
            ending_reg[j]  <= 1'b1;
            outcome_reg[j] <= OUTCOME_FAILED;
          end
        end
      end
      if (rec_take) begin
        valid_reg[rec_tag]  <= 1'b0;
        ending_reg[rec_tag] <= 1'b0;
      end

      // flush clears the dispatch state of every job
      if (flush) begin
        trig_reg <= {NJOB{1'b0}};
        resv_reg <= {NJOB{1'b0}};
      end

      // commit
      if (accept) begin
        valid_reg[new_tag] <= 1'b1;
        ending_reg[new_tag] <= 1'b0;
        outcome_reg[new_tag] <= OUTCOME_DONE;
        loaded_reg[new_tag] <= 1'b0;
        type_reg[new_tag] <= check_type;
        slot_reg[new_tag] <= check_slot;
        need_ls_reg[new_tag] <= check_need_ls;
        need_eq_reg[new_tag] <= check_need_eq;
        need_ssb_reg[new_tag] <= check_need_ssb;
        need_hold_reg[new_tag] <= check_need_hold;
        first_reg[new_tag] <= check_first_sym;
        rs_sym_reg[new_tag] <= check_rs_sym;
        rs_count_reg[new_tag] <= check_rs_count;
        double_reg[new_tag] <= check_double;
        tmode_reg[new_tag] <= check_tmode;
        extrap_reg[new_tag] <= check_extrap;
        sc_end_reg[new_tag] <= check_sc_end;
        scs_reg[new_tag] <= act_scs;
        log2_reg[new_tag] <= act_fft_log2;
        started_reg[new_tag] <= (new_started != {NSYM{1'b0}});
        sym_started_reg[new_tag] <= new_started;
        sym_dropped_reg[new_tag] <= new_dropped;
        sym_page_reg[new_tag] <= new_page_map;
        trig_reg[new_tag] <= new_trig;
        resv_reg[new_tag] <= 1'b0;
        ls_sent_reg[new_tag] <= {MAX_RS{1'b0}};
        ls_fin_reg[new_tag] <= {MAX_RS{1'b0}};
        eq_sent_reg[new_tag] <= {NSYM{1'b0}};
        eq_fin_reg[new_tag] <= {NSYM{1'b0}};
        data_fail_reg[new_tag] <= {NSYM{1'b0}};
        rs_fail_reg[new_tag] <= 3'd0;
        ssb_sent_reg[new_tag] <= 1'b0;
        for (k = 0; k < NJOB; k = k + 1) begin
          commit_older_reg[k][new_tag] <= valid_reg[k];
        end
        commit_older_reg[new_tag] <= {NJOB{1'b0}};
      end
    end
  end

  // timeline position of the latest started symbol
  always @(posedge aclk) begin
    if (!aresetn || flush) begin
      last_valid_reg <= 1'b0;
      last_slot_reg  <= {SLOT_W{1'b0}};
      last_sym_reg   <= {SYM_W{1'b0}};
    end else if (timeline_reset) begin
      last_valid_reg <= 1'b0;
    end else if (event_valid) begin
      last_valid_reg <= 1'b1;
      last_slot_reg  <= event_slot;
      last_sym_reg   <= event_sym;
    end
  end

  // written view of every job symbol and the late-commit reader counts, one cycle behind;
  // the page counts see a late commit a cycle after its decision, which is safe because
  // every page it adds to is held or still being written in that cycle
  always @(posedge aclk) begin
    if (!aresetn || flush) begin
      commit_amount_reg <= {(2 * NPAGE) {1'b0}};
      for (j = 0; j < NJOB; j = j + 1) begin
        sym_written[j] <= {NSYM{1'b0}};
      end
    end else begin
      commit_amount_reg <= commit_amount;
      for (j = 0; j < NJOB; j = j + 1) begin
        sym_written[j] <= written_next_bus[NSYM*j+:NSYM];
      end
    end
  end

  // commit-time trigger waiting for its place in the trigger order
  always @(posedge aclk) begin
    if (!aresetn || flush) begin
      order_pending_reg <= 1'b0;
      order_tag_reg     <= {TAG_W{1'b0}};
    end else begin
      order_pending_reg <= accept && new_trig;
      order_tag_reg     <= new_tag;
    end
  end

  // commit response, load and events
  always @(posedge aclk) begin
    if (!aresetn) begin
      commit_done_reg  <= 1'b0;
      commit_error_reg <= 1'b0;
      commit_cause_reg <= CAUSE_NONE;
      commit_tag_reg   <= {TAG_W{1'b0}};
      load_pending_reg <= 1'b0;
      load_tag_reg     <= {TAG_W{1'b0}};
      job_end_reg      <= 1'b0;
      job_failed_reg   <= 1'b0;
      retire_count_reg <= 5'd0;
    end else begin
      commit_done_reg  <= 1'b0;
      commit_error_reg <= 1'b0;
      if (commit_valid && !accept) begin
        commit_done_reg  <= 1'b1;
        commit_error_reg <= 1'b1;
        commit_cause_reg <= flush ? CAUSE_LATE : decision_cause;
      end
      if (accept) begin
        commit_tag_reg   <= new_tag;
        load_pending_reg <= 1'b1;
        load_tag_reg     <= new_tag;
      end
      if (load_done) begin
        load_pending_reg <= 1'b0;
        commit_done_reg  <= 1'b1;
      end
      job_end_reg      <= rec_take;
      job_failed_reg   <= rec_take && rec_failed;
      retire_count_reg <= retire_total;
    end
  end

  assign commit_done = commit_done_reg;
  assign commit_error = commit_error_reg;
  assign commit_cause = commit_cause_reg;
  assign commit_tag = commit_tag_reg;
  assign load_valid = load_pending_reg;
  assign load_tag = load_tag_reg;

  assign rep_valid = rec_found && !flush;
  assign rep_data = rec_data;

  // readback
  reg [NJOB-1:0] hold_active_comb;
  reg [2*NJOB-1:0] job_state_comb;
  reg [4:0] queue_count_comb;

  always @(*) begin
    queue_count_comb = 5'd0;
    for (j = 0; j < NJOB; j = j + 1) begin
      hold_active_comb[j] = active[j] && is_hold_job[j];
      if (!valid_reg[j]) begin
        job_state_comb[2*j+:2] = 2'd0;
      end else if (ending_reg[j]) begin
        job_state_comb[2*j+:2] = 2'd3;
      end else if (started_reg[j]) begin
        job_state_comb[2*j+:2] = 2'd2;
      end else begin
        job_state_comb[2*j+:2] = 2'd1;
      end
      queue_count_comb = queue_count_comb + {4'd0, valid_reg[j]};
    end
  end

  assign hold_active = hold_active_comb;
  assign tag_busy = valid_reg;
  assign job_state = job_state_comb;
  assign job_reserved = resv_reg & valid_reg;
  assign queue_count = queue_count_comb;
  assign job_end = job_end_reg;
  assign job_failed = job_failed_reg;
  assign retire_count = retire_count_reg;

endmodule
