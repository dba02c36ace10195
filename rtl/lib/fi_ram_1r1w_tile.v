module fi_ram_1r1w_tile #(
    parameter KIND   = 0,
    parameter WIDTH  = 64,
    parameter ADDR_W = 7
) (
    input  wire              aclk,
    input  wire              wr_en,
    input  wire [ADDR_W-1:0] wr_addr,
    input  wire [ WIDTH-1:0] wr_data,
    input  wire              rd_en,
    input  wire [ADDR_W-1:0] rd_addr,
    output wire [ WIDTH-1:0] rd_data
);

  // kinds as numbered by fi_ram_1r1w
  localparam KIND_128X64 = 0;
  localparam KIND_64X64 = 1;
  localparam KIND_32X46 = 2;

  // every bit is written, the mask is not used
  wire [WIDTH-1:0] full_mask;

  assign full_mask = {WIDTH{1'b1}};

  generate
    if (KIND == KIND_128X64) begin : g_128x64
      fakeregfile_128x64 u_macro (
          .wclk     (aclk),
          .wen_in   (wr_en),
          .waddr_in (wr_addr),
          .wdata_in (wr_data),
          .wmask_in (full_mask),
          .rclk     (aclk),
          .ren_in   (rd_en),
          .raddr_in (rd_addr),
          .rdata_out(rd_data)
      );
    end else if (KIND == KIND_64X64) begin : g_64x64
      fakeregfile_64x64 u_macro (
          .wclk     (aclk),
          .wen_in   (wr_en),
          .waddr_in (wr_addr),
          .wdata_in (wr_data),
          .wmask_in (full_mask),
          .rclk     (aclk),
          .ren_in   (rd_en),
          .raddr_in (rd_addr),
          .rdata_out(rd_data)
      );
    end else if (KIND == KIND_32X46) begin : g_32x46
      fakeregfile_32x46 u_macro (
          .wclk     (aclk),
          .wen_in   (wr_en),
          .waddr_in (wr_addr),
          .wdata_in (wr_data),
          .wmask_in (full_mask),
          .rclk     (aclk),
          .ren_in   (rd_en),
          .raddr_in (rd_addr),
          .rdata_out(rd_data)
      );
    end
  endgenerate

endmodule
