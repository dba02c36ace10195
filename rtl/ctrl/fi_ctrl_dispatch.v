`include "fi_defs.vh"

module fi_ctrl_dispatch (
    input wire aclk,
    input wire aresetn,
    input wire flush,

    // job table
    input wire [                       `FI_NJOB-1:0] job_active,
    input wire [                       `FI_NJOB-1:0] job_ssb,
    input wire [                       `FI_NJOB-1:0] job_trig,
    input wire [                       `FI_NJOB-1:0] job_resv,
    input wire [                       `FI_NJOB-1:0] job_loaded,
    input wire [                       `FI_NJOB-1:0] job_double,
    input wire [                       `FI_NJOB-1:0] job_extrap,
    input wire [                       `FI_NJOB-1:0] job_ssb_sent,
    input wire [            `FI_NJOB*`FI_TYPE_W-1:0] job_type_bus,
    input wire [            `FI_NJOB*`FI_SLOT_W-1:0] job_slot_bus,
    input wire [             `FI_NJOB*`FI_SYM_W-1:0] job_first_bus,
    input wire [  `FI_NJOB*`FI_MAX_RS*`FI_SYM_W-1:0] job_rs_sym_bus,
    input wire [                     `FI_NJOB*3-1:0] job_rs_count_bus,
    input wire [                     `FI_NJOB*2-1:0] job_tmode_bus,
    input wire [              `FI_NJOB*`FI_NSYM-1:0] job_need_ls_bus,
    input wire [              `FI_NJOB*`FI_NSYM-1:0] job_need_eq_bus,
    input wire [              `FI_NJOB*`FI_NSYM-1:0] job_need_ssb_bus,
    input wire [              `FI_NJOB*`FI_NSYM-1:0] job_started_bus,
    input wire [              `FI_NJOB*`FI_NSYM-1:0] job_dropped_bus,
    input wire [              `FI_NJOB*`FI_NSYM-1:0] job_written_bus,
    input wire [   `FI_NJOB*`FI_NSYM*`FI_PAGE_W-1:0] job_page_bus,
    input wire [              `FI_NJOB*`FI_NJOB-1:0] job_trig_older_bus,
    input wire [              `FI_NJOB*`FI_NJOB-1:0] job_commit_older_bus,
    input wire [`FI_NJOB*`FI_MAX_RS*`FI_ENTRY_W-1:0] job_ent_id_bus,
    input wire [            `FI_NJOB*`FI_MAX_RS-1:0] job_ls_sent_bus,
    input wire [              `FI_NJOB*`FI_NSYM-1:0] job_eq_sent_bus,

    // unit completions
    input  wire                   ls_done_valid,
    input  wire [`FI_ENTRY_W-1:0] ls_done_entry,
    output wire [            1:0] ls_done_rsidx,
    input  wire                   eq_done_valid,

    // decisions for the job table
    output reg                               grant,
    output wire [             `FI_TAG_W-1:0] grant_tag,
    output wire [`FI_MAX_RS*`FI_ENTRY_W-1:0] grant_entries,
    output reg                               fail_found,
    output reg  [             `FI_TAG_W-1:0] fail_tag,
    output reg  [                       1:0] fail_rsidx,
    output reg                               lost_found,
    output reg  [             `FI_TAG_W-1:0] lost_tag,
    output wire                              ls_take,
    output wire                              eq_take,
    output wire [             `FI_SYM_W-1:0] eq_take_sym,
    output wire                              eq_take_failed,
    output wire                              ssb_take,
    output wire                              eq_done_take,
    output wire [             `FI_TAG_W-1:0] head_done_tag,
    output wire [             `FI_SYM_W-1:0] head_done_sym,
    output wire [            `FI_PAGE_W-1:0] head_done_page,
    output wire                              head_done_pvalid,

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

    // readback
    output wire [`FI_NENTRY-1:0] entry_used,
    output wire [           2:0] entry_free_count
);

  localparam NJOB = `FI_NJOB;
  localparam NSYM = `FI_NSYM;
  localparam NENTRY = `FI_NENTRY;
  localparam MAX_RS = `FI_MAX_RS;
  localparam TAG_W = `FI_TAG_W;
  localparam SYM_W = `FI_SYM_W;
  localparam SLOT_W = `FI_SLOT_W;
  localparam PAGE_W = `FI_PAGE_W;
  localparam ENTRY_W = `FI_ENTRY_W;
  localparam TYPE_W = `FI_TYPE_W;
  localparam QUEUE_LOG2 = 4;
  localparam QUEUE_DEPTH = 1 << QUEUE_LOG2;
  localparam INFLIGHT_W = TAG_W + SYM_W + PAGE_W + 1 + MAX_RS + MAX_RS * ENTRY_W;
  localparam [1:0] EQ_COOLDOWN = 2'd2;
  localparam [SYM_W-1:0] LAST_SYM = NSYM - 1;

  integer j;
  integer i;
  integer l;
  integer e;

  `include "fi_ctrl_functions.vh"

  // job table views
  reg [TYPE_W-1:0] job_type[0:NJOB-1];
  reg [SLOT_W-1:0] job_slot[0:NJOB-1];
  reg [SYM_W-1:0] job_first[0:NJOB-1];
  reg [MAX_RS*SYM_W-1:0] job_rs_sym[0:NJOB-1];
  reg [2:0] job_rs_count[0:NJOB-1];
  reg [1:0] job_tmode[0:NJOB-1];
  reg [NSYM-1:0] job_need_ls[0:NJOB-1];
  reg [NSYM-1:0] job_need_eq[0:NJOB-1];
  reg [NSYM-1:0] job_need_ssb[0:NJOB-1];
  reg [NSYM-1:0] job_sym_started[0:NJOB-1];
  reg [NSYM-1:0] job_sym_dropped[0:NJOB-1];
  reg [NSYM-1:0] job_written[0:NJOB-1];
  reg [NSYM-1:0] job_ready[0:NJOB-1];
  reg [NSYM*PAGE_W-1:0] job_sym_page[0:NJOB-1];
  reg [NJOB-1:0] job_trig_older[0:NJOB-1];
  reg [NJOB-1:0] job_commit_older[0:NJOB-1];
  reg [NJOB-1:0] trig_ahead[0:NJOB-1];
  reg [NJOB-1:0] commit_ahead[0:NJOB-1];
  reg [MAX_RS*ENTRY_W-1:0] job_ent_id[0:NJOB-1];
  reg [MAX_RS-1:0] job_ls_sent[0:NJOB-1];
  reg [NSYM-1:0] job_eq_sent[0:NJOB-1];

  always @(*) begin
    for (j = 0; j < NJOB; j = j + 1) begin
      job_type[j] = job_type_bus[TYPE_W*j+:TYPE_W];
      job_slot[j] = job_slot_bus[SLOT_W*j+:SLOT_W];
      job_first[j] = job_first_bus[SYM_W*j+:SYM_W];
      job_rs_sym[j] = job_rs_sym_bus[MAX_RS*SYM_W*j+:MAX_RS*SYM_W];
      job_rs_count[j] = job_rs_count_bus[3*j+:3];
      job_tmode[j] = job_tmode_bus[2*j+:2];
      job_need_ls[j] = job_need_ls_bus[NSYM*j+:NSYM];
      job_need_eq[j] = job_need_eq_bus[NSYM*j+:NSYM];
      job_need_ssb[j] = job_need_ssb_bus[NSYM*j+:NSYM];
      job_sym_started[j] = job_started_bus[NSYM*j+:NSYM];
      job_sym_dropped[j] = job_dropped_bus[NSYM*j+:NSYM];
      job_written[j] = job_written_bus[NSYM*j+:NSYM];
      job_ready[j] = job_written[j] | job_sym_dropped[j];
      job_sym_page[j] = job_page_bus[NSYM*PAGE_W*j+:NSYM*PAGE_W];
      job_trig_older[j] = job_trig_older_bus[NJOB*j+:NJOB];
      job_commit_older[j] = job_commit_older_bus[NJOB*j+:NJOB];
      job_ent_id[j] = job_ent_id_bus[MAX_RS*ENTRY_W*j+:MAX_RS*ENTRY_W];
      job_ls_sent[j] = job_ls_sent_bus[MAX_RS*j+:MAX_RS];
      job_eq_sent[j] = job_eq_sent_bus[NSYM*j+:NSYM];
    end
  end

  // row k of an age matrix marks the jobs younger than k, so the jobs ahead of j are column j
  always @(*) begin
    for (j = 0; j < NJOB; j = j + 1) begin
      for (i = 0; i < NJOB; i = i + 1) begin
        trig_ahead[j][i]   = job_trig_older[i][j];
        commit_ahead[j][i] = job_commit_older[i][j];
      end
    end
  end

  // next data symbol per job
  reg [SYM_W-1:0] next_sym_reg[0:NJOB-1];
  reg [MAX_RS-1:0] next_list_reg[0:NJOB-1];
  reg [NJOB-1:0] next_has_reg;

  // entries
  reg [NENTRY-1:0] ent_valid_reg;
  reg [1:0] ent_rsidx_reg[0:NENTRY-1];
  reg [NENTRY-1:0] ent_complete_reg;
  reg [NENTRY-1:0] ent_failed_reg;
  reg [3:0] ent_count_reg[0:NENTRY-1];

  // reservation pipeline
  reg head_valid_reg;
  reg [TAG_W-1:0] head_tag_reg;
  reg counts_valid_reg;
  reg [TAG_W-1:0] counts_tag_reg;
  reg [4*MAX_RS-1:0] counts_reg;

  // requests
  reg ls_req_valid_reg;
  reg [TAG_W-1:0] ls_req_tag_reg;
  reg [1:0] ls_req_rsidx_reg;
  reg eq_req_valid_reg;
  reg [TAG_W-1:0] eq_req_tag_reg;
  reg [1:0] eq_cool_reg;
  reg ssb_req_valid_reg;
  reg [TAG_W-1:0] ssb_req_tag_reg;

  // eq in-flight queue, in dispatch order
  reg [INFLIGHT_W-1:0] inflight_reg[0:QUEUE_DEPTH-1];
  reg [QUEUE_LOG2-1:0] inflight_head_reg;
  reg [QUEUE_LOG2-1:0] inflight_tail_reg;
  reg [QUEUE_LOG2:0] inflight_count_reg;

  // reservation head, oldest waiting in trigger order
  reg [NJOB-1:0] waiting;
  reg head_found;
  reg [TAG_W-1:0] head_comb;
  reg [3:0] entries_free;
  reg [ENTRY_W-1:0] alloc_entry[0:MAX_RS-1];

  always @(*) begin
    for (j = 0; j < NJOB; j = j + 1) begin
      waiting[j] = job_active[j] && job_trig[j] && !job_resv[j];
    end
    head_found = 1'b0;
    head_comb  = {TAG_W{1'b0}};
    for (j = 0; j < NJOB; j = j + 1) begin
      if (waiting[j] && ((trig_ahead[j] & waiting) == {NJOB{1'b0}})) begin
        head_found = 1'b1;
        head_comb  = j[TAG_W-1:0];
      end
    end

    entries_free = 4'd0;
    for (i = 0; i < MAX_RS; i = i + 1) begin
      alloc_entry[i] = {ENTRY_W{1'b0}};
    end
    for (e = 0; e < NENTRY; e = e + 1) begin
      if (!ent_valid_reg[e]) begin
        for (i = 0; i < MAX_RS; i = i + 1) begin
          if (entries_free == i[3:0]) begin
            alloc_entry[i] = e[ENTRY_W-1:0];
          end
        end
        entries_free = entries_free + 4'd1;
      end
    end

    grant = head_valid_reg && counts_valid_reg && (counts_tag_reg == head_tag_reg) &&
        waiting[head_tag_reg] && ({1'b0, job_rs_count[head_tag_reg]} <= entries_free) && !flush;
  end

  // entry reader counts of the head job, one list per symbol
  wire [  MAX_RS-1:0] head_member [0:NSYM-1];
  reg  [4*MAX_RS-1:0] counts_comb;

  genvar gs;
  generate
    for (gs = 0; gs < NSYM; gs = gs + 1) begin : g_head_list
      fi_ctrl_list u_list (
          .sym        (gs[SYM_W-1:0]),
          .rs_sym     (job_rs_sym[head_tag_reg]),
          .rs_count   (job_rs_count[head_tag_reg]),
          .time_mode  (job_tmode[head_tag_reg]),
          .time_extrap(job_extrap[head_tag_reg]),
          .member     (head_member[gs])
      );
    end
  endgenerate

  always @(*) begin
    counts_comb = {(4 * MAX_RS) {1'b0}};
    for (l = 0; l < NSYM; l = l + 1) begin
      for (i = 0; i < MAX_RS; i = i + 1) begin
        if (job_need_eq[head_tag_reg][l] && head_member[l][i]) begin
          counts_comb[4*i+:4] = counts_comb[4*i+:4] + 4'd1;
        end
      end
    end
  end

  // next data symbol per job and its entry list
  reg  [ SYM_W-1:0] next_sym_comb [0:NJOB-1];
  reg  [  NJOB-1:0] next_has_comb;
  reg  [  NSYM-1:0] next_open;
  wire [MAX_RS-1:0] next_list_comb[0:NJOB-1];

  // the last symbol is taken when no earlier one is open, and a job with no
  // open symbol is never offered because next_has is low
  always @(*) begin
    for (j = 0; j < NJOB; j = j + 1) begin
      next_open = job_need_eq[j] & ~job_eq_sent[j];
      next_has_comb[j] = |next_open;
      next_sym_comb[j] = LAST_SYM;
      for (l = NSYM - 2; l >= 0; l = l - 1) begin
        if (next_open[l]) begin
          next_sym_comb[j] = l[SYM_W-1:0];
        end
      end
    end
  end

  genvar gj;
  generate
    for (gj = 0; gj < NJOB; gj = gj + 1) begin : g_next_list
      fi_ctrl_list u_list (
          .sym        (next_sym_comb[gj]),
          .rs_sym     (job_rs_sym[gj]),
          .rs_count   (job_rs_count[gj]),
          .time_mode  (job_tmode[gj]),
          .time_extrap(job_extrap[gj]),
          .member     (next_list_comb[gj])
      );
    end
  endgenerate

  // dispatch candidates
  reg [MAX_RS-1:0] ls_ready[0:NJOB-1];
  reg [MAX_RS-1:0] ls_failed[0:NJOB-1];
  reg [NJOB-1:0] ls_any;
  reg [NJOB-1:0] eq_any;
  reg [NJOB-1:0] ssb_any;
  reg [NJOB-1:0] ssb_lost;
  reg [SYM_W-1:0] rs_first;
  reg [SYM_W-1:0] rs_second;
  reg [NSYM-1:0] ssb_mask;
  reg entries_complete;
  reg [ENTRY_W-1:0] entry_index;

  always @(*) begin
    for (j = 0; j < NJOB; j = j + 1) begin
      for (i = 0; i < MAX_RS; i = i + 1) begin
        rs_first = job_rs_sym[j][SYM_W*i+:SYM_W];
        rs_second = job_double[j] ? (rs_first + 1'b1) : rs_first;
        ls_ready[j][i] = job_active[j] && job_resv[j] && job_loaded[j] &&
            (i < job_rs_count[j]) && !job_ls_sent[j][i] && job_written[j][rs_first] &&
            job_written[j][rs_second];
        ls_failed[j][i] = job_active[j] && job_resv[j] && (i < job_rs_count[j]) &&
            !job_ls_sent[j][i] && job_sym_started[j][rs_first] && job_sym_started[j][rs_second] &&
            (job_sym_dropped[j][rs_first] || job_sym_dropped[j][rs_second]);
      end
      ls_any[j] = |ls_ready[j];

      entries_complete = 1'b1;
      for (i = 0; i < MAX_RS; i = i + 1) begin
        entry_index = job_ent_id[j][ENTRY_W*i+:ENTRY_W];
        if (next_list_reg[j][i] && !ent_complete_reg[entry_index]) begin
          entries_complete = 1'b0;
        end
      end
      eq_any[j] = job_active[j] && job_resv[j] && job_loaded[j] && next_has_reg[j] &&
          job_ready[j][next_sym_reg[j]] && entries_complete;

      ssb_mask = job_need_ssb[j];
      ssb_any[j] = job_active[j] && job_ssb[j] && job_loaded[j] && !job_ssb_sent[j] &&
          ((ssb_mask & ~job_written[j]) == {NSYM{1'b0}});
      ssb_lost[j] = job_active[j] && job_ssb[j] && !job_ssb_sent[j] &&
          ((ssb_mask & ~job_sym_started[j]) == {NSYM{1'b0}}) &&
          ((ssb_mask & job_sym_dropped[j]) != {NSYM{1'b0}});
    end
  end

  // oldest candidates
  reg ls_pick_found;
  reg [TAG_W-1:0] ls_pick_tag;
  reg [1:0] ls_pick_rsidx;
  reg eq_pick_found;
  reg [TAG_W-1:0] eq_pick_tag;
  reg ssb_pick_found;
  reg [TAG_W-1:0] ssb_pick_tag;

  always @(*) begin
    ls_pick_found = 1'b0;
    ls_pick_tag = {TAG_W{1'b0}};
    eq_pick_found = 1'b0;
    eq_pick_tag = {TAG_W{1'b0}};
    ssb_pick_found = 1'b0;
    ssb_pick_tag = {TAG_W{1'b0}};
    for (j = 0; j < NJOB; j = j + 1) begin
      if (ls_any[j] && ((trig_ahead[j] & ls_any) == {NJOB{1'b0}})) begin
        ls_pick_found = 1'b1;
        ls_pick_tag   = j[TAG_W-1:0];
      end
      if (eq_any[j] && ((trig_ahead[j] & eq_any) == {NJOB{1'b0}})) begin
        eq_pick_found = 1'b1;
        eq_pick_tag   = j[TAG_W-1:0];
      end
      if (ssb_any[j] && ((commit_ahead[j] & ssb_any) == {NJOB{1'b0}})) begin
        ssb_pick_found = 1'b1;
        ssb_pick_tag   = j[TAG_W-1:0];
      end
    end
    ls_pick_rsidx = 2'd0;
    for (i = MAX_RS - 1; i >= 0; i = i - 1) begin
      if (ls_ready[ls_pick_tag][i]) begin
        ls_pick_rsidx = i[1:0];
      end
    end

    // failed rs estimates and lost ssb jobs, one a cycle
    fail_found = 1'b0;
    fail_tag   = {TAG_W{1'b0}};
    fail_rsidx = 2'd0;
    lost_found = 1'b0;
    lost_tag   = {TAG_W{1'b0}};
    for (j = NJOB - 1; j >= 0; j = j - 1) begin
      if (ls_failed[j] != {MAX_RS{1'b0}}) begin
        fail_found = 1'b1;
        fail_tag   = j[TAG_W-1:0];
      end
      if (ssb_lost[j]) begin
        lost_found = 1'b1;
        lost_tag   = j[TAG_W-1:0];
      end
    end
    for (i = MAX_RS - 1; i >= 0; i = i - 1) begin
      if (ls_failed[fail_tag][i]) begin
        fail_rsidx = i[1:0];
      end
    end
  end

  // eq in-flight queue head
  wire [INFLIGHT_W-1:0] inflight_head = inflight_reg[inflight_head_reg];
  assign head_done_tag = inflight_head[0+:TAG_W];
  assign head_done_sym = inflight_head[TAG_W+:SYM_W];
  assign head_done_page = inflight_head[TAG_W+SYM_W+:PAGE_W];
  assign head_done_pvalid = inflight_head[TAG_W+SYM_W+PAGE_W];
  wire [MAX_RS-1:0] head_done_list = inflight_head[TAG_W+SYM_W+PAGE_W+1+:MAX_RS];
  wire [MAX_RS*ENTRY_W-1:0] head_done_ents = inflight_head[TAG_W+SYM_W+PAGE_W+1+MAX_RS+:MAX_RS*ENTRY_W];
  assign eq_done_take = eq_done_valid && !flush && (inflight_count_reg != {(QUEUE_LOG2 + 1) {1'b0}});

  // eq request fields, from the registered pick
  reg [MAX_RS*ENTRY_W-1:0] eq_ent_packed;
  reg [MAX_RS*SYM_W-1:0] eq_entsym_packed;
  reg [MAX_RS-1:0] eq_entfail_packed;
  reg [2:0] eq_nent;
  reg [SYM_W-1:0] eq_last_sym;
  reg [SYM_W-1:0] eq_sym;
  reg [MAX_RS-1:0] eq_list;
  reg [ENTRY_W-1:0] eq_entry_index;

  always @(*) begin
    eq_sym = next_sym_reg[eq_req_tag_reg];
    eq_list = next_list_reg[eq_req_tag_reg];
    eq_ent_packed = {(MAX_RS * ENTRY_W) {1'b0}};
    eq_entsym_packed = {(MAX_RS * SYM_W) {1'b0}};
    eq_entfail_packed = {MAX_RS{1'b0}};
    eq_nent = 3'd0;
    eq_entry_index = {ENTRY_W{1'b0}};
    for (i = 0; i < MAX_RS; i = i + 1) begin
      if (eq_list[i]) begin
        eq_entry_index = job_ent_id[eq_req_tag_reg][ENTRY_W*i+:ENTRY_W];
        eq_ent_packed[ENTRY_W*eq_nent+:ENTRY_W] = eq_entry_index;
        eq_entsym_packed[SYM_W*eq_nent+:SYM_W] = job_rs_sym[eq_req_tag_reg][SYM_W*i+:SYM_W];
        eq_entfail_packed[eq_nent[1:0]] = ent_failed_reg[eq_entry_index];
        eq_nent = eq_nent + 3'd1;
      end
    end
    eq_last_sym = {SYM_W{1'b0}};
    for (l = 0; l < NSYM; l = l + 1) begin
      if (job_need_eq[eq_req_tag_reg][l]) begin
        eq_last_sym = l[SYM_W-1:0];
      end
    end
  end

  assign eq_take = eq_req_valid_reg && eq_req_ready;
  assign ls_take = ls_req_valid_reg && ls_req_ready;
  assign ssb_take = ssb_req_valid_reg && ssb_req_ready;
  assign eq_take_failed = !job_written[eq_req_tag_reg][eq_sym] || (|eq_entfail_packed);
  // entry releases
  reg [NENTRY-1:0] entry_decrement;

  always @(*) begin
    entry_decrement = {NENTRY{1'b0}};
    if (eq_done_take) begin
      for (i = 0; i < MAX_RS; i = i + 1) begin
        if (head_done_list[i]) begin
          entry_decrement[head_done_ents[ENTRY_W*i+:ENTRY_W]] = 1'b1;
        end
      end
    end
  end

  // entries
  always @(posedge aclk) begin
    if (!aresetn || flush) begin
      ent_valid_reg    <= {NENTRY{1'b0}};
      ent_complete_reg <= {NENTRY{1'b0}};
      ent_failed_reg   <= {NENTRY{1'b0}};
      for (e = 0; e < NENTRY; e = e + 1) begin
        ent_rsidx_reg[e] <= 2'd0;
        ent_count_reg[e] <= 4'd0;
      end
    end else begin
      for (e = 0; e < NENTRY; e = e + 1) begin
        if (entry_decrement[e] && (ent_count_reg[e] != 4'd0)) begin
          ent_count_reg[e] <= ent_count_reg[e] - 4'd1;
        end
        if (ent_valid_reg[e] && ent_complete_reg[e] && (ent_count_reg[e] == 4'd0)) begin
          ent_valid_reg[e] <= 1'b0;
        end
      end
      if (ls_done_valid) begin
        ent_complete_reg[ls_done_entry] <= 1'b1;
      end
      if (fail_found) begin
        ent_complete_reg[job_ent_id[fail_tag][ENTRY_W*fail_rsidx+:ENTRY_W]] <= 1'b1;
        ent_failed_reg[job_ent_id[fail_tag][ENTRY_W*fail_rsidx+:ENTRY_W]]   <= 1'b1;
      end
      if (grant) begin
        for (i = 0; i < MAX_RS; i = i + 1) begin
          if (i < job_rs_count[head_tag_reg]) begin
            ent_valid_reg[alloc_entry[i]]    <= 1'b1;
            ent_rsidx_reg[alloc_entry[i]]    <= i[1:0];
            ent_complete_reg[alloc_entry[i]] <= 1'b0;
            ent_failed_reg[alloc_entry[i]]   <= 1'b0;
            ent_count_reg[alloc_entry[i]]    <= counts_reg[4*i+:4];
          end
        end
      end
    end
  end

  // reservation pipeline, requests and the in-flight queue
  always @(posedge aclk) begin
    if (!aresetn || flush) begin
      head_valid_reg <= 1'b0;
      head_tag_reg <= {TAG_W{1'b0}};
      counts_valid_reg <= 1'b0;
      counts_tag_reg <= {TAG_W{1'b0}};
      counts_reg <= {(4 * MAX_RS) {1'b0}};
      ls_req_valid_reg <= 1'b0;
      ls_req_tag_reg <= {TAG_W{1'b0}};
      ls_req_rsidx_reg <= 2'd0;
      eq_req_valid_reg <= 1'b0;
      eq_req_tag_reg <= {TAG_W{1'b0}};
      eq_cool_reg <= 2'd0;
      ssb_req_valid_reg <= 1'b0;
      ssb_req_tag_reg <= {TAG_W{1'b0}};
      inflight_head_reg <= {QUEUE_LOG2{1'b0}};
      inflight_tail_reg <= {QUEUE_LOG2{1'b0}};
      inflight_count_reg <= {(QUEUE_LOG2 + 1) {1'b0}};
    end else begin

      head_valid_reg   <= head_found;
      head_tag_reg     <= head_comb;
      counts_valid_reg <= head_valid_reg;
      counts_tag_reg   <= head_tag_reg;
      counts_reg       <= counts_comb;

      if (ls_take) begin
        ls_req_valid_reg <= 1'b0;
      end else if (!ls_req_valid_reg && ls_pick_found) begin
        ls_req_valid_reg <= 1'b1;
        ls_req_tag_reg   <= ls_pick_tag;
        ls_req_rsidx_reg <= ls_pick_rsidx;
      end

      if (eq_cool_reg != 2'd0) begin
        eq_cool_reg <= eq_cool_reg - 2'd1;
      end
      if (eq_take) begin
        eq_req_valid_reg <= 1'b0;
        eq_cool_reg      <= EQ_COOLDOWN;
      end else if (!eq_req_valid_reg && (eq_cool_reg == 2'd0) && eq_pick_found &&
                   (inflight_count_reg < QUEUE_DEPTH[QUEUE_LOG2:0])) begin
        eq_req_valid_reg <= 1'b1;
        eq_req_tag_reg   <= eq_pick_tag;
      end

      if (ssb_take) begin
        ssb_req_valid_reg <= 1'b0;
      end else if (!ssb_req_valid_reg && ssb_pick_found) begin
        ssb_req_valid_reg <= 1'b1;
        ssb_req_tag_reg   <= ssb_pick_tag;
      end

      if (eq_take) begin
        inflight_reg[inflight_tail_reg] <= {
          job_ent_id[eq_req_tag_reg],
          eq_list,
          job_written[eq_req_tag_reg][eq_sym],
          page_of(job_sym_page[eq_req_tag_reg], eq_sym),
          eq_sym,
          eq_req_tag_reg
        };
        inflight_tail_reg <= inflight_tail_reg + 1'b1;
      end
      if (eq_done_take) begin
        inflight_head_reg <= inflight_head_reg + 1'b1;
      end
      if (eq_take && !eq_done_take) begin
        inflight_count_reg <= inflight_count_reg + 1'b1;
      end else if (!eq_take && eq_done_take) begin
        inflight_count_reg <= inflight_count_reg - 1'b1;
      end
    end
  end

  // flat request fields
  reg [4*PAGE_W-1:0] ssb_pages_packed;
  reg [SYM_W-1:0] ssb_first_sym;
  reg [SYM_W-1:0] ls_first_sym;

  always @(*) begin
    ssb_first_sym = job_first[ssb_req_tag_reg];
    for (i = 0; i < 4; i = i + 1) begin
      ssb_pages_packed[PAGE_W*i+:PAGE_W] =
          page_of(job_sym_page[ssb_req_tag_reg], ssb_first_sym + i[SYM_W-1:0]);
    end
    ls_first_sym = job_rs_sym[ls_req_tag_reg][SYM_W*ls_req_rsidx_reg+:SYM_W];
  end

  assign ls_req_valid = ls_req_valid_reg;
  assign ls_req_tag = ls_req_tag_reg;
  assign ls_req_entry = job_ent_id[ls_req_tag_reg][ENTRY_W*ls_req_rsidx_reg+:ENTRY_W];
  assign ls_req_page0 = page_of(job_sym_page[ls_req_tag_reg], ls_first_sym);
  assign ls_req_page1 = job_double[ls_req_tag_reg] ? page_of(
      job_sym_page[ls_req_tag_reg], ls_first_sym + 1'b1
  ) : ls_req_page0;
  assign ls_req_sym = ls_first_sym;
  assign ls_req_rsidx = ls_req_rsidx_reg;
  assign ls_req_type = job_type[ls_req_tag_reg];

  assign eq_req_valid = eq_req_valid_reg;
  assign eq_req_tag = eq_req_tag_reg;
  assign eq_req_page = page_of(job_sym_page[eq_req_tag_reg], eq_sym);
  assign eq_req_pvalid = job_written[eq_req_tag_reg][eq_sym];
  assign eq_req_sym = eq_sym;
  assign eq_req_last = (eq_sym == eq_last_sym);
  assign eq_req_isrs = job_need_ls[eq_req_tag_reg][eq_sym];
  assign eq_req_nent = eq_nent;
  assign eq_req_ent = eq_ent_packed;
  assign eq_req_entsym = eq_entsym_packed;
  assign eq_req_entfail = eq_entfail_packed;

  assign ssb_req_valid = ssb_req_valid_reg;
  assign ssb_req_tag = ssb_req_tag_reg;
  assign ssb_req_pages = ssb_pages_packed;
  assign ssb_req_first = ssb_first_sym;
  assign ssb_req_slot = job_slot[ssb_req_tag_reg];


  // next data symbol, refreshed every cycle
  always @(posedge aclk) begin
    if (!aresetn) begin
      next_has_reg <= {NJOB{1'b0}};
      for (j = 0; j < NJOB; j = j + 1) begin
        next_sym_reg[j]  <= {SYM_W{1'b0}};
        next_list_reg[j] <= {MAX_RS{1'b0}};
      end
    end else begin
      for (j = 0; j < NJOB; j = j + 1) begin
        next_sym_reg[j]  <= next_sym_comb[j];
        next_list_reg[j] <= next_list_comb[j];
        next_has_reg[j]  <= next_has_comb[j];
      end
    end
  end

  // entry releases and allocation view
  reg [2:0] free_count_comb;

  always @(*) begin
    free_count_comb = 3'd0;
    for (e = 0; e < NENTRY; e = e + 1) begin
      free_count_comb = free_count_comb + {2'd0, !ent_valid_reg[e]};
    end
  end

  genvar ga;
  generate
    for (ga = 0; ga < MAX_RS; ga = ga + 1) begin : g_alloc
      assign grant_entries[ENTRY_W*ga+:ENTRY_W] = alloc_entry[ga];
    end
  endgenerate

  assign grant_tag = head_tag_reg;
  assign ls_done_rsidx = ent_rsidx_reg[ls_done_entry];
  assign eq_take_sym = eq_sym;
  assign entry_used = ent_valid_reg;
  assign entry_free_count = free_count_comb;

endmodule
