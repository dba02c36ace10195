`timescale 1ns / 10ps
`include "fi_defs.vh"
`include "fi_gate_idle.vh"

module tb_gate_cpml;

  localparam UNIT = "fi_cpml";

  reg aclk;
  reg aresetn;
  reg flush;
  reg sv_valid;
  reg [`FI_VEC_W-1:0] sv_data;
  reg [`FI_IDX_W-1:0] sv_index;
  reg tl_valid;
  reg [`FI_TL_W-1:0] tl_event;
  reg slip_valid;
  reg slip_insert;
  reg [5:0] cfg_cpml_win;
  reg [15:0] cfg_gate;
  reg acq_start;
  reg [3:0] acq_log2n;

  wire est_valid;
  wire [`FI_EST_W-1:0] est;
  wire [15:0] sco;
  wire events_room;
  wire acq_valid;
  wire [`FI_ACQ_W-1:0] acq_data;

  fi_cpml dut (
      .aclk(aclk),
      .aresetn(aresetn),
      .flush(flush),
      .sv_valid(sv_valid),
      .sv_data(sv_data),
      .sv_index(sv_index),
      .tl_valid(tl_valid),
      .tl_event(tl_event),
      .slip_valid(slip_valid),
      .slip_insert(slip_insert),
      .cfg_cpml_win(cfg_cpml_win),
      .cfg_gate(cfg_gate),
      .acq_start(acq_start),
      .acq_log2n(acq_log2n),
      .est_valid(est_valid),
      .est(est),
      .sco(sco),
      .events_room(events_room),
      .acq_valid(acq_valid),
      .acq_data(acq_data)
  );

  // sco is read through CPML_SCO at any time
  wire [18:0] watched = {
    `include "tb_gate_cpml.ports"
  };

  // no port of fi_cpml leaves the block
  wire low_in_reset = 1'b0;

  task show_outputs;
    $display("  est_valid=%b events_room=%b acq_valid=%b sco=%h", est_valid, events_room,
             acq_valid, sco);
  endtask

  `include "fi_gate_run.vh"

  initial begin
    // configuration at its reset values
    flush = 1'b0;
    `FI_GATE_SV_IDLE
    `FI_GATE_TL_IDLE
    slip_valid = 1'b0;
    slip_insert = 1'bx;
    cfg_cpml_win = 6'd8;
    cfg_gate = 16'he666;
    acq_start = 1'b0;
    acq_log2n = 'bx;

    reset_and_check;
  end

endmodule
