module fi_ctrl_dispatch_formal (
    input logic aclk,
    input logic aresetn,
    input logic flush,

    // job table events
    input logic [           `FI_NJOB-1:0] commit,
    input logic [           `FI_NJOB-1:0] finish,
    input logic [           `FI_NJOB-1:0] load,
    input logic [           `FI_NJOB-1:0] trigger,
    input logic [           `FI_NSYM-1:0] start_mask,
    input logic [           `FI_NSYM-1:0] drop_mask,
    input logic [           `FI_NSYM-1:0] write_mask,
    input logic [          `FI_TAG_W-1:0] event_tag,
    input logic [`FI_NSYM*`FI_PAGE_W-1:0] page_map,

    // descriptor of a committed job
    input logic [`FI_MAX_RS*`FI_SYM_W-1:0] desc_rs_sym,
    input logic [                     2:0] desc_rs_count,
    input logic                            desc_double,
    input logic [                     1:0] desc_tmode,
    input logic                            desc_extrap,
    input logic [            `FI_NSYM-1:0] desc_need_eq,

    // units
    input logic ls_accept,
    input logic ls_finish,
    input logic eq_accept,
    input logic eq_finish
);

  localparam int NJOB = `FI_NJOB;
  localparam int NSYM = `FI_NSYM;
  localparam int NENTRY = `FI_NENTRY;
  localparam int MAX_RS = `FI_MAX_RS;
  localparam int TAG_W = `FI_TAG_W;
  localparam int SYM_W = `FI_SYM_W;
  localparam int SLOT_W = `FI_SLOT_W;
  localparam int PAGE_W = `FI_PAGE_W;
  localparam int ENTRY_W = `FI_ENTRY_W;
  localparam int TYPE_W = `FI_TYPE_W;
  localparam int UNIT_DEPTH = 2;
  localparam int EQ_WAIT = 6;
  localparam int LS_WAIT = 3;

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

  // job table: one RS job per tag, as fi_ctrl_jobs keeps it
  logic [NJOB-1:0] active_reg;
  logic [NJOB-1:0] loaded_reg;
  logic [NJOB-1:0] trig_reg;
  logic [NJOB-1:0] resv_reg;
  logic [NJOB-1:0] double_reg;
  logic [NJOB-1:0] extrap_reg;
  logic [MAX_RS*SYM_W-1:0] rs_sym_reg[NJOB];
  logic [2:0] rs_count_reg[NJOB];
  logic [1:0] tmode_reg[NJOB];
  logic [NSYM-1:0] need_ls_reg[NJOB];
  logic [NSYM-1:0] need_eq_reg[NJOB];
  logic [NSYM-1:0] started_reg[NJOB];
  logic [NSYM-1:0] dropped_reg[NJOB];
  logic [NSYM-1:0] written_reg[NJOB];
  logic [NSYM*PAGE_W-1:0] page_reg[NJOB];
  logic [NJOB-1:0] younger_reg[NJOB];
  logic [MAX_RS*ENTRY_W-1:0] ent_id_reg[NJOB];
  logic [MAX_RS-1:0] ls_sent_reg[NJOB];
  logic [MAX_RS-1:0] ls_fin_reg[NJOB];
  logic [NSYM-1:0] eq_sent_reg[NJOB];
  logic [NSYM-1:0] eq_fin_reg[NJOB];

  // descriptor as fi_ctrl_check passes it
  logic [NSYM-1:0] desc_need_ls;

  always @(*) begin
    desc_need_ls = '0;
    for (int i = 0; i < MAX_RS; i++) begin
      if (i < desc_rs_count) begin
        desc_need_ls[desc_rs_sym[SYM_W*i+:SYM_W]] = 1'b1;
        if (desc_double) desc_need_ls[desc_rs_sym[SYM_W*i+:SYM_W]+1'b1] = 1'b1;
      end
    end
  end

  always @(*) begin
    if (commit != '0) begin
      assume (desc_rs_count != '0 && desc_rs_count <= MAX_RS && desc_tmode != 2'd3);
      assume (desc_need_eq != '0);
      for (int i = 0; i < MAX_RS; i++) begin
        if (i < desc_rs_count) begin
          assume (int'(desc_rs_sym[SYM_W*i+:SYM_W]) + int'(desc_double) < NSYM);
          if (i > 0) begin
            assume (desc_rs_sym[SYM_W*i+:SYM_W] >
                    desc_rs_sym[SYM_W*(i-1)+:SYM_W] + SYM_W'(desc_double));
          end
        end else begin
          assume (desc_rs_sym[SYM_W*i+:SYM_W] == '0);
        end
      end
    end
  end

  // dispatcher outputs
  logic grant;
  logic [TAG_W-1:0] grant_tag;
  logic [MAX_RS*ENTRY_W-1:0] grant_entries;
  logic fail_found;
  logic [TAG_W-1:0] fail_tag;
  logic [1:0] fail_rsidx;
  logic ls_take;
  logic eq_take;
  logic [SYM_W-1:0] eq_take_sym;
  logic eq_done_take;
  logic [1:0] ls_done_rsidx;
  logic ls_req_valid;
  logic ls_req_ready;
  logic [TAG_W-1:0] ls_req_tag;
  logic [ENTRY_W-1:0] ls_req_entry;
  logic [1:0] ls_req_rsidx;
  logic eq_req_valid;
  logic eq_req_ready;
  logic [TAG_W-1:0] eq_req_tag;
  logic [SYM_W-1:0] eq_req_sym;
  logic eq_req_last;
  logic eq_done_valid;
  logic ls_done_valid;
  logic [ENTRY_W-1:0] ls_done_entry;

  // unit queues
  logic [1:0] ls_count_reg;
  logic [TAG_W-1:0] ls_tag_reg[UNIT_DEPTH];
  logic [ENTRY_W-1:0] ls_entry_reg[UNIT_DEPTH];
  logic [1:0] eq_count_reg;
  logic [TAG_W-1:0] eq_tag_reg[UNIT_DEPTH];
  logic [SYM_W-1:0] eq_sym_reg[UNIT_DEPTH];

  // job ends only once all its work is back, or before it is triggered
  logic [NJOB-1:0] ls_all_fin;
  logic [NJOB-1:0] can_finish;

  always @(*) begin
    for (int t = 0; t < NJOB; t++) begin
      ls_all_fin[t] = 1'b1;
      for (int i = 0; i < MAX_RS; i++) begin
        if (i < rs_count_reg[t] && !ls_fin_reg[t][i]) ls_all_fin[t] = 1'b0;
      end
      can_finish[t] = started_reg[t] == '0 || (resv_reg[t] && ls_all_fin[t] &&
                                               eq_fin_reg[t] == need_eq_reg[t]);
    end
  end

  always @(*) begin
    for (int t = 0; t < NJOB; t++) begin
      if (commit[t]) assume (!active_reg[t] && run);
      if (finish[t]) assume (active_reg[t] && can_finish[t] && !commit[t]);
      if (trigger[t]) begin
        assume (active_reg[t] && !trig_reg[t] && (written_reg[t][rs_sym_reg[t][SYM_W-1:0]] ||
                                                  dropped_reg[t][rs_sym_reg[t][SYM_W-1:0]]));
      end
      if (load[t]) assume (active_reg[t]);
    end
  end

  // symbol events for one job a cycle, in a consistent order
  logic [NSYM-1:0] new_started;
  logic [NSYM-1:0] new_dropped;
  logic [NSYM-1:0] new_written;

  assign new_started = start_mask & ~started_reg[event_tag];
  assign new_dropped = drop_mask & new_started;
  assign new_written = write_mask & started_reg[event_tag] & ~dropped_reg[event_tag];

  always @(*) begin
    assume (event_tag < NJOB);
  end

  logic [NJOB-1:0] trig_now;
  logic [NJOB-1:0] ls_fin_set[MAX_RS];

  assign trig_now = trigger & ~trig_reg;

  always @(posedge aclk) begin
    if (!aresetn || flush) begin
      active_reg <= '0;
      trig_reg   <= '0;
      resv_reg   <= '0;
    end else begin
      for (int t = 0; t < NJOB; t++) begin
        if (finish[t]) active_reg[t] <= 1'b0;
        if (load[t]) loaded_reg[t] <= 1'b1;
        if (t == event_tag && active_reg[t]) begin
          started_reg[t] <= started_reg[t] | new_started;
          dropped_reg[t] <= dropped_reg[t] | new_dropped;
          written_reg[t] <= written_reg[t] | new_written;
          for (int l = 0; l < NSYM; l++) begin
            if (new_started[l]) page_reg[t][PAGE_W*l+:PAGE_W] <= page_map[PAGE_W*l+:PAGE_W];
          end
        end
        if (trig_now[t]) begin
          trig_reg[t] <= 1'b1;
          // a job triggered now is younger than every job triggered before
          for (int k = 0; k < NJOB; k++) begin
            if (trig_reg[k]) younger_reg[k][t] <= 1'b1;
            if (!trig_now[k]) younger_reg[t][k] <= 1'b0;
          end
        end
        if (commit[t]) begin
          active_reg[t]   <= 1'b1;
          loaded_reg[t]   <= 1'b0;
          trig_reg[t]     <= 1'b0;
          resv_reg[t]     <= 1'b0;
          double_reg[t]   <= desc_double;
          extrap_reg[t]   <= desc_extrap;
          rs_sym_reg[t]   <= desc_rs_sym;
          rs_count_reg[t] <= desc_rs_count;
          tmode_reg[t]    <= desc_tmode;
          need_ls_reg[t]  <= desc_need_ls;
          need_eq_reg[t]  <= desc_need_eq;
          started_reg[t]  <= '0;
          dropped_reg[t]  <= '0;
          written_reg[t]  <= '0;
          younger_reg[t]  <= '0;
          ls_sent_reg[t]  <= '0;
          ls_fin_reg[t]   <= '0;
          eq_sent_reg[t]  <= '0;
          eq_fin_reg[t]   <= '0;
        end
      end
      if (grant) begin
        resv_reg[grant_tag]   <= 1'b1;
        ent_id_reg[grant_tag] <= grant_entries;
      end
      if (ls_take) ls_sent_reg[ls_req_tag][ls_req_rsidx] <= 1'b1;
      if (fail_found) begin
        ls_sent_reg[fail_tag][fail_rsidx] <= 1'b1;
        ls_fin_reg[fail_tag][fail_rsidx]  <= 1'b1;
      end
      if (ls_done_valid) ls_fin_reg[ls_tag_reg[0]][ls_done_rsidx] <= 1'b1;
      if (eq_take) eq_sent_reg[eq_req_tag][eq_take_sym] <= 1'b1;
      if (eq_done_take) eq_fin_reg[eq_tag_reg[0]][eq_sym_reg[0]] <= 1'b1;
    end
  end

  // fi_ls and fi_eq, each finishing its work items in order

  assign ls_req_ready  = ls_accept && run && ls_count_reg < 2'(UNIT_DEPTH);
  assign ls_done_valid = ls_finish && run && ls_count_reg != '0;
  assign ls_done_entry = ls_entry_reg[0];
  assign eq_req_ready  = eq_accept && run && eq_count_reg < 2'(UNIT_DEPTH);
  assign eq_done_valid = eq_finish && run && eq_count_reg != '0;

  always @(posedge aclk) begin
    if (!aresetn || flush) begin
      ls_count_reg <= '0;
      eq_count_reg <= '0;
    end else begin
      if (ls_done_valid) begin
        ls_tag_reg[0]   <= ls_tag_reg[1];
        ls_entry_reg[0] <= ls_entry_reg[1];
      end
      if (ls_take) begin
        ls_tag_reg[ls_count_reg-2'(ls_done_valid)]   <= ls_req_tag;
        ls_entry_reg[ls_count_reg-2'(ls_done_valid)] <= ls_req_entry;
      end
      ls_count_reg <= ls_count_reg + 2'(ls_take) - 2'(ls_done_valid);
      if (eq_done_valid) begin
        eq_tag_reg[0] <= eq_tag_reg[1];
        eq_sym_reg[0] <= eq_sym_reg[1];
      end
      if (eq_take) begin
        eq_tag_reg[eq_count_reg-2'(eq_done_valid)] <= eq_req_tag;
        eq_sym_reg[eq_count_reg-2'(eq_done_valid)] <= eq_req_sym;
      end
      eq_count_reg <= eq_count_reg + 2'(eq_take) - 2'(eq_done_valid);
    end
  end

`ifdef FAIR
  // the units take and finish work without stalling two cycles in a row
  logic ls_accept_reg;
  logic ls_finish_reg;
  logic eq_accept_reg;
  logic eq_finish_reg;

  always @(posedge aclk) begin
    ls_accept_reg <= ls_accept;
    ls_finish_reg <= ls_finish;
    eq_accept_reg <= eq_accept;
    eq_finish_reg <= eq_finish;
  end

  always @(*) begin
    if (!first) begin
      assume (ls_accept || ls_accept_reg);
      assume (ls_finish || ls_finish_reg);
      assume (eq_accept || eq_accept_reg);
      assume (eq_finish || eq_finish_reg);
    end
  end
`endif

  // flat buses
  logic [NJOB*TYPE_W-1:0] type_bus;
  logic [NJOB*MAX_RS*SYM_W-1:0] rs_sym_bus;
  logic [NJOB*3-1:0] rs_count_bus;
  logic [NJOB*2-1:0] tmode_bus;
  logic [NJOB*NSYM-1:0] need_ls_bus;
  logic [NJOB*NSYM-1:0] need_eq_bus;
  logic [NJOB*NSYM-1:0] started_bus;
  logic [NJOB*NSYM-1:0] dropped_bus;
  logic [NJOB*NSYM-1:0] written_bus;
  logic [NJOB*NSYM*PAGE_W-1:0] page_bus;
  logic [NJOB*NJOB-1:0] younger_bus;
  logic [NJOB*MAX_RS*ENTRY_W-1:0] ent_id_bus;
  logic [NJOB*MAX_RS-1:0] ls_sent_bus;
  logic [NJOB*NSYM-1:0] eq_sent_bus;

  always @(*) begin
    for (int t = 0; t < NJOB; t++) begin
      type_bus[TYPE_W*t+:TYPE_W] = `FI_JOB_PDSCH;
      rs_sym_bus[MAX_RS*SYM_W*t+:MAX_RS*SYM_W] = rs_sym_reg[t];
      rs_count_bus[3*t+:3] = rs_count_reg[t];
      tmode_bus[2*t+:2] = tmode_reg[t];
      need_ls_bus[NSYM*t+:NSYM] = need_ls_reg[t];
      need_eq_bus[NSYM*t+:NSYM] = need_eq_reg[t];
      started_bus[NSYM*t+:NSYM] = started_reg[t];
      dropped_bus[NSYM*t+:NSYM] = dropped_reg[t];
      written_bus[NSYM*t+:NSYM] = written_reg[t];
      page_bus[NSYM*PAGE_W*t+:NSYM*PAGE_W] = page_reg[t];
      younger_bus[NJOB*t+:NJOB] = younger_reg[t];
      ent_id_bus[MAX_RS*ENTRY_W*t+:MAX_RS*ENTRY_W] = ent_id_reg[t];
      ls_sent_bus[MAX_RS*t+:MAX_RS] = ls_sent_reg[t];
      eq_sent_bus[NSYM*t+:NSYM] = eq_sent_reg[t];
    end
  end

  fi_ctrl_dispatch dut (
      .aclk                (aclk),
      .aresetn             (aresetn),
      .flush               (flush),
      .job_active          (active_reg),
      .job_ssb             ('0),
      .job_trig            (trig_reg),
      .job_resv            (resv_reg),
      .job_loaded          (loaded_reg),
      .job_double          (double_reg),
      .job_extrap          (extrap_reg),
      .job_ssb_sent        ('0),
      .job_type_bus        (type_bus),
      .job_slot_bus        ('0),
      .job_first_bus       ('0),
      .job_rs_sym_bus      (rs_sym_bus),
      .job_rs_count_bus    (rs_count_bus),
      .job_tmode_bus       (tmode_bus),
      .job_need_ls_bus     (need_ls_bus),
      .job_need_eq_bus     (need_eq_bus),
      .job_need_ssb_bus    ('0),
      .job_started_bus     (started_bus),
      .job_dropped_bus     (dropped_bus),
      .job_written_bus     (written_bus),
      .job_page_bus        (page_bus),
      .job_trig_older_bus  (younger_bus),
      .job_commit_older_bus('0),
      .job_ent_id_bus      (ent_id_bus),
      .job_ls_sent_bus     (ls_sent_bus),
      .job_eq_sent_bus     (eq_sent_bus),
      .ls_done_valid       (ls_done_valid),
      .ls_done_entry       (ls_done_entry),
      .ls_done_rsidx       (ls_done_rsidx),
      .eq_done_valid       (eq_done_valid),
      .grant               (grant),
      .grant_tag           (grant_tag),
      .grant_entries       (grant_entries),
      .fail_found          (fail_found),
      .fail_tag            (fail_tag),
      .fail_rsidx          (fail_rsidx),
      .lost_found          (),
      .lost_tag            (),
      .ls_take             (ls_take),
      .eq_take             (eq_take),
      .eq_take_sym         (eq_take_sym),
      .eq_take_failed      (),
      .ssb_take            (),
      .eq_done_take        (eq_done_take),
      .head_done_tag       (),
      .head_done_sym       (),
      .head_done_page      (),
      .head_done_pvalid    (),
      .ls_req_valid        (ls_req_valid),
      .ls_req_ready        (ls_req_ready),
      .ls_req_tag          (ls_req_tag),
      .ls_req_entry        (ls_req_entry),
      .ls_req_page0        (),
      .ls_req_page1        (),
      .ls_req_sym          (),
      .ls_req_rsidx        (ls_req_rsidx),
      .ls_req_type         (),
      .eq_req_valid        (eq_req_valid),
      .eq_req_ready        (eq_req_ready),
      .eq_req_tag          (eq_req_tag),
      .eq_req_page         (),
      .eq_req_pvalid       (),
      .eq_req_sym          (eq_req_sym),
      .eq_req_last         (eq_req_last),
      .eq_req_isrs         (),
      .eq_req_nent         (),
      .eq_req_ent          (),
      .eq_req_entsym       (),
      .eq_req_entfail      (),
      .ssb_req_valid       (),
      .ssb_req_ready       (1'b0),
      .ssb_req_tag         (),
      .ssb_req_pages       (),
      .ssb_req_first       (),
      .ssb_req_slot        (),
      .entry_used          (),
      .entry_free_count    ()
  );

  logic [SYM_W-1:0] eq_last_sym;

  always @(*) begin
    eq_last_sym = '0;
    for (int l = 0; l < NSYM; l++) begin
      if (need_eq_reg[eq_req_tag][l]) eq_last_sym = SYM_W'(l);
    end
  end

  // lowest data symbol still to send, one cycle late as the dispatcher keeps it
  logic [SYM_W-1:0] lowest_reg[NJOB];
  logic [NJOB-1:0] lowest_has_reg;

  always @(posedge aclk) begin
    for (int t = 0; t < NJOB; t++) begin
      lowest_has_reg[t] <= 1'b0;
      lowest_reg[t] <= '0;
      for (int l = NSYM - 1; l >= 0; l--) begin
        if (need_eq_reg[t][l] && !eq_sent_reg[t][l]) begin
          lowest_has_reg[t] <= 1'b1;
          lowest_reg[t] <= SYM_W'(l);
        end
      end
    end
  end

  for (genvar t = 0; t < NJOB; t++) begin : g_job
    always @(posedge aclk) begin
      if (live && aresetn) begin
        l_next :
        assert (dut.next_has_reg[t] == lowest_has_reg[t] &&
                         (!lowest_has_reg[t] || dut.next_sym_reg[t] == lowest_reg[t]));
      end
    end
  end

  logic [TAG_W-1:0] pending_tag;
  logic [SYM_W-1:0] pending_sym;
  logic [ NSYM-1:0] pending_mask;

  assign pending_tag  = dut.eq_req_tag_reg;
  assign pending_sym  = dut.next_sym_reg[pending_tag];
  assign pending_mask = need_eq_reg[pending_tag] & ~eq_sent_reg[pending_tag];

  always @(posedge aclk) begin
    if (live && aresetn) begin
      if (run && dut.eq_req_valid_reg) begin
        l_pending_job :
        assert (active_reg[pending_tag] && resv_reg[pending_tag] && dut.next_has_reg[pending_tag]);
        l_pending_sym :
        assert (pending_mask[pending_sym] &&
                                (pending_mask & ((NSYM'(1) << pending_sym) - 1'b1)) == '0);
      end
    end
  end

  // waits for the progress checks
  logic [3:0] eq_wait;
  logic [3:0] ls_wait;

  always @(posedge aclk) begin
    if (!run || !dut.eq_pick_found || eq_take) eq_wait <= '0;
    else if (eq_wait != 4'hf) eq_wait <= eq_wait + 1'b1;
    if (!run || !dut.ls_pick_found || ls_take || ls_count_reg == 2'(UNIT_DEPTH)) ls_wait <= '0;
    else if (ls_wait != 4'hf) ls_wait <= ls_wait + 1'b1;
  end

  always @(posedge aclk) begin
    if (live && run) begin
      if (eq_take) begin
        a_eq_active : assert (active_reg[eq_req_tag] && resv_reg[eq_req_tag]);
        a_eq_needed : assert (need_eq_reg[eq_req_tag][eq_req_sym]);
        a_eq_order : assert ((eq_sent_reg[eq_req_tag] >> eq_req_sym) == '0);
        a_eq_ready :
        assert (written_reg[eq_req_tag][eq_req_sym] || dropped_reg[eq_req_tag][eq_req_sym]);
      end
      if (eq_req_valid) begin
        a_eq_last : assert (eq_req_last == (eq_req_sym == eq_last_sym));
      end
      if (ls_take) begin
        a_ls_once :
        assert (active_reg[ls_req_tag] && resv_reg[ls_req_tag] &&
                            !ls_sent_reg[ls_req_tag][ls_req_rsidx] &&
                            ls_req_rsidx < rs_count_reg[ls_req_tag]);
      end
      a_eq_progress : assert (eq_wait < EQ_WAIT);
      a_ls_progress : assert (ls_wait < LS_WAIT);
      c_second_symbol : cover (eq_take && eq_sent_reg[eq_req_tag] != '0);
      c_both_jobs :
      cover (eq_take && resv_reg == '1 && eq_sent_reg[0] != '0 && eq_sent_reg[1] != '0);
    end
  end

endmodule
