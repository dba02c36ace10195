module fi_ram_sp_tile #(
    parameter KIND   = 0,
    parameter WIDTH  = 39,
    parameter ADDR_W = 11
) (
    input  wire              aclk,
    input  wire              en,
    input  wire              we,
    input  wire [ADDR_W-1:0] addr,
    input  wire [ WIDTH-1:0] wdata,
    output wire [ WIDTH-1:0] rdata
);

  // kinds as numbered by fi_ram_sp
  localparam KIND_2048X39 = 0;
  localparam KIND_256X256 = 1;
  localparam KIND_256X32 = 2;
  localparam KIND_256X34 = 3;
  localparam KIND_128X64 = 4;
  localparam KIND_64X256 = 5;
  localparam KIND_64X21 = 6;
  localparam KIND_64X25 = 7;
  localparam KIND_64X28 = 8;

  generate
    if (KIND == KIND_2048X39) begin : g_2048x39
      fakeram7_2048x39 u_macro (
          .clk    (aclk),
          .ce_in  (en),
          .we_in  (we),
          .addr_in(addr),
          .wd_in  (wdata),
          .rd_out (rdata)
      );
    end else if (KIND == KIND_256X256) begin : g_256x256
      fakeram7_256x256 u_macro (
          .clk    (aclk),
          .ce_in  (en),
          .we_in  (we),
          .addr_in(addr),
          .wd_in  (wdata),
          .rd_out (rdata)
      );
    end else if (KIND == KIND_256X32) begin : g_256x32
      fakeram7_256x32 u_macro (
          .clk    (aclk),
          .ce_in  (en),
          .we_in  (we),
          .addr_in(addr),
          .wd_in  (wdata),
          .rd_out (rdata)
      );
    end else if (KIND == KIND_256X34) begin : g_256x34
      fakeram7_256x34 u_macro (
          .clk    (aclk),
          .ce_in  (en),
          .we_in  (we),
          .addr_in(addr),
          .wd_in  (wdata),
          .rd_out (rdata)
      );
    end else if (KIND == KIND_128X64) begin : g_128x64
      fakeram7_128x64 u_macro (
          .clk    (aclk),
          .ce_in  (en),
          .we_in  (we),
          .addr_in(addr),
          .wd_in  (wdata),
          .rd_out (rdata)
      );
    end else if (KIND == KIND_64X256) begin : g_64x256
      fakeram7_64x256 u_macro (
          .clk    (aclk),
          .ce_in  (en),
          .we_in  (we),
          .addr_in(addr),
          .wd_in  (wdata),
          .rd_out (rdata)
      );
    end else if (KIND == KIND_64X21) begin : g_64x21
      fakeram7_64x21 u_macro (
          .clk    (aclk),
          .ce_in  (en),
          .we_in  (we),
          .addr_in(addr),
          .wd_in  (wdata),
          .rd_out (rdata)
      );
    end else if (KIND == KIND_64X25) begin : g_64x25
      fakeram7_64x25 u_macro (
          .clk    (aclk),
          .ce_in  (en),
          .we_in  (we),
          .addr_in(addr),
          .wd_in  (wdata),
          .rd_out (rdata)
      );
    end else if (KIND == KIND_64X28) begin : g_64x28
      fakeram7_64x28 u_macro (
          .clk    (aclk),
          .ce_in  (en),
          .we_in  (we),
          .addr_in(addr),
          .wd_in  (wdata),
          .rd_out (rdata)
      );
    end
  endgenerate

endmodule
