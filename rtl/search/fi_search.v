`include "fi_defs.vh"

module fi_search (
    input wire aclk,
    input wire aresetn,
    input wire flush,
    input wire sv_valid,
    input wire [`FI_VEC_W-1:0] sv_data,
    input wire [`FI_IDX_W-1:0] sv_index,
    input wire cfg_scs,
    input wire [`FI_FFT_LOG2_W-1:0] cfg_fft_log2,
    input wire [`FI_PHASE_W-1:0] cfg_ssb_mix,
    input wire srch_start,
    input wire [23:0] srch_window,
    output wire srch_busy,
    output wire srch_done,
    output wire [`FI_NPEAK*`FI_PEAK_W-1:0] srch_peaks,
    output wire rep_valid,
    input wire rep_ready,
    output wire [`FI_REP_W-1:0] rep_data
);

endmodule
