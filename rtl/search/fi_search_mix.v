`include "fi_defs.vh"

module fi_search_mix (
    input  wire                   aclk,
    input  wire                   aresetn,
    input  wire                   flush,
    input  wire                   in_valid,
    input  wire [  `FI_VEC_W-1:0] in_data,
    input  wire [  `FI_IDX_W-1:0] in_index,
    input  wire [`FI_PHASE_W-1:0] mix_word,
    output wire                   out_valid,
    output wire [  `FI_VEC_W-1:0] out_data,
    output wire [  `FI_IDX_W-1:0] out_index
);

  localparam IQ_W = `FI_IQ_W;
  localparam TBL_ADDR_W = 7;
  localparam PROD_W = 2 * IQ_W;
  localparam SUM_W = PROD_W + 1;
  localparam ROUND_SHIFT = 15;
  localparam PHASE_W = `FI_PHASE_W;
  localparam signed [SUM_W:0] ROUND_HALF = 1 <<< (ROUND_SHIFT - 1);

  `include "fi_search_mix_tbl.vh"

  reg  [   PHASE_W-1:0] phase_reg;
  reg  [           4:0] valid_reg;
  reg  [ `FI_VEC_W-1:0] data0_reg;
  reg  [ `FI_VEC_W-1:0] data1_reg;
  reg  [ `FI_IDX_W-1:0] index0_reg;
  reg  [ `FI_IDX_W-1:0] index1_reg;
  reg  [ `FI_IDX_W-1:0] index2_reg;
  reg  [ `FI_IDX_W-1:0] index3_reg;
  reg  [ `FI_IDX_W-1:0] index4_reg;
  reg  [           1:0] quadrant0_reg;
  reg  [TBL_ADDR_W-1:0] entry0_reg;
  /* verilator lint_off UNUSEDSIGNAL */  // table entries are below 2^15, the top bit is zero
  reg  [      IQ_W-1:0] cos1_reg;
  reg  [      IQ_W-1:0] sin1_reg;
  /* verilator lint_on UNUSEDSIGNAL */
  reg                   cos1_neg_reg;
  reg                   sin1_neg_reg;
  reg  [ `FI_VEC_W-1:0] out_data_reg;

  wire [      IQ_W-1:0] table_cos;
  wire [      IQ_W-1:0] table_sin;
  reg  [      IQ_W-1:0] cos_sel;
  reg  [      IQ_W-1:0] sin_sel;

  // quarter-wave lookup at the centre of each of 512 phase steps
  assign {table_sin, table_cos} = srch_mix_entry(entry0_reg);

  // quadrant: signs of cos and sin, and which table value is which
  wire swap;
  wire cos_neg;
  wire sin_neg;

  assign swap    = quadrant0_reg[0];
  assign cos_neg = quadrant0_reg[0] ^ quadrant0_reg[1];
  assign sin_neg = quadrant0_reg[1];

  always @(*) begin
    cos_sel = swap ? table_sin : table_cos;
    sin_sel = swap ? table_cos : table_sin;
  end

  // Vectors come at least two cycles apart, so antennas 0 and 1 are mixed
  // in the first cycle and 2 and 3 in the next.
  always @(posedge aclk) begin
    if (!aresetn || flush) begin
      phase_reg     <= {PHASE_W{1'b0}};
      valid_reg     <= 5'd0;
      quadrant0_reg <= 2'd0;
      entry0_reg    <= {TBL_ADDR_W{1'b0}};
      cos1_reg      <= {IQ_W{1'b0}};
      sin1_reg      <= {IQ_W{1'b0}};
      cos1_neg_reg  <= 1'b0;
      sin1_neg_reg  <= 1'b0;
    end else begin
      valid_reg <= {valid_reg[3:0], in_valid};
      if (in_valid) begin
        phase_reg     <= phase_reg + mix_word;
        quadrant0_reg <= phase_reg[PHASE_W-1-:2];
        entry0_reg    <= phase_reg[PHASE_W-3-:TBL_ADDR_W];
      end
      if (valid_reg[0]) begin
        cos1_reg     <= cos_sel;
        sin1_reg     <= sin_sel;
        cos1_neg_reg <= cos_neg;
        sin1_neg_reg <= sin_neg;
      end
    end
  end

  always @(posedge aclk) begin
    if (in_valid) begin
      data0_reg  <= in_data;
      index0_reg <= in_index;
    end
    if (valid_reg[0]) begin
      data1_reg  <= data0_reg;
      index1_reg <= index0_reg;
    end
    index2_reg <= index1_reg;
    index3_reg <= index2_reg;
    index4_reg <= index3_reg;
  end

  // two complex multiplies by cos - j sin, shared by the antenna pairs, on
  // magnitudes with the signs applied after the products
  wire upper;

  assign upper = valid_reg[2];

  genvar a;
  generate
    for (a = 0; a < 2; a = a + 1) begin : g_ant
      reg         [PROD_W-2:0] rr_reg;
      reg         [PROD_W-2:0] is_reg;
      reg         [PROD_W-2:0] ic_reg;
      reg         [PROD_W-2:0] rs_reg;
      reg         [       3:0] neg_reg;
      wire        [  IQ_W-1:0] x_re;
      wire        [  IQ_W-1:0] x_im;
      wire        [  IQ_W-1:0] mag_re;
      wire        [  IQ_W-1:0] mag_im;
      wire signed [   SUM_W:0] sum_re;
      wire signed [   SUM_W:0] sum_im;
      wire signed [   SUM_W:0] shift_re;
      wire signed [   SUM_W:0] shift_im;
      wire        [  IQ_W-1:0] sat_re;
      wire        [  IQ_W-1:0] sat_im;

      assign x_re   = upper ? data1_reg[2*IQ_W*(a+2)+:IQ_W] : data1_reg[2*IQ_W*a+:IQ_W];
      assign x_im   = upper ? data1_reg[2*IQ_W*(a+2)+IQ_W+:IQ_W] : data1_reg[2*IQ_W*a+IQ_W+:IQ_W];
      assign mag_re = x_re[IQ_W-1] ? {IQ_W{1'b0}} - x_re : x_re;
      assign mag_im = x_im[IQ_W-1] ? {IQ_W{1'b0}} - x_im : x_im;

      always @(posedge aclk) begin
        rr_reg <= mag_re * cos1_reg[IQ_W-2:0];
        is_reg <= mag_im * sin1_reg[IQ_W-2:0];
        ic_reg <= mag_im * cos1_reg[IQ_W-2:0];
        rs_reg <= mag_re * sin1_reg[IQ_W-2:0];
        neg_reg <= {
          x_re[IQ_W-1] ^ sin1_neg_reg,
          x_im[IQ_W-1] ^ cos1_neg_reg,
          x_im[IQ_W-1] ^ sin1_neg_reg,
          x_re[IQ_W-1] ^ cos1_neg_reg
        };
      end

      assign sum_re   = fi_term(rr_reg, neg_reg[0]) + fi_term(is_reg, neg_reg[1]) + ROUND_HALF;
      assign sum_im   = fi_term(ic_reg, neg_reg[2]) - fi_term(rs_reg, neg_reg[3]) + ROUND_HALF;
      assign shift_re = sum_re >>> ROUND_SHIFT;
      assign shift_im = sum_im >>> ROUND_SHIFT;

      fi_search_sat #(
          .IN_W (SUM_W + 1),
          .OUT_W(IQ_W)
      ) u_sat_re (
          .in_data (shift_re),
          .out_data(sat_re)
      );

      fi_search_sat #(
          .IN_W (SUM_W + 1),
          .OUT_W(IQ_W)
      ) u_sat_im (
          .in_data (shift_im),
          .out_data(sat_im)
      );

      always @(posedge aclk) begin
        if (valid_reg[2]) begin
          out_data_reg[2*IQ_W*a+:2*IQ_W] <= {sat_im, sat_re};
        end
        if (valid_reg[3]) begin
          out_data_reg[2*IQ_W*(a+2)+:2*IQ_W] <= {sat_im, sat_re};
        end
      end
    end
  endgenerate

  function signed [SUM_W:0] fi_term;
    input [PROD_W-2:0] mag;
    input neg;
    begin
      fi_term = neg ? -$signed({3'b000, mag}) : $signed({3'b000, mag});
    end
  endfunction

  assign out_valid = valid_reg[4];
  assign out_data  = out_data_reg;
  assign out_index = index4_reg;

endmodule
