`include "fi_defs.vh"

module fi_pilot (
    input wire aclk,
    input wire aresetn,
    input wire flush,
    input wire setup_valid,
    output wire setup_ready,
    input wire [3*`FI_CINIT_W-1:0] setup_cinit,
    input wire [15:0] setup_start,
    input wire [1:0] setup_ngroup,
    output wire pil_valid,
    input wire pil_ready,
    output wire [5:0] pil_qpsk
);

endmodule
