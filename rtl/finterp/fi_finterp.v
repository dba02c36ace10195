`include "fi_defs.vh"

module fi_finterp (
    input wire aclk,
    input wire aresetn,
    input wire flush,
    input wire coef_valid,
    input wire [`FI_COEF_ADDR_W-1:0] coef_addr,
    input wire [`FI_COEF_DATA_W-1:0] coef_data,
    input wire comb_valid,
    output wire comb_ready,
    input wire [`FI_NLINK*`FI_CPLX_W-1:0] comb_data,
    input wire [`FI_SC_W-1:0] comb_sc,
    input wire comb_first,
    input wire comb_last,
    input wire [31:0] comb_ctrl,
    output wire row_valid,
    output wire [`FI_ENTRY_W-1:0] row_entry,
    output wire [`FI_SC_W-1:0] row_sc,
    output wire [`FI_NLINK*`FI_CPLX_W-1:0] row_h,
    output wire row_last,
    output wire [`FI_NLAYER*`FI_EXP_W-1:0] row_exp
);

endmodule
