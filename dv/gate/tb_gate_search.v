`timescale 1ns / 10ps
`include "fi_defs.vh"
`include "fi_gate_idle.vh"

module tb_gate_search;

  localparam UNIT = "fi_search";

  reg aclk;
  reg aresetn;
  reg flush;
  reg sv_valid;
  reg [`FI_VEC_W-1:0] sv_data;
  reg [`FI_IDX_W-1:0] sv_index;
  reg cfg_scs;
  reg [`FI_FFT_LOG2_W-1:0] cfg_fft_log2;
  reg [`FI_PHASE_W-1:0] cfg_ssb_mix;
  reg srch_start;
  reg [23:0] srch_window;
  reg rep_ready;

  wire srch_busy;
  wire srch_done;
  wire [`FI_NPEAK*`FI_PEAK_W-1:0] srch_peaks;
  wire rep_valid;
  wire [`FI_REP_W-1:0] rep_data;

  fi_search dut (
      .aclk(aclk),
      .aresetn(aresetn),
      .flush(flush),
      .sv_valid(sv_valid),
      .sv_data(sv_data),
      .sv_index(sv_index),
      .cfg_scs(cfg_scs),
      .cfg_fft_log2(cfg_fft_log2),
      .cfg_ssb_mix(cfg_ssb_mix),
      .srch_start(srch_start),
      .srch_window(srch_window),
      .srch_busy(srch_busy),
      .srch_done(srch_done),
      .srch_peaks(srch_peaks),
      .rep_valid(rep_valid),
      .rep_ready(rep_ready),
      .rep_data(rep_data)
  );

  // the peak list is read through PEAKn at any time
  wire [3+`FI_NPEAK*`FI_PEAK_W-1:0] watched = {
    `include "tb_gate_search.ports"
  };

  // no port of fi_search leaves the block
  wire low_in_reset = 1'b0;

  task show_outputs;
    $display("  srch_busy=%b srch_done=%b rep_valid=%b srch_peaks=%h", srch_busy, srch_done,
             rep_valid, srch_peaks);
  endtask

  `include "fi_gate_run.vh"

  initial begin
    // configuration at its reset values
    flush = 1'b0;
    `FI_GATE_SV_IDLE
    `FI_GATE_NUMEROLOGY_RESET
    cfg_ssb_mix = 32'd0;
    srch_start  = 1'b0;
    srch_window = 'bx;
    rep_ready   = 1'b1;

    reset_and_check;
  end

endmodule
