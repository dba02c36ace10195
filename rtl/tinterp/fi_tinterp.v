`include "fi_defs.vh"

module fi_tinterp (
    input wire aclk,
    input wire aresetn,
    input wire flush,
    input wire coef_valid,
    input wire [`FI_COEF_ADDR_W-1:0] coef_addr,
    input wire [`FI_COEF_DATA_W-1:0] coef_data,
    input wire row_valid,
    input wire [`FI_ENTRY_W-1:0] row_entry,
    input wire [`FI_SC_W-1:0] row_sc,
    input wire [`FI_NLINK*`FI_CPLX_W-1:0] row_h,
    input wire row_last,
    input wire [`FI_NLAYER*`FI_EXP_W-1:0] row_exp,
    input wire cov_valid,
    input wire [`FI_ENTRY_W-1:0] cov_entry,
    input wire [7:0] cov_bundle,
    input wire [`FI_COV_REC_W-1:0] cov_rec,
    input wire ti_set_valid,
    output wire ti_set_ready,
    input wire [`FI_TISET_W-1:0] ti_set,
    input wire ti_rd_valid,
    output wire ti_rd_ready,
    input wire [`FI_SC_W-1:0] ti_rd_sc,
    output wire ti_rsp_valid,
    output wire [`FI_NLINK*`FI_CPLX_W-1:0] ti_rsp_h,
    output wire [`FI_NLAYER*`FI_EXP_W-1:0] ti_rsp_exp,
    output wire [`FI_COV_REC_W-1:0] ti_rsp_cov,
    output wire ti_rsp_bstart
);

endmodule
