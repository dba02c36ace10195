// job table, slot, estimate store and page ring cut down for the proof
`undef FI_NJOB
`define FI_NJOB 2
`undef FI_TAG_W
`define FI_TAG_W 1
`undef FI_NSYM
`define FI_NSYM 6
`undef FI_SYM_W
`define FI_SYM_W 3
`undef FI_SLOT_W
`define FI_SLOT_W 4
`undef FI_NPAGE
`define FI_NPAGE 6
`undef FI_PAGE_W
`define FI_PAGE_W 3
`undef FI_MAX_RS
`define FI_MAX_RS 2
`undef FI_NENTRY
`define FI_NENTRY 3
`undef FI_ENTRY_W
`define FI_ENTRY_W 2
