`include "fi_defs.vh"

module fi_ctrl_commit (
    input wire flush,

    // checked descriptor
    input wire                  commit_valid,
    input wire [           4:0] check_cause,
    input wire [`FI_SLOT_W-1:0] check_slot,
    input wire [  `FI_NSYM-1:0] check_need_ls,
    input wire [  `FI_NSYM-1:0] check_need_eq,
    input wire [  `FI_NSYM-1:0] check_need_ssb,
    input wire [  `FI_NSYM-1:0] check_need_hold,
    input wire [ `FI_SYM_W-1:0] check_first_rs,

    // job table
    input wire [                    `FI_NJOB-1:0] tag_valid,
    input wire [                    `FI_NJOB-1:0] hold_open,
    input wire [         `FI_NJOB*`FI_SLOT_W-1:0] job_slot_bus,
    input wire [           `FI_NJOB*`FI_NSYM-1:0] job_need_hold_bus,
    input wire [           `FI_NJOB*`FI_NSYM-1:0] job_started_bus,
    input wire [           `FI_NJOB*`FI_NSYM-1:0] job_dropped_bus,
    input wire [`FI_NJOB*`FI_NSYM*`FI_PAGE_W-1:0] job_page_bus,

    // timeline position and page events
    input wire                  last_valid,
    input wire [`FI_SLOT_W-1:0] last_slot,
    input wire [ `FI_SYM_W-1:0] last_sym,
    input wire                  event_valid,
    input wire                  event_drop,
    input wire [`FI_SLOT_W-1:0] start_slot,
    input wire [ `FI_SYM_W-1:0] start_sym,
    input wire [`FI_SLOT_W-1:0] drop_slot,
    input wire [ `FI_SYM_W-1:0] drop_sym,
    input wire [`FI_PAGE_W-1:0] page_start_page,
    input wire [ `FI_NPAGE-1:0] page_written_flags,
    input wire                  page_written_valid,
    input wire [`FI_PAGE_W-1:0] page_written_page,

    // decision
    output reg                           accept,
    output reg [          `FI_TAG_W-1:0] new_tag,
    output reg [                    4:0] decision_cause,
    output reg [           `FI_NSYM-1:0] new_started,
    output reg [           `FI_NSYM-1:0] new_dropped,
    output reg [`FI_NSYM*`FI_PAGE_W-1:0] new_page_map,
    output reg                           new_trig,
    output reg [        2*`FI_NPAGE-1:0] commit_amount
);

  localparam NJOB = `FI_NJOB;
  localparam NSYM = `FI_NSYM;
  localparam NPAGE = `FI_NPAGE;
  localparam TAG_W = `FI_TAG_W;
  localparam SYM_W = `FI_SYM_W;
  localparam SLOT_W = `FI_SLOT_W;
  localparam PAGE_W = `FI_PAGE_W;
  localparam CAUSE_W = 5;

  localparam [CAUSE_W-1:0] CAUSE_NONE = 5'd0;
  localparam [CAUSE_W-1:0] CAUSE_FULL = 5'd1;
  localparam [CAUSE_W-1:0] CAUSE_LATE = 5'd11;

  integer j;
  integer l;

  `include "fi_ctrl_functions.vh"

  // job table views
  reg [SLOT_W-1:0] job_slot[0:NJOB-1];
  reg [NSYM-1:0] job_need_hold[0:NJOB-1];
  reg [NSYM-1:0] job_started[0:NJOB-1];
  reg [NSYM-1:0] job_dropped[0:NJOB-1];
  reg [NSYM*PAGE_W-1:0] job_page[0:NJOB-1];

  always @(*) begin
    for (j = 0; j < NJOB; j = j + 1) begin
      job_slot[j] = job_slot_bus[SLOT_W*j+:SLOT_W];
      job_need_hold[j] = job_need_hold_bus[NSYM*j+:NSYM];
      job_started[j] = job_started_bus[NSYM*j+:NSYM];
      job_dropped[j] = job_dropped_bus[NSYM*j+:NSYM];
      job_page[j] = job_page_bus[NSYM*PAGE_W*j+:NSYM*PAGE_W];
    end
  end

  reg [NJOB-1:0] free_tags;
  reg queue_full;
  reg [NSYM-1:0] started_mask;
  reg [NSYM-1:0] held_mask;
  reg [NSYM-1:0] held_dropped;
  reg [NSYM-1:0] held_found;
  reg [NSYM*PAGE_W-1:0] sym_page_any;
  reg [NSYM-1:0] new_need;
  reg [SYM_W-1:0] new_first_rs;
  reg [NSYM-1:0] started_last;
  reg [NSYM-1:0] started_start;
  reg [NSYM-1:0] started_drop;
  reg [NSYM-1:0] event_here;

  always @(*) begin
    free_tags = ~tag_valid;
    new_tag   = {TAG_W{1'b0}};
    for (j = NJOB - 1; j >= 0; j = j - 1) begin
      if (free_tags[j]) begin
        new_tag = j[TAG_W-1:0];
      end
    end
    queue_full = (free_tags == {NJOB{1'b0}});

    // A page event in the decision cycle counts as before the commit. Its start and drop
    // fields are compared in parallel and picked last, because the strobes arrive late.
    new_need   = check_need_ls | check_need_eq | check_need_ssb | check_need_hold;
    for (l = 0; l < NSYM; l = l + 1) begin
      started_last[l] = last_valid && !slot_before(last_slot, last_sym, check_slot, l[SYM_W-1:0]);
      started_start[l] = !slot_before(start_slot, start_sym, check_slot, l[SYM_W-1:0]);
      started_drop[l] = !slot_before(drop_slot, drop_sym, check_slot, l[SYM_W-1:0]);
      event_here[l] = event_drop ? ((drop_slot == check_slot) && (drop_sym == l[SYM_W-1:0])) :
          ((start_slot == check_slot) && (start_sym == l[SYM_W-1:0]));
    end
    if (!event_valid) begin
      started_mask = started_last;
    end else if (event_drop) begin
      started_mask = started_drop;
    end else begin
      started_mask = started_start;
    end

    // symbols claimed by an active hold of the slot, with their pages
    held_mask = {NSYM{1'b0}};
    held_dropped = {NSYM{1'b0}};
    held_found = {NSYM{1'b0}};
    sym_page_any = {(NSYM * PAGE_W) {1'b0}};
    for (j = 0; j < NJOB; j = j + 1) begin
      if (hold_open[j] && (job_slot[j] == check_slot)) begin
        held_mask = held_mask | job_need_hold[j];
        for (l = 0; l < NSYM; l = l + 1) begin
          if (job_need_hold[j][l] && job_started[j][l] && !held_found[l]) begin
            held_found[l] = 1'b1;
            held_dropped[l] = job_dropped[j][l];
            sym_page_any[PAGE_W*l+:PAGE_W] = page_of(job_page[j], l[SYM_W-1:0]);
          end
        end
      end
    end

    // the symbol starting in this cycle is not yet in any job map
    new_started  = new_need & started_mask;
    new_dropped  = {NSYM{1'b0}};
    new_page_map = {(NSYM * PAGE_W) {1'b0}};
    for (l = 0; l < NSYM; l = l + 1) begin
      if (new_started[l]) begin
        if (event_valid && event_here[l]) begin
          new_dropped[l] = event_drop;
          new_page_map[PAGE_W*l+:PAGE_W] = page_start_page;
        end else begin
          // a held symbol whose only page start came from an earlier placement has no page
          new_dropped[l] = held_dropped[l] || !held_found[l];
          new_page_map[PAGE_W*l+:PAGE_W] = sym_page_any[PAGE_W*l+:PAGE_W];
        end
      end
    end

    if (queue_full) begin
      decision_cause = CAUSE_FULL;
    end else if (check_cause != CAUSE_NONE) begin
      decision_cause = check_cause;
    end else if ((new_started & ~held_mask) != {NSYM{1'b0}}) begin
      decision_cause = CAUSE_LATE;
    end else begin
      decision_cause = CAUSE_NONE;
    end
    accept = commit_valid && !flush && (decision_cause == CAUSE_NONE);

    // trigger at commit when the first rs page is already written or dropped
    new_first_rs = check_first_rs;
    new_trig = 1'b0;
    if ((check_need_ls != {NSYM{1'b0}}) && new_started[new_first_rs]) begin
      if (new_dropped[new_first_rs]) begin
        new_trig = 1'b1;
      end else if (page_written_flags[new_page_map[PAGE_W*new_first_rs+:PAGE_W]] ||
                   (page_written_valid &&
                    (page_written_page == new_page_map[PAGE_W*new_first_rs+:PAGE_W]))) begin
        new_trig = 1'b1;
      end
    end

    commit_amount = {(2 * NPAGE) {1'b0}};
    if (accept) begin
      for (l = 0; l < NSYM; l = l + 1) begin
        if (new_started[l] && !new_dropped[l]) begin
          commit_amount[2*new_page_map[PAGE_W*l+:PAGE_W]+:2] = reader_amount(
              check_need_ls[l], check_need_eq[l], check_need_ssb[l], check_need_hold[l]);
        end
      end
    end
  end

endmodule
