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

  // macro pins from flops, only the enable reset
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
