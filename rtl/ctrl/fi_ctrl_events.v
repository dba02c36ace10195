`include "fi_defs.vh"

module fi_ctrl_events (
    input wire aclk,
    input wire aresetn,
    input wire flush,

    // page and timeline events
    input wire                      event_valid,
    input wire                      event_drop,
    input wire [    `FI_SLOT_W-1:0] start_slot,
    input wire [     `FI_SYM_W-1:0] start_sym,
    input wire [    `FI_SLOT_W-1:0] drop_slot,
    input wire [     `FI_SYM_W-1:0] drop_sym,
    input wire                      page_written_valid,
    input wire [    `FI_PAGE_W-1:0] page_written_page,
    input wire [     `FI_NPAGE-1:0] page_written_flags,
    input wire                      tl_valid,
    input wire                      tl_scs,
    input wire [`FI_FFT_LOG2_W-1:0] tl_log2,
    input wire [    `FI_SLOT_W-1:0] tl_slot,
    input wire [     `FI_PRB_W-1:0] tl_n_prb,

    // job table
    input wire [                     `FI_NJOB-1:0] job_active,
    input wire [                     `FI_NJOB-1:0] job_rs,
    input wire [                     `FI_NJOB-1:0] job_hold,
    input wire [                     `FI_NJOB-1:0] job_releasing,
    input wire [                     `FI_NJOB-1:0] job_started,
    input wire [                     `FI_NJOB-1:0] job_trig,
    input wire [                     `FI_NJOB-1:0] job_scs,
    input wire [      `FI_NJOB*`FI_FFT_LOG2_W-1:0] job_log2_bus,
    input wire [                  `FI_NJOB*13-1:0] job_sc_end_bus,
    input wire [          `FI_NJOB*`FI_SLOT_W-1:0] job_slot_bus,
    input wire [           `FI_NJOB*`FI_SYM_W-1:0] job_first_bus,
    input wire [`FI_NJOB*`FI_MAX_RS*`FI_SYM_W-1:0] job_rs_sym_bus,
    input wire [            `FI_NJOB*`FI_NSYM-1:0] job_need_ls_bus,
    input wire [            `FI_NJOB*`FI_NSYM-1:0] job_need_eq_bus,
    input wire [            `FI_NJOB*`FI_NSYM-1:0] job_need_ssb_bus,
    input wire [            `FI_NJOB*`FI_NSYM-1:0] job_need_hold_bus,
    input wire [            `FI_NJOB*`FI_NSYM-1:0] job_sym_started_bus,
    input wire [            `FI_NJOB*`FI_NSYM-1:0] job_dropped_bus,
    input wire [ `FI_NJOB*`FI_NSYM*`FI_PAGE_W-1:0] job_page_bus,

    // per job
    output reg [         `FI_NJOB-1:0] retire_late,
    output reg [         `FI_NJOB-1:0] retire_unfit,
    output reg [         `FI_NJOB-1:0] counted,
    output reg [         `FI_NJOB-1:0] trig_event,
    output reg [`FI_NJOB*`FI_NSYM-1:0] written_next_bus,

    // readers added to the page started in the previous cycle
    output reg [5:0] start_amount
);

  localparam NJOB = `FI_NJOB;
  localparam NSYM = `FI_NSYM;
  localparam MAX_RS = `FI_MAX_RS;
  localparam SYM_W = `FI_SYM_W;
  localparam SLOT_W = `FI_SLOT_W;
  localparam PAGE_W = `FI_PAGE_W;
  localparam LOG2_W = `FI_FFT_LOG2_W;

  integer j;
  integer l;
  integer g;

  `include "fi_ctrl_functions.vh"

  // job table views
  reg [SLOT_W-1:0] job_slot[0:NJOB-1];
  reg [SYM_W-1:0] job_first[0:NJOB-1];
  reg [SYM_W-1:0] job_first_rs[0:NJOB-1];
  reg [NSYM-1:0] job_need_ls[0:NJOB-1];
  reg [NSYM-1:0] job_need_eq[0:NJOB-1];
  reg [NSYM-1:0] job_need_ssb[0:NJOB-1];
  reg [NSYM-1:0] job_need_hold[0:NJOB-1];
  reg [NSYM-1:0] job_sym_started[0:NJOB-1];
  reg [NSYM-1:0] job_dropped[0:NJOB-1];
  reg [NSYM*PAGE_W-1:0] job_page[0:NJOB-1];

  always @(*) begin
    for (j = 0; j < NJOB; j = j + 1) begin
      job_slot[j] = job_slot_bus[SLOT_W*j+:SLOT_W];
      job_first[j] = job_first_bus[SYM_W*j+:SYM_W];
      job_first_rs[j] = job_rs_sym_bus[MAX_RS*SYM_W*j+:SYM_W];
      job_need_ls[j] = job_need_ls_bus[NSYM*j+:NSYM];
      job_need_eq[j] = job_need_eq_bus[NSYM*j+:NSYM];
      job_need_ssb[j] = job_need_ssb_bus[NSYM*j+:NSYM];
      job_need_hold[j] = job_need_hold_bus[NSYM*j+:NSYM];
      job_sym_started[j] = job_sym_started_bus[NSYM*j+:NSYM];
      job_dropped[j] = job_dropped_bus[NSYM*j+:NSYM];
      job_page[j] = job_page_bus[NSYM*PAGE_W*j+:NSYM*PAGE_W];
    end
  end

  wire [12:0] tl_carrier_sc = {1'b0, tl_n_prb, 3'b000} + {2'b00, tl_n_prb, 2'b00};

  // The start and drop fields are compared in parallel and picked last, because the event
  // strobes arrive late in the cycle.
  reg [NJOB-1:0] before_start;
  reg [NJOB-1:0] before_drop;
  reg [NJOB-1:0] match_start;
  reg [NJOB-1:0] match_drop;
  reg [NSYM-1:0] need_any;

  always @(*) begin
    for (j = 0; j < NJOB; j = j + 1) begin
      need_any = job_need_ls[j] | job_need_eq[j] | job_need_ssb[j] | job_need_hold[j];
      before_start[j] = slot_before(job_slot[j], job_first[j], start_slot, start_sym);
      before_drop[j] = slot_before(job_slot[j], job_first[j], drop_slot, drop_sym);
      match_start[j] = (job_slot[j] == start_slot) && need_any[start_sym];
      match_drop[j] = (job_slot[j] == drop_slot) && need_any[drop_sym];
    end
  end

  always @(*) begin
    for (j = 0; j < NJOB; j = j + 1) begin
      for (l = 0; l < NSYM; l = l + 1) begin
        written_next_bus[NSYM*j+l] = job_sym_started[j][l] && !job_dropped[j][l] &&
            page_written_flags[page_of(job_page[j], l[SYM_W-1:0])];
      end

      retire_late[j] = event_valid && job_active[j] && !job_started[j] &&
          (event_drop ? before_drop[j] : before_start[j]);
      counted[j] = event_valid && job_active[j] && !job_releasing[j] && !retire_late[j] &&
          (event_drop ? match_drop[j] : match_start[j]);
      retire_unfit[j] = tl_valid && !flush && job_active[j] && !job_started[j] &&
          !retire_late[j] && (job_slot[j] == tl_slot) && !job_hold[j] &&
          ((job_scs[j] != tl_scs) || (job_log2_bus[LOG2_W*j+:LOG2_W] != tl_log2) ||
           (job_sc_end_bus[13*j+:13] > tl_carrier_sc));

      // first rs page written now, or dropped now
      trig_event[j] = 1'b0;
      if (job_active[j] && job_rs[j] && !job_trig[j]) begin
        if (page_written_valid && !flush && job_sym_started[j][job_first_rs[j]] &&
            !job_dropped[j][job_first_rs[j]] &&
            (page_of(
                job_page[j], job_first_rs[j]
            ) == page_written_page)) begin
          trig_event[j] = 1'b1;
        end
        if (counted[j] && event_drop && (drop_sym == job_first_rs[j])) begin
          trig_event[j] = 1'b1;
        end
      end
    end
  end

  // readers of a started page, summed in the next cycle
  reg [NJOB-1:0] start_counted_reg;
  reg [SYM_W-1:0] start_sym_reg;
  reg [3:0] group_amount[0:3];

  always @(posedge aclk) begin
    if (!aresetn || flush) begin
      start_counted_reg <= {NJOB{1'b0}};
      start_sym_reg     <= {SYM_W{1'b0}};
    end else begin
      start_counted_reg <= event_drop ? {NJOB{1'b0}} : counted;
      start_sym_reg     <= start_sym;
    end
  end

  always @(*) begin
    for (g = 0; g < 4; g = g + 1) begin
      group_amount[g] = 4'd0;
    end
    for (j = 0; j < NJOB; j = j + 1) begin
      if (start_counted_reg[j]) begin
        group_amount[j%4] = group_amount[j%4] + {2'd0, reader_amount(
          job_need_ls[j][start_sym_reg],
          job_need_eq[j][start_sym_reg],
          job_need_ssb[j][start_sym_reg],
          job_need_hold[j][start_sym_reg]
        )};
      end
    end
    start_amount = ({2'd0, group_amount[0]} + {2'd0, group_amount[1]}) +
        ({2'd0, group_amount[2]} + {2'd0, group_amount[3]});
  end

endmodule
