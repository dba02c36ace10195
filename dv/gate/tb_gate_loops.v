`timescale 1ns / 10ps
`include "fi_defs.vh"
`include "fi_gate_idle.vh"

module tb_gate_loops;

  localparam UNIT = "fi_loops";

  reg aclk;
  reg aresetn;
  reg flush;
  reg sv_valid;
  reg [`FI_IDX_W-1:0] sv_index;
  reg est_valid;
  reg [`FI_EST_W-1:0] est;
  reg pil_cfo_valid;
  reg [15:0] pil_cfo;
  reg fpt_valid;
  reg [15:0] fpt_timing;
  reg [`FI_SYM_W-1:0] pil_sym;
  reg [`FI_SLOT_W-1:0] pil_slot;
  reg [`FI_SYM_W-1:0] pil_first;
  reg [`FI_EPOCH_W-1:0] pil_epoch;
  reg cfg_scs;
  reg [`FI_FFT_LOG2_W-1:0] cfg_fft_log2;
  reg [`FI_PRB_W-1:0] cfg_n_prb;
  reg [`FI_BACKOFF_W-1:0] cfg_backoff;
  reg [15:0] cfg_afc_gain;
  reg [15:0] cfg_tim_gain;
  reg [1:0] cfg_loop_en;
  reg [`FI_PHASE_W-1:0] cfg_carrier_step;
  reg place_valid;
  reg [`FI_IDX_W-1:0] place_index;
  reg [`FI_SYM_W-1:0] place_sym;
  reg [`FI_SLOT_W-1:0] place_slot;
  reg renum_valid;
  reg [`FI_SLOT_W-1:0] renum_slot;
  reg fw_nco_valid;
  reg [`FI_PHASE_W-1:0] fw_nco_word;
  reg tl_stop;
  reg events_room;
  reg acq_valid;
  reg [`FI_ACQ_W-1:0] acq_data;
  reg rep_ready;

  wire tl_valid;
  wire [`FI_TL_W-1:0] tl_event;
  wire tl_boundary;
  wire tl_running;
  wire nco_valid;
  wire [`FI_PHASE_W-1:0] nco_word;
  wire nco_immediate;
  wire [`FI_IDX_W-1:0] nco_index;
  wire slip_valid;
  wire slip_insert;
  wire [`FI_IDX_W-1:0] slip_index;
  wire [`FI_PHASE_W-1:0] afc_word;
  wire [15:0] tim_err;
  wire rep_valid;
  wire [`FI_REP_W-1:0] rep_data;
  wire [`FI_NEPOCH-1:0] held_epochs;

  fi_loops dut (
      .aclk(aclk),
      .aresetn(aresetn),
      .flush(flush),
      .sv_valid(sv_valid),
      .sv_index(sv_index),
      .est_valid(est_valid),
      .est(est),
      .pil_cfo_valid(pil_cfo_valid),
      .pil_cfo(pil_cfo),
      .fpt_valid(fpt_valid),
      .fpt_timing(fpt_timing),
      .pil_sym(pil_sym),
      .pil_slot(pil_slot),
      .pil_first(pil_first),
      .pil_epoch(pil_epoch),
      .cfg_scs(cfg_scs),
      .cfg_fft_log2(cfg_fft_log2),
      .cfg_n_prb(cfg_n_prb),
      .cfg_backoff(cfg_backoff),
      .cfg_afc_gain(cfg_afc_gain),
      .cfg_tim_gain(cfg_tim_gain),
      .cfg_loop_en(cfg_loop_en),
      .cfg_carrier_step(cfg_carrier_step),
      .place_valid(place_valid),
      .place_index(place_index),
      .place_sym(place_sym),
      .place_slot(place_slot),
      .renum_valid(renum_valid),
      .renum_slot(renum_slot),
      .fw_nco_valid(fw_nco_valid),
      .fw_nco_word(fw_nco_word),
      .tl_stop(tl_stop),
      .events_room(events_room),
      .acq_valid(acq_valid),
      .acq_data(acq_data),
      .tl_valid(tl_valid),
      .tl_event(tl_event),
      .tl_boundary(tl_boundary),
      .tl_running(tl_running),
      .nco_valid(nco_valid),
      .nco_word(nco_word),
      .nco_immediate(nco_immediate),
      .nco_index(nco_index),
      .slip_valid(slip_valid),
      .slip_insert(slip_insert),
      .slip_index(slip_index),
      .afc_word(afc_word),
      .tim_err(tim_err),
      .rep_valid(rep_valid),
      .rep_ready(rep_ready),
      .rep_data(rep_data),
      .held_epochs(held_epochs)
  );

  // afc_word and tim_err are read through AFC_WORD and TIM_ERR at any time, and
  // held_epochs holds placements back in fi_ctrl
  wire [6+`FI_NEPOCH+`FI_PHASE_W+16-1:0] watched = {
    `include "tb_gate_loops.ports"
  };

  // no port of fi_loops leaves the block
  wire low_in_reset = 1'b0;

  task show_outputs;
    begin
      $display("  tl_valid=%b tl_boundary=%b tl_running=%b nco_valid=%b slip_valid=%b rep_valid=%b",
               tl_valid, tl_boundary, tl_running, nco_valid, slip_valid, rep_valid);
      $display("  held_epochs=%b afc_word=%h tim_err=%h", held_epochs, afc_word, tim_err);
    end
  endtask

  `include "fi_gate_run.vh"

  initial begin
    // configuration at its reset values, both loops off
    flush = 1'b0;
    sv_valid = 1'b0;
    sv_index = 'bx;
    `FI_GATE_EST_IDLE
    `FI_GATE_PILOT_EST_IDLE
    pil_sym   = 'bx;
    pil_slot  = 'bx;
    pil_first = 'bx;
    `FI_GATE_NUMEROLOGY_RESET
    cfg_n_prb = 9'd273;
    cfg_backoff = 8'd0;
    cfg_afc_gain = 16'd0;
    cfg_tim_gain = 16'd0;
    cfg_loop_en = 2'b00;
    cfg_carrier_step = 32'd0;
    place_valid = 1'b0;
    place_index = 'bx;
    place_sym = 'bx;
    place_slot = 'bx;
    renum_valid = 1'b0;
    renum_slot = 'bx;
    fw_nco_valid = 1'b0;
    fw_nco_word = 'bx;
    tl_stop = 1'b0;
    events_room = 1'b1;
    acq_valid = 1'b0;
    acq_data = 'bx;
    rep_ready = 1'b1;

    reset_and_check;
  end

endmodule
