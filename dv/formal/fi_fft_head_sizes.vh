// sample index and window offset cut down for the proof
`undef FI_IDX_W
`define FI_IDX_W 8
`undef FI_CP_W
`define FI_CP_W 4
`undef FI_BACKOFF_W
`define FI_BACKOFF_W 4
