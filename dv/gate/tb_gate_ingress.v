`timescale 1ns / 10ps
`include "fi_gate_idle.vh"

module tb_gate_ingress;

  localparam UNIT = "fi_ingress";

  reg          aclk;
  reg          aresetn;
  reg          flush;
  reg          s_rx0_tvalid;
  reg          s_rx1_tvalid;
  reg          s_rx2_tvalid;
  reg          s_rx3_tvalid;
  reg  [ 31:0] s_rx0_tdata;
  reg  [ 31:0] s_rx1_tdata;
  reg  [ 31:0] s_rx2_tdata;
  reg  [ 31:0] s_rx3_tdata;
  reg          nco_valid;
  reg  [ 31:0] nco_word;
  reg          nco_immediate;
  reg  [ 31:0] nco_index;
  reg          slip_valid;
  reg          slip_insert;
  reg  [ 31:0] slip_index;
  reg          tl_valid;
  reg  [121:0] tl_event;
  reg  [ 11:0] cfg_clip_thr;
  reg  [  4:0] cfg_pwr_log2win;

  wire         s_rx0_tready;
  wire         s_rx1_tready;
  wire         s_rx2_tready;
  wire         s_rx3_tready;
  wire         sv_valid;
  wire [127:0] sv_data;
  wire [ 31:0] sv_index;
  wire         clip_valid;
  wire [  3:0] clip_flags;
  wire [  3:0] clip_sym;
  wire [ 15:0] clip_slot;
  wire         lane_err;
  wire [ 15:0] slip_count;
  wire [ 15:0] insert_count;
  wire [ 31:0] nco_phase;
  wire         pwr_valid;
  wire [127:0] pwr;
  wire [ 63:0] clip_count;

  fi_ingress dut (
      .aclk           (aclk),
      .aresetn        (aresetn),
      .flush          (flush),
      .s_rx0_tvalid   (s_rx0_tvalid),
      .s_rx0_tready   (s_rx0_tready),
      .s_rx0_tdata    (s_rx0_tdata),
      .s_rx1_tvalid   (s_rx1_tvalid),
      .s_rx1_tready   (s_rx1_tready),
      .s_rx1_tdata    (s_rx1_tdata),
      .s_rx2_tvalid   (s_rx2_tvalid),
      .s_rx2_tready   (s_rx2_tready),
      .s_rx2_tdata    (s_rx2_tdata),
      .s_rx3_tvalid   (s_rx3_tvalid),
      .s_rx3_tready   (s_rx3_tready),
      .s_rx3_tdata    (s_rx3_tdata),
      .nco_valid      (nco_valid),
      .nco_word       (nco_word),
      .nco_immediate  (nco_immediate),
      .nco_index      (nco_index),
      .slip_valid     (slip_valid),
      .slip_insert    (slip_insert),
      .slip_index     (slip_index),
      .tl_valid       (tl_valid),
      .tl_event       (tl_event),
      .cfg_clip_thr   (cfg_clip_thr),
      .cfg_pwr_log2win(cfg_pwr_log2win),
      .sv_valid       (sv_valid),
      .sv_data        (sv_data),
      .sv_index       (sv_index),
      .clip_valid     (clip_valid),
      .clip_flags     (clip_flags),
      .clip_sym       (clip_sym),
      .clip_slot      (clip_slot),
      .lane_err       (lane_err),
      .slip_count     (slip_count),
      .insert_count   (insert_count),
      .nco_phase      (nco_phase),
      .pwr_valid      (pwr_valid),
      .pwr            (pwr),
      .clip_count     (clip_count)
  );

  // sv_index is read through SV_INDEX at any time
  wire [8+32+2*16+32+4*16-1:0] watched = {
    `include "tb_gate_ingress.ports"
  };
  wire [3:0] low_in_reset = {s_rx0_tready, s_rx1_tready, s_rx2_tready, s_rx3_tready};

  task show_outputs;
    begin
      $display("  s_rx_tready=%b sv_valid=%b clip_valid=%b lane_err=%b pwr_valid=%b", low_in_reset,
               sv_valid, clip_valid, lane_err, pwr_valid);
      $display("  sv_index=%h slip_count=%h insert_count=%h nco_phase=%h clip_count=%h", sv_index,
               slip_count, insert_count, nco_phase, clip_count);
    end
  endtask

  `include "fi_gate_run.vh"

  initial begin
    // configuration at its reset values
    flush = 1'b0;
    s_rx0_tvalid = 1'b0;
    s_rx1_tvalid = 1'b0;
    s_rx2_tvalid = 1'b0;
    s_rx3_tvalid = 1'b0;
    s_rx0_tdata = 32'bx;
    s_rx1_tdata = 32'bx;
    s_rx2_tdata = 32'bx;
    s_rx3_tdata = 32'bx;
    nco_valid = 1'b0;
    nco_word = 32'bx;
    nco_immediate = 1'bx;
    nco_index = 32'bx;
    slip_valid = 1'b0;
    slip_insert = 1'bx;
    slip_index = 32'bx;
    `FI_GATE_TL_IDLE
    cfg_clip_thr = 12'd0;
    cfg_pwr_log2win = 5'd10;

    reset_and_check;
  end

endmodule
