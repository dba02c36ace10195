module fi_ctrl_jobs_formal (
    input logic aclk,
    input logic aresetn,
    input logic flush,

    // firmware
    input logic                            commit_req,
    input logic [                     4:0] check_cause,
    input logic [          `FI_TYPE_W-1:0] check_type,
    input logic [          `FI_SLOT_W-1:0] check_slot,
    input logic [            `FI_NSYM-1:0] check_need_eq,
    input logic [`FI_MAX_RS*`FI_SYM_W-1:0] check_rs_sym,
    input logic [                     2:0] check_rs_count,
    input logic                            check_double,
    input logic [           `FI_SYM_W-1:0] check_ssb_first,
    input logic [            `FI_NSYM-1:0] check_hold_mask,
    input logic [                     1:0] check_tmode,
    input logic                            check_extrap,
    input logic [                    12:0] check_sc_end,
    input logic                            cfg_scs,
    input logic [      `FI_FFT_LOG2_W-1:0] cfg_fft_log2,
    input logic                            hold_req,
    input logic [           `FI_TAG_W-1:0] hold_tag,
    input logic                            place,
    input logic                            load_finish,
    input logic                            rep_ready,

    // timeline and fi_fft
    input logic                      tl_pulse,
    input logic                      tl_scs,
    input logic [`FI_FFT_LOG2_W-1:0] tl_log2,
    input logic [     `FI_PRB_W-1:0] tl_n_prb,
    input logic                      window,
    input logic                      miss,
    input logic [   `FI_EPOCH_W-1:0] window_epoch,
    input logic [                3:0] settle,
    input logic [    `FI_NEPOCH-1:0] loops_held,
    input logic [    `FI_SLOT_W-1:0] start_slot,
    input logic [     `FI_SYM_W-1:0] start_sym,
    input logic                      write_finish,

    // reader units
    input logic ls_accept,
    input logic ls_finish,
    input logic eq_accept,
    input logic eq_finish,
    input logic ssb_accept,
    input logic ssb_finish
);

  localparam int NJOB = `FI_NJOB;
  localparam int NSYM = `FI_NSYM;
  localparam int NPAGE = `FI_NPAGE;
  localparam int MAX_RS = `FI_MAX_RS;
  localparam int TAG_W = `FI_TAG_W;
  localparam int SYM_W = `FI_SYM_W;
  localparam int SLOT_W = `FI_SLOT_W;
  localparam int PAGE_W = `FI_PAGE_W;
  localparam int ENTRY_W = `FI_ENTRY_W;
  localparam int TYPE_W = `FI_TYPE_W;
  localparam int RCNT_W = `FI_RCNT_W;
  localparam int EPOCH_W = `FI_EPOCH_W;
  localparam int FFT_DEPTH = 2;
  localparam int UNIT_DEPTH = 2;
  localparam int RECORD_WAIT = NJOB;
  localparam int GRANT_WAIT = 4;

  localparam logic [3:0] OUTCOME_DONE = 4'd0;

  // reset in the first cycle
  logic first = 1'b1;
  logic live = 1'b0;

  always @(posedge aclk) begin
    first <= 1'b0;
    live  <= aresetn;
  end

  always @(*) begin
    if (first) assume (!aresetn);
  end

  logic run;

  assign run = aresetn && !flush;

  // one commit outstanding, as in the register block
  logic commit_pending_reg;
  logic commit_valid;
  logic commit_done;
  logic commit_error;

  assign commit_valid = commit_req && !commit_pending_reg;

  always @(posedge aclk) begin
    if (!aresetn) begin
      commit_pending_reg <= 1'b0;
    end else if (commit_valid) begin
      commit_pending_reg <= 1'b1;
    end else if (commit_done) begin
      commit_pending_reg <= 1'b0;
    end
  end

  // configuration is constant for the run
  logic scs_reg;
  logic [`FI_FFT_LOG2_W-1:0] log2_reg;

  always @(posedge aclk) begin
    scs_reg  <= cfg_scs;
    log2_reg <= cfg_fft_log2;
  end

  always @(*) begin
    if (!first) assume (cfg_scs == scs_reg && cfg_fft_log2 == log2_reg);
  end

  // descriptors as fi_ctrl_check passes them
  logic check_rs_job;
  logic check_data_job;
  logic [NSYM-1:0] check_need_ls;
  logic [NSYM-1:0] check_need_ssb;
  logic [NSYM-1:0] check_need_hold;
  logic [NSYM-1:0] check_need_all;
  logic [SYM_W-1:0] check_first_sym;
  logic [SYM_W-1:0] rs_position[MAX_RS];

  assign check_rs_job = check_type == `FI_JOB_PDSCH || check_type == `FI_JOB_PDCCH ||
      check_type == `FI_JOB_TRS;
  assign check_data_job = check_type == `FI_JOB_PDSCH || check_type == `FI_JOB_PDCCH;

  always @(*) begin
    check_need_ls = '0;
    for (int i = 0; i < MAX_RS; i++) begin
      rs_position[i] = check_rs_sym[SYM_W*i+:SYM_W];
      if (check_rs_job && i < check_rs_count) begin
        check_need_ls[rs_position[i]] = 1'b1;
        if (check_double) check_need_ls[rs_position[i]+1'b1] = 1'b1;
      end
    end
    check_need_ssb  = (check_type == `FI_JOB_SSB) ? (NSYM'(4'hf) << check_ssb_first) : '0;
    check_need_hold = (check_type == `FI_JOB_HOLD) ? check_hold_mask : '0;
    check_need_all  = check_need_ls | check_need_eq | check_need_ssb | check_need_hold;
    check_first_sym = '0;
    for (int l = NSYM - 1; l >= 0; l--) begin
      if (check_need_all[l]) check_first_sym = SYM_W'(l);
    end
  end

  always @(*) begin
    if (commit_valid && check_cause == '0) begin
      assume (check_type <= `FI_JOB_HOLD && check_tmode != 2'd3 && check_rs_count <= MAX_RS);
      if (check_rs_job) begin
        assume (check_rs_count != '0);
        for (int i = 0; i < MAX_RS; i++) begin
          if (i < check_rs_count) begin
            assume (int'(rs_position[i]) + int'(check_double) < NSYM);
            if (i > 0) assume (rs_position[i] > rs_position[i-1] + SYM_W'(check_double));
          end else begin
            assume (rs_position[i] == '0);
          end
        end
      end
      if (check_data_job)
        assume (check_need_eq != '0);
        else assume (check_need_eq == '0);
      if (check_type != `FI_JOB_PDSCH) assume (!check_double || !check_rs_job);
      if (check_type == `FI_JOB_SSB) assume (int'(check_ssb_first) + 4 <= NSYM);
      if (check_type == `FI_JOB_HOLD) assume (check_hold_mask != '0);
    end
  end

  // timeline position and fi_fft windows
  logic pos_valid_reg;
  logic [SLOT_W-1:0] pos_slot_reg;
  logic [SYM_W-1:0] pos_sym_reg;
  logic [SLOT_W-1:0] next_slot;
  logic [SYM_W-1:0] next_sym;

  always @(*) begin
    if (!pos_valid_reg) begin
      next_slot = start_slot;
      next_sym  = start_sym;
    end else if (pos_sym_reg == SYM_W'(NSYM - 1)) begin
      next_slot = pos_slot_reg + 1'b1;
      next_sym  = '0;
    end else begin
      next_slot = pos_slot_reg;
      next_sym  = pos_sym_reg + 1'b1;
    end
  end

  logic [NPAGE-1:0] page_free;
  logic any_free;
  logic [PAGE_W-1:0] lowest_free;

  always @(*) begin
    any_free = 1'b0;
    lowest_free = '0;
    for (int p = NPAGE - 1; p >= 0; p--) begin
      if (page_free[p]) begin
        any_free = 1'b1;
        lowest_free = PAGE_W'(p);
      end
    end
  end

  // pages being transformed, written in the order they started
  logic [1:0] fft_count_reg;
  logic [PAGE_W-1:0] fft_page_reg[FFT_DEPTH];
  logic window_fire;
  logic page_start_valid;
  logic page_drop_valid;
  logic page_written_valid;
  logic [PAGE_W-1:0] page_written_page;

  assign window_fire = window && run && fft_count_reg < 2'(FFT_DEPTH);
  assign page_start_valid = window_fire && any_free && !miss;
  assign page_drop_valid = window_fire && (!any_free || miss);
  assign page_written_valid = write_finish && run && fft_count_reg != '0;
  assign page_written_page = fft_page_reg[0];

  always @(posedge aclk) begin
    if (!aresetn || flush) begin
      fft_count_reg <= '0;
      pos_valid_reg <= 1'b0;
    end else begin
      if (place) begin
        pos_valid_reg <= 1'b0;
      end else if (window_fire) begin
        pos_valid_reg <= 1'b1;
        pos_slot_reg  <= next_slot;
        pos_sym_reg   <= next_sym;
      end
      if (page_written_valid) begin
        fft_page_reg[0] <= fft_page_reg[1];
      end
      if (page_start_valid) begin
        fft_page_reg[fft_count_reg-2'(page_written_valid)] <= lowest_free;
      end
      fft_count_reg <= fft_count_reg + 2'(page_start_valid) - 2'(page_written_valid);
    end
  end

  // Placement epochs: a placement advances the epoch, and events of earlier placements that
  // fi_fft still holds may start or drop pages after it, in event order. An earlier epoch stays
  // live until the environment settles it or a window of a later epoch passes, and a placement
  // is taken only when neither a live event, a page in use nor the fi_loops report of its loop
  // inputs carries the epoch it would reuse. The report is free.
  logic [EPOCH_W-1:0] epoch_reg;
  logic [EPOCH_W-1:0] kept_reg;
  logic [3:0] live_reg;
  logic [EPOCH_W-1:0] current;
  logic [EPOCH_W-1:0] page_epoch_reg[NPAGE];
  logic reuse_busy;

  assign current = epoch_reg;

  always @(*) begin
    reuse_busy = live_reg[epoch_reg+1'b1] || loops_held[epoch_reg+1'b1];
    for (int p = 0; p < NPAGE; p++) begin
      if (!page_free[p] && page_epoch_reg[p] == epoch_reg + 1'b1) reuse_busy = 1'b1;
    end
  end

  always @(posedge aclk) begin
    if (!aresetn || flush) begin
      epoch_reg <= '0;
      kept_reg  <= '0;
      live_reg  <= '0;
    end else begin
      if (tl_pulse) kept_reg <= epoch_reg;
      for (int e = 0; e < 4; e++) begin
        if (settle[e] || (window_fire && EPOCH_W'(epoch_reg - EPOCH_W'(e)) >
                                    EPOCH_W'(epoch_reg - window_epoch))) begin
          live_reg[e] <= 1'b0;
        end
      end
      if (place) begin
        epoch_reg <= epoch_reg + 1'b1;
        live_reg[epoch_reg] <= 1'b1;
      end
    end
  end

  // placement with jobs in the queue needs a flush first
  always @(*) begin
    assume (start_sym < NSYM);
    if (!flush) begin
      assume (!place || ((dut.valid_reg & ~dut.ending_reg) == '0 && !commit_pending_reg &&
                         !commit_req && !reuse_busy));
    end
    // a page of the current placement follows its event
    if (window_epoch == epoch_reg) assume (kept_reg == epoch_reg || tl_pulse);
    else assume (live_reg[window_epoch]);
  end

  // unit work-item queues
  logic ls_req_valid;
  logic ls_req_ready;
  logic [TAG_W-1:0] ls_req_tag;
  logic [ENTRY_W-1:0] ls_req_entry;
  logic [PAGE_W-1:0] ls_req_page0;
  logic [PAGE_W-1:0] ls_req_page1;
  logic [SYM_W-1:0] ls_req_sym;
  logic [1:0] ls_req_rsidx;
  logic [TYPE_W-1:0] ls_req_type;
  logic ls_done_valid;
  logic [TAG_W-1:0] ls_done_tag;
  logic [ENTRY_W-1:0] ls_done_entry;

  logic eq_req_valid;
  logic eq_req_ready;
  logic [TAG_W-1:0] eq_req_tag;
  logic [PAGE_W-1:0] eq_req_page;
  logic eq_req_pvalid;
  logic [SYM_W-1:0] eq_req_sym;
  logic eq_req_last;
  logic eq_req_isrs;
  logic [2:0] eq_req_nent;
  logic [MAX_RS*ENTRY_W-1:0] eq_req_ent;
  logic [MAX_RS*SYM_W-1:0] eq_req_entsym;
  logic [MAX_RS-1:0] eq_req_entfail;
  logic eq_done_valid;
  logic [TAG_W-1:0] eq_done_tag;

  logic ssb_req_valid;
  logic ssb_req_ready;
  logic [TAG_W-1:0] ssb_req_tag;
  logic [4*PAGE_W-1:0] ssb_req_pages;
  logic [SYM_W-1:0] ssb_req_first;
  logic [SLOT_W-1:0] ssb_req_slot;
  logic ssb_done_valid;
  logic [TAG_W-1:0] ssb_done_tag;

  logic ls_take;
  logic eq_take;
  logic ssb_take;

  assign ls_take  = ls_req_valid && ls_req_ready;
  assign eq_take  = eq_req_valid && eq_req_ready;
  assign ssb_take = ssb_req_valid && ssb_req_ready;

  logic [1:0] ls_count_reg;
  logic [TAG_W-1:0] ls_tag_reg[UNIT_DEPTH];
  logic [ENTRY_W-1:0] ls_entry_reg[UNIT_DEPTH];
  logic [PAGE_W-1:0] ls_page0_reg[UNIT_DEPTH];
  logic [PAGE_W-1:0] ls_page1_reg[UNIT_DEPTH];

  assign ls_req_ready  = ls_accept && run && ls_count_reg < 2'(UNIT_DEPTH);
  assign ls_done_valid = ls_finish && run && ls_count_reg != '0;
  assign ls_done_tag   = ls_tag_reg[0];
  assign ls_done_entry = ls_entry_reg[0];

  always @(posedge aclk) begin
    if (!aresetn || flush) begin
      ls_count_reg <= '0;
    end else begin
      if (ls_done_valid) begin
        ls_tag_reg[0]   <= ls_tag_reg[1];
        ls_entry_reg[0] <= ls_entry_reg[1];
        ls_page0_reg[0] <= ls_page0_reg[1];
        ls_page1_reg[0] <= ls_page1_reg[1];
      end
      if (ls_take) begin
        ls_tag_reg[ls_count_reg-2'(ls_done_valid)]   <= ls_req_tag;
        ls_entry_reg[ls_count_reg-2'(ls_done_valid)] <= ls_req_entry;
        ls_page0_reg[ls_count_reg-2'(ls_done_valid)] <= ls_req_page0;
        ls_page1_reg[ls_count_reg-2'(ls_done_valid)] <= ls_req_page1;
      end
      ls_count_reg <= ls_count_reg + 2'(ls_take) - 2'(ls_done_valid);
    end
  end

  logic [1:0] eq_count_reg;
  logic [TAG_W-1:0] eq_tag_reg[UNIT_DEPTH];
  logic [PAGE_W-1:0] eq_page_reg[UNIT_DEPTH];
  logic eq_pvalid_reg[UNIT_DEPTH];

  assign eq_req_ready  = eq_accept && run && eq_count_reg < 2'(UNIT_DEPTH);
  assign eq_done_valid = eq_finish && run && eq_count_reg != '0;
  assign eq_done_tag   = eq_tag_reg[0];

  always @(posedge aclk) begin
    if (!aresetn || flush) begin
      eq_count_reg <= '0;
    end else begin
      if (eq_done_valid) begin
        eq_tag_reg[0]    <= eq_tag_reg[1];
        eq_page_reg[0]   <= eq_page_reg[1];
        eq_pvalid_reg[0] <= eq_pvalid_reg[1];
      end
      if (eq_take) begin
        eq_tag_reg[eq_count_reg-2'(eq_done_valid)]    <= eq_req_tag;
        eq_page_reg[eq_count_reg-2'(eq_done_valid)]   <= eq_req_page;
        eq_pvalid_reg[eq_count_reg-2'(eq_done_valid)] <= eq_req_pvalid;
      end
      eq_count_reg <= eq_count_reg + 2'(eq_take) - 2'(eq_done_valid);
    end
  end

  logic ssb_busy_reg;
  logic [TAG_W-1:0] ssb_tag_reg;
  logic [4*PAGE_W-1:0] ssb_pages_reg;

  assign ssb_req_ready  = ssb_accept && run && !ssb_busy_reg;
  assign ssb_done_valid = ssb_finish && run && ssb_busy_reg;
  assign ssb_done_tag   = ssb_tag_reg;

  always @(posedge aclk) begin
    if (!aresetn || flush) begin
      ssb_busy_reg <= 1'b0;
    end else if (ssb_take) begin
      ssb_busy_reg  <= 1'b1;
      ssb_tag_reg   <= ssb_req_tag;
      ssb_pages_reg <= ssb_req_pages;
    end else if (ssb_done_valid) begin
      ssb_busy_reg <= 1'b0;
    end
  end

  // the register block passes only releases of active holds
  logic [NJOB-1:0] hold_active;
  logic hold_release_valid;
  logic load_valid;
  logic [TAG_W-1:0] load_tag;
  logic load_done;

  assign hold_release_valid = hold_req && hold_active[hold_tag] && !flush;
  assign load_done = load_finish && load_valid;

  logic rep_valid;
  logic [`FI_REP_W-1:0] rep_data;
  logic [NJOB-1:0] tag_busy;

  fi_ctrl_jobs dut (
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
      .commit_cause      (),
      .commit_tag        (),
      .load_valid        (load_valid),
      .load_tag          (load_tag),
      .load_done         (load_done),
      .hold_release_valid(hold_release_valid),
      .hold_release_tag  (hold_tag),
      .timeline_reset    (place && !flush),
      .tl_valid          (tl_pulse && run),
      .tl_scs            (tl_scs),
      .tl_log2           (tl_log2),
      .tl_slot           (next_slot),
      .tl_n_prb          (tl_n_prb),
      .epoch             (epoch_reg),
      .page_start_valid  (page_start_valid),
      .page_start_page   (lowest_free),
      .page_start_slot   (next_slot),
      .page_start_sym    (next_sym),
      .page_start_epoch  (window_epoch),
      .page_written_valid(page_written_valid),
      .page_written_page (page_written_page),
      .page_drop_valid   (page_drop_valid),
      .page_drop_slot    (next_slot),
      .page_drop_sym     (next_sym),
      .page_drop_epoch   (window_epoch),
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
      .page_free_count   (),
      .rep_valid         (rep_valid),
      .rep_ready         (rep_ready),
      .rep_data          (rep_data),
      .hold_active       (hold_active),
      .tag_busy          (tag_busy),
      .job_state         (),
      .job_reserved      (),
      .entry_used        (),
      .queue_count       (),
      .entry_free_count  (),
      .job_end           (),
      .job_failed        (),
      .retire_count      ()
  );

  // page contents as seen by the readers
  logic [NPAGE-1:0] page_owned_reg;
  logic [NPAGE-1:0] page_done_reg;
  logic [NPAGE-1:0] page_stale_reg;
  logic [SLOT_W-1:0] page_slot_reg[NPAGE];
  logic [SYM_W-1:0] page_sym_reg[NPAGE];

  always @(posedge aclk) begin
    if (!aresetn || flush) begin
      page_owned_reg <= '0;
      page_done_reg  <= '0;
    end else begin
      if (page_written_valid) page_done_reg[page_written_page] <= 1'b1;
      if (page_start_valid) begin
        page_owned_reg[lowest_free] <= 1'b1;
        page_done_reg[lowest_free]  <= 1'b0;
        page_stale_reg[lowest_free] <= window_epoch != current;
        page_slot_reg[lowest_free]  <= next_slot;
        page_sym_reg[lowest_free]   <= next_sym;
      end
    end
  end

  always @(posedge aclk) begin
    if (page_start_valid) page_epoch_reg[lowest_free] <= window_epoch;
  end

  function automatic logic page_holds(input logic [PAGE_W-1:0] page, input logic [SLOT_W-1:0] slot,
                                      input logic [SYM_W-1:0] sym);
    return page < NPAGE && page_owned_reg[page] && page_done_reg[page] && !page_stale_reg[page] &&
        page_slot_reg[page] == slot && page_sym_reg[page] == sym;
  endfunction

  // pages that a unit is still reading
  logic [NPAGE-1:0] in_use;

  always @(*) begin
    in_use = '0;
    for (int i = 0; i < UNIT_DEPTH; i++) begin
      if (i < ls_count_reg) begin
        in_use[ls_page0_reg[i]] = 1'b1;
        in_use[ls_page1_reg[i]] = 1'b1;
      end
      if (i < eq_count_reg && eq_pvalid_reg[i]) in_use[eq_page_reg[i]] = 1'b1;
    end
    if (ssb_busy_reg) begin
      for (int i = 0; i < 4; i++) in_use[ssb_pages_reg[i*PAGE_W+:PAGE_W]] = 1'b1;
    end
  end

  // jobs as committed
  logic [NJOB-1:0] alive_reg;
  logic [SLOT_W-1:0] job_slot_reg[NJOB];
  logic [TYPE_W-1:0] job_type_reg[NJOB];
  logic [NSYM-1:0] job_need_eq_reg[NJOB];
  logic [NSYM-1:0] job_eq_sent_reg[NJOB];
  logic [MAX_RS-1:0] job_ls_sent_reg[NJOB];
  logic [2:0] job_rs_count_reg[NJOB];
  logic [NJOB-1:0] job_ssb_sent_reg;
  logic accept;
  logic [TAG_W-1:0] new_tag;
  logic record_take;
  logic [TAG_W-1:0] record_tag;
  logic [3:0] record_outcome;

  assign accept = dut.accept;
  assign new_tag = dut.new_tag;
  assign record_take = rep_valid && rep_ready;
  assign record_tag = rep_data[12+:TAG_W];
  assign record_outcome = rep_data[20+:4];

  always @(posedge aclk) begin
    if (!aresetn) begin
      alive_reg <= '0;
    end else begin
      if (record_take) alive_reg[record_tag] <= 1'b0;
      if (accept) begin
        alive_reg[new_tag]        <= 1'b1;
        job_slot_reg[new_tag]     <= check_slot;
        job_type_reg[new_tag]     <= check_type;
        job_need_eq_reg[new_tag]  <= check_need_eq;
        job_eq_sent_reg[new_tag]  <= '0;
        job_ls_sent_reg[new_tag]  <= '0;
        job_rs_count_reg[new_tag] <= check_rs_count;
        job_ssb_sent_reg[new_tag] <= 1'b0;
      end
      if (eq_take) job_eq_sent_reg[eq_req_tag][eq_req_sym] <= 1'b1;
      if (ls_take) job_ls_sent_reg[ls_req_tag][ls_req_rsidx] <= 1'b1;
      if (ssb_take) job_ssb_sent_reg[ssb_req_tag] <= 1'b1;
    end
  end

  logic [SYM_W-1:0] eq_last_sym;

  always @(*) begin
    eq_last_sym = '0;
    for (int l = 0; l < NSYM; l++) begin
      if (job_need_eq_reg[eq_req_tag][l]) eq_last_sym = SYM_W'(l);
    end
  end

  // page reader counts and the changes they take in this cycle, seen inside the page table
  logic [NPAGE*RCNT_W-1:0] page_count;
  logic [2*NPAGE-1:0] commit_amount;
  logic start_valid;
  logic [PAGE_W-1:0] start_page;
  logic [5:0] start_amount;
  logic [3*NPAGE-1:0] decrement;

  assign page_count = dut.unused_page_count;
  assign commit_amount = dut.commit_amount_reg;
  assign start_valid = dut.u_pages.start_valid_reg;
  assign start_page = dut.u_pages.start_page_reg;
  assign start_amount = dut.u_pages.start_amount;
  assign decrement = dut.u_pages.decrement_reg;

  logic [7:0] count_in [NPAGE];
  logic [7:0] count_out[NPAGE];

  always @(*) begin
    for (int p = 0; p < NPAGE; p++) begin
      count_in[p] = 8'(page_count[RCNT_W*p+:RCNT_W]) + 8'(commit_amount[2*p+:2]) +
          ((start_valid && start_page == p) ? 8'(start_amount) : 8'd0);
      count_out[p] = 8'(decrement[3*p+:3]);
    end
  end

  logic stale_start_reg;

  always @(posedge aclk) begin
    stale_start_reg <= run && page_start_valid && window_epoch != current;
  end

  // waits for the progress checks
  logic [NJOB*4-1:0] record_wait;
  logic [2:0] grant_wait;

  always @(posedge aclk) begin
    for (int t = 0; t < NJOB; t++) begin
      if (!run || !(dut.valid_reg[t] && dut.ending_reg[t]) || (record_take && record_tag == t))
        record_wait[4*t+:4] <= '0;
      else if (rep_ready && record_wait[4*t+:4] != 4'hf)
        record_wait[4*t+:4] <= record_wait[4*t+:4] + 1'b1;
    end
    if (!run || !dut.u_dispatch.head_found || dut.u_dispatch.grant ||
        ({1'b0, dut.rs_count_reg[dut.u_dispatch.head_comb]} > dut.u_dispatch.entries_free))
      grant_wait <= '0;
    else if (grant_wait != 3'h7) grant_wait <= grant_wait + 1'b1;
  end

  // safety
  always @(posedge aclk) begin
    if (live && run) begin
      // ownership
      if (page_start_valid) begin
        a_claim_zero : assert (page_count[RCNT_W*lowest_free+:RCNT_W] == '0);
        a_claim_unread : assert (!in_use[lowest_free]);
      end
      if (ls_take) begin
        a_ls_page0 : assert (page_holds(ls_req_page0, job_slot_reg[ls_req_tag], ls_req_sym));
        a_ls_page1 :
        assert (ls_req_page1 == ls_req_page0 || page_holds(
            ls_req_page1, job_slot_reg[ls_req_tag], ls_req_sym + 1'b1
        ));
      end
      if (eq_take && eq_req_pvalid) begin
        a_eq_page : assert (page_holds(eq_req_page, job_slot_reg[eq_req_tag], eq_req_sym));
      end
      if (ssb_take) begin
        a_ssb_page :
        assert (page_holds(
            ssb_req_pages[0+:PAGE_W], ssb_req_slot, ssb_req_first
        ) && page_holds(
            ssb_req_pages[PAGE_W+:PAGE_W], ssb_req_slot, ssb_req_first + SYM_W'(1)
        ) && page_holds(
            ssb_req_pages[2*PAGE_W+:PAGE_W], ssb_req_slot, ssb_req_first + SYM_W'(2)
        ) && page_holds(
            ssb_req_pages[3*PAGE_W+:PAGE_W], ssb_req_slot, ssb_req_first + SYM_W'(3)
        ));
      end

      // a page start or drop of an earlier epoch matches no job, retires none and gets no reader
      if ((page_start_valid || page_drop_valid) && window_epoch != current) begin
        a_stale_unmatched : assert (dut.counted == '0 && dut.retire_late == '0);
      end
      if (stale_start_reg) begin
        a_stale_unread : assert (start_amount == '0);
      end

      // jobs enter free tags and leave through one record
      if (accept) begin
        a_accept_free : assert (!alive_reg[new_tag]);
      end
      if (record_take) begin
        a_record_alive : assert (alive_reg[record_tag]);
      end

      // work items
      if (eq_take) begin
        a_eq_alive : assert (alive_reg[eq_req_tag]);
        a_eq_needed : assert (job_need_eq_reg[eq_req_tag][eq_req_sym]);
        a_eq_order : assert ((job_eq_sent_reg[eq_req_tag] >> eq_req_sym) == '0);
        a_eq_last : assert (eq_req_last == (eq_req_sym == eq_last_sym));
      end
      if (ls_take) begin
        a_ls_alive : assert (alive_reg[ls_req_tag]);
        a_ls_once :
        assert (!job_ls_sent_reg[ls_req_tag][ls_req_rsidx] &&
                            ls_req_rsidx < job_rs_count_reg[ls_req_tag]);
      end
      if (ssb_take) begin
        a_ssb_once : assert (alive_reg[ssb_req_tag] && !job_ssb_sent_reg[ssb_req_tag]);
      end
      if (record_take && record_outcome == OUTCOME_DONE) begin
        a_eq_complete : assert (job_eq_sent_reg[record_tag] == job_need_eq_reg[record_tag]);
      end
    end

    if (live && aresetn) begin
      a_tags : assert (tag_busy == alive_reg);
    end
  end

  // reservation order: jobs triggered earlier, or by one page and committed earlier, go first
  logic [NJOB-1:0] trig_prev_reg;
  logic [NJOB-1:0] trig_rise;
  logic [NJOB-1:0] earlier_reg[NJOB];
  logic [NJOB-1:0] committed_before_reg[NJOB];

  assign trig_rise = dut.trig_reg & dut.valid_reg & ~trig_prev_reg;

  always @(posedge aclk) begin
    // a freed tag leaves every commit record, so a job committed later into it is younger
    for (int t = 0; t < NJOB; t++) committed_before_reg[t] <= committed_before_reg[t] & alive_reg;
    if (accept) committed_before_reg[new_tag] <= alive_reg;
    if (!aresetn || flush) begin
      trig_prev_reg <= '0;
      for (int t = 0; t < NJOB; t++) earlier_reg[t] <= '0;
    end else begin
      trig_prev_reg <= dut.trig_reg & dut.valid_reg;
      // a freed tag leaves every trigger record, so a job committed later into it is younger
      for (int t = 0; t < NJOB; t++) begin
        if (trig_rise[t])
          earlier_reg[t] <= (trig_prev_reg | (trig_rise & committed_before_reg[t])) & dut.valid_reg;
        else earlier_reg[t] <= earlier_reg[t] & dut.valid_reg;
        if (!dut.valid_reg[t]) earlier_reg[t] <= '0;
      end
    end
  end

  always @(posedge aclk) begin
    if (live && run && dut.u_dispatch.grant) begin
      a_grant_oldest :
      assert ((earlier_reg[dut.u_dispatch.grant_tag] & dut.u_dispatch.waiting) == '0);
    end
  end

  // the ghost job table follows the real one
  for (genvar t = 0; t < NJOB; t++) begin : g_ghost
    always @(posedge aclk) begin
      if (live && aresetn && alive_reg[t]) begin
        l_need_eq : assert (job_need_eq_reg[t] == dut.need_eq_reg[t]);
        l_eq_sent : assert (job_eq_sent_reg[t] == dut.eq_sent_reg[t]);
        l_rs_count : assert (job_rs_count_reg[t] == dut.rs_count_reg[t]);
        l_ls_sent : assert ((job_ls_sent_reg[t] & ~dut.ls_sent_reg[t]) == '0);
        l_ssb_sent : assert (!job_ssb_sent_reg[t] || dut.ssb_sent_reg[t]);
      end
    end
  end

  // counts never wrap, and a page of an earlier epoch is never read and free once written
  for (genvar p = 0; p < NPAGE; p++) begin : g_page
    always @(posedge aclk) begin
      if (live && run) begin
        if (page_owned_reg[p] && page_stale_reg[p]) begin
          a_stale_no_reader : assert (count_in[p] == '0 && !in_use[p]);
          a_stale_free : assert (!page_done_reg[p] || page_free[p]);
        end
        a_count_under : assert (count_in[p] >= count_out[p]);
        a_count_over : assert (count_in[p] - count_out[p] < (1 << RCNT_W) - 1);
        a_free_zero : assert (!page_free[p] || page_count[RCNT_W*p+:RCNT_W] == '0);
      end
    end
  end

  // stale pages reach the properties above, also with the slot and symbol of a queued job
  logic job_symbol;

  always @(*) begin
    job_symbol = 1'b0;
    for (int t = 0; t < NJOB; t++) begin
      if (alive_reg[t] && job_slot_reg[t] == next_slot) job_symbol = 1'b1;
    end
  end

  always @(posedge aclk) begin
    if (live && run) begin
      c_stale_start : cover (page_start_valid && window_epoch != current);
      c_stale_drop : cover (page_drop_valid && window_epoch != current);
      c_stale_after_event :
      cover (page_start_valid && window_epoch != epoch_reg && kept_reg == epoch_reg);
      c_stale_job : cover (page_start_valid && window_epoch != current && job_symbol);
      c_wrap : cover (place && epoch_reg == 2'd3);
    end
  end

  // progress
  for (genvar t = 0; t < NJOB; t++) begin : g_job
    always @(posedge aclk) begin
      if (live && run) begin
        a_record_progress : assert (record_wait[4*t+:4] < RECORD_WAIT);
      end
    end
  end

  always @(posedge aclk) begin
    if (live && run) begin
      a_grant_progress : assert (grant_wait < GRANT_WAIT);
    end
  end

endmodule
