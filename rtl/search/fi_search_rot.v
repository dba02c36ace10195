module fi_search_rot (
    input  wire        aclk,
    input  wire        aresetn,
    input  wire        flush,
    input  wire [63:0] fetch_data,
    input  wire        load_next0,
    input  wire        load_next1,
    input  wire        frame_start,
    input  wire        r1_valid,
    input  wire [ 1:0] r1_kk,
    input  wire [ 2:0] r1_lane_valid,
    input  wire [ 2:0] r1_first,
    input  wire [ 2:0] r1_last,
    input  wire        r1_win_first,
    input  wire        r1_win_last,
    input  wire [53:0] r1_const,
    input  wire [29:0] centre_num,
    output wire        best_valid,
    output wire [29:0] best_num,
    output wire [ 3:0] best_hyp
);

  localparam SD_W = 16;
  localparam ROT_W = 9;
  localparam PROD_W = SD_W + ROT_W;
  localparam TERM_W = PROD_W + 1;
  localparam ACC_W = 28;
  localparam Q_W = 13;
  localparam SHIFT = 11;
  localparam SQ_W = 26;
  localparam NUM_W = 30;
  localparam signed [ACC_W-1:0] BIAS = 28'sd1024;

  // operands: {D_im, D_re, S_im, S_re} of each lane's pair
  reg [63:0] next0_reg;
  reg [63:0] next1_reg;
  reg [63:0] cur_reg[0:2];

  always @(posedge aclk) begin
    if (load_next0) begin
      next0_reg <= fetch_data;
    end
    if (load_next1) begin
      next1_reg <= fetch_data;
    end
    if (frame_start) begin
      cur_reg[0] <= next0_reg;
      cur_reg[1] <= next1_reg;
      cur_reg[2] <= fetch_data;
    end
  end

  // stage control
  reg       r2_valid_reg;
  reg       r3_valid_reg;
  reg       r4_valid_reg;
  reg       r5_valid_reg;
  reg       r6_valid_reg;
  reg       r7_valid_reg;
  reg [1:0] r2_kk_reg;
  reg [1:0] r3_kk_reg;
  reg [1:0] r4_kk_reg;
  reg [1:0] r5_kk_reg;
  reg [1:0] r6_kk_reg;
  reg [1:0] r7_kk_reg;
  reg [2:0] r2_lane_valid_reg;
  reg [2:0] r2_first_reg;
  reg [2:0] r2_last_reg;
  reg [2:0] r3_lane_valid_reg;
  reg [2:0] r3_first_reg;
  reg [2:0] r3_last_reg;
  reg       r2_win_first_reg;
  reg       r3_win_first_reg;
  reg       r4_win_first_reg;
  reg       r5_win_first_reg;
  reg       r6_win_first_reg;
  reg       r2_win_last_reg;
  reg       r3_win_last_reg;
  reg       r4_win_last_reg;
  reg       r5_win_last_reg;
  reg       r6_win_last_reg;
  reg       r7_win_last_reg;

  always @(posedge aclk) begin
    if (!aresetn || flush) begin
      r2_valid_reg <= 1'b0;
      r3_valid_reg <= 1'b0;
      r4_valid_reg <= 1'b0;
      r5_valid_reg <= 1'b0;
      r6_valid_reg <= 1'b0;
      r7_valid_reg <= 1'b0;
    end else begin
      r2_valid_reg <= r1_valid;
      r3_valid_reg <= r2_valid_reg;
      r4_valid_reg <= r3_valid_reg;
      r5_valid_reg <= r4_valid_reg;
      r6_valid_reg <= r5_valid_reg;
      r7_valid_reg <= r6_valid_reg;
    end
  end

  always @(posedge aclk) begin
    r2_kk_reg         <= r1_kk;
    r3_kk_reg         <= r2_kk_reg;
    r4_kk_reg         <= r3_kk_reg;
    r5_kk_reg         <= r4_kk_reg;
    r6_kk_reg         <= r5_kk_reg;
    r7_kk_reg         <= r6_kk_reg;
    r2_lane_valid_reg <= r1_lane_valid;
    r2_first_reg      <= r1_first;
    r2_last_reg       <= r1_last;
    r3_lane_valid_reg <= r2_lane_valid_reg;
    r3_first_reg      <= r2_first_reg;
    r3_last_reg       <= r2_last_reg;
    r2_win_first_reg  <= r1_win_first;
    r3_win_first_reg  <= r2_win_first_reg;
    r4_win_first_reg  <= r3_win_first_reg;
    r5_win_first_reg  <= r4_win_first_reg;
    r6_win_first_reg  <= r5_win_first_reg;
    r2_win_last_reg   <= r1_win_last;
    r3_win_last_reg   <= r2_win_last_reg;
    r4_win_last_reg   <= r3_win_last_reg;
    r5_win_last_reg   <= r4_win_last_reg;
    r6_win_last_reg   <= r5_win_last_reg;
    r7_win_last_reg   <= r6_win_last_reg;
  end

  // r1 products and r2 terms, C S + j Z D for h = 4 + k and C S - j Z D for
  // h = 4 - k
  wire [4*TERM_W-1:0] term[0:2];

  genvar l;
  generate
    for (l = 0; l < 3; l = l + 1) begin : g_lane
      wire signed [ ROT_W-1:0] rot_c;
      wire signed [ ROT_W-1:0] rot_z;
      wire signed [  SD_W-1:0] s_re;
      wire signed [  SD_W-1:0] s_im;
      wire signed [  SD_W-1:0] d_re;
      wire signed [  SD_W-1:0] d_im;
      reg signed  [PROD_W-1:0] cs_re_reg;
      reg signed  [PROD_W-1:0] cs_im_reg;
      reg signed  [PROD_W-1:0] zd_re_reg;
      reg signed  [PROD_W-1:0] zd_im_reg;
      reg signed  [TERM_W-1:0] plus_re_reg;
      reg signed  [TERM_W-1:0] plus_im_reg;
      reg signed  [TERM_W-1:0] minus_re_reg;
      reg signed  [TERM_W-1:0] minus_im_reg;

      assign rot_c = r1_const[l*18+:ROT_W];
      assign rot_z = r1_const[l*18+ROT_W+:ROT_W];
      assign s_re  = cur_reg[l][0+:SD_W];
      assign s_im  = cur_reg[l][SD_W+:SD_W];
      assign d_re  = cur_reg[l][2*SD_W+:SD_W];
      assign d_im  = cur_reg[l][3*SD_W+:SD_W];

      always @(posedge aclk) begin
        cs_re_reg    <= rot_c * s_re;
        cs_im_reg    <= rot_c * s_im;
        zd_re_reg    <= rot_z * d_re;
        zd_im_reg    <= rot_z * d_im;
        plus_re_reg  <= cs_re_reg - zd_im_reg;
        plus_im_reg  <= cs_im_reg + zd_re_reg;
        minus_re_reg <= cs_re_reg + zd_im_reg;
        minus_im_reg <= cs_im_reg - zd_re_reg;
      end

      assign term[l] = {minus_im_reg, minus_re_reg, plus_im_reg, plus_re_reg};
    end
  endgenerate

  // r3: the pairs of one antenna and segment form a run of lanes, which can
  // continue from the frame before. The rounding bias starts every run.
  reg     [4*ACC_W-1:0] carry_reg [0:3];
  reg     [4*ACC_W-1:0] run0;
  reg     [4*ACC_W-1:0] run1;
  reg     [        2:0] in0;
  reg     [        2:0] in1;
  reg                   done0;
  reg                   done1;
  reg     [4*ACC_W-1:0] comp0_reg;
  reg     [4*ACC_W-1:0] comp1_reg;
  reg                   done0_reg;
  reg                   done1_reg;

  integer               v;
  integer               n;

  always @(*) begin
    in0   = r3_lane_valid_reg & ~{r3_first_reg[2] | r3_first_reg[1], r3_first_reg[1], 1'b0};
    in1   = r3_lane_valid_reg & {r3_first_reg[2] | r3_first_reg[1], r3_first_reg[1], 1'b0};
    done0 = |(in0 & r3_last_reg);
    done1 = |(in1 & r3_last_reg);
    for (v = 0; v < 4; v = v + 1) begin
      run0[v*ACC_W+:ACC_W] = (r3_first_reg[0] ? BIAS : $signed(carry_reg[3][v*ACC_W+:ACC_W])) +
          (fi_pick(in0[0], term[0][v*TERM_W+:TERM_W]) +
           fi_pick(in0[1], term[1][v*TERM_W+:TERM_W])) + fi_pick(in0[2], term[2][v*TERM_W+:TERM_W]);
      run1[v*ACC_W+:ACC_W] = BIAS +
          (fi_pick(in1[1], term[1][v*TERM_W+:TERM_W]) + fi_pick(in1[2], term[2][v*TERM_W+:TERM_W]));
    end
  end

  function signed [ACC_W-1:0] fi_pick;
    input on;
    input [TERM_W-1:0] value;
    begin
      fi_pick = on ? {{(ACC_W - TERM_W) {value[TERM_W-1]}}, value} : {ACC_W{1'b0}};
    end
  endfunction

  always @(posedge aclk) begin
    carry_reg[0] <= (in1[1] || in1[2]) ? run1 : run0;
    for (n = 1; n < 4; n = n + 1) begin
      carry_reg[n] <= carry_reg[n-1];
    end
    comp0_reg <= run0;
    comp1_reg <= run1;
  end

  always @(posedge aclk) begin
    if (!aresetn || flush) begin
      done0_reg <= 1'b0;
      done1_reg <= 1'b0;
    end else begin
      done0_reg <= r3_valid_reg && done0;
      done1_reg <= r3_valid_reg && done1;
    end
  end

  // r4 cut to 13 bits, r5 magnitudes
  reg  [  8*Q_W-1:0] q_reg;
  reg                q_done0_reg;
  reg                q_done1_reg;
  reg  [ 4*SQ_W-1:0] mag_reg;
  reg                mag_done0_reg;
  reg                mag_done1_reg;
  wire [  8*Q_W-1:0] q_next;

  wire [8*ACC_W-1:0] comp;

  assign comp = {comp1_reg, comp0_reg};

  genvar c;
  generate
    for (c = 0; c < 8; c = c + 1) begin : g_cut
      wire [ACC_W-1:0] shifted;

      assign shifted = $signed(comp[c*ACC_W+:ACC_W]) >>> SHIFT;

      fi_search_sat #(
          .IN_W (ACC_W),
          .OUT_W(Q_W)
      ) u_sat (
          .in_data (shifted),
          .out_data(q_next[c*Q_W+:Q_W])
      );
    end
  endgenerate

  always @(posedge aclk) begin
    q_reg <= q_next;
    for (n = 0; n < 4; n = n + 1) begin
      mag_reg[n*SQ_W+:SQ_W] <= fi_square(q_reg[2*n*Q_W+:Q_W]) + fi_square(q_reg[(2*n+1)*Q_W+:Q_W]);
    end
  end

  always @(posedge aclk) begin
    if (!aresetn || flush) begin
      q_done0_reg   <= 1'b0;
      q_done1_reg   <= 1'b0;
      mag_done0_reg <= 1'b0;
      mag_done1_reg <= 1'b0;
    end else begin
      q_done0_reg   <= done0_reg;
      q_done1_reg   <= done1_reg;
      mag_done0_reg <= q_done0_reg;
      mag_done1_reg <= q_done1_reg;
    end
  end

  function [SQ_W-1:0] fi_square;
    input [Q_W-1:0] value;
    reg signed [Q_W-1:0] part;
    begin
      part      = value;
      fi_square = part * part;
    end
  endfunction

  // r6: candidate sums of 4 + k and 4 - k. The first completion of a window
  // for each k loads instead of adding.
  reg  [NUM_W-1:0] plus_reg  [0:3];
  reg  [NUM_W-1:0] minus_reg [0:3];
  reg  [      3:0] fresh_reg;

  wire             fresh;
  wire             update;
  wire [NUM_W-1:0] add_plus;
  wire [NUM_W-1:0] add_minus;

  assign fresh = r6_win_first_reg || fresh_reg[r6_kk_reg];
  assign update = r6_valid_reg && (mag_done0_reg || mag_done1_reg);
  assign add_plus = (mag_done0_reg ? {4'd0, mag_reg[0+:SQ_W]} : {NUM_W{1'b0}}) +
      (mag_done1_reg ? {4'd0, mag_reg[2*SQ_W+:SQ_W]} : {NUM_W{1'b0}});
  assign add_minus = (mag_done0_reg ? {4'd0, mag_reg[SQ_W+:SQ_W]} : {NUM_W{1'b0}}) +
      (mag_done1_reg ? {4'd0, mag_reg[3*SQ_W+:SQ_W]} : {NUM_W{1'b0}});

  always @(posedge aclk) begin
    if (!aresetn || flush) begin
      fresh_reg <= 4'd0;
    end else if (r6_valid_reg) begin
      fresh_reg[r6_kk_reg] <= fresh && !update;
    end
  end

  always @(posedge aclk) begin
    if (update) begin
      plus_reg[r6_kk_reg]  <= (fresh ? {NUM_W{1'b0}} : plus_reg[r6_kk_reg]) + add_plus;
      minus_reg[r6_kk_reg] <= (fresh ? {NUM_W{1'b0}} : minus_reg[r6_kk_reg]) + add_minus;
    end
  end

  // r7: after the last frame's update of each k, the best of 4 - k, 4 + k
  // and the running best, the lowest hypothesis on ties
  reg  [NUM_W-1:0] best_num_reg;
  reg  [      3:0] best_hyp_reg;
  reg              best_valid_reg;
  wire             scan;
  wire [NUM_W-1:0] cand_minus;
  wire [NUM_W-1:0] cand_plus;
  wire [      3:0] hyp_minus;
  wire [      3:0] hyp_plus;
  wire             plus_wins;
  wire [NUM_W-1:0] pair_num;
  wire [      3:0] pair_hyp;
  wire [NUM_W-1:0] base_num;
  wire [      3:0] base_hyp;
  wire             pair_wins;

  assign scan       = r7_valid_reg && r7_win_last_reg;
  assign cand_minus = minus_reg[r7_kk_reg];
  assign cand_plus  = plus_reg[r7_kk_reg];
  assign hyp_minus  = 4'd3 - {2'd0, r7_kk_reg};
  assign hyp_plus   = 4'd5 + {2'd0, r7_kk_reg};
  assign plus_wins  = cand_plus > cand_minus;
  assign pair_num   = plus_wins ? cand_plus : cand_minus;
  assign pair_hyp   = plus_wins ? hyp_plus : hyp_minus;
  assign base_num   = (r7_kk_reg == 2'd0) ? centre_num : best_num_reg;
  assign base_hyp   = (r7_kk_reg == 2'd0) ? 4'd4 : best_hyp_reg;
  assign pair_wins  = (pair_num > base_num) || ((pair_num == base_num) && (pair_hyp < base_hyp));

  always @(posedge aclk) begin
    if (!aresetn || flush) begin
      best_valid_reg <= 1'b0;
    end else begin
      best_valid_reg <= scan && (r7_kk_reg == 2'd3);
    end
  end

  always @(posedge aclk) begin
    if (scan) begin
      best_num_reg <= pair_wins ? pair_num : base_num;
      best_hyp_reg <= pair_wins ? pair_hyp : base_hyp;
    end
  end

  assign best_valid = best_valid_reg;
  assign best_num   = best_num_reg;
  assign best_hyp   = best_hyp_reg;

endmodule
