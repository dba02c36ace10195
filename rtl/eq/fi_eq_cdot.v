module fi_eq_cdot #(
    parameter CONJ_B = 0
) (
    input  wire            aclk,
    input  wire [4*32-1:0] a,
    input  wire [4*32-1:0] b,
    output wire [2*36-1:0] sum
);

  localparam NTERM = 4;
  localparam PROD_W = 32;
  localparam TERM_W = 33;
  localparam PAIR_W = 34;
  localparam SUM_W = 36;

  // stage 1: real products
  reg signed [PROD_W-1:0] rr_reg[0:NTERM-1];
  reg signed [PROD_W-1:0] ii_reg[0:NTERM-1];
  reg signed [PROD_W-1:0] ri_reg[0:NTERM-1];
  reg signed [PROD_W-1:0] ir_reg[0:NTERM-1];

  // stage 2: complex terms
  reg signed [TERM_W-1:0] term_re_reg[0:NTERM-1];
  reg signed [TERM_W-1:0] term_im_reg[0:NTERM-1];

  // stage 3: pair sums
  reg signed [PAIR_W-1:0] pair_re_reg[0:1];
  reg signed [PAIR_W-1:0] pair_im_reg[0:1];

  // stage 4: total
  reg signed [SUM_W-1:0] sum_re_reg;
  reg signed [SUM_W-1:0] sum_im_reg;

  genvar t;
  generate
    for (t = 0; t < NTERM; t = t + 1) begin : g_term

      wire signed [15:0] a_re;
      wire signed [15:0] a_im;
      wire signed [15:0] b_re;
      wire signed [15:0] b_im;

      assign a_re = a[t*32+:16];
      assign a_im = a[t*32+16+:16];
      assign b_re = b[t*32+:16];
      assign b_im = b[t*32+16+:16];

      always @(posedge aclk) begin
        rr_reg[t] <= a_re * b_re;
        ii_reg[t] <= a_im * b_im;
        ri_reg[t] <= a_re * b_im;
        ir_reg[t] <= a_im * b_re;
      end

      always @(posedge aclk) begin
        if (CONJ_B != 0) begin
          term_re_reg[t] <= rr_reg[t] + ii_reg[t];
          term_im_reg[t] <= ir_reg[t] - ri_reg[t];
        end else begin
          term_re_reg[t] <= rr_reg[t] - ii_reg[t];
          term_im_reg[t] <= ir_reg[t] + ri_reg[t];
        end
      end

    end
  endgenerate

  always @(posedge aclk) begin
    pair_re_reg[0] <= term_re_reg[0] + term_re_reg[1];
    pair_im_reg[0] <= term_im_reg[0] + term_im_reg[1];
    pair_re_reg[1] <= term_re_reg[2] + term_re_reg[3];
    pair_im_reg[1] <= term_im_reg[2] + term_im_reg[3];
  end

  always @(posedge aclk) begin
    sum_re_reg <= {{(SUM_W - PAIR_W) {pair_re_reg[0][PAIR_W-1]}}, pair_re_reg[0]} +
        {{(SUM_W - PAIR_W) {pair_re_reg[1][PAIR_W-1]}}, pair_re_reg[1]};
    sum_im_reg <= {{(SUM_W - PAIR_W) {pair_im_reg[0][PAIR_W-1]}}, pair_im_reg[0]} +
        {{(SUM_W - PAIR_W) {pair_im_reg[1][PAIR_W-1]}}, pair_im_reg[1]};
  end

  assign sum = {sum_im_reg, sum_re_reg};

endmodule
