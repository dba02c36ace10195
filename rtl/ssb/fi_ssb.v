`include "fi_defs.vh"

module fi_ssb (
    input wire aclk,
    input wire aresetn,
    input wire flush,
    output wire idle,
    input wire wi_valid,
    output wire wi_ready,
    input wire [`FI_SSBWI_W-1:0] wi,
    output wire done_valid,
    output wire [`FI_TAG_W-1:0] done_tag,
    output wire rd_valid,
    input wire rd_ready,
    output wire [`FI_PAGE_W-1:0] rd_page,
    output wire [`FI_SC_W-1:0] rd_addr,
    input wire rd_rvalid,
    input wire [`FI_PAGE_WORD_W-1:0] rd_rdata,
    input wire [`FI_NPAGE*`FI_HDR_W-1:0] page_hdr,
    output wire m_pbch_tvalid,
    input wire m_pbch_tready,
    output wire [`FI_PBCH_TDATA_W-1:0] m_pbch_tdata,
    output wire [`FI_PBCH_TUSER_W-1:0] m_pbch_tuser,
    output wire m_pbch_tlast,
    output wire rep_valid,
    input wire rep_ready,
    output wire [`FI_REP_W-1:0] rep_data
);

endmodule
