`include "fi_defs.vh"

module fi_search_hb #(
    parameter LANES = 1
) (
    input  wire                 aclk,
    input  wire                 aresetn,
    input  wire                 flush,
    input  wire                 in_valid,
    input  wire [`FI_VEC_W-1:0] in_data,
    input  wire [`FI_IDX_W-1:0] in_index,
    output wire                 out_valid,
    output wire [`FI_VEC_W-1:0] out_data,
    output wire [`FI_IDX_W-1:0] out_index
);

  localparam IQ_W = `FI_IQ_W;
  localparam NCHAN = 2 * `FI_NANT;
  localparam STEPS = NCHAN / LANES;
  localparam PAIR_W = IQ_W + 1;
  localparam TERM_W = PAIR_W + 8;
  localparam ACC_W = TERM_W + 2;
  localparam ROUND_SHIFT = 9;
  localparam [3:0] COUNT_FULL = 4'd12;

  // Each row of the tap memory holds the delay line of LANES channels: the
  // odd inputs x2 .. x10 and the even inputs x3, x5. A step reads its row,
  // filters with the newest pair and writes the row back shifted by one.
  localparam SLOTS = 7;
  localparam ROW_W = LANES * SLOTS * IQ_W;
  localparam RAM_ADDR_W = (LANES == 2) ? 5 : 6;

  reg  [`FI_VEC_W-1:0] hold_reg;
  reg  [`FI_VEC_W-1:0] odd_new_reg;
  reg  [`FI_VEC_W-1:0] even_new_reg;
  reg                  phase_reg;
  reg  [          3:0] count_reg;
  reg  [          6:0] live_reg;
  reg  [`FI_IDX_W-1:0] index_reg;
  reg                  run_reg;
  reg  [          2:0] step_reg;

  wire                 odd_in;
  wire [          3:0] count_next;

  assign odd_in     = in_valid && phase_reg;
  assign count_next = (count_reg == COUNT_FULL) ? COUNT_FULL : count_reg + 1'b1;

  // The taps are not reset. live_reg blanks those older than the first
  // input after reset or flush.
  always @(posedge aclk) begin
    if (!aresetn || flush) begin
      phase_reg <= 1'b0;
      count_reg <= 4'd0;
      live_reg  <= 7'd0;
      run_reg   <= 1'b0;
      step_reg  <= 3'd0;
    end else begin
      if (in_valid) begin
        phase_reg <= !phase_reg;
        count_reg <= count_next;
      end
      if (odd_in) begin
        live_reg <= {
          count_next >= 4'd12,
          count_next >= 4'd10,
          count_next >= 4'd8,
          count_next >= 4'd6,
          count_next >= 4'd6,
          count_next >= 4'd4,
          1'b1
        };
        run_reg <= 1'b1;
        step_reg <= 3'd0;
      end else if (run_reg) begin
        step_reg <= step_reg + 1'b1;
        if (step_reg == STEPS[2:0] - 3'd1) begin
          run_reg <= 1'b0;
        end
      end
    end
  end

  always @(posedge aclk) begin
    if (in_valid && !phase_reg) begin
      hold_reg <= in_data;
    end
    if (odd_in) begin
      odd_new_reg  <= in_data;
      even_new_reg <= hold_reg;
      index_reg    <= in_index;
    end
  end

  // tap memory
  wire                  ram_rd_en;
  wire [RAM_ADDR_W-1:0] ram_rd_addr;
  wire [RAM_ADDR_W-1:0] ram_wr_addr;
  wire [     ROW_W-1:0] ram_rd_data;
  wire [     ROW_W-1:0] ram_wr_data;

  assign ram_rd_en   = odd_in || (run_reg && (step_reg != STEPS[2:0] - 3'd1));
  assign ram_rd_addr = odd_in ? {RAM_ADDR_W{1'b0}} : {{(RAM_ADDR_W - 3) {1'b0}}, step_reg + 3'd1};
  assign ram_wr_addr = {{(RAM_ADDR_W - 3) {1'b0}}, step_reg};

  // The depth is padded past the wrapper's flop limit so that the rows are
  // placed in register-file macros. Only the first STEPS rows are used.
  fi_ram_1r1w #(
      .WIDTH (ROW_W),
      .DEPTH (1 << RAM_ADDR_W),
      .ADDR_W(RAM_ADDR_W)
  ) u_taps (
      .aclk   (aclk),
      .wr_en  (run_reg),
      .wr_addr(ram_wr_addr),
      .wr_data(ram_wr_data),
      .rd_en  (ram_rd_en),
      .rd_addr(ram_rd_addr),
      .rd_data(ram_rd_data)
  );

  // taps 3 0 -25 0 150 256 150 0 -25 0 3 over 512, rounding folded into the
  // centre term
  reg [          3:1] valid_pipe_reg;
  reg [`FI_IDX_W-1:0] out_index_reg;
  reg [          2:0] step_pipe_reg  [1:3];
  reg [`FI_VEC_W-1:0] out_data_reg;
  reg                 out_valid_reg;

  always @(posedge aclk) begin
    if (!aresetn || flush) begin
      valid_pipe_reg <= 3'd0;
      out_valid_reg  <= 1'b0;
    end else begin
      valid_pipe_reg <= {valid_pipe_reg[2:1], run_reg};
      out_valid_reg  <= valid_pipe_reg[3] && (step_pipe_reg[3] == STEPS[2:0] - 3'd1);
    end
  end

  always @(posedge aclk) begin
    step_pipe_reg[1] <= step_reg;
    step_pipe_reg[2] <= step_pipe_reg[1];
    step_pipe_reg[3] <= step_pipe_reg[2];
    if (run_reg && (step_reg == STEPS[2:0] - 3'd1)) begin
      out_index_reg <= index_reg;
    end
  end

  wire [LANES*IQ_W-1:0] results;

  genvar l;
  generate
    for (l = 0; l < LANES; l = l + 1) begin : g_lane
      reg signed  [    PAIR_W-1:0] outer_reg;
      reg signed  [    PAIR_W-1:0] middle_reg;
      reg signed  [    PAIR_W-1:0] inner_reg;
      reg signed  [    PAIR_W-1:0] centre_reg;
      reg signed  [    TERM_W-1:0] outer_term_reg;
      reg signed  [    TERM_W-1:0] middle_term_reg;
      reg signed  [    TERM_W-1:0] inner_term_reg;
      reg signed  [    TERM_W-1:0] centre_term_reg;
      reg signed  [     ACC_W-1:0] upper_reg;
      reg signed  [     ACC_W-1:0] lower_reg;
      wire        [           2:0] chan;
      wire signed [      IQ_W-1:0] x0;
      wire signed [      IQ_W-1:0] x2;
      wire signed [      IQ_W-1:0] x4;
      wire signed [      IQ_W-1:0] x5;
      wire signed [      IQ_W-1:0] x6;
      wire signed [      IQ_W-1:0] x8;
      wire signed [      IQ_W-1:0] x10;
      wire signed [     ACC_W-1:0] total;
      wire signed [     ACC_W-1:0] shifted;
      wire        [      IQ_W-1:0] result;

      wire        [SLOTS*IQ_W-1:0] row;
      wire signed [      IQ_W-1:0] odd_new;
      wire signed [      IQ_W-1:0] even_new;

      assign chan = step_reg * LANES + l;
      assign row = ram_rd_data[l*SLOTS*IQ_W+:SLOTS*IQ_W];
      assign odd_new = odd_new_reg[IQ_W*chan+:IQ_W];
      assign even_new = even_new_reg[IQ_W*chan+:IQ_W];

      // row slots 0 .. 4 hold x2 .. x10, slots 5 and 6 hold x3 and x5
      assign ram_wr_data[l*SLOTS*IQ_W+:SLOTS*IQ_W] = {
        row[5*IQ_W+:IQ_W], even_new, row[0+:4*IQ_W], odd_new
      };

      assign x0 = live_reg[0] ? odd_new : {IQ_W{1'b0}};
      assign x2 = fi_tap(row, 0, live_reg[1]);
      assign x4 = fi_tap(row, 1, live_reg[2]);
      assign x5 = fi_tap(row, 6, live_reg[3]);
      assign x6 = fi_tap(row, 2, live_reg[4]);
      assign x8 = fi_tap(row, 3, live_reg[5]);
      assign x10 = fi_tap(row, 4, live_reg[6]);

      always @(posedge aclk) begin
        outer_reg       <= x0 + x10;
        middle_reg      <= x2 + x8;
        inner_reg       <= x4 + x6;
        centre_reg      <= x5 + 16'sd1;
        outer_term_reg  <= outer_reg * 3;
        middle_term_reg <= middle_reg * 25;
        inner_term_reg  <= inner_reg * 150;
        centre_term_reg <= centre_reg <<< 8;
        upper_reg       <= fi_widen(inner_term_reg) + fi_widen(centre_term_reg);
        lower_reg       <= fi_widen(outer_term_reg) - fi_widen(middle_term_reg);
      end

      assign total   = upper_reg + lower_reg;
      assign shifted = total >>> ROUND_SHIFT;

      fi_search_sat #(
          .IN_W (ACC_W),
          .OUT_W(IQ_W)
      ) u_sat (
          .in_data (shifted),
          .out_data(result)
      );

      assign results[l*IQ_W+:IQ_W] = result;
    end
  endgenerate

  integer k;
  always @(posedge aclk) begin
    if (valid_pipe_reg[3]) begin
      for (k = 0; k < LANES; k = k + 1) begin
        out_data_reg[IQ_W*(step_pipe_reg[3]*LANES+k)+:IQ_W] <= results[k*IQ_W+:IQ_W];
      end
    end
  end

  function signed [IQ_W-1:0] fi_tap;
    input [SLOTS*IQ_W-1:0] word;
    input integer slot;
    input live;
    begin
      fi_tap = live ? word[IQ_W*slot+:IQ_W] : {IQ_W{1'b0}};
    end
  endfunction

  function signed [ACC_W-1:0] fi_widen;
    input signed [TERM_W-1:0] value;
    begin
      fi_widen = {{(ACC_W - TERM_W) {value[TERM_W-1]}}, value};
    end
  endfunction

  assign out_valid = out_valid_reg;
  assign out_data  = out_data_reg;
  assign out_index = out_index_reg;

endmodule
