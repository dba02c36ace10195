`include "fi_defs.vh"

module fi_ctrl_reader_sva (
    input logic aclk,
    input logic aresetn,
    input logic flush,

    // readers counted at a page start
    input logic                  page_start_valid,
    input logic [`FI_PAGE_W-1:0] page_start_page,
    input logic [`FI_SLOT_W-1:0] page_start_slot,
    input logic [ `FI_SYM_W-1:0] page_start_sym,
    input logic [  `FI_NJOB-1:0] counted,
    input logic                  event_drop,
    input logic [ `FI_SYM_W-1:0] event_sym,

    // readers counted at a late commit
    input logic                            accept,
    input logic [           `FI_TAG_W-1:0] new_tag,
    input logic [          `FI_SLOT_W-1:0] check_slot,
    input logic [            `FI_NSYM-1:0] check_need_ls,
    input logic [            `FI_NSYM-1:0] check_need_eq,
    input logic [            `FI_NSYM-1:0] check_need_ssb,
    input logic [            `FI_NSYM-1:0] check_need_hold,
    input logic [            `FI_NSYM-1:0] new_started,
    input logic [            `FI_NSYM-1:0] new_dropped,
    input logic [`FI_NSYM*`FI_PAGE_W-1:0] new_page_map,

    // job table
    input logic [                       `FI_NJOB-1:0] job_double,
    input logic [    `FI_NJOB*`FI_MAX_RS*`FI_SYM_W-1:0] rs_sym_bus,
    input logic [              `FI_NJOB*`FI_NSYM-1:0] need_ls_bus,
    input logic [              `FI_NJOB*`FI_NSYM-1:0] need_eq_bus,
    input logic [              `FI_NJOB*`FI_NSYM-1:0] need_ssb_bus,
    input logic [              `FI_NJOB*`FI_NSYM-1:0] need_hold_bus,
    input logic [              `FI_NJOB*`FI_NSYM-1:0] started_bus,
    input logic [              `FI_NJOB*`FI_NSYM-1:0] dropped_bus,
    input logic [   `FI_NJOB*`FI_NSYM*`FI_PAGE_W-1:0] page_bus,

    // releases
    input logic                  ls_done_valid,
    input logic [ `FI_TAG_W-1:0] ls_done_tag,
    input logic [           1:0] ls_done_rsidx,
    input logic                  fail_found,
    input logic [ `FI_TAG_W-1:0] fail_tag,
    input logic [           1:0] fail_rsidx,
    input logic                  eq_done_take,
    input logic                  head_done_pvalid,
    input logic [ `FI_TAG_W-1:0] head_done_tag,
    input logic [ `FI_SYM_W-1:0] head_done_sym,
    input logic [`FI_PAGE_W-1:0] head_done_page,
    input logic                  ssb_done_valid,
    input logic [ `FI_TAG_W-1:0] ssb_done_tag,
    input logic                  lost_found,
    input logic [ `FI_TAG_W-1:0] lost_tag,
    input logic                  hold_release_valid,
    input logic [ `FI_TAG_W-1:0] hold_release_tag
);

  localparam int NJOB = `FI_NJOB;
  localparam int NSYM = `FI_NSYM;
  localparam int NPAGE = `FI_NPAGE;
  localparam int MAX_RS = `FI_MAX_RS;
  localparam int SYM_W = `FI_SYM_W;
  localparam int SLOT_W = `FI_SLOT_W;
  localparam int PAGE_W = `FI_PAGE_W;

  logic run;
  assign run = aresetn && !flush;

  // symbol held by each started page
  logic [NPAGE-1:0] page_owned;
  logic [SLOT_W-1:0] page_slot[NPAGE];
  logic [SYM_W-1:0] page_sym[NPAGE];

  always_ff @(posedge aclk) begin
    if (!run) begin
      page_owned <= '0;
    end else if (page_start_valid && page_start_page < NPAGE) begin
      page_owned[page_start_page] <= 1'b1;
      page_slot[page_start_page]  <= page_start_slot;
      page_sym[page_start_page]   <= page_start_sym;
    end
  end

  function automatic logic page_holds(input logic [PAGE_W-1:0] page, input logic [SLOT_W-1:0] slot,
                                      input int sym);
    if (page_start_valid && page == page_start_page)
      return page_start_slot == slot && page_start_sym == SYM_W'(sym);
    return page < NPAGE && page_owned[page] && page_slot[page] == slot &&
        page_sym[page] == SYM_W'(sym);
  endfunction

  function automatic logic [PAGE_W-1:0] page_of(input int tag, input int sym);
    return page_bus[(NSYM*tag+sym)*PAGE_W+:PAGE_W];
  endfunction

  // readers counted per job and symbol, with the page they were counted on
  logic [NSYM-1:0] ls_count[NJOB];
  logic [NSYM-1:0] eq_count[NJOB];
  logic [NSYM-1:0] ssb_count[NJOB];
  logic [NSYM-1:0] hold_count[NJOB];
  logic [PAGE_W-1:0] count_page[NJOB][NSYM];

  // releases of this cycle, and those with no counted reader behind them
  logic [NSYM-1:0] ls_release[NJOB];
  logic [NSYM-1:0] eq_release[NJOB];
  logic [NSYM-1:0] ssb_release[NJOB];
  logic [NSYM-1:0] hold_release[NJOB];
  logic uncounted;
  logic wrong_page;

  always_comb begin
    for (int t = 0; t < NJOB; t++) begin
      ls_release[t]   = '0;
      eq_release[t]   = '0;
      ssb_release[t]  = '0;
      hold_release[t] = '0;
    end
    if (ls_done_valid) begin
      automatic int first = rs_sym_bus[(MAX_RS*ls_done_tag+ls_done_rsidx)*SYM_W+:SYM_W];
      ls_release[ls_done_tag][first] = 1'b1;
      if (job_double[ls_done_tag]) ls_release[ls_done_tag][first+1] = 1'b1;
    end
    if (fail_found && job_double[fail_tag]) begin
      automatic int first = rs_sym_bus[(MAX_RS*fail_tag+fail_rsidx)*SYM_W+:SYM_W];
      if (!dropped_bus[NSYM*fail_tag+first]) ls_release[fail_tag][first] = 1'b1;
      else if (!dropped_bus[NSYM*fail_tag+first+1]) ls_release[fail_tag][first+1] = 1'b1;
    end
    if (eq_done_take && head_done_pvalid) eq_release[head_done_tag][head_done_sym] = 1'b1;
    if (ssb_done_valid) begin
      ssb_release[ssb_done_tag] = need_ssb_bus[NSYM*ssb_done_tag+:NSYM] &
          ~dropped_bus[NSYM*ssb_done_tag+:NSYM];
    end
    if (lost_found && !(ssb_done_valid && ssb_done_tag == lost_tag)) begin
      ssb_release[lost_tag] = need_ssb_bus[NSYM*lost_tag+:NSYM] & ~dropped_bus[NSYM*lost_tag+:NSYM];
    end
    if (hold_release_valid) begin
      hold_release[hold_release_tag] = need_hold_bus[NSYM*hold_release_tag+:NSYM] &
          started_bus[NSYM*hold_release_tag+:NSYM] & ~dropped_bus[NSYM*hold_release_tag+:NSYM];
    end

    uncounted  = 1'b0;
    wrong_page = 1'b0;
    for (int t = 0; t < NJOB; t++) begin
      for (int l = 0; l < NSYM; l++) begin
        if ((ls_release[t][l] && !ls_count[t][l]) || (eq_release[t][l] && !eq_count[t][l]) ||
            (ssb_release[t][l] && !ssb_count[t][l]) || (hold_release[t][l] && !hold_count[t][l]))
          uncounted = 1'b1;
        if ((ls_release[t][l] || eq_release[t][l] || ssb_release[t][l] || hold_release[t][l]) &&
            page_of(t, l) != count_page[t][l])
          wrong_page = 1'b1;
      end
    end
    if (eq_done_take && head_done_pvalid && head_done_page != count_page[head_done_tag][head_done_sym])
      wrong_page = 1'b1;
  end

  always_ff @(posedge aclk) begin
    if (!run) begin
      for (int t = 0; t < NJOB; t++) begin
        ls_count[t]   <= '0;
        eq_count[t]   <= '0;
        ssb_count[t]  <= '0;
        hold_count[t] <= '0;
      end
    end else begin
      for (int t = 0; t < NJOB; t++) begin
        ls_count[t]   <= ls_count[t] & ~ls_release[t];
        eq_count[t]   <= eq_count[t] & ~eq_release[t];
        ssb_count[t]  <= ssb_count[t] & ~ssb_release[t];
        hold_count[t] <= hold_count[t] & ~hold_release[t];
        if (counted[t] && !event_drop) begin
          ls_count[t][event_sym]   <= need_ls_bus[NSYM*t+event_sym];
          eq_count[t][event_sym]   <= need_eq_bus[NSYM*t+event_sym];
          ssb_count[t][event_sym]  <= need_ssb_bus[NSYM*t+event_sym];
          hold_count[t][event_sym] <= need_hold_bus[NSYM*t+event_sym];
          count_page[t][event_sym] <= page_start_page;
        end
      end

      // a late commit counts readers only on pages that hold its symbols
      if (accept) begin
        for (int l = 0; l < NSYM; l++) begin
          automatic logic [PAGE_W-1:0] page = new_page_map[PAGE_W*l+:PAGE_W];
          automatic logic real_page = new_started[l] && !new_dropped[l] &&
              page_holds(page, check_slot, l);
          ls_count[new_tag][l]   <= real_page && check_need_ls[l];
          eq_count[new_tag][l]   <= real_page && check_need_eq[l];
          ssb_count[new_tag][l]  <= real_page && check_need_ssb[l];
          hold_count[new_tag][l] <= real_page && check_need_hold[l];
          count_page[new_tag][l] <= page;
        end
      end
    end
  end

  a_release_counted :
  assert property (@(posedge aclk) disable iff (!run) !uncounted)
  else $error("fi_ctrl: a page release for a reader that was never counted");

  a_release_page :
  assert property (@(posedge aclk) disable iff (!run) !wrong_page)
  else $error("fi_ctrl: a page release on another page than its reader was counted on");

endmodule

bind fi_ctrl_jobs fi_ctrl_reader_sva u_fi_ctrl_reader_sva (
    .aclk              (aclk),
    .aresetn           (aresetn),
    .flush             (flush),
    .page_start_valid  (page_start_valid),
    .page_start_page   (page_start_page),
    .page_start_slot   (page_start_slot),
    .page_start_sym    (page_start_sym),
    .counted           (counted),
    .event_drop        (event_drop),
    .event_sym         (event_sym),
    .accept            (accept),
    .new_tag           (new_tag),
    .check_slot        (check_slot),
    .check_need_ls     (check_need_ls),
    .check_need_eq     (check_need_eq),
    .check_need_ssb    (check_need_ssb),
    .check_need_hold   (check_need_hold),
    .new_started       (new_started),
    .new_dropped       (new_dropped),
    .new_page_map      (new_page_map),
    .job_double        (double_reg),
    .rs_sym_bus        (rs_sym_bus),
    .need_ls_bus       (need_ls_bus),
    .need_eq_bus       (need_eq_bus),
    .need_ssb_bus      (need_ssb_bus),
    .need_hold_bus     (need_hold_bus),
    .started_bus       (started_bus),
    .dropped_bus       (dropped_bus),
    .page_bus          (page_bus),
    .ls_done_valid     (ls_done_valid && !flush),
    .ls_done_tag       (ls_done_tag),
    .ls_done_rsidx     (ls_done_rsidx),
    .fail_found        (fail_found && !flush),
    .fail_tag          (fail_tag),
    .fail_rsidx        (fail_rsidx),
    .eq_done_take      (eq_done_take),
    .head_done_pvalid  (head_done_pvalid),
    .head_done_tag     (head_done_tag),
    .head_done_sym     (head_done_sym),
    .head_done_page    (head_done_page),
    .ssb_done_valid    (ssb_done_valid && !flush),
    .ssb_done_tag      (ssb_done_tag),
    .lost_found        (lost_found && !flush),
    .lost_tag          (lost_tag),
    .hold_release_valid(hold_release_valid && !flush),
    .hold_release_tag  (hold_release_tag)
);
