#ifndef FI_IRX_REGS_H
#define FI_IRX_REGS_H

#include <stdint.h>

/* field helpers */
#define FI_FIELD_MASK(name) (((1u << name##_WIDTH) - 1u) << name##_SHIFT)
#define FI_FIELD_GET(name, value) \
  (((uint32_t)(value) >> name##_SHIFT) & ((1u << name##_WIDTH) - 1u))
#define FI_FIELD_PUT(name, value) \
  (((uint32_t)(value) & ((1u << name##_WIDTH) - 1u)) << name##_SHIFT)

/* identification */
#define FI_ID 0x0000u
#define FI_VERSION 0x0004u
#define FI_CAPS 0x0008u

#define FI_ID_VALUE 0x46495258u
#define FI_VERSION_VALUE 0x00010000u

#define FI_CAPS_NPAGE_SHIFT 0
#define FI_CAPS_NPAGE_WIDTH 8
#define FI_CAPS_NJOB_SHIFT 8
#define FI_CAPS_NJOB_WIDTH 5
#define FI_CAPS_NENTRY_SHIFT 13
#define FI_CAPS_NENTRY_WIDTH 3
#define FI_CAPS_NANT_SHIFT 16
#define FI_CAPS_NANT_WIDTH 3
#define FI_CAPS_NLAYER_SHIFT 19
#define FI_CAPS_NLAYER_WIDTH 3
#define FI_CAPS_DESCWORDS_SHIFT 24
#define FI_CAPS_DESCWORDS_WIDTH 8

/* control and state */
#define FI_CTRL 0x0010u
#define FI_STATE 0x0014u

#define FI_CTRL_FLUSH (1u << 0)
#define FI_CTRL_SRCH_START (1u << 1)
#define FI_CTRL_TL_STOP (1u << 2)

#define FI_STATE_FLUSHING (1u << 0)
#define FI_STATE_TL_RUNNING (1u << 1)
#define FI_STATE_SRCH_BUSY (1u << 2)
#define FI_STATE_ARMED (1u << 3)
#define FI_STATE_SSB_IDLE (1u << 4)
#define FI_STATE_EQ_IDLE (1u << 5)
#define FI_STATE_QUEUED_SHIFT 8
#define FI_STATE_QUEUED_WIDTH 5
#define FI_STATE_ENTRIES_SHIFT 16
#define FI_STATE_ENTRIES_WIDTH 3
#define FI_STATE_PAGES_SHIFT 24
#define FI_STATE_PAGES_WIDTH 5

/* status and interrupt enables */
#define FI_EVT_STATUS 0x0020u
#define FI_ERR_STATUS 0x0024u
#define FI_EVT_ENABLE 0x0028u
#define FI_ERR_ENABLE 0x002Cu

#define FI_EVT_SRCH_DONE (1u << 0)
#define FI_EVT_BOUNDARY (1u << 1)
#define FI_EVT_SHADOW_APPLIED (1u << 2)
#define FI_EVT_JOB_END (1u << 3)
#define FI_EVT_FLUSH_DONE (1u << 4)
#define FI_EVT_TL_STARTED (1u << 5)
#define FI_EVT_TL_STOPPED (1u << 6)
#define FI_EVT_PWR (1u << 7)
#define FI_EVT_EST (1u << 8)
#define FI_EVT_PILOT (1u << 9)
#define FI_EVT_CPML_ACQ (1u << 10)
#define FI_EVT_ALL 0x000007FFu

#define FI_ERR_COMMIT_BAD (1u << 0)
#define FI_ERR_COMMIT_LATE (1u << 1)
#define FI_ERR_COMMIT_FULL (1u << 2)
#define FI_ERR_ARM_BAD (1u << 3)
#define FI_ERR_PAGE_DROP (1u << 4)
#define FI_ERR_MEAS_DROP (1u << 5)
#define FI_ERR_LANE (1u << 6)
#define FI_ERR_JOB_FAILED (1u << 7)
#define FI_ERR_JOB_RETIRED (1u << 8)
#define FI_ERR_BUS (1u << 9)
#define FI_ERR_CMD (1u << 10)
#define FI_ERR_PLACE_PAST (1u << 11)
#define FI_ERR_ALL 0x00000FFFu

/* counters, a write of any value clears */
#define FI_CNT_MEAS_DROP 0x0040u
#define FI_CNT_PAGE_DROP 0x0044u
#define FI_CNT_REFUSED 0x0048u
#define FI_CNT_LANE_ERR 0x004Cu
#define FI_CNT_RETIRED 0x0050u
#define FI_SLIP_COUNT 0x0054u
#define FI_NCO_PHASE 0x0058u

/* cycles job status records may wait for room before they are dropped */
#define FI_MEAS_LIMIT 0x0060u
#define FI_MEAS_LIMIT_LIMIT_SHIFT 0
#define FI_MEAS_LIMIT_LIMIT_WIDTH 16
#define FI_MEAS_LIMIT_RESET 0x00001000u

#define FI_SLIP_COUNT_SLIPS_SHIFT 0
#define FI_SLIP_COUNT_SLIPS_WIDTH 16
#define FI_SLIP_COUNT_INSERTS_SHIFT 16
#define FI_SLIP_COUNT_INSERTS_WIDTH 16

/* shadow configuration */
#define FI_SH_NUMER 0x0100u
#define FI_SH_BACKOFF 0x0104u
#define FI_SH_LOOP_GAIN 0x0108u
#define FI_SH_LOOP_EN 0x010Cu
#define FI_SH_CARRIER_STEP 0x0110u
#define FI_SH_CPML 0x0114u
#define FI_SH_INGRESS 0x0118u
#define FI_SH_SSB_MIX 0x011Cu
#define FI_SH_ARM 0x0120u

/* active configuration, same layouts as the shadow registers */
#define FI_ACT_NUMER 0x0140u
#define FI_ACT_BACKOFF 0x0144u
#define FI_ACT_LOOP_GAIN 0x0148u
#define FI_ACT_LOOP_EN 0x014Cu
#define FI_ACT_CARRIER_STEP 0x0150u
#define FI_ACT_CPML 0x0154u
#define FI_ACT_INGRESS 0x0158u
#define FI_ACT_SSB_MIX 0x015Cu

#define FI_NUMER_SCS_SHIFT 0
#define FI_NUMER_SCS_WIDTH 1
#define FI_NUMER_FFT_LOG2_SHIFT 4
#define FI_NUMER_FFT_LOG2_WIDTH 4
#define FI_NUMER_N_PRB_SHIFT 16
#define FI_NUMER_N_PRB_WIDTH 9
#define FI_SCS_15K 0u
#define FI_SCS_30K 1u

#define FI_BACKOFF_SHIFT 0
#define FI_BACKOFF_WIDTH 8

#define FI_LOOP_GAIN_AFC_SHIFT 0
#define FI_LOOP_GAIN_AFC_WIDTH 16
#define FI_LOOP_GAIN_TIM_SHIFT 16
#define FI_LOOP_GAIN_TIM_WIDTH 16

#define FI_LOOP_EN_AFC (1u << 0)
#define FI_LOOP_EN_TIM (1u << 1)

#define FI_CPML_WINDOW_SHIFT 0
#define FI_CPML_WINDOW_WIDTH 6
#define FI_CPML_GATE_SHIFT 16
#define FI_CPML_GATE_WIDTH 16

#define FI_INGRESS_CLIP_THR_SHIFT 0
#define FI_INGRESS_CLIP_THR_WIDTH 12
#define FI_INGRESS_PWR_LOG2WIN_SHIFT 16
#define FI_INGRESS_PWR_LOG2WIN_WIDTH 5

#define FI_SH_ARM_ARM (1u << 0)
#define FI_SH_ARM_DISARM (1u << 1)

/* reset values */
#define FI_SH_NUMER_RESET 0x011100C1u
#define FI_SH_CPML_RESET 0xE6660008u
#define FI_SH_INGRESS_RESET 0x000A0000u

/* timeline, nco and search */
#define FI_PLACE_INDEX 0x0180u
#define FI_PLACE_POS 0x0184u
#define FI_PLACE_CMD 0x0188u
#define FI_RENUM 0x018Cu
#define FI_NCO_LOAD 0x0190u
#define FI_TL_POS 0x0194u
#define FI_SV_INDEX 0x0198u
#define FI_SRCH_WINDOW 0x01C0u
#define FI_SRCH_STATUS 0x01C4u

#define FI_PLACE_POS_SYMBOL_SHIFT 0
#define FI_PLACE_POS_SYMBOL_WIDTH 4
#define FI_PLACE_POS_SLOT_SHIFT 16
#define FI_PLACE_POS_SLOT_WIDTH 16
#define FI_PLACE_CMD_GO (1u << 0)

#define FI_RENUM_SLOT_SHIFT 0
#define FI_RENUM_SLOT_WIDTH 16
#define FI_RENUM_PENDING (1u << 31)

#define FI_TL_POS_SYMBOL_SHIFT 0
#define FI_TL_POS_SYMBOL_WIDTH 4
#define FI_TL_POS_RUNNING (1u << 4)
#define FI_TL_POS_PLACE_PENDING (1u << 5)
#define FI_TL_POS_SLOT_SHIFT 16
#define FI_TL_POS_SLOT_WIDTH 16

#define FI_SRCH_WINDOW_SHIFT 0
#define FI_SRCH_WINDOW_WIDTH 24
#define FI_SRCH_STATUS_BUSY (1u << 0)
#define FI_SRCH_STATUS_DONE (1u << 1)

/* ranked peak list, rank 0 is the best */
#define FI_NPEAK 8u
#define FI_PEAK_LO(n) (0x0200u + 8u * (uint32_t)(n))
#define FI_PEAK_HI(n) (0x0204u + 8u * (uint32_t)(n))

#define FI_PEAK_HI_NID2_SHIFT 0
#define FI_PEAK_HI_NID2_WIDTH 2
#define FI_PEAK_HI_HYP_SHIFT 2
#define FI_PEAK_HI_HYP_WIDTH 4
#define FI_PEAK_HI_VALID (1u << 6)
#define FI_PEAK_HI_METRIC_SHIFT 16
#define FI_PEAK_HI_METRIC_WIDTH 16

/* cp estimator readback */
#define FI_EST_POS 0x0240u
#define FI_EST_TIMING 0x0244u
#define FI_EST_METRIC 0x0248u
#define FI_CPML_SCO 0x024Cu
#define FI_CPML_ACQ_CFG 0x0250u
#define FI_CPML_ACQ_COUNT 0x0254u
#define FI_CPML_ACQ_RE 0x0258u
#define FI_CPML_ACQ_IM 0x025Cu
#define FI_CPML_ACQ_ENERGY 0x0260u

#define FI_EST_POS_SYMBOL_SHIFT 0
#define FI_EST_POS_SYMBOL_WIDTH 4
#define FI_EST_POS_SLOT_SHIFT 16
#define FI_EST_POS_SLOT_WIDTH 16
#define FI_EST_TIMING_OFFSET_SHIFT 0
#define FI_EST_TIMING_OFFSET_WIDTH 8
#define FI_EST_TIMING_CFO_SHIFT 16
#define FI_EST_TIMING_CFO_WIDTH 16
#define FI_EST_METRIC_METRIC_SHIFT 0
#define FI_EST_METRIC_METRIC_WIDTH 16
#define FI_EST_METRIC_GATE (1u << 16)
#define FI_EST_METRIC_DRIFT_SHIFT 17
#define FI_EST_METRIC_DRIFT_WIDTH 2

#define FI_CPML_ACQ_CFG_LOG2N_SHIFT 0
#define FI_CPML_ACQ_CFG_LOG2N_WIDTH 4
#define FI_CPML_ACQ_CFG_START (1u << 31)

/* ingress and loops readback */
#define FI_PWR(n) (0x0280u + 4u * (uint32_t)(n))
#define FI_CLIP(n) (0x0290u + 4u * (uint32_t)(n))
#define FI_AFC_WORD 0x02A0u
#define FI_TIM_ERR 0x02A4u
#define FI_PIL_CFO 0x02A8u
#define FI_FPT_TIMING 0x02ACu

/* job queue */
#define FI_DESC_WORDS 24u
#define FI_DESC(n) (0x0400u + 4u * (uint32_t)(n))
#define FI_COMMIT 0x0480u
#define FI_QUEUE 0x0484u
#define FI_JOB_STATE 0x0488u
#define FI_HOLD_RELEASE 0x048Cu
#define FI_RESOURCES 0x0490u
#define FI_PAGE_FREE 0x0494u

#define FI_COMMIT_TAG_SHIFT 0
#define FI_COMMIT_TAG_WIDTH 4
#define FI_COMMIT_TAG_VALID (1u << 8)
#define FI_COMMIT_CAUSE_SHIFT 16
#define FI_COMMIT_CAUSE_WIDTH 5

#define FI_CAUSE_NONE 0u
#define FI_CAUSE_FULL 1u
#define FI_CAUSE_TYPE 2u
#define FI_CAUSE_SYMBOLS 3u
#define FI_CAUSE_PATTERN 4u
#define FI_CAUSE_PORTS 5u
#define FI_CAUSE_PRB 6u
#define FI_CAUSE_BUNDLE 7u
#define FI_CAUSE_MODE 8u
#define FI_CAUSE_SCALE 9u
#define FI_CAUSE_SSB 10u
#define FI_CAUSE_LATE 11u

#define FI_QUEUE_COUNT_SHIFT 0
#define FI_QUEUE_COUNT_WIDTH 5
#define FI_QUEUE_BUSY_SHIFT 16
#define FI_QUEUE_BUSY_WIDTH 16

#define FI_JOB_STATE_GET(value, tag) (((uint32_t)(value) >> (2u * (tag))) & 3u)
#define FI_JOB_FREE 0u
#define FI_JOB_QUEUED 1u
#define FI_JOB_ACTIVE 2u
#define FI_JOB_ENDING 3u

#define FI_RESOURCES_JOBS_SHIFT 0
#define FI_RESOURCES_JOBS_WIDTH 16
#define FI_RESOURCES_ENTRIES_SHIFT 16
#define FI_RESOURCES_ENTRIES_WIDTH 6

/* coefficient window: bit 11 of the index selects fi_tinterp */
#define FI_COEF_BASE 0x4000u
#define FI_COEF_WORDS 4096u
#define FI_COEF(n) (FI_COEF_BASE + 4u * (uint32_t)(n))
#define FI_COEF_TINTERP 0x800u

/* descriptor word indices */
#define FI_DW_HEAD 0u
#define FI_DW_SYMS 1u
#define FI_DW_PATTERN 2u
#define FI_DW_PORTS 3u
#define FI_DW_PRB 4u
#define FI_DW_SCALE 5u
#define FI_DW_MODE 6u
#define FI_DW_TIMEW 7u
#define FI_DW_CINIT 8u
#define FI_DW_CINIT_WORD(rs, group) (FI_DW_CINIT + 3u * (rs) + (group))

/* head word */
#define FI_D_TYPE_SHIFT 0
#define FI_D_TYPE_WIDTH 3
#define FI_D_SLOT_SHIFT 16
#define FI_D_SLOT_WIDTH 16

#define FI_JOB_PDSCH 0u
#define FI_JOB_PDCCH 1u
#define FI_JOB_TRS 2u
#define FI_JOB_SSB 3u
#define FI_JOB_HOLD 4u

/* symbol word */
#define FI_D_RSMASK_SHIFT 0
#define FI_D_RSMASK_WIDTH 14
#define FI_D_DATAMASK_SHIFT 16
#define FI_D_DATAMASK_WIDTH 14
#define FI_D_SSB_FIRST_SHIFT 0
#define FI_D_SSB_FIRST_WIDTH 4
#define FI_D_HOLDMASK_SHIFT 0
#define FI_D_HOLDMASK_WIDTH 14

/* pattern word */
#define FI_D_PAT_SHIFT 0
#define FI_D_PAT_WIDTH 1
#define FI_D_SPACING_SHIFT 1
#define FI_D_SPACING_WIDTH 3
#define FI_D_OFFSET_SHIFT 4
#define FI_D_OFFSET_WIDTH 3
#define FI_D_GSTEP_SHIFT 7
#define FI_D_GSTEP_WIDTH 2
#define FI_D_NGROUP_SHIFT 9
#define FI_D_NGROUP_WIDTH 2
#define FI_D_DOUBLE_SHIFT 11
#define FI_D_DOUBLE_WIDTH 1
#define FI_D_FCC_SHIFT 12
#define FI_D_FCC_WIDTH 1
#define FI_D_NODATA_SHIFT 13
#define FI_D_NODATA_WIDTH 3

#define FI_PAT_COMB 0u
#define FI_PAT_PAIR 1u

/* ssb fields in the pattern word */
#define FI_D_SSB_KSSB_SHIFT 0
#define FI_D_SSB_KSSB_WIDTH 12
#define FI_D_SSB_NID2_SHIFT 12
#define FI_D_SSB_NID2_WIDTH 2
#define FI_D_SSB_LMAX_SHIFT 14
#define FI_D_SSB_LMAX_WIDTH 1
#define FI_D_SSB_NID1V_SHIFT 15
#define FI_D_SSB_NID1V_WIDTH 1
#define FI_D_SSB_NID1_SHIFT 16
#define FI_D_SSB_NID1_WIDTH 9

/* ports word: layer l field at FI_D_LMAP_SHIFT + 4 l */
#define FI_D_RANK_SHIFT 0
#define FI_D_RANK_WIDTH 3
#define FI_D_LMAP_SHIFT 8
#define FI_D_LMAP_WIDTH 4
#define FI_D_LMAP(layer, group, fcc, tcc)                             \
  ((((uint32_t)(group) & 3u) | (((uint32_t)(fcc) & 1u) << 2) |         \
    (((uint32_t)(tcc) & 1u) << 3))                                     \
   << (FI_D_LMAP_SHIFT + 4u * (layer)))

/* prb word */
#define FI_D_PRBSTART_SHIFT 0
#define FI_D_PRBSTART_WIDTH 9
#define FI_D_PRBCOUNT_SHIFT 9
#define FI_D_PRBCOUNT_WIDTH 9
#define FI_D_BUNDLE_SHIFT 18
#define FI_D_BUNDLE_WIDTH 3

#define FI_BUNDLE_WHOLE 0u
#define FI_BUNDLE_2 1u
#define FI_BUNDLE_4 2u
#define FI_BUNDLE_8 3u
#define FI_BUNDLE_16 4u

/* scale word */
#define FI_D_PSCALE_SHIFT 0
#define FI_D_PSCALE_WIDTH 8
#define FI_D_REFOFF_SHIFT 16
#define FI_D_REFOFF_WIDTH 13

/* mode word */
#define FI_D_EQMODE_SHIFT 0
#define FI_D_EQMODE_WIDTH 2
#define FI_D_PERRE_SHIFT 2
#define FI_D_PERRE_WIDTH 1
#define FI_D_KERNEL_SHIFT 4
#define FI_D_KERNEL_WIDTH 3
#define FI_D_TMODE_SHIFT 8
#define FI_D_TMODE_WIDTH 2
#define FI_D_TSET_SHIFT 10
#define FI_D_TSET_WIDTH 1
#define FI_D_EXTRAP_SHIFT 11
#define FI_D_EXTRAP_WIDTH 1

#define FI_EQ_MMSE_IRC 0u
#define FI_EQ_MMSE 1u
#define FI_EQ_ZF 2u

#define FI_KERN_LINEAR 0u
#define FI_KERN_SECOND 1u
#define FI_KERN_CUBIC 2u
#define FI_KERN_PARABOLIC 3u
#define FI_KERN_SET_A 4u
#define FI_KERN_SET_B 5u

#define FI_TIME_HOLD 0u
#define FI_TIME_LINEAR 1u
#define FI_TIME_WIENER 2u

/* m_meas records, word 0 */
#define FI_REC_TYPE_SHIFT 0
#define FI_REC_TYPE_WIDTH 8
#define FI_REC_WORDS_SHIFT 8
#define FI_REC_WORDS_WIDTH 4
#define FI_REC_TAG_SHIFT 12
#define FI_REC_TAG_WIDTH 4
#define FI_REC_INFO_SHIFT 16
#define FI_REC_INFO_WIDTH 16

#define FI_REC_JOB 0x01u
#define FI_REC_SEARCH 0x02u
#define FI_REC_LOOPS 0x03u
#define FI_REC_SSB 0x04u
#define FI_REC_RS 0x05u
#define FI_REC_EQ 0x06u
#define FI_REC_CPML 0x07u
#define FI_REC_ERROR 0x08u

/* job record */
#define FI_REC_JOB_WORDS 3u
#define FI_REC_JOB_TYPE_SHIFT 16
#define FI_REC_JOB_TYPE_WIDTH 3
#define FI_REC_JOB_OUTCOME_SHIFT 20
#define FI_REC_JOB_OUTCOME_WIDTH 4
#define FI_REC_JOB_SLOT_SHIFT 0
#define FI_REC_JOB_SLOT_WIDTH 16
#define FI_REC_JOB_RSFAIL_SHIFT 16
#define FI_REC_JOB_RSFAIL_WIDTH 4
#define FI_REC_JOB_DATAFAIL_SHIFT 20
#define FI_REC_JOB_DATAFAIL_WIDTH 4
#define FI_REC_JOB_FAILMASK_SHIFT 0
#define FI_REC_JOB_FAILMASK_WIDTH 14
#define FI_REC_JOB_DROPMASK_SHIFT 16
#define FI_REC_JOB_DROPMASK_WIDTH 14

#define FI_OUTCOME_DONE 0u
#define FI_OUTCOME_LATE 1u
#define FI_OUTCOME_UNFIT 2u
#define FI_OUTCOME_FLUSHED 3u
#define FI_OUTCOME_FAILED 4u

/* error record */
#define FI_REC_ERROR_WORDS 2u
#define FI_REC_ERROR_CODE_SHIFT 16
#define FI_REC_ERROR_CODE_WIDTH 8

#define FI_ERRC_PAGE_DROP 1u
#define FI_ERRC_COMMIT 2u
#define FI_ERRC_LANE 3u
#define FI_ERRC_ARM 4u
#define FI_ERRC_BUS 5u

#define FI_ERRC_COMMIT_SLOT_SHIFT 0
#define FI_ERRC_COMMIT_SLOT_WIDTH 16
#define FI_ERRC_COMMIT_CAUSE_SHIFT 16
#define FI_ERRC_COMMIT_CAUSE_WIDTH 5
#define FI_ERRC_COMMIT_TYPE_SHIFT 24
#define FI_ERRC_COMMIT_TYPE_WIDTH 3
#define FI_ERRC_DROP_SLOT_SHIFT 0
#define FI_ERRC_DROP_SLOT_WIDTH 16
#define FI_ERRC_DROP_SYMBOL_SHIFT 16
#define FI_ERRC_DROP_SYMBOL_WIDTH 4
#define FI_ERRC_BUS_ADDR_SHIFT 0
#define FI_ERRC_BUS_ADDR_WIDTH 16
#define FI_ERRC_BUS_WRITE (1u << 16)

#endif
