// page depth and word width cut down for the proof
`undef FI_NSC_MAX
`define FI_NSC_MAX 4
`undef FI_PAGE_WORD_W
`define FI_PAGE_WORD_W 4
