// One estimate store bank of fi_tinterp: a fi_ram_sp whose enable, write
// enable, address and write data come from registers of this module, so that
// every macro pin is driven from a flop next to the macros. A request
// presented in cycle t is done by the macros in cycle t + 1, and its read data
// is on rdata from cycle t + 2 until the next access. The read data leaves
// through the column multiplexer of fi_ram_sp without a further register.
module fi_tinterp_bank #(
    parameter WIDTH  = 512,
    parameter DEPTH  = 3276,
    parameter ADDR_W = 12
) (
    input  wire              aclk,
    input  wire              aresetn,
    input  wire              en,
    input  wire              we,
    input  wire [ADDR_W-1:0] addr,
    input  wire [ WIDTH-1:0] wdata,
    output wire [ WIDTH-1:0] rdata
);

  // one register per macro input, shared by reads and writes; only the
  // enable is reset, the others matter only while it is set
  reg              en_reg;
  reg              we_reg;
  reg [ADDR_W-1:0] addr_reg;
  reg [ WIDTH-1:0] wdata_reg;

  always @(posedge aclk) begin
    if (!aresetn) begin
      en_reg <= 1'b0;
    end else begin
      en_reg <= en;
    end
  end

  always @(posedge aclk) begin
    we_reg    <= we;
    addr_reg  <= addr;
    wdata_reg <= wdata;
  end

  fi_ram_sp #(
      .WIDTH (WIDTH),
      .DEPTH (DEPTH),
      .ADDR_W(ADDR_W)
  ) u_ram (
      .aclk (aclk),
      .en   (en_reg),
      .we   (we_reg),
      .addr (addr_reg),
      .wdata(wdata_reg),
      .rdata(rdata)
  );

endmodule
