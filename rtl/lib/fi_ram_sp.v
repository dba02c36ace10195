module fi_ram_sp #(
    parameter WIDTH  = 32,
    parameter DEPTH  = 1024,
    parameter ADDR_W = 10
) (
    input  wire              aclk,
    input  wire              en,
    input  wire              we,
    input  wire [ADDR_W-1:0] addr,
    input  wire [ WIDTH-1:0] wdata,
    output wire [ WIDTH-1:0] rdata
);

  localparam FLOP_LIMIT = 4096;
  localparam NKIND = 9;

  // one-port macros, numbered as in fi_ram_sp_tile
  function integer kind_depth;
    input integer kind;
    begin
      case (kind)
        0: kind_depth = 2048;
        1: kind_depth = 256;
        2: kind_depth = 256;
        3: kind_depth = 256;
        4: kind_depth = 128;
        default: kind_depth = 64;
      endcase
    end
  endfunction

  function integer kind_width;
    input integer kind;
    begin
      case (kind)
        0: kind_width = 39;
        1: kind_width = 256;
        2: kind_width = 32;
        3: kind_width = 34;
        4: kind_width = 64;
        5: kind_width = 256;
        6: kind_width = 21;
        7: kind_width = 25;
        default: kind_width = 28;
      endcase
    end
  endfunction

  function integer ceil_div;
    input integer numerator;
    input integer denominator;
    begin
      ceil_div = (numerator + denominator - 1) / denominator;
    end
  endfunction

  function integer log2_ceil;
    input integer value;
    integer bits;
    begin
      bits = 0;
      while ((1 << bits) < value) begin
        bits = bits + 1;
      end
      log2_ceil = bits;
    end
  endfunction

  // least unused bits, then fewest macros, then lowest number
  function integer best_kind;
    input integer width;
    input integer depth;
    integer kind;
    integer tiles;
    integer waste;
    integer best_tiles;
    integer best_waste;
    begin
      best_kind  = 0;
      best_tiles = 0;
      best_waste = -1;
      for (kind = 0; kind < NKIND; kind = kind + 1) begin
        tiles = ceil_div(width, kind_width(kind)) * ceil_div(depth, kind_depth(kind));
        waste = tiles * kind_width(kind) * kind_depth(kind) - width * depth;
        if ((best_waste < 0) || (waste < best_waste) ||
            ((waste == best_waste) && (tiles < best_tiles))) begin
          best_kind  = kind;
          best_tiles = tiles;
          best_waste = waste;
        end
      end
    end
  endfunction

  generate
    if (WIDTH * DEPTH <= FLOP_LIMIT) begin : g_flop

      reg [WIDTH-1:0] mem_reg[0:DEPTH-1];
      reg [WIDTH-1:0] rdata_reg;

      assign rdata = rdata_reg;

      always @(posedge aclk) begin
        if (en) begin
          if (we) begin
            mem_reg[addr] <= wdata;
          end
          rdata_reg <= mem_reg[addr];
        end
      end

    end else begin : g_macro

      localparam KIND = best_kind(WIDTH, DEPTH);
      localparam TILE_DEPTH = kind_depth(KIND);
      localparam TILE_WIDTH = kind_width(KIND);
      localparam TILE_ADDR_W = log2_ceil(TILE_DEPTH);
      localparam COLS = ceil_div(WIDTH, TILE_WIDTH);
      localparam ROWS = ceil_div(DEPTH, TILE_DEPTH);
      localparam ROW_W = (ROWS > 1) ? log2_ceil(ROWS) : 1;
      localparam LINE_W = COLS * TILE_WIDTH;

      // the address is widened so that a memory shallower than one macro
      // still drives every macro address bit
      /* verilator lint_off UNUSEDSIGNAL */  // upper bits only feed the row compare
      wire [ADDR_W+TILE_ADDR_W-1:0] addr_ext;
      /* verilator lint_on UNUSEDSIGNAL */
      wire [TILE_ADDR_W-1:0] tile_addr;
      wire [ADDR_W+TILE_ADDR_W-1:0] row;
      reg [LINE_W-1:0] line_wdata;
      /* verilator lint_off UNUSEDSIGNAL */  // pad bits of the last column are never read
      wire [LINE_W-1:0] line_rdata;
      /* verilator lint_on UNUSEDSIGNAL */
      wire [ROWS*LINE_W-1:0] tile_rdata;

      assign addr_ext = {{TILE_ADDR_W{1'b0}}, addr};
      assign tile_addr = addr_ext[TILE_ADDR_W-1:0];
      assign row = addr_ext >> TILE_ADDR_W;

      always @(*) begin
        line_wdata = {LINE_W{1'b0}};
        line_wdata[WIDTH-1:0] = wdata;
      end

      genvar r;
      genvar c;
      for (r = 0; r < ROWS; r = r + 1) begin : g_row
        wire row_en;

        assign row_en = en && (row == r);

        for (c = 0; c < COLS; c = c + 1) begin : g_col
          fi_ram_sp_tile #(
              .KIND  (KIND),
              .WIDTH (TILE_WIDTH),
              .ADDR_W(TILE_ADDR_W)
          ) u_tile (
              .aclk (aclk),
              .en   (row_en),
              .we   (we),
              .addr (tile_addr),
              .wdata(line_wdata[c*TILE_WIDTH+:TILE_WIDTH]),
              .rdata(tile_rdata[r*LINE_W+c*TILE_WIDTH+:TILE_WIDTH])
          );
        end
      end

      if (ROWS > 1) begin : g_mux
        reg [ROW_W-1:0] row_reg;

        always @(posedge aclk) begin
          if (en) begin
            row_reg <= row[ROW_W-1:0];
          end
        end

        assign line_rdata = tile_rdata[row_reg*LINE_W+:LINE_W];
      end else begin : g_single
        assign line_rdata = tile_rdata;
      end

      assign rdata = line_rdata[WIDTH-1:0];

    end
  endgenerate

endmodule
