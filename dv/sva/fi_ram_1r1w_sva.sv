module fi_ram_1r1w_sva #(
    parameter int WIDTH  = 32,
    parameter int DEPTH  = 1024,
    parameter int ADDR_W = 10
) (
    input logic              aclk,
    input logic              wr_en,
    input logic [ADDR_W-1:0] wr_addr,
    input logic              rd_en,
    input logic [ADDR_W-1:0] rd_addr
);

  a_known :
  assert property (@(posedge aclk) !$isunknown({wr_en, rd_en}))
  else $error("fi_ram_1r1w: unknown enable");

  a_wr_range :
  assert property (@(posedge aclk) wr_en |-> int'(wr_addr) < DEPTH)
  else $error("fi_ram_1r1w: write address %0d beyond depth %0d", wr_addr, DEPTH);

  a_rd_range :
  assert property (@(posedge aclk) rd_en |-> int'(rd_addr) < DEPTH)
  else $error("fi_ram_1r1w: read address %0d beyond depth %0d", rd_addr, DEPTH);

  initial begin
    if ((1 << ADDR_W) < DEPTH)
      $error("fi_ram_1r1w: ADDR_W %0d too small for depth %0d", ADDR_W, DEPTH);
  end

endmodule

bind fi_ram_1r1w fi_ram_1r1w_sva #(
    .WIDTH (WIDTH),
    .DEPTH (DEPTH),
    .ADDR_W(ADDR_W)
) u_fi_ram_1r1w_sva (
    .aclk   (aclk),
    .wr_en  (wr_en),
    .wr_addr(wr_addr),
    .rd_en  (rd_en),
    .rd_addr(rd_addr)
);
