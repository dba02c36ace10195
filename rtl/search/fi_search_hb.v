`include "fi_defs.vh"

module fi_search_hb (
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
  localparam NTAP = 11;
  localparam PAIR_W = IQ_W + 1;
  localparam TERM_W = PAIR_W + 8;
  localparam ACC_W = TERM_W + 2;
  localparam ROUND_SHIFT = 9;

  reg     [`FI_VEC_W-1:0] tap_reg      [0:NTAP-1];
  reg                     phase_reg;
  reg     [          4:0] valid_reg;
  reg     [`FI_IDX_W-1:0] index_reg    [     0:4];
  reg     [`FI_VEC_W-1:0] out_data_reg;

  integer                 t;

  // delay line, newest in tap 0
  always @(posedge aclk) begin
    if (!aresetn || flush) begin
      for (t = 0; t < NTAP; t = t + 1) begin
        tap_reg[t] <= {`FI_VEC_W{1'b0}};
      end
      phase_reg <= 1'b0;
      valid_reg <= 5'd0;
    end else begin
      if (in_valid) begin
        tap_reg[0] <= in_data;
        for (t = 1; t < NTAP; t = t + 1) begin
          tap_reg[t] <= tap_reg[t-1];
        end
        phase_reg <= !phase_reg;
      end
      valid_reg <= {valid_reg[3:0], in_valid && phase_reg};
    end
  end

  always @(posedge aclk) begin
    if (in_valid) begin
      index_reg[0] <= in_index;
    end
    index_reg[1] <= index_reg[0];
    index_reg[2] <= index_reg[1];
    index_reg[3] <= index_reg[2];
    index_reg[4] <= index_reg[3];
  end

  // taps 3 0 -25 0 150 256 150 0 -25 0 3 over 512, rounding folded into the
  // centre term
  genvar c;
  generate
    for (c = 0; c < NCHAN; c = c + 1) begin : g_chan
      reg signed  [PAIR_W-1:0] outer_reg;
      reg signed  [PAIR_W-1:0] middle_reg;
      reg signed  [PAIR_W-1:0] inner_reg;
      reg signed  [PAIR_W-1:0] centre_reg;
      reg signed  [TERM_W-1:0] outer_term_reg;
      reg signed  [TERM_W-1:0] middle_term_reg;
      reg signed  [TERM_W-1:0] inner_term_reg;
      reg signed  [TERM_W-1:0] centre_term_reg;
      reg signed  [ ACC_W-1:0] upper_reg;
      reg signed  [ ACC_W-1:0] lower_reg;
      wire signed [  IQ_W-1:0] x0;
      wire signed [  IQ_W-1:0] x2;
      wire signed [  IQ_W-1:0] x4;
      wire signed [  IQ_W-1:0] x5;
      wire signed [  IQ_W-1:0] x6;
      wire signed [  IQ_W-1:0] x8;
      wire signed [  IQ_W-1:0] x10;
      wire signed [ ACC_W-1:0] total;
      wire signed [ ACC_W-1:0] shifted;
      wire        [  IQ_W-1:0] result;

      assign x0  = tap_reg[0][IQ_W*c+:IQ_W];
      assign x2  = tap_reg[2][IQ_W*c+:IQ_W];
      assign x4  = tap_reg[4][IQ_W*c+:IQ_W];
      assign x5  = tap_reg[5][IQ_W*c+:IQ_W];
      assign x6  = tap_reg[6][IQ_W*c+:IQ_W];
      assign x8  = tap_reg[8][IQ_W*c+:IQ_W];
      assign x10 = tap_reg[10][IQ_W*c+:IQ_W];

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

      always @(posedge aclk) begin
        out_data_reg[IQ_W*c+:IQ_W] <= result;
      end
    end
  endgenerate

  function signed [ACC_W-1:0] fi_widen;
    input signed [TERM_W-1:0] value;
    begin
      fi_widen = {{(ACC_W - TERM_W) {value[TERM_W-1]}}, value};
    end
  endfunction

  assign out_valid = valid_reg[4];
  assign out_data  = out_data_reg;
  assign out_index = index_reg[4];

endmodule
