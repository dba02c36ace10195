`include "fi_defs.vh"

module fi_fft_capture_formal (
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

  // Sample vectors, their indexes, the event fields and the pages are free, so capture
  // starts, missed windows and placements fall at any time.
  `include "fi_event_env.svh"

  logic [3:0] held;

  assign held = 4'(dut.events_count) + 4'(dut.ann_valid_reg);

  always @(posedge aclk) begin
    if (live && aresetn && !flush) begin
      a_events_fit : assert (!dut.ann_valid_reg || dut.events_ready);
      a_room_promise : assert (!events_room || held < EVENTS);
      c_full : cover (dut.events_count == 3'(EVENTS) && !events_room);
      c_refill : cover (held == EVENTS - 1 && events_room && tl_valid);
    end
  end

endmodule
