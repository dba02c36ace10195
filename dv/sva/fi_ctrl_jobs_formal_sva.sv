`include "fi_defs.vh"

module fi_ctrl_jobs_formal_sva (
    input logic aclk,
    input logic aresetn,
    input logic flush,

    // page events and counts
    input logic                            page_start_valid,
    input logic [          `FI_PAGE_W-1:0] page_start_page,
    input logic [          `FI_SLOT_W-1:0] page_start_slot,
    input logic [           `FI_SYM_W-1:0] page_start_sym,
    input logic                            page_written_valid,
    input logic [          `FI_PAGE_W-1:0] page_written_page,
    input logic [`FI_NPAGE*`FI_RCNT_W-1:0] page_count,
    input logic [           `FI_NPAGE-1:0] page_free,
    input logic                            page_drop_valid,
    input logic [         `FI_EPOCH_W-1:0] page_start_epoch,
    input logic [         `FI_EPOCH_W-1:0] page_drop_epoch,
    input logic [         `FI_EPOCH_W-1:0] epoch,
    input logic [            `FI_NJOB-1:0] counted,
    input logic [            `FI_NJOB-1:0] retire_late,
    input logic [                     5:0] start_amount,

    // work items and completions
    input logic                    ls_req_valid,
    input logic                    ls_req_ready,
    input logic [   `FI_TAG_W-1:0] ls_req_tag,
    input logic [ `FI_ENTRY_W-1:0] ls_req_entry,
    input logic [  `FI_PAGE_W-1:0] ls_req_page0,
    input logic [  `FI_PAGE_W-1:0] ls_req_page1,
    input logic [   `FI_SYM_W-1:0] ls_req_sym,
    input logic [             1:0] ls_req_rsidx,
    input logic                    ls_done_valid,
    input logic [   `FI_TAG_W-1:0] ls_done_tag,
    input logic [ `FI_ENTRY_W-1:0] ls_done_entry,
    input logic                    eq_req_valid,
    input logic                    eq_req_ready,
    input logic [   `FI_TAG_W-1:0] eq_req_tag,
    input logic [  `FI_PAGE_W-1:0] eq_req_page,
    input logic                    eq_req_pvalid,
    input logic [   `FI_SYM_W-1:0] eq_req_sym,
    input logic                    eq_req_last,
    input logic                    eq_done_take,
    input logic                    ssb_req_valid,
    input logic                    ssb_req_ready,
    input logic [   `FI_TAG_W-1:0] ssb_req_tag,
    input logic [4*`FI_PAGE_W-1:0] ssb_req_pages,
    input logic [   `FI_SYM_W-1:0] ssb_req_first,
    input logic [  `FI_SLOT_W-1:0] ssb_req_slot,
    input logic                    ssb_done_valid,
    input logic [   `FI_TAG_W-1:0] ssb_done_tag,

    // job table
    input logic [           `FI_NJOB-1:0] valid_reg,
    input logic [           `FI_NJOB-1:0] ending_reg,
    input logic [           `FI_NJOB-1:0] trig_reg,
    input logic [`FI_NJOB*`FI_SLOT_W-1:0] slot_bus,
    input logic [  `FI_NJOB*`FI_NSYM-1:0] need_eq_bus,
    input logic [  `FI_NJOB*`FI_NSYM-1:0] eq_sent_bus,
    input logic [`FI_NJOB*`FI_MAX_RS-1:0] ls_sent_bus,
    input logic [         `FI_NJOB*3-1:0] rs_count_bus,
    input logic                           grant,
    input logic [          `FI_TAG_W-1:0] grant_tag,
    input logic [           `FI_NJOB-1:0] waiting,

    // job records
    input logic                 rep_valid,
    input logic                 rep_ready,
    input logic [`FI_REP_W-1:0] rep_data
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
  localparam int RCNT_W = `FI_RCNT_W;
  localparam int RECORD_WAIT = NJOB;

  logic run;
  logic ls_take;
  logic eq_take;
  logic ssb_take;
  logic record_take;
  logic [TAG_W-1:0] record_tag;
  logic [3:0] record_outcome;

  assign run = aresetn && !flush;
  assign ls_take = ls_req_valid && ls_req_ready;
  assign eq_take = eq_req_valid && eq_req_ready;
  assign ssb_take = ssb_req_valid && ssb_req_ready;
  assign record_take = rep_valid && rep_ready;
  assign record_tag = rep_data[12+:TAG_W];
  assign record_outcome = rep_data[20+:4];

  function automatic logic [NSYM-1:0] need_eq(input int tag);
    return need_eq_bus[NSYM*tag+:NSYM];
  endfunction

  function automatic logic [NSYM-1:0] eq_sent(input int tag);
    return eq_sent_bus[NSYM*tag+:NSYM];
  endfunction

  // a page start or drop is current when it carries the epoch of the latest placement
  logic event_stale;
  logic start_stale_prev;

  assign event_stale = page_drop_valid ? page_drop_epoch != epoch :
      page_start_valid && page_start_epoch != epoch;

  always_ff @(posedge aclk)
    start_stale_prev <= run && page_start_valid && !page_drop_valid && event_stale;

  // symbol held by each page, whether its last word is written and whether it started stale
  logic [ NPAGE-1:0] page_done;
  logic [ NPAGE-1:0] page_owned;
  logic [ NPAGE-1:0] page_stale;
  logic [SLOT_W-1:0] page_slot  [NPAGE];
  logic [ SYM_W-1:0] page_sym   [NPAGE];

  always_ff @(posedge aclk) begin
    if (!run) begin
      page_done  <= '0;
      page_owned <= '0;
    end else begin
      if (page_written_valid && page_written_page < NPAGE) page_done[page_written_page] <= 1'b1;
      if (page_start_valid && page_start_page < NPAGE) begin
        page_done[page_start_page]  <= 1'b0;
        page_owned[page_start_page] <= 1'b1;
        page_stale[page_start_page] <= event_stale;
        page_slot[page_start_page]  <= page_start_slot;
        page_sym[page_start_page]   <= page_start_sym;
      end
    end
  end

  function automatic logic page_holds(input logic [PAGE_W-1:0] page, input logic [SLOT_W-1:0] slot,
                                      input logic [SYM_W-1:0] sym);
    return page < NPAGE && page_done[page] && !page_stale[page] && page_slot[page] == slot &&
        page_sym[page] == sym;
  endfunction

  // readers of each page among the work items still with a unit
  logic [2*PAGE_W-1:0] ls_pages[1<<(TAG_W+ENTRY_W)];
  logic [(1<<(TAG_W+ENTRY_W))-1:0] ls_open;
  logic [4*PAGE_W-1:0] ssb_pages[NJOB];
  logic [NJOB-1:0] ssb_open;
  logic [PAGE_W:0] eq_pages[$];
  int in_use[NPAGE];

  always_ff @(posedge aclk) begin
    if (!run) begin
      ls_open  <= '0;
      ssb_open <= '0;
      eq_pages.delete();
      for (int p = 0; p < NPAGE; p++) in_use[p] <= 0;
    end else begin
      automatic int change[NPAGE];
      for (int p = 0; p < NPAGE; p++) change[p] = 0;
      if (ls_done_valid && ls_open[{ls_done_tag, ls_done_entry}]) begin
        ls_open[{ls_done_tag, ls_done_entry}] <= 1'b0;
        change[ls_pages[{ls_done_tag, ls_done_entry}][0+:PAGE_W]]--;
        change[ls_pages[{ls_done_tag, ls_done_entry}][PAGE_W+:PAGE_W]]--;
      end
      if (ls_take) begin
        ls_open[{ls_req_tag, ls_req_entry}]  <= 1'b1;
        ls_pages[{ls_req_tag, ls_req_entry}] <= {ls_req_page1, ls_req_page0};
        change[ls_req_page0]++;
        change[ls_req_page1]++;
      end
      if (eq_done_take && eq_pages.size() != 0) begin
        if (eq_pages[0][PAGE_W]) change[eq_pages[0][PAGE_W-1:0]]--;
        void'(eq_pages.pop_front());
      end
      if (eq_take) begin
        eq_pages.push_back({eq_req_pvalid, eq_req_page});
        if (eq_req_pvalid) change[eq_req_page]++;
      end
      if (ssb_done_valid && ssb_open[ssb_done_tag]) begin
        ssb_open[ssb_done_tag] <= 1'b0;
        for (int i = 0; i < 4; i++) change[ssb_pages[ssb_done_tag][i*PAGE_W+:PAGE_W]]--;
      end
      if (ssb_take) begin
        ssb_open[ssb_req_tag]  <= 1'b1;
        ssb_pages[ssb_req_tag] <= ssb_req_pages;
        for (int i = 0; i < 4; i++) change[ssb_req_pages[i*PAGE_W+:PAGE_W]]++;
      end
      for (int p = 0; p < NPAGE; p++) in_use[p] <= in_use[p] + change[p];
    end
  end

  // order in which jobs were triggered, jobs of one page in commit order
  logic [NJOB-1:0] trig_prev;
  logic [NJOB-1:0] valid_prev;
  logic [NJOB-1:0] trig_rise;
  logic [NJOB-1:0] earlier[NJOB];
  logic [NJOB-1:0] committed_before[NJOB];

  assign trig_rise = trig_reg & valid_reg & ~trig_prev;

  always_ff @(posedge aclk) begin
    valid_prev <= aresetn ? valid_reg : '0;
    // a freed tag leaves every commit record, so a job committed later into it is younger
    for (int t = 0; t < NJOB; t++) begin
      if (valid_reg[t] && !valid_prev[t]) committed_before[t] <= valid_prev;
      else committed_before[t] <= committed_before[t] & valid_reg;
    end
    if (!run) begin
      trig_prev <= '0;
      for (int t = 0; t < NJOB; t++) earlier[t] <= '0;
    end else begin
      trig_prev <= trig_reg & valid_reg;
      // a freed tag leaves every trigger record, so a job committed later into it is younger
      for (int t = 0; t < NJOB; t++) begin
        if (trig_rise[t]) earlier[t] <= (trig_prev | (trig_rise & committed_before[t])) & valid_reg;
        else earlier[t] <= earlier[t] & valid_reg;
        if (!valid_reg[t]) earlier[t] <= '0;
      end
    end
  end

  // cycles with the record port ready in which an ended job waits for its record
  int record_wait[NJOB];

  always_ff @(posedge aclk) begin
    for (int t = 0; t < NJOB; t++) begin
      if (!run || !(valid_reg[t] && ending_reg[t]) || (record_take && record_tag == t))
        record_wait[t] <= 0;
      else if (rep_ready) record_wait[t] <= record_wait[t] + 1;
    end
  end

  logic [SYM_W-1:0] eq_last_sym;

  always_comb begin
    automatic logic [NSYM-1:0] mask = need_eq_bus[NSYM*eq_req_tag+:NSYM];
    eq_last_sym = '0;
    for (int l = 0; l < NSYM; l++) begin
      if (mask[l]) eq_last_sym = SYM_W'(l);
    end
  end

  // a page is claimed only with no reader left
  a_claim_zero :
  assert property (@(posedge aclk) disable iff (!run)
      page_start_valid |-> page_count[RCNT_W*page_start_page+:RCNT_W] == '0)
  else $error("fi_ctrl: page %0d claimed with readers left", page_start_page);

  a_claim_unread :
  assert property (@(posedge aclk) disable iff (!run)
      page_start_valid |-> page_start_page < NPAGE && in_use[page_start_page] == 0)
  else $error("fi_ctrl: page %0d claimed while a unit reads it", page_start_page);

  // a page start or drop of an earlier epoch matches no job, retires none and gets no reader,
  // and its page is free once written
  a_stale_unmatched :
  assert property (@(posedge aclk) disable iff (!run)
      event_stale |-> counted == '0 && retire_late == '0)
  else $error("fi_ctrl: page start or drop of an earlier epoch matched a job");

  a_stale_unread :
  assert property (@(posedge aclk) disable iff (!run) start_stale_prev |-> start_amount == '0)
  else $error("fi_ctrl: page of an earlier epoch got readers at its start");

  for (genvar p = 0; p < NPAGE; p++) begin : g_stale
    a_stale_no_reader :
    assert property (@(posedge aclk) disable iff (!run)
        page_owned[p] && page_stale[p] |-> page_count[RCNT_W*p+:RCNT_W] == '0 && in_use[p] == 0)
    else $error("fi_ctrl: page %0d of an earlier epoch has a reader", p);

    a_stale_free :
    assert property (@(posedge aclk) disable iff (!run)
        page_owned[p] && page_stale[p] && page_done[p] |-> page_free[p])
    else $error("fi_ctrl: page %0d of an earlier epoch kept after it was written", p);
  end

  // work items name written pages of their own symbols
  a_ls_page :
  assert property (@(posedge aclk) disable iff (!run) ls_take |-> page_holds(
      ls_req_page0, slot_bus[SLOT_W*ls_req_tag+:SLOT_W], ls_req_sym
  ) && (ls_req_page1 == ls_req_page0 || page_holds(
      ls_req_page1, slot_bus[SLOT_W*ls_req_tag+:SLOT_W], ls_req_sym + 1'b1
  )))
  else $error("fi_ctrl: ls work item on a page without its symbol");

  a_eq_page :
  assert property (@(posedge aclk) disable iff (!run) eq_take && eq_req_pvalid |-> page_holds(
      eq_req_page, slot_bus[SLOT_W*eq_req_tag+:SLOT_W], eq_req_sym
  ))
  else $error("fi_ctrl: eq work item on a page without its symbol");

  a_ssb_page :
  assert property (@(posedge aclk) disable iff (!run) ssb_take |-> page_holds(
      ssb_req_pages[0+:PAGE_W], ssb_req_slot, ssb_req_first
  ) && page_holds(
      ssb_req_pages[PAGE_W+:PAGE_W], ssb_req_slot, ssb_req_first + SYM_W'(1)
  ) && page_holds(
      ssb_req_pages[2*PAGE_W+:PAGE_W], ssb_req_slot, ssb_req_first + SYM_W'(2)
  ) && page_holds(
      ssb_req_pages[3*PAGE_W+:PAGE_W], ssb_req_slot, ssb_req_first + SYM_W'(3)
  ))
  else $error("fi_ctrl: ssb work item on pages without its symbols");

  // data symbols of a job go out once each, in symbol order
  a_eq_order :
  assert property (@(posedge aclk) disable iff (!run) eq_take |-> valid_reg[eq_req_tag] && need_eq(
      eq_req_tag
  ) [eq_req_sym] && (eq_sent(
      eq_req_tag
  ) >> eq_req_sym) == '0)
  else $error("fi_ctrl: data symbol %0d of job %0d out of order", eq_req_sym, eq_req_tag);

  a_eq_last :
  assert property (@(posedge aclk) disable iff (!run)
      eq_req_valid |-> eq_req_last == (eq_req_sym == eq_last_sym))
  else $error("fi_ctrl: last flag wrong on data symbol %0d", eq_req_sym);

  a_eq_complete :
  assert property (@(posedge aclk) disable iff (!run) record_take && record_outcome == 4'd0 |->
      eq_sent(
      record_tag
  ) == need_eq(
      record_tag
  ))
  else $error("fi_ctrl: job %0d done with data symbols left", record_tag);

  a_ls_once :
  assert property (@(posedge aclk) disable iff (!run) ls_take |->
      valid_reg[ls_req_tag] && !ls_sent_bus[MAX_RS*ls_req_tag+ls_req_rsidx] &&
      ls_req_rsidx < rs_count_bus[3*ls_req_tag+:3])
  else $error("fi_ctrl: RS estimate %0d of job %0d sent twice", ls_req_rsidx, ls_req_tag);

  // reservations in trigger order
  a_grant_oldest :
  assert property (@(posedge aclk) disable iff (!run) grant |-> (earlier[grant_tag] & waiting) == '0)
  else $error("fi_ctrl: job %0d reserved ahead of an older job", grant_tag);

  // an ended job gets its record within one ready cycle per job
  for (genvar t = 0; t < NJOB; t++) begin : g_job
    a_record_progress :
    assert property (@(posedge aclk) disable iff (!run) record_wait[t] < RECORD_WAIT)
    else $error("fi_ctrl: job %0d waits for its record", t);
  end

endmodule

bind fi_ctrl_jobs fi_ctrl_jobs_formal_sva u_fi_ctrl_jobs_formal_sva (
    .aclk              (aclk),
    .aresetn           (aresetn),
    .flush             (flush),
    .page_start_valid  (page_start_valid),
    .page_start_page   (page_start_page),
    .page_start_slot   (page_start_slot),
    .page_start_sym    (page_start_sym),
    .page_written_valid(page_written_valid),
    .page_written_page (page_written_page),
    .page_count        (unused_page_count),
    .page_free         (page_free),
    .page_drop_valid   (page_drop_valid),
    .page_start_epoch  (page_start_epoch),
    .page_drop_epoch   (page_drop_epoch),
    .epoch             (epoch),
    .counted           (counted),
    .retire_late       (retire_late),
    .start_amount      (start_amount),
    .ls_req_valid      (ls_req_valid),
    .ls_req_ready      (ls_req_ready),
    .ls_req_tag        (ls_req_tag),
    .ls_req_entry      (ls_req_entry),
    .ls_req_page0      (ls_req_page0),
    .ls_req_page1      (ls_req_page1),
    .ls_req_sym        (ls_req_sym),
    .ls_req_rsidx      (ls_req_rsidx),
    .ls_done_valid     (ls_done_valid),
    .ls_done_tag       (ls_done_tag),
    .ls_done_entry     (ls_done_entry),
    .eq_req_valid      (eq_req_valid),
    .eq_req_ready      (eq_req_ready),
    .eq_req_tag        (eq_req_tag),
    .eq_req_page       (eq_req_page),
    .eq_req_pvalid     (eq_req_pvalid),
    .eq_req_sym        (eq_req_sym),
    .eq_req_last       (eq_req_last),
    .eq_done_take      (eq_done_take),
    .ssb_req_valid     (ssb_req_valid),
    .ssb_req_ready     (ssb_req_ready),
    .ssb_req_tag       (ssb_req_tag),
    .ssb_req_pages     (ssb_req_pages),
    .ssb_req_first     (ssb_req_first),
    .ssb_req_slot      (ssb_req_slot),
    .ssb_done_valid    (ssb_done_valid),
    .ssb_done_tag      (ssb_done_tag),
    .valid_reg         (valid_reg),
    .ending_reg        (ending_reg),
    .trig_reg          (trig_reg),
    .slot_bus          (slot_bus),
    .need_eq_bus       (need_eq_bus),
    .eq_sent_bus       (eq_sent_bus),
    .ls_sent_bus       (ls_sent_bus),
    .rs_count_bus      (rs_count_bus),
    .grant             (grant),
    .grant_tag         (grant_tag),
    .waiting           (u_dispatch.waiting),
    .rep_valid         (rep_valid),
    .rep_ready         (rep_ready),
    .rep_data          (rep_data)
);
