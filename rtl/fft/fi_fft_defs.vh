`ifndef FI_FFT_DEFS_VH
`define FI_FFT_DEFS_VH

// pipeline output, one component
`define FI_FFT_Y_W 24

// transform descriptor: page, size, carrier width and rotation
`define FI_FFT_D_PAGE_LSB 0
`define FI_FFT_D_LOG2_LSB 5
`define FI_FFT_D_NPRB_LSB 9
`define FI_FFT_D_RAMP_LSB 18
`define FI_FFT_D_CPE_LSB 38
`define FI_FFT_DESC_W 54

// scaling of one antenna: normalization shift, then page exponent
`define FI_FFT_SHIFT_W 5
`define FI_FFT_S_SHIFT_LSB 0
`define FI_FFT_S_EXP_LSB 5
`define FI_FFT_SCALE_W 11

// low bits of the index of a symbol's last vector, compared by the sign of their difference
`define FI_FFT_END_W 14

`endif
