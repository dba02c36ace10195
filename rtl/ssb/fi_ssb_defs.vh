`ifndef FI_SSB_DEFS_VH
`define FI_SSB_DEFS_VH

// page read kinds, carried with every request
`define FI_SSB_K_SSS0 3'd0
`define FI_SSB_K_SSS2 3'd1
`define FI_SSB_K_DMRS 3'd2
`define FI_SSB_K_NOISE1 3'd3
`define FI_SSB_K_NOISE3 3'd4
`define FI_SSB_K_OUT1 3'd5
`define FI_SSB_K_OUT3 3'd6
`define FI_SSB_K_DATA 3'd7

// read phases of a job
`define FI_SSB_PH_NONE 3'd0
`define FI_SSB_PH_SSS 3'd1
`define FI_SSB_PH_DMRS 3'd2
`define FI_SSB_PH_NOISE 3'd3
`define FI_SSB_PH_OUT 3'd4

`endif
