module fi_ram_1r1w #(
    parameter WIDTH  = 32,
    parameter DEPTH  = 1024,
    parameter ADDR_W = 10
) (
    input  wire              aclk,
    input  wire              wr_en,
    input  wire [ADDR_W-1:0] wr_addr,
    input  wire [ WIDTH-1:0] wr_data,
    input  wire              rd_en,
    input  wire [ADDR_W-1:0] rd_addr,
    output wire [ WIDTH-1:0] rd_data
);

  localparam FLOP_LIMIT = 4096;
  localparam NKIND = 3;

  // register-file macros, numbered as in fi_ram_1r1w_tile
  function integer kind_depth;
    input integer kind;
    begin
      case (kind)
        0: kind_depth = 128;
        1: kind_depth = 64;
        default: kind_depth = 32;
      endcase
    end
  endfunction

  function integer kind_width;
    input integer kind;
    begin
      case (kind)
        0: kind_width = 64;
        1: kind_width = 64;
        default: kind_width = 46;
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

      reg [WIDTH-1:0] mem_reg     [0:DEPTH-1];
      reg [WIDTH-1:0] rd_data_reg;

      assign rd_data = rd_data_reg;

      always @(posedge aclk) begin
        if (wr_en) begin
          mem_reg[wr_addr] <= wr_data;
        end
        if (rd_en) begin
          rd_data_reg <= mem_reg[rd_addr];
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

      // the addresses are widened so that a memory shallower than one macro
      // still drives every macro address bit
      /* verilator lint_off UNUSEDSIGNAL */  // upper bits only feed the row compare
      wire [ADDR_W+TILE_ADDR_W-1:0] wr_addr_ext;
      wire [ADDR_W+TILE_ADDR_W-1:0] rd_addr_ext;
      /* verilator lint_on UNUSEDSIGNAL */
      wire [TILE_ADDR_W-1:0] wr_tile_addr;
      wire [TILE_ADDR_W-1:0] rd_tile_addr;
      wire [ADDR_W+TILE_ADDR_W-1:0] wr_row;
      wire [ADDR_W+TILE_ADDR_W-1:0] rd_row;
      reg [LINE_W-1:0] line_wr_data;
      /* verilator lint_off UNUSEDSIGNAL */  // pad bits of the last column are never read
      wire [LINE_W-1:0] line_rd_data;
      /* verilator lint_on UNUSEDSIGNAL */
      wire [ROWS*LINE_W-1:0] tile_rd_data;

      assign wr_addr_ext = {{TILE_ADDR_W{1'b0}}, wr_addr};
      assign rd_addr_ext = {{TILE_ADDR_W{1'b0}}, rd_addr};
      assign wr_tile_addr = wr_addr_ext[TILE_ADDR_W-1:0];
      assign rd_tile_addr = rd_addr_ext[TILE_ADDR_W-1:0];
      assign wr_row = wr_addr_ext >> TILE_ADDR_W;
      assign rd_row = rd_addr_ext >> TILE_ADDR_W;

      always @(*) begin
        line_wr_data = {LINE_W{1'b0}};
        line_wr_data[WIDTH-1:0] = wr_data;
      end

      genvar r;
      genvar c;
      for (r = 0; r < ROWS; r = r + 1) begin : g_row
        wire row_wr_en;
        wire row_rd_en;

        assign row_wr_en = wr_en && (wr_row == r);
        assign row_rd_en = rd_en && (rd_row == r);

        for (c = 0; c < COLS; c = c + 1) begin : g_col
          fi_ram_1r1w_tile #(
              .KIND  (KIND),
              .WIDTH (TILE_WIDTH),
              .ADDR_W(TILE_ADDR_W)
          ) u_tile (
              .aclk   (aclk),
              .wr_en  (row_wr_en),
              .wr_addr(wr_tile_addr),
              .wr_data(line_wr_data[c*TILE_WIDTH+:TILE_WIDTH]),
              .rd_en  (row_rd_en),
              .rd_addr(rd_tile_addr),
              .rd_data(tile_rd_data[r*LINE_W+c*TILE_WIDTH+:TILE_WIDTH])
          );
        end
      end

      if (ROWS > 1) begin : g_mux
        reg [ROW_W-1:0] rd_row_reg;

        always @(posedge aclk) begin
          if (rd_en) begin
            rd_row_reg <= rd_row[ROW_W-1:0];
          end
        end

        assign line_rd_data = tile_rd_data[rd_row_reg*LINE_W+:LINE_W];
      end else begin : g_single
        assign line_rd_data = tile_rd_data;
      end

      assign rd_data = line_rd_data[WIDTH-1:0];

    end
  endgenerate

endmodule
