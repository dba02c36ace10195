`include "fi_defs.vh"

module fi_cpml (
    input wire aclk,
    input wire aresetn,
    input wire flush,
    input wire sv_valid,
    input wire [`FI_VEC_W-1:0] sv_data,
    input wire [`FI_IDX_W-1:0] sv_index,
    input wire tl_valid,
    input wire [`FI_TL_W-1:0] tl_event,
    input wire [5:0] cfg_cpml_win,
    input wire [15:0] cfg_gate,
    output wire est_valid,
    output wire [`FI_EST_W-1:0] est,
    output wire [15:0] sco
);

endmodule
