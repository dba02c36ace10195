`include "fi_defs.vh"

module fi_fft_capture_sva (
    input logic                  aclk,
    input logic                  aresetn,
    input logic                  flush,
    input logic                  ann_valid_reg,
    input logic                  events_ready,
    input logic                  begin_window,
    input logic                  any_free,
    input logic [ `FI_NPAGE-1:0] page_free,
    input logic [ `FI_NPAGE-1:0] busy_reg,
    input logic [`FI_PAGE_W-1:0] lowest,
    input logic                  written_valid,
    input logic [`FI_PAGE_W-1:0] written_page,
    input logic                  capture_reg,
    input logic [          11:0] count_reg,
    input logic [          11:0] mask_reg,
    input logic                  claim_valid,
    input logic                  drop_valid,
    input logic [ `FI_IDX_W-1:0] sv_index,
    input logic                  tl_valid,
    input logic [  `FI_TL_W-1:0] tl_event,
    input logic                  in_valid_reg,
    input logic                  head_pop
);

  // at most four announced symbols wait
  a_events_fit :
  assert property (@(posedge aclk) disable iff (!aresetn || flush) ann_valid_reg |-> events_ready)
  else $error("fi_fft_capture: more than four pending events");

  a_claim_lowest :
  assert property (@(posedge aclk) disable iff (!aresetn || flush)
      begin_window && any_free |-> page_free[lowest] && !busy_reg[lowest] &&
          ((page_free & ~busy_reg & ((`FI_NPAGE'(1) << lowest) - 1'b1)) == '0))
  else $error("fi_fft_capture: page %0d is not the lowest free page", lowest);

  a_written_busy :
  assert property (@(posedge aclk) disable iff (!aresetn || flush) written_valid |-> busy_reg[written_page])
  else $error("fi_fft_capture: page %0d written but not claimed", written_page);

  a_count_range :
  assert property (@(posedge aclk) disable iff (!aresetn || flush) capture_reg |-> count_reg <= mask_reg)
  else $error("fi_fft_capture: window count past its size");

  a_one_event :
  assert property (@(posedge aclk) disable iff (!aresetn || flush) !(claim_valid && drop_valid))
  else $error("fi_fft_capture: claim and drop together");

  // head bound Hv = 2 N + 2 cpx + 4 vectors with cpx = c_max N / 128, counted from the push. N
  // and cpx are the larger of the event and the one announced before it, and Hv is raised to that
  // of any event ahead of it or in capture at the push, which covers a change of FFT size.
  localparam int EVENTS = 4;
  localparam int CMAX_30K = 11;
  localparam int CMAX_15K = 10;
  localparam int MISSED = 4;

  function automatic int longest(logic [3:0] log2, logic scs);
    int size = 1 << log2;
    return size + (scs ? CMAX_30K : CMAX_15K) * size / 128;
  endfunction

  // lead rule: the event starts at most Lx = N + cpx after sv_index. The bound holds only under
  // it, so an event announced further ahead is reported, and neither it nor an event queued
  // behind it is checked.
  int previous_lx;
  int ann_reach;
  logic ann_lawful;

  always_ff @(posedge aclk) begin
    if (!aresetn || flush) begin
      previous_lx <= 0;
    end else if (tl_valid) begin
      automatic int lx = longest(tl_event[`FI_TL_LOG2_LSB+:4], tl_event[`FI_TL_SCS_LSB]);
      automatic int allowed = (previous_lx > lx) ? previous_lx : lx;
      automatic longint lead = longint'($signed(tl_event[`FI_TL_START_LSB+:`FI_IDX_W] - sv_index));

      previous_lx <= lx;
      ann_reach   <= 2 * allowed;
      ann_lawful  <= lead <= longint'(allowed);
      if (lead > longint'(allowed)) begin
        $display("fi_fft_capture: slot %0d symbol %0d starts %0d samples after sv_index, Lx %0d, %s",
                 tl_event[`FI_TL_SLOT_LSB+:`FI_SLOT_W], tl_event[`FI_TL_SYM_LSB+:`FI_SYM_W], lead, allowed,
                 "head bound not checked");
      end
    end
  end

  // queued events, head first
  int held;
  int last_reach;
  int reach[EVENTS];
  int waited[EVENTS];
  int limit[EVENTS];
  logic [EVENTS-1:0] lawful;
  logic [EVENTS-1:0] checked;

  always_ff @(posedge aclk) begin
    if (!aresetn || flush) begin
      held       <= 0;
      last_reach <= 0;
    end else begin
      automatic int count = held;
      automatic int widest = capture_reg ? last_reach : 0;
      automatic logic ahead_lawful = 1'b1;
      automatic int next_reach[EVENTS] = reach;
      automatic int next_waited[EVENTS];
      automatic int next_limit[EVENTS] = limit;
      automatic logic [EVENTS-1:0] next_lawful = lawful;
      automatic logic [EVENTS-1:0] next_checked = checked;

      for (int k = 0; k < EVENTS; k++) begin
        next_waited[k] = waited[k] + int'(in_valid_reg);
        if (k < held && reach[k] > widest) widest = reach[k];
        if (k < held && !(k == 0 && head_pop)) ahead_lawful &= lawful[k];
      end

      if (head_pop && held > 0) begin
        last_reach <= reach[0];
        for (int k = 0; k < EVENTS - 1; k++) begin
          next_reach[k]   = next_reach[k+1];
          next_waited[k]  = next_waited[k+1];
          next_limit[k]   = next_limit[k+1];
          next_lawful[k]  = next_lawful[k+1];
          next_checked[k] = next_checked[k+1];
        end
        count--;
      end

      if (ann_valid_reg && events_ready && count < EVENTS) begin
        next_reach[count]   = ann_reach;
        next_waited[count]  = 0;
        next_limit[count]   = ((ann_reach > widest) ? ann_reach : widest) + MISSED;
        next_lawful[count]  = ann_lawful;
        next_checked[count] = ann_lawful && ahead_lawful;
        count++;
      end

      held    <= count;
      reach   <= next_reach;
      waited  <= next_waited;
      limit   <= next_limit;
      lawful  <= next_lawful;
      checked <= next_checked;
    end
  end

  a_head_leaves :
  assert property (@(posedge aclk) disable iff (!aresetn || flush)
      held > 0 && checked[0] |-> waited[0] < limit[0])
  else $error("fi_fft_capture: head event queued %0d vectors ago, bound %0d", waited[0], limit[0]);

endmodule

bind fi_fft_capture fi_fft_capture_sva u_fi_fft_capture_sva (
    .aclk         (aclk),
    .aresetn      (aresetn),
    .flush        (flush),
    .ann_valid_reg(ann_valid_reg),
    .events_ready (events_ready),
    .begin_window (begin_window),
    .any_free     (any_free),
    .page_free    (page_free),
    .busy_reg     (busy_reg),
    .lowest       (lowest),
    .written_valid(written_valid),
    .written_page (written_page),
    .capture_reg  (capture_reg),
    .count_reg    (count_reg),
    .mask_reg     (mask_reg),
    .claim_valid  (claim_valid_reg),
    .drop_valid   (drop_valid_reg),
    .sv_index     (sv_index),
    .tl_valid     (tl_valid),
    .tl_event     (tl_event),
    .in_valid_reg (in_valid_reg),
    .head_pop     (head_pop)
);
