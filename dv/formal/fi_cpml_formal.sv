`include "fi_defs.vh"

module fi_cpml_formal (
    input logic                 aclk,
    input logic                 aresetn,
    input logic                 flush,
    input logic                 sv_valid,
    input logic [`FI_VEC_W-1:0] sv_data,
    input logic [`FI_IDX_W-1:0] sv_index,
    input logic                 tl_valid,
    input logic [ `FI_TL_W-1:0] tl_event,
    input logic                 slip_valid,
    input logic                 slip_insert,
    input logic [          5:0] cfg_cpml_win,
    input logic [         15:0] cfg_gate,
    input logic                 want_event,
    input logic                 abort
);

  localparam int EVENTS = 4;

  logic events_room;

  fi_cpml dut (
      .aclk        (aclk),
      .aresetn     (aresetn),
      .flush       (flush),
      .sv_valid    (sv_valid),
      .sv_data     (sv_data),
      .sv_index    (sv_index),
      .tl_valid    (tl_valid),
      .tl_event    (tl_event),
      .slip_valid  (slip_valid),
      .slip_insert (slip_insert),
      .cfg_cpml_win(cfg_cpml_win),
      .cfg_gate    (cfg_gate),
      .acq_start   (1'b0),
      .acq_log2n   (4'd0),
      .est_valid   (),
      .est         (),
      .sco         (),
      .events_room (events_room),
      .acq_valid   (),
      .acq_data    ()
  );

  // The window and the sample stream are free, so the writer and reader contexts take
  // events at any time.
  `include "fi_event_env.svh"

  always @(posedge aclk) begin
    // the event queue is closed in the first cycle after a reset or flush, so this
    // check includes that cycle
    if (aresetn && !flush) begin
      a_events_fit : assert (!tl_valid || dut.events_ready);
    end
    if (live && aresetn && !flush) begin
      a_ticket_room : assert (!dut.ticket_valid_reg || dut.u_final.ticket_ready);
      c_tickets_full : cover (dut.u_final.ticket_count == 3'd4);
      a_room_promise : assert (!events_room || dut.events_count < 3'(EVENTS));
      c_full : cover (dut.events_count == 3'(EVENTS) && !events_room);
    end
  end

endmodule
