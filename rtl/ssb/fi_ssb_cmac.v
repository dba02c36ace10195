`include "fi_defs.vh"

module fi_ssb_cmac (
    input  wire                 aclk,
    input  wire                 aresetn,
    input  wire                 flush,
    input  wire                 in_valid,
    input  wire [          2:0] in_kind,
    input  wire [`FI_VEC_W-1:0] in_a,
    input  wire [`FI_VEC_W-1:0] in_b,
    output wire                 out_valid,
    output wire [          2:0] out_kind,
    output wire [         34:0] out_n_re,
    output wire [         34:0] out_n_im,
    output wire [         33:0] out_ga,
    output wire [         33:0] out_gb
);

  localparam NANT = `FI_NANT;
  localparam IQ_W = `FI_IQ_W;
  localparam PROD_W = 2 * IQ_W;
  localparam ANT_W = PROD_W + 1;
  localparam PAIR_W = ANT_W + 1;
  localparam SUM_W = PAIR_W + 1;
  localparam SQ_W = 2 * IQ_W - 1;
  localparam GANT_W = SQ_W + 1;
  localparam GPAIR_W = GANT_W + 1;
  localparam GSUM_W = GPAIR_W + 1;

  reg [3:0] valid_reg;
  reg [2:0] kind_reg  [0:3];

  always @(posedge aclk) begin
    if (!aresetn || flush) begin
      valid_reg <= 4'd0;
    end else begin
      valid_reg <= {valid_reg[2:0], in_valid};
    end
  end

  always @(posedge aclk) begin
    kind_reg[0] <= in_kind;
    kind_reg[1] <= kind_reg[0];
    kind_reg[2] <= kind_reg[1];
    kind_reg[3] <= kind_reg[2];
  end

  // conj(a) b, |a|^2 and |b|^2 per antenna
  wire [ NANT*ANT_W-1:0] ant_n_re;
  wire [ NANT*ANT_W-1:0] ant_n_im;
  wire [NANT*GANT_W-1:0] ant_ga;
  wire [NANT*GANT_W-1:0] ant_gb;

  genvar a;
  generate
    for (a = 0; a < NANT; a = a + 1) begin : g_ant
      wire signed [  IQ_W-1:0] a_re;
      wire signed [  IQ_W-1:0] a_im;
      wire signed [  IQ_W-1:0] b_re;
      wire signed [  IQ_W-1:0] b_im;
      reg signed  [PROD_W-1:0] rr_reg;
      reg signed  [PROD_W-1:0] ii_reg;
      reg signed  [PROD_W-1:0] ri_reg;
      reg signed  [PROD_W-1:0] ir_reg;
      reg         [  SQ_W-1:0] aa_re_reg;
      reg         [  SQ_W-1:0] aa_im_reg;
      reg         [  SQ_W-1:0] bb_re_reg;
      reg         [  SQ_W-1:0] bb_im_reg;
      reg signed  [ ANT_W-1:0] n_re_reg;
      reg signed  [ ANT_W-1:0] n_im_reg;
      reg         [GANT_W-1:0] ga_reg;
      reg         [GANT_W-1:0] gb_reg;
      /* verilator lint_off UNUSEDSIGNAL */  // a square is at most 2^30, its sign bit is zero
      wire signed [PROD_W-1:0] aa_re;
      wire signed [PROD_W-1:0] aa_im;
      wire signed [PROD_W-1:0] bb_re;
      wire signed [PROD_W-1:0] bb_im;
      /* verilator lint_on UNUSEDSIGNAL */

      assign a_re  = in_a[2*IQ_W*a+:IQ_W];
      assign a_im  = in_a[2*IQ_W*a+IQ_W+:IQ_W];
      assign b_re  = in_b[2*IQ_W*a+:IQ_W];
      assign b_im  = in_b[2*IQ_W*a+IQ_W+:IQ_W];

      assign aa_re = a_re * a_re;
      assign aa_im = a_im * a_im;
      assign bb_re = b_re * b_re;
      assign bb_im = b_im * b_im;

      always @(posedge aclk) begin
        rr_reg    <= a_re * b_re;
        ii_reg    <= a_im * b_im;
        ri_reg    <= a_re * b_im;
        ir_reg    <= a_im * b_re;
        aa_re_reg <= aa_re[SQ_W-1:0];
        aa_im_reg <= aa_im[SQ_W-1:0];
        bb_re_reg <= bb_re[SQ_W-1:0];
        bb_im_reg <= bb_im[SQ_W-1:0];
        n_re_reg  <= {rr_reg[PROD_W-1], rr_reg} + {ii_reg[PROD_W-1], ii_reg};
        n_im_reg  <= {ri_reg[PROD_W-1], ri_reg} - {ir_reg[PROD_W-1], ir_reg};
        ga_reg    <= {1'b0, aa_re_reg} + {1'b0, aa_im_reg};
        gb_reg    <= {1'b0, bb_re_reg} + {1'b0, bb_im_reg};
      end

      assign ant_n_re[a*ANT_W+:ANT_W] = n_re_reg;
      assign ant_n_im[a*ANT_W+:ANT_W] = n_im_reg;
      assign ant_ga[a*GANT_W+:GANT_W] = ga_reg;
      assign ant_gb[a*GANT_W+:GANT_W] = gb_reg;
    end
  endgenerate

  // two adder levels across the antennas
  reg signed [ PAIR_W-1:0] pair_n_re_reg[0:1];
  reg signed [ PAIR_W-1:0] pair_n_im_reg[0:1];
  reg        [GPAIR_W-1:0] pair_ga_reg  [0:1];
  reg        [GPAIR_W-1:0] pair_gb_reg  [0:1];
  reg signed [  SUM_W-1:0] n_re_reg;
  reg signed [  SUM_W-1:0] n_im_reg;
  reg        [ GSUM_W-1:0] ga_reg;
  reg        [ GSUM_W-1:0] gb_reg;

  integer                  p;

  always @(posedge aclk) begin
    for (p = 0; p < 2; p = p + 1) begin
      pair_n_re_reg[p] <= fi_sext(
          ant_n_re[2*p*ANT_W+:ANT_W]
      ) + fi_sext(
          ant_n_re[(2*p+1)*ANT_W+:ANT_W]
      );
      pair_n_im_reg[p] <= fi_sext(
          ant_n_im[2*p*ANT_W+:ANT_W]
      ) + fi_sext(
          ant_n_im[(2*p+1)*ANT_W+:ANT_W]
      );
      pair_ga_reg[p] <= {1'b0, ant_ga[2*p*GANT_W+:GANT_W]} + {1'b0, ant_ga[(2*p+1)*GANT_W+:GANT_W]};
      pair_gb_reg[p] <= {1'b0, ant_gb[2*p*GANT_W+:GANT_W]} + {1'b0, ant_gb[(2*p+1)*GANT_W+:GANT_W]};
    end
    n_re_reg <= {pair_n_re_reg[0][PAIR_W-1], pair_n_re_reg[0]} + {pair_n_re_reg[1][PAIR_W-1], pair_n_re_reg[1]};
    n_im_reg <= {pair_n_im_reg[0][PAIR_W-1], pair_n_im_reg[0]} + {pair_n_im_reg[1][PAIR_W-1], pair_n_im_reg[1]};
    ga_reg <= {1'b0, pair_ga_reg[0]} + {1'b0, pair_ga_reg[1]};
    gb_reg <= {1'b0, pair_gb_reg[0]} + {1'b0, pair_gb_reg[1]};
  end

  function [PAIR_W-1:0] fi_sext;
    input [ANT_W-1:0] value;
    begin
      fi_sext = {value[ANT_W-1], value};
    end
  endfunction

  assign out_valid = valid_reg[3];
  assign out_kind  = kind_reg[3];
  assign out_n_re  = n_re_reg;
  assign out_n_im  = n_im_reg;
  assign out_ga    = ga_reg;
  assign out_gb    = gb_reg;

endmodule
