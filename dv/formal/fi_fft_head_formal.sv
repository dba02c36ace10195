`include "fi_defs.vh"

module fi_fft_head_formal (
    input logic                  aclk,
    input logic                  aresetn,
    input logic                  flush,
    input logic                  sv_valid,
    input logic [ `FI_VEC_W-1:0] sv_data,
    input logic [ `FI_IDX_W-1:0] sv_index,
    input logic                  tl_valid,
    input logic [  `FI_TL_W-1:0] tl_event,
    input logic [ `FI_NPAGE-1:0] page_free,
    input logic                  written_valid,
    input logic [`FI_PAGE_W-1:0] written_page,
    input logic                  want_event,
    input logic                  abort
);

  localparam int EVENTS = 4;
  localparam int IDX_W = `FI_IDX_W;
  localparam int LOG2_MIN = 2;
  localparam int LOG2_MAX = 5;
  localparam int CMAX_30K = 11;
  localparam int CMAX_15K = 10;
  localparam int MISSED = 4;
  localparam int REACH_MAX = 2 * ((1 << LOG2_MAX) + ((CMAX_30K << LOG2_MAX) >> 7));
  localparam int PAST = 32;

  logic events_room;

  fi_fft_capture dut (
      .aclk         (aclk),
      .aresetn      (aresetn),
      .flush        (flush),
      .sv_valid     (sv_valid),
      .sv_data      (sv_data),
      .sv_index     (sv_index),
      .tl_valid     (tl_valid),
      .tl_event     (tl_event),
      .page_free    (page_free),
      .written_valid(written_valid),
      .written_page (written_page),
      .busy         (),
      .claim_valid  (),
      .claim_page   (),
      .claim_slot   (),
      .claim_sym    (),
      .claim_scs    (),
      .claim_log2   (),
      .claim_tref   (),
      .claim_epoch  (),
      .claim_end    (),
      .drop_valid   (),
      .drop_slot    (),
      .drop_sym     (),
      .drop_epoch   (),
      .events_room  (events_room),
      .sample_valid (),
      .sample_index (),
      .wr_valid     (),
      .wr_data      (),
      .frame_valid  (),
      .frame_desc   (),
      .scale_valid  (),
      .scale_data   ()
  );

  `include "fi_event_env.svh"

  function automatic logic [7:0] cpx_of(logic [3:0] log2, logic scs);
    return 8'(((scs ? CMAX_30K : CMAX_15K) << log2) >> 7);
  endfunction

  function automatic logic [7:0] longest_of(logic [3:0] log2, logic scs);
    return 8'(1 << log2) + cpx_of(log2, scs);
  endfunction

  // sv_index counts one a vector from any value and holds between vectors
  always @(*) begin
    assume (sv_index == dut.in_index_reg + IDX_W'(sv_valid));
  end

  // lead rule, with the longer symbol of this event and the one before it
  logic [3:0] event_log2;
  logic event_scs;
  logic [`FI_CP_W-1:0] event_cp;
  logic [`FI_BACKOFF_W-1:0] event_backoff;
  logic signed [IDX_W-1:0] event_lead;
  logic [7:0] event_lx;
  logic [7:0] allowed;
  logic [7:0] previous_lx;
  logic [7:0] ann_reach;

  assign event_log2 = tl_event[`FI_TL_LOG2_LSB+:4];
  assign event_scs = tl_event[`FI_TL_SCS_LSB];
  assign event_cp = tl_event[`FI_TL_CP_LSB+:`FI_CP_W];
  assign event_backoff = tl_event[`FI_TL_BACKOFF_LSB+:`FI_BACKOFF_W];
  assign event_lead = $signed(tl_event[`FI_TL_START_LSB+:IDX_W] - sv_index);
  assign event_lx = longest_of(event_log2, event_scs);
  assign allowed = (previous_lx > event_lx) ? previous_lx : event_lx;

  always @(*) begin
    if (tl_valid) begin
      assume (event_log2 >= LOG2_MIN && event_log2 <= LOG2_MAX);
      assume (event_cp <= `FI_CP_W'(cpx_of(event_log2, event_scs)));
      assume (event_backoff <= `FI_BACKOFF_W'(event_cp));
      assume (event_lead <= $signed({1'b0, allowed}));
      assume (event_lead >= -PAST);
    end
  end

  always @(posedge aclk) begin
    if (!aresetn || flush) begin
      previous_lx <= '0;
    end else if (tl_valid) begin
      previous_lx <= event_lx;
      ann_reach   <= {allowed[6:0], 1'b0};
    end
  end

  // vectors since each queued event was pushed, head first, as in the bound checker
  logic [2:0] held;
  logic [7:0] last_reach;
  logic [7:0] reach[EVENTS];
  logic [7:0] waited[EVENTS];
  logic [7:0] limit[EVENTS];

  logic push;
  logic pop;
  logic [2:0] kept;
  logic [7:0] widest;

  assign push = dut.ann_valid_reg && dut.events_ready;
  assign pop  = dut.head_pop && held != 0;
  assign kept = held - 3'(pop);

  always @(*) begin
    widest = dut.capture_reg ? last_reach : '0;
    for (int k = 0; k < EVENTS; k++) begin
      if (3'(k) < held && reach[k] > widest) widest = reach[k];
    end
  end

  always @(posedge aclk) begin
    if (!aresetn || flush) begin
      held       <= '0;
      last_reach <= '0;
      for (int k = 0; k < EVENTS; k++) begin
        reach[k]  <= '0;
        waited[k] <= '0;
        limit[k]  <= '0;
      end
    end else begin
      if (pop) last_reach <= reach[0];

      for (int k = 0; k < EVENTS; k++) begin
        if (push && 3'(k) == kept) begin
          reach[k]  <= ann_reach;
          waited[k] <= '0;
          limit[k]  <= ((ann_reach > widest) ? ann_reach : widest) + 8'(MISSED);
        end else if (3'(k) >= kept) begin
          reach[k]  <= '0;
          waited[k] <= '0;
          limit[k]  <= '0;
        end else if (pop && k < EVENTS - 1) begin
          reach[k]  <= reach[k+1];
          waited[k] <= waited[k+1] + 8'(dut.in_valid_reg);
          limit[k]  <= limit[k+1];
        end else begin
          waited[k] <= waited[k] + 8'(dut.in_valid_reg);
        end
      end

      held <= kept + 3'(push);
    end
  end

  always @(*) begin
    if (live && aresetn && !flush) begin
      a_head_leaves : assert (held == 0 || waited[0] < limit[0]);
    end
  end

  always @(posedge aclk) begin
    if (live && aresetn && !flush) begin
      c_head_late : cover (pop && waited[0] + 8'd3 == limit[0]);
    end
  end

  // Proof aids. Offsets count from the last vector the capture has taken. Queued event k is taken
  // by the vector at offset due[k] at the latest, and the events behind it can go after offset
  // clear[k + 1], where clear[0] ends a running capture. Both count every window not yet passed as
  // captured, which also covers a window dropped for want of a page.
  localparam int W = 10;

  logic [1:0] first_read;
  logic [IDX_W-1:0] seen;
  logic [W-1:0] window[EVENTS];
  logic [W-1:0] size[EVENTS];
  logic [3:0] entry_log2[EVENTS];
  logic entry_scs[EVENTS];
  logic [W-1:0] clear[EVENTS+1];
  logic [W-1:0] due[EVENTS];
  logic [7:0] ahead[EVENTS];
  logic [3:0] ann_log2;
  logic ann_scs;
  logic [W-1:0] ann_window;

  assign first_read = dut.u_events.g_flop.rd_ptr_reg;
  assign seen = dut.in_index_reg - IDX_W'(dut.in_valid_reg);
  assign ann_log2 = dut.ann_fields_reg[3:0];
  assign ann_scs = dut.ann_fields_reg[4];
  assign ann_window = W'($signed(dut.ann_window - dut.in_index_reg));

  always @(*) begin
    clear[0] = dut.capture_reg ? W'(dut.mask_reg - dut.count_reg + 1'b1) : '0;
    for (int k = 0; k < EVENTS; k++) begin
      logic [1:0] slot;
      slot = first_read + 2'(k);
      entry_log2[k] = dut.u_events.g_flop.mem_reg[slot][IDX_W+:4];
      entry_scs[k] = dut.u_events.g_flop.mem_reg[slot][IDX_W+4];
      window[k] = W'($signed(dut.u_events.g_flop.mem_reg[slot][IDX_W-1:0] - seen));
      size[k] = W'(1) << entry_log2[k];
      due[k] = ($signed(window[k]) > $signed(clear[k] + 1'b1)) ? window[k] : clear[k] + 1'b1;
      clear[k+1] = ($signed(window[k] + size[k] - 1'b1) > $signed(clear[k] + 1'b1)) ?
          window[k] + size[k] - 1'b1 : clear[k] + 1'b1;
      ahead[k] = (k == 0) ? (dut.capture_reg ? last_reach : '0) : ahead[k-1];
      if (reach[k] > ahead[k]) ahead[k] = reach[k];
    end
  end

  always @(*) begin
    if (!first) begin
      a_count : assert (held == 3'(dut.events_count) && dut.u_events.g_flop.m_valid_reg == (held != 0));
      a_write : assert (dut.u_events.g_flop.wr_ptr_reg == first_read + held[1:0] && held <= 3'(EVENTS) &&
                        (!dut.u_events.s_ready_reg || held < 3'(EVENTS)));
      a_capture : assert (!dut.capture_reg || (dut.count_reg != 0 && dut.count_reg <= dut.mask_reg &&
                                                14'({dut.mask_reg, 1'b0}) + 14'd2 <= 14'(last_reach)));
      a_previous : assert (2 * previous_lx <= REACH_MAX && last_reach <= REACH_MAX &&
                           !(dut.ann_valid_reg && computing));
      a_announced : assert (!dut.ann_valid_reg ||
                            (ann_log2 >= LOG2_MIN && ann_log2 <= LOG2_MAX && ann_reach <= REACH_MAX &&
                             2 * longest_of(ann_log2, ann_scs) <= ann_reach &&
                             $signed(ann_window) >= -PAST &&
                             $signed(ann_window + (W'(1) << ann_log2)) <= $signed(W'(ann_reach))));
    end
  end

  for (genvar k = 0; k < EVENTS; k++) begin : g_entry
    always @(*) begin
      if (!first && 3'(k) < held) begin
        a_size : assert (entry_log2[k] >= LOG2_MIN && entry_log2[k] <= LOG2_MAX && reach[k] <= REACH_MAX &&
                         2 * longest_of(entry_log2[k], entry_scs[k]) <= reach[k]);
        a_window : assert ($signed(window[k] + size[k]) <= $signed(W'(reach[k])) &&
                           $signed(window[k] + W'(waited[k])) >= -PAST);
        a_limit : assert (limit[k] >= ahead[k] + MISSED && limit[k] <= REACH_MAX + MISSED);
        a_due : assert ($signed(due[k]) <= $signed(W'(limit[k]) - W'(waited[k])));
        a_clear : assert ($signed(clear[k+1]) <= $signed(W'(ahead[k]) + W'(k)));
      end
    end
  end

endmodule
