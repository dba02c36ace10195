module fi_ram_sp_sva #(
    parameter int WIDTH  = 32,
    parameter int DEPTH  = 1024,
    parameter int ADDR_W = 10
) (
    input logic              aclk,
    input logic              en,
    input logic              we,
    input logic [ADDR_W-1:0] addr
);

  // Inputs that come from registers (fi_tinterp_bank) hold their initial
  // values at the first clock edge, before a reset can have acted, so the
  // checks start at the second edge.
  logic started = 1'b0;

  always @(posedge aclk) started <= 1'b1;

  a_known :
  assert property (@(posedge aclk) disable iff (!started) !$isunknown(en))
  else $error("fi_ram_sp: unknown enable");

  a_known_access :
  assert property (@(posedge aclk) disable iff (!started) en |-> !$isunknown({we, addr}))
  else $error("fi_ram_sp: unknown control");

  a_addr_range :
  assert property (@(posedge aclk) disable iff (!started) en |-> int'(addr) < DEPTH)
  else $error("fi_ram_sp: address %0d beyond depth %0d", addr, DEPTH);

  // the address must fit the depth
  initial begin
    if ((1 << ADDR_W) < DEPTH)
      $error("fi_ram_sp: ADDR_W %0d too small for depth %0d", ADDR_W, DEPTH);
  end

endmodule

bind fi_ram_sp fi_ram_sp_sva #(
    .WIDTH (WIDTH),
    .DEPTH (DEPTH),
    .ADDR_W(ADDR_W)
) u_fi_ram_sp_sva (
    .aclk(aclk),
    .en  (en),
    .we  (we),
    .addr(addr)
);
