`ifndef FI_EQ_FIELDS_VH
`define FI_EQ_FIELDS_VH

`include "fi_defs.vh"

// internal exponents and the solve metadata
`define FI_EQ_EXP_W 12
`define FI_EQ_MANT_W 16
`define FI_EQMETA_RANK_LSB 0
`define FI_EQMETA_RANK_W 3
`define FI_EQMETA_ZF 3
`define FI_EQMETA_FAIL 4
`define FI_EQMETA_PAIR 5
`define FI_EQMETA_W 6

// arithmetic of the solve
`define FI_EQ_SUM_W 36
`define FI_EQ_DOT_W (2 * `FI_EQ_SUM_W)
`define FI_EQ_X_W 32
`define FI_EQ_X_CPLX_W (2 * `FI_EQ_X_W)
`define FI_EQ_S_W 34
`define FI_EQ_NOFF 6
`define FI_EQ_NTRI (`FI_NLAYER + `FI_EQ_NOFF)
`define FI_EQ_BEAT_OFF 3
`define FI_EQ_LAM_W (3 * `FI_EQ_EXP_W)
`define FI_EQ_MSE_HALF_W (2 * (`FI_EQ_SUM_W + `FI_EQ_EXP_W))

// element tags
`define FI_EQT_SC_LSB 0
`define FI_EQT_SYM_LSB 12
`define FI_EQT_TAG_LSB 16
`define FI_EQT_CLIP 20
`define FI_EQT_FAIL 21
`define FI_EQT_SYM_LAST 22
`define FI_EQT_WI_LAST 23
`define FI_EQT_W 24

// solve token, channel rows by layer then antenna
`define FI_EQTOK_H_LSB 0
`define FI_EQTOK_HEXP_LSB (`FI_EQTOK_H_LSB + `FI_NLINK * `FI_CPLX_W)
`define FI_EQTOK_BSTART (`FI_EQTOK_HEXP_LSB + `FI_EQ_EXP_W)
`define FI_EQTOK_META_LSB (`FI_EQTOK_BSTART + 1)
`define FI_EQTOK_W (`FI_EQTOK_META_LSB + `FI_EQMETA_W)

// bundle factor: T diagonal and lower terms, its exponent, pivot reciprocals,
// their parities and the exponent of R
`define FI_EQFAC_T_LSB 0
`define FI_EQFAC_T_W (`FI_NANT * `FI_EQ_MANT_W + 6 * `FI_CPLX_W)
`define FI_EQFAC_TEXP_LSB (`FI_EQFAC_T_LSB + `FI_EQFAC_T_W)
`define FI_EQFAC_RECIP_LSB (`FI_EQFAC_TEXP_LSB + `FI_EQ_EXP_W)
`define FI_EQFAC_PARITY_LSB (`FI_EQFAC_RECIP_LSB + `FI_NANT * `FI_EQ_MANT_W)
`define FI_EQFAC_REXP_LSB (`FI_EQFAC_PARITY_LSB + `FI_NANT)
`define FI_EQFAC_W (`FI_EQFAC_REXP_LSB + `FI_EQ_EXP_W)

// element queue entry: aligned y and H, page and channel exponents, tags
`define FI_EQSIDE_EXP_W 8
`define FI_EQSIDE_Y_LSB 0
`define FI_EQSIDE_H_LSB (`FI_EQSIDE_Y_LSB + `FI_NANT * `FI_CPLX_W)
`define FI_EQSIDE_YEXP_LSB (`FI_EQSIDE_H_LSB + `FI_NLINK * `FI_CPLX_W)
`define FI_EQSIDE_HEXP_LSB (`FI_EQSIDE_YEXP_LSB + `FI_EQSIDE_EXP_W)
`define FI_EQSIDE_TAGS_LSB (`FI_EQSIDE_HEXP_LSB + `FI_EQSIDE_EXP_W)
`define FI_EQSIDE_W (`FI_EQSIDE_TAGS_LSB + `FI_EQT_W)

// equalized element: per layer I, Q, SINR, exponent and ill flag, then tags and rank
`define FI_EQEL_LAYER_W (4 * `FI_EQ_MANT_W + 1)
`define FI_EQEL_TAGS_LSB (`FI_NLAYER * `FI_EQEL_LAYER_W)
`define FI_EQEL_RANK_LSB (`FI_EQEL_TAGS_LSB + `FI_EQT_W)
`define FI_EQEL_W (`FI_EQEL_RANK_LSB + `FI_EQMETA_RANK_W)

`endif
