module fi_fft_delay #(
    parameter WIDTH      = 136,
    parameter DELAY_LOG2 = 11
) (
    input  wire                  aclk,
    input  wire                  aresetn,
    input  wire                  flush,
    input  wire                  push,
    input  wire [DELAY_LOG2-1:0] index,
    input  wire [     WIDTH-1:0] push_data,
    output wire [     WIDTH-1:0] pop_data
);

  // two samples a word on a one-port ram: even pushes write the previous
  // pair, odd pushes read the pair two ahead into a ping-pong slot
  localparam ADDR_W = DELAY_LOG2 - 1;
  localparam DEPTH = 1 << ADDR_W;
  localparam WORD_W = 2 * WIDTH;
  localparam [ADDR_W-1:0] READ_AHEAD = 2;
  localparam [ADDR_W-1:0] WRITE_BEHIND = 1;

  wire              odd;
  wire              slot;
  wire [ADDR_W-1:0] pair;
  wire [ADDR_W-1:0] ram_addr;
  wire [WORD_W-1:0] ram_rdata;

  reg  [ WIDTH-1:0] low_reg;
  reg  [ WIDTH-1:0] high_reg;
  reg  [ WIDTH-1:0] slot0_low_reg;
  reg  [ WIDTH-1:0] slot0_high_reg;
  reg  [ WIDTH-1:0] slot1_low_reg;
  reg  [ WIDTH-1:0] slot1_high_reg;
  reg               fill_reg;
  reg               fill_slot_reg;

  assign odd      = index[0];
  assign slot     = index[1];
  assign pair     = index[DELAY_LOG2-1:1];
  assign ram_addr = odd ? (pair + READ_AHEAD) : (pair - WRITE_BEHIND);

  fi_ram_sp #(
      .WIDTH (WORD_W),
      .DEPTH (DEPTH),
      .ADDR_W(ADDR_W)
  ) u_ram (
      .aclk (aclk),
      .en   (push),
      .we   (push && !odd),
      .addr (ram_addr),
      .wdata({high_reg, low_reg}),
      .rdata(ram_rdata)
  );

  // write pair
  always @(posedge aclk) begin
    if (push && !odd) begin
      low_reg <= push_data;
    end
    if (push && odd) begin
      high_reg <= push_data;
    end
  end

  // read slots
  always @(posedge aclk) begin
    if (!aresetn || flush) begin
      fill_reg <= 1'b0;
    end else begin
      fill_reg <= push && odd;
    end
  end

  always @(posedge aclk) begin
    if (push && odd) begin
      fill_slot_reg <= slot;
    end
    if (fill_reg && !fill_slot_reg) begin
      slot0_low_reg  <= ram_rdata[WIDTH-1:0];
      slot0_high_reg <= ram_rdata[WORD_W-1:WIDTH];
    end
    if (fill_reg && fill_slot_reg) begin
      slot1_low_reg  <= ram_rdata[WIDTH-1:0];
      slot1_high_reg <= ram_rdata[WORD_W-1:WIDTH];
    end
  end

  assign pop_data = slot ? (odd ? slot1_high_reg : slot1_low_reg) :
      (odd ? slot0_high_reg : slot0_low_reg);

endmodule
