`ifndef FI_DEFS_VH
`define FI_DEFS_VH

// carrier and antenna geometry
`define FI_NANT 4
`define FI_NLAYER 4
`define FI_NLINK 16
`define FI_IQ_W 16
`define FI_CPLX_W 32
`define FI_VEC_W 128
`define FI_IDX_W 32
`define FI_EXP_W 6
`define FI_NSC_MAX 3276
`define FI_SC_W 12
`define FI_NPRB_MAX 273
`define FI_PRB_W 9
`define FI_FFT_LOG2_W 4
`define FI_FFT_LOG2_MIN 8
`define FI_FFT_LOG2_MAX 12
`define FI_CP_W 10
`define FI_SYM_W 4
`define FI_NSYM 14
`define FI_SLOT_W 16
`define FI_EPOCH_W 2
`define FI_NEPOCH 4
`define FI_PHASE_W 32
`define FI_ANGLE_W 16
`define FI_RAMP_W 20
`define FI_BACKOFF_W 8

// subcarrier spacing codes
`define FI_SCS_15K 1'b0
`define FI_SCS_30K 1'b1

// page ring
`define FI_NPAGE 18
`define FI_PAGE_W 5
`define FI_PAGE_WORD_W 128
`define FI_NREADER 3
`define FI_RD_SSB 0
`define FI_RD_LS 1
`define FI_RD_EQ 2
`define FI_RCNT_W 4

// page header fields
`define FI_HDR_W 66
`define FI_HDR_SLOT_LSB 0
`define FI_HDR_SYM_LSB 16
`define FI_HDR_SCS_LSB 20
`define FI_HDR_LOG2_LSB 21
`define FI_HDR_CLIP_LSB 25
`define FI_HDR_EXP_LSB 29
`define FI_HDR_VALID_LSB 53
`define FI_HDR_TREF_LSB 54
`define FI_HDR_TREF_W 10
`define FI_HDR_EPOCH_LSB 64

// jobs and estimate entries
`define FI_NJOB 16
`define FI_TAG_W 4
`define FI_NENTRY 6
`define FI_ENTRY_W 3
`define FI_MAX_RS 4
`define FI_CINIT_W 31

// job types
`define FI_TYPE_W 3
`define FI_JOB_PDSCH 3'd0
`define FI_JOB_PDCCH 3'd1
`define FI_JOB_TRS 3'd2
`define FI_JOB_SSB 3'd3
`define FI_JOB_HOLD 3'd4

// equalizer modes
`define FI_EQ_MMSE_IRC 2'd0
`define FI_EQ_MMSE 2'd1
`define FI_EQ_ZF 2'd2

// frequency kernels
`define FI_KERN_LINEAR 3'd0
`define FI_KERN_SECOND 3'd1
`define FI_KERN_CUBIC 3'd2
`define FI_KERN_PARABOLIC 3'd3
`define FI_KERN_SET_A 3'd4
`define FI_KERN_SET_B 3'd5

// time modes
`define FI_TIME_HOLD 2'd0
`define FI_TIME_LINEAR 2'd1
`define FI_TIME_WIENER 2'd2

// reference-signal patterns
`define FI_PAT_COMB 1'b0
`define FI_PAT_PAIR 1'b1

// descriptor staging area, word indices
`define FI_DESC_WORDS 24
`define FI_DW_HEAD 0
`define FI_DW_SYMS 1
`define FI_DW_PATTERN 2
`define FI_DW_PORTS 3
`define FI_DW_PRB 4
`define FI_DW_SCALE 5
`define FI_DW_MODE 6
`define FI_DW_TIMEW 7
`define FI_DW_CINIT 8

// head word: type, slot
`define FI_D_TYPE_LSB 0
`define FI_D_SLOT_LSB 16

// symbol word: rs mask, data mask (ssb: first symbol, hold: claimed mask)
`define FI_D_RSMASK_LSB 0
`define FI_D_DATAMASK_LSB 16

// pattern word
`define FI_D_PAT_LSB 0
`define FI_D_SPACING_LSB 1
`define FI_D_SPACING_W 3
`define FI_D_OFFSET_LSB 4
`define FI_D_OFFSET_W 3
`define FI_D_GSTEP_LSB 7
`define FI_D_GSTEP_W 2
`define FI_D_NGROUP_LSB 9
`define FI_D_NGROUP_W 2
`define FI_D_DOUBLE_LSB 11
`define FI_D_FCC_LSB 12
`define FI_D_NODATA_LSB 13
`define FI_D_NODATA_W 3

// ports word: rank, then per layer {tcc, fcc, cdm group[1:0]}
`define FI_D_RANK_LSB 0
`define FI_D_RANK_W 3
`define FI_D_LMAP_LSB 8
`define FI_D_LMAP_W 4

// prb word
`define FI_D_PRBSTART_LSB 0
`define FI_D_PRBCOUNT_LSB 9
`define FI_D_BUNDLE_LSB 18
`define FI_D_BUNDLE_W 3

// scale word: power scale (unsigned Q2.6) and sequence reference offset
`define FI_D_PSCALE_LSB 0
`define FI_D_PSCALE_W 8
`define FI_D_REFOFF_LSB 16
`define FI_D_REFOFF_W 13

// mode word
`define FI_D_EQMODE_LSB 0
`define FI_D_PERRE_LSB 2
`define FI_D_KERNEL_LSB 4
`define FI_D_TMODE_LSB 8
`define FI_D_TSET_LSB 10
`define FI_D_EXTRAP_LSB 11

// ssb descriptor, symbol word and pattern word reused
`define FI_D_SSB_FIRST_LSB 0
`define FI_D_SSB_KSSB_LSB 0
`define FI_D_SSB_NID2_LSB 12
`define FI_D_SSB_LMAX_LSB 14
`define FI_D_SSB_NID1V_LSB 15
`define FI_D_SSB_NID1_LSB 16

// ls work item: one rs symbol (or a double-symbol pair) of one job
`define FI_LSWI_TAG_LSB 0
`define FI_LSWI_ENTRY_LSB 4
`define FI_LSWI_PAGE0_LSB 7
`define FI_LSWI_PAGE1_LSB 12
`define FI_LSWI_SYM_LSB 17
`define FI_LSWI_RSIDX_LSB 21
`define FI_LSWI_TYPE_LSB 23
`define FI_LSWI_PATTERN_LSB 26
`define FI_LSWI_PATTERN_W 16
`define FI_LSWI_PORTS_LSB 42
`define FI_LSWI_PORTS_W 24
`define FI_LSWI_PRB_LSB 66
`define FI_LSWI_PRB_W 21
`define FI_LSWI_SCALE_LSB 87
`define FI_LSWI_SCALE_W 29
`define FI_LSWI_KERNEL_LSB 116
`define FI_LSWI_CINIT_LSB 119
`define FI_LSWI_CINIT1_LSB 212
`define FI_LSWI_W 305

// eq work item: one data symbol of one job
`define FI_EQWI_TAG_LSB 0
`define FI_EQWI_PAGE_LSB 4
`define FI_EQWI_PVALID_LSB 9
`define FI_EQWI_SYM_LSB 10
`define FI_EQWI_LAST_LSB 14
`define FI_EQWI_ISRS_LSB 15
`define FI_EQWI_PATTERN_LSB 16
`define FI_EQWI_PATTERN_W 16
`define FI_EQWI_PORTS_LSB 32
`define FI_EQWI_PORTS_W 24
`define FI_EQWI_PRB_LSB 56
`define FI_EQWI_PRB_W 21
`define FI_EQWI_MODE_LSB 77
`define FI_EQWI_MODE_W 12
`define FI_EQWI_NENT_LSB 89
`define FI_EQWI_ENT_LSB 92
`define FI_EQWI_ENTSYM_LSB 104
`define FI_EQWI_ENTFAIL_LSB 120
`define FI_EQWI_W 124

// ssb work item
`define FI_SSBWI_TAG_LSB 0
`define FI_SSBWI_PAGES_LSB 4
`define FI_SSBWI_KSSB_LSB 24
`define FI_SSBWI_NID2_LSB 36
`define FI_SSBWI_LMAX_LSB 38
`define FI_SSBWI_NID1V_LSB 39
`define FI_SSBWI_NID1_LSB 40
`define FI_SSBWI_SLOT_LSB 49
`define FI_SSBWI_FIRST_LSB 65
`define FI_SSBWI_W 69

// time-interpolation read setup from fi_eq to fi_tinterp
`define FI_TISET_SYM_LSB 0
`define FI_TISET_NENT_LSB 4
`define FI_TISET_ENT_LSB 7
`define FI_TISET_ENTSYM_LSB 19
`define FI_TISET_TMODE_LSB 35
`define FI_TISET_TSET_LSB 37
`define FI_TISET_EXTRAP_LSB 38
`define FI_TISET_PRB_LSB 39
`define FI_TISET_W 60

// bundle covariance: 4 real diagonal then 6 complex upper terms, 16 bits each
`define FI_COV_W 256
`define FI_COV_REC_W 278

// coefficient load bus from fi_ctrl
`define FI_COEF_ADDR_W 12
`define FI_COEF_DATA_W 32

// measurement records (fi_ctrl serializes onto m_meas)
`define FI_REP_WORDS 8
`define FI_REP_W 256
`define FI_REC_JOB 8'h01
`define FI_REC_SEARCH 8'h02
`define FI_REC_LOOPS 8'h03
`define FI_REC_SSB 8'h04
`define FI_REC_RS 8'h05
`define FI_REC_EQ 8'h06
`define FI_REC_CPML 8'h07
`define FI_REC_ERROR 8'h08

// search
`define FI_NPEAK 8
`define FI_PEAK_W 64
`define FI_NHYP 9

// m_eq and m_pbch sideband
`define FI_EQ_TDATA_W 64
`define FI_EQ_TUSER_W 32
`define FI_EQU_SYM_LSB 0
`define FI_EQU_SC_LSB 4
`define FI_EQU_LAYER_LSB 16
`define FI_EQU_TAG_LSB 18
`define FI_EQU_CLIP_LSB 22
`define FI_EQU_ILL_LSB 23
`define FI_EQU_FAIL_LSB 24
`define FI_EQU_ABORT_LSB 25
`define FI_PBCH_TDATA_W 64
`define FI_PBCH_TUSER_W 32
`define FI_PBU_IDX_LSB 0
`define FI_PBU_SSBIDX_LSB 9
`define FI_PBU_HF_LSB 12
`define FI_PBU_HFKNOWN_LSB 13
`define FI_PBU_NID_LSB 14
`define FI_PBU_TAG_LSB 24
`define FI_PBU_ABORT_LSB 28
`define FI_PBCH_NRE 432

// timeline symbol event
`define FI_TL_START_LSB 0
`define FI_TL_CP_LSB 32
`define FI_TL_LOG2_LSB 42
`define FI_TL_SCS_LSB 46
`define FI_TL_SYM_LSB 47
`define FI_TL_SLOT_LSB 51
`define FI_TL_RAMP_LSB 67
`define FI_TL_CPE_LSB 87
`define FI_TL_BACKOFF_LSB 103
`define FI_TL_NPRB_LSB 111
`define FI_TL_EPOCH_LSB 120
`define FI_TL_W 122

// cpml estimate
`define FI_EST_SYM_LSB 0
`define FI_EST_SLOT_LSB 4
`define FI_EST_TIME_LSB 20
`define FI_EST_TIME_W 8
`define FI_EST_CFO_LSB 28
`define FI_EST_METRIC_LSB 44
`define FI_EST_GATE_LSB 60
`define FI_EST_DRIFT_LSB 61
`define FI_EST_EPOCH_LSB 63
`define FI_EST_W 65

// cp acquisition sums from fi_cpml
`define FI_ACQ_RE_LSB 0
`define FI_ACQ_IM_LSB 32
`define FI_ACQ_ENERGY_LSB 64
`define FI_ACQ_COUNT_LSB 96
`define FI_ACQ_W 112

`endif
