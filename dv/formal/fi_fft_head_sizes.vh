// sample index, window offset and symbol end cut down for the proof
`undef FI_IDX_W
`define FI_IDX_W 8
`undef FI_CP_W
`define FI_CP_W 4
`undef FI_BACKOFF_W
`define FI_BACKOFF_W 4
`include "fi_fft_defs.vh"
`undef FI_FFT_END_W
`define FI_FFT_END_W 8
