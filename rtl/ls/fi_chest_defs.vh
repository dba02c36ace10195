`ifndef FI_CHEST_DEFS_VH
`define FI_CHEST_DEFS_VH

// pilot element from fi_pilot
`define FI_PIL_W 17
`define FI_PIL_PILOT 0
`define FI_PIL_GROUP_LSB 1
`define FI_PIL_QPSK_LSB 3
`define FI_PIL_KPRIME 5
`define FI_PIL_NEG0_LSB 6
`define FI_PIL_NEG1_LSB 10
`define FI_PIL_LAST 14
`define FI_PIL_QPSK1_LSB 15

// comb header beat from fi_ls to fi_finterp, in comb_data
`define FI_CH_PATTERN_LSB 0
`define FI_CH_PORTS_LSB 16
`define FI_CH_PRB_LSB 40
`define FI_CH_KERNEL_LSB 61
`define FI_CH_ENTRY_LSB 64
`define FI_CH_EXP_LSB 67
`define FI_CH_SLOPE_LSB 73
`define FI_CH_TRS 93

// mean-delay slope
`define FI_SLOPE_W 20

// estimate gain in bits, set by the fft size
`define FI_GAIN_W 3

// residual scales, one per cdm group
`define FI_RSCALE_W 48

// pattern word fields (descriptor pattern word)
`define FI_PW_PAIR 0
`define FI_PW_SPACING_LSB 1
`define FI_PW_OFFSET_LSB 4
`define FI_PW_GSTEP_LSB 7
`define FI_PW_NGROUP_LSB 9
`define FI_PW_DOUBLE 11
`define FI_PW_FCC 12

// residual records from the fi_ls front end to its residual unit
`define FI_REC_W 538
`define FI_RK_KIND_LSB 0
`define FI_RK_SEGEND 2
`define FI_RK_SYMEND 3
`define FI_RK_GROUP_LSB 4
`define FI_RK_SYMBOL 6
`define FI_RK_RELAST 7
`define FI_RK_NEG_LSB 8
`define FI_RK_SEGFIRST 12
`define FI_RK_SEGLAST 13
`define FI_RK_INDEX_LSB 14
`define FI_RK_DATA_LSB 26
`define FI_RK_NONE 2'd0
`define FI_RK_RE 2'd1
`define FI_RK_UNIT 2'd2
`define FI_RK_HEAD 2'd3

// head record of an item, ahead of its other residual records
`define FI_RH_PORTS_LSB 26
`define FI_RH_LENGTH_LSB 50
`define FI_RH_PSCALE_LSB 52
`define FI_RH_EXP_LSB 60
`define FI_RH_FIRST_LSB 66
`define FI_RH_ENTRY_LSB 78
`define FI_RH_TRS 81

// comb beat: estimates, group, header flag
`define FI_COMB_W 515
`define FI_CB_GROUP_LSB 512
`define FI_CB_HDR 514

`endif
