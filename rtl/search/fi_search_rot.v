module fi_search_rot (
    input  wire        aclk,
    input  wire        aresetn,
    input  wire        flush,
    input  wire [51:0] fetch_data,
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
    input  wire [27:0] centre_num,
    output wire        best_valid,
    output wire [27:0] best_num,
    output wire [ 3:0] best_hyp
);

  localparam OP_W = 13;
  localparam MAG_W = OP_W - 1;
  localparam ROT_W = 9;
  localparam PROD_W = MAG_W + ROT_W - 1;
  localparam ACC_W = 25;
  localparam Q_W = 12;
  localparam SHIFT = 9;
  localparam SQ_W = 24;
  localparam NUM_W = 28;
  localparam signed [ACC_W-1:0] BIAS = 25'sd256;

  // operands: {D_im, D_re, S_im, S_re} of each lane's pair, each as a sign
  // and a magnitude, so that the multipliers are unsigned
  reg  [4*OP_W-1:0] next0_reg;
  reg  [4*OP_W-1:0] next1_reg;
  reg  [4*OP_W-1:0] cur_reg   [0:2];
  wire [4*OP_W-1:0] fetch_mag;

  genvar m;
  generate
    for (m = 0; m < 4; m = m + 1) begin : g_mag
      wire [OP_W-1:0] value;

      assign value = fetch_data[m*OP_W+:OP_W];
      assign fetch_mag[m*OP_W+:OP_W] = {
        value[OP_W-1], value[OP_W-1] ? {MAG_W{1'b0}} - value[MAG_W-1:0] : value[MAG_W-1:0]
      };
    end
  endgenerate

  always @(posedge aclk) begin
    if (load_next0) begin
      next0_reg <= fetch_mag;
    end
    if (load_next1) begin
      next1_reg <= fetch_mag;
    end
    if (frame_start) begin
      cur_reg[0] <= next0_reg;
      cur_reg[1] <= next1_reg;
      cur_reg[2] <= fetch_mag;
    end
  end

  // stage control
  reg       r2_valid_reg;
  reg       r3_valid_reg;
  reg       r4_valid_reg;
  reg       r5_valid_reg;
  reg       r6_valid_reg;
  reg [1:0] r2_kk_reg;
  reg [1:0] r3_kk_reg;
  reg [1:0] r4_kk_reg;
  reg [1:0] r5_kk_reg;
  reg [1:0] r6_kk_reg;
  reg [2:0] r2_lane_valid_reg;
  reg [2:0] r2_first_reg;
  reg [2:0] r2_last_reg;
  reg       r2_win_first_reg;
  reg       r3_win_first_reg;
  reg       r4_win_first_reg;
  reg       r5_win_first_reg;
  reg       r2_win_last_reg;
  reg       r3_win_last_reg;
  reg       r4_win_last_reg;
  reg       r5_win_last_reg;
  reg       r6_win_last_reg;

  always @(posedge aclk) begin
    if (!aresetn || flush) begin
      r2_valid_reg <= 1'b0;
      r3_valid_reg <= 1'b0;
      r4_valid_reg <= 1'b0;
      r5_valid_reg <= 1'b0;
      r6_valid_reg <= 1'b0;
    end else begin
      r2_valid_reg <= r1_valid;
      r3_valid_reg <= r2_valid_reg;
      r4_valid_reg <= r3_valid_reg;
      r5_valid_reg <= r4_valid_reg;
      r6_valid_reg <= r5_valid_reg;
    end
  end

  always @(posedge aclk) begin
    r2_kk_reg         <= r1_kk;
    r3_kk_reg         <= r2_kk_reg;
    r4_kk_reg         <= r3_kk_reg;
    r5_kk_reg         <= r4_kk_reg;
    r6_kk_reg         <= r5_kk_reg;
    r2_lane_valid_reg <= r1_lane_valid;
    r2_first_reg      <= r1_first;
    r2_last_reg       <= r1_last;
    r2_win_first_reg  <= r1_win_first;
    r3_win_first_reg  <= r2_win_first_reg;
    r4_win_first_reg  <= r3_win_first_reg;
    r5_win_first_reg  <= r4_win_first_reg;
    r2_win_last_reg   <= r1_win_last;
    r3_win_last_reg   <= r2_win_last_reg;
    r4_win_last_reg   <= r3_win_last_reg;
    r5_win_last_reg   <= r4_win_last_reg;
    r6_win_last_reg   <= r5_win_last_reg;
  end

  // r1 products C S and Z D of every lane, as magnitudes with their signs
  wire [4*ACC_W-1:0] prod[0:2];

  genvar l;
  generate
    for (l = 0; l < 3; l = l + 1) begin : g_lane
      wire [ ROT_W-2:0] mag_c;
      wire [ ROT_W-2:0] mag_z;
      wire              sign_c;
      wire              sign_z;
      reg  [PROD_W-1:0] cs_re_reg;
      reg  [PROD_W-1:0] cs_im_reg;
      reg  [PROD_W-1:0] zd_re_reg;
      reg  [PROD_W-1:0] zd_im_reg;
      reg  [       3:0] neg_reg;

      assign mag_c  = r1_const[l*18+:ROT_W-1];
      assign sign_c = r1_const[l*18+ROT_W-1];
      assign mag_z  = r1_const[l*18+ROT_W+:ROT_W-1];
      assign sign_z = r1_const[l*18+2*ROT_W-1];

      always @(posedge aclk) begin
        cs_re_reg <= mag_c * cur_reg[l][0+:MAG_W];
        cs_im_reg <= mag_c * cur_reg[l][OP_W+:MAG_W];
        zd_re_reg <= mag_z * cur_reg[l][2*OP_W+:MAG_W];
        zd_im_reg <= mag_z * cur_reg[l][3*OP_W+:MAG_W];
        neg_reg <= {
          sign_z ^ cur_reg[l][4*OP_W-1],
          sign_z ^ cur_reg[l][3*OP_W-1],
          sign_c ^ cur_reg[l][2*OP_W-1],
          sign_c ^ cur_reg[l][OP_W-1]
        };
      end

      assign prod[l] = {
        fi_signed(zd_im_reg, neg_reg[3]),
        fi_signed(zd_re_reg, neg_reg[2]),
        fi_signed(cs_im_reg, neg_reg[1]),
        fi_signed(cs_re_reg, neg_reg[0])
      };
    end
  endgenerate

  function signed [ACC_W-1:0] fi_signed;
    input [PROD_W-1:0] mag;
    input neg;
    begin
      fi_signed = neg ? -$signed({{(ACC_W - PROD_W) {1'b0}}, mag}) :
          $signed({{(ACC_W - PROD_W) {1'b0}}, mag});
    end
  endfunction

  // r2: the pairs of one antenna and segment form a run of lanes, which can
  // continue from the frame before. Runs sum the products, and the rounding
  // bias enters with C S at the start of every run.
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
  reg     [  ACC_W-1:0] start;

  integer               v;
  integer               n;

  always @(*) begin
    in0   = r2_lane_valid_reg & ~{r2_first_reg[2] | r2_first_reg[1], r2_first_reg[1], 1'b0};
    in1   = r2_lane_valid_reg & {r2_first_reg[2] | r2_first_reg[1], r2_first_reg[1], 1'b0};
    done0 = |(in0 & r2_last_reg);
    done1 = |(in1 & r2_last_reg);
    for (v = 0; v < 4; v = v + 1) begin
      start = (v < 2) ? BIAS : {ACC_W{1'b0}};
      run0[v*ACC_W+:ACC_W] = (r2_first_reg[0] ? start : carry_reg[3][v*ACC_W+:ACC_W]) +
          (fi_pick(in0[0], prod[0][v*ACC_W+:ACC_W]) + fi_pick(in0[1], prod[1][v*ACC_W+:ACC_W])) +
          fi_pick(in0[2], prod[2][v*ACC_W+:ACC_W]);
      run1[v*ACC_W+:ACC_W] = start +
          (fi_pick(in1[1], prod[1][v*ACC_W+:ACC_W]) + fi_pick(in1[2], prod[2][v*ACC_W+:ACC_W]));
    end
  end

  function [ACC_W-1:0] fi_pick;
    input on;
    input [ACC_W-1:0] value;
    begin
      fi_pick = on ? value : {ACC_W{1'b0}};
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
      done0_reg <= r2_valid_reg && done0;
      done1_reg <= r2_valid_reg && done1;
    end
  end

  // r3: h = 4 + k takes C S + j Z D and h = 4 - k takes C S - j Z D; each
  // part is cut to 12 bits and kept as a magnitude
  wire [  8*Q_W-1:0] q_next;
  wire [8*ACC_W-1:0] parts;

  genvar c;
  generate
    for (c = 0; c < 2; c = c + 1) begin : g_port
      wire [4*ACC_W-1:0] sums;
      wire [  ACC_W-1:0] cs_re;
      wire [  ACC_W-1:0] cs_im;
      wire [  ACC_W-1:0] zd_re;
      wire [  ACC_W-1:0] zd_im;

      assign sums = (c == 1) ? comp1_reg : comp0_reg;
      assign cs_re = sums[0+:ACC_W];
      assign cs_im = sums[ACC_W+:ACC_W];
      assign zd_re = sums[2*ACC_W+:ACC_W];
      assign zd_im = sums[3*ACC_W+:ACC_W];
      assign parts[c*4*ACC_W+:4*ACC_W] = {
        cs_im - zd_re, cs_re + zd_im, cs_im + zd_re, cs_re - zd_im
      };
    end

    for (c = 0; c < 8; c = c + 1) begin : g_cut
      wire [ACC_W-1:0] shifted;
      wire [  Q_W-1:0] cut;

      assign shifted = $signed(parts[c*ACC_W+:ACC_W]) >>> SHIFT;

      fi_search_sat #(
          .IN_W (ACC_W),
          .OUT_W(Q_W)
      ) u_sat (
          .in_data (shifted),
          .out_data(cut)
      );

      assign q_next[c*Q_W+:Q_W] = cut[Q_W-1] ? {Q_W{1'b0}} - cut : cut;
    end
  endgenerate

  // r4 squares. The second run completes only in every other frame, so its
  // 4 - k magnitude waits four cycles for the same k of the next frame and
  // shares two squarers with its 4 + k magnitude.
  reg  [8*Q_W-1:0] q_reg;
  reg              q_done0_reg;
  reg              q_done1_reg;
  reg  [  2*Q_W:0] defer_reg      [0:3];
  reg  [ SQ_W-1:0] mag_plus0_reg;
  reg  [ SQ_W-1:0] mag_minus0_reg;
  reg  [ SQ_W-1:0] mag_one_reg;
  reg              mag_done0_reg;
  reg              mag_plus1_reg;
  reg              mag_minus1_reg;
  wire             use_defer;
  wire [2*Q_W-1:0] one_pair;

  assign use_defer = defer_reg[3][2*Q_W] && !q_done1_reg;
  assign one_pair  = use_defer ? defer_reg[3][2*Q_W-1:0] : q_reg[4*Q_W+:2*Q_W];

  always @(posedge aclk) begin
    q_reg <= q_next;
    mag_plus0_reg <= fi_square(q_reg[0+:Q_W]) + fi_square(q_reg[Q_W+:Q_W]);
    mag_minus0_reg <= fi_square(q_reg[2*Q_W+:Q_W]) + fi_square(q_reg[3*Q_W+:Q_W]);
    mag_one_reg <= fi_square(one_pair[0+:Q_W]) + fi_square(one_pair[Q_W+:Q_W]);
    defer_reg[0][2*Q_W-1:0] <= q_reg[6*Q_W+:2*Q_W];
    for (n = 1; n < 4; n = n + 1) begin
      defer_reg[n][2*Q_W-1:0] <= defer_reg[n-1][2*Q_W-1:0];
    end
  end

  always @(posedge aclk) begin
    if (!aresetn || flush) begin
      q_done0_reg    <= 1'b0;
      q_done1_reg    <= 1'b0;
      mag_done0_reg  <= 1'b0;
      mag_plus1_reg  <= 1'b0;
      mag_minus1_reg <= 1'b0;
      for (n = 0; n < 4; n = n + 1) begin
        defer_reg[n][2*Q_W] <= 1'b0;
      end
    end else begin
      q_done0_reg         <= done0_reg;
      q_done1_reg         <= done1_reg;
      mag_done0_reg       <= q_done0_reg;
      mag_plus1_reg       <= q_done1_reg;
      mag_minus1_reg      <= use_defer;
      defer_reg[0][2*Q_W] <= q_done1_reg;
      for (n = 1; n < 4; n = n + 1) begin
        defer_reg[n][2*Q_W] <= defer_reg[n-1][2*Q_W];
      end
    end
  end

  function [SQ_W-1:0] fi_square;
    input [Q_W-1:0] value;
    begin
      fi_square = value * value;
    end
  endfunction

  // r5: candidate sums of 4 + k and 4 - k. The first completion of a window
  // for each k loads instead of adding.
  reg  [NUM_W-1:0] plus_reg  [0:3];
  reg  [NUM_W-1:0] minus_reg [0:3];
  reg  [      3:0] fresh_reg;

  wire             fresh;
  wire             update;
  wire [NUM_W-1:0] add_plus;
  wire [NUM_W-1:0] add_minus;

  assign fresh = r5_win_first_reg || fresh_reg[r5_kk_reg];
  assign update = r5_valid_reg && (mag_done0_reg || mag_plus1_reg || mag_minus1_reg);
  assign add_plus = (mag_done0_reg ? {4'd0, mag_plus0_reg} : {NUM_W{1'b0}}) +
      (mag_plus1_reg ? {4'd0, mag_one_reg} : {NUM_W{1'b0}});
  assign add_minus = (mag_done0_reg ? {4'd0, mag_minus0_reg} : {NUM_W{1'b0}}) +
      (mag_minus1_reg ? {4'd0, mag_one_reg} : {NUM_W{1'b0}});

  always @(posedge aclk) begin
    if (!aresetn || flush) begin
      fresh_reg <= 4'd0;
    end else if (r5_valid_reg) begin
      fresh_reg[r5_kk_reg] <= fresh && !update;
    end
  end

  always @(posedge aclk) begin
    if (update) begin
      plus_reg[r5_kk_reg]  <= (fresh ? {NUM_W{1'b0}} : plus_reg[r5_kk_reg]) + add_plus;
      minus_reg[r5_kk_reg] <= (fresh ? {NUM_W{1'b0}} : minus_reg[r5_kk_reg]) + add_minus;
    end
  end

  // r6: after the last frame's update of each k, the best of 4 - k, 4 + k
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

  assign scan       = r6_valid_reg && r6_win_last_reg;
  assign cand_minus = minus_reg[r6_kk_reg];
  assign cand_plus  = plus_reg[r6_kk_reg];
  assign hyp_minus  = 4'd3 - {2'd0, r6_kk_reg};
  assign hyp_plus   = 4'd5 + {2'd0, r6_kk_reg};
  assign plus_wins  = cand_plus > cand_minus;
  assign pair_num   = plus_wins ? cand_plus : cand_minus;
  assign pair_hyp   = plus_wins ? hyp_plus : hyp_minus;
  assign base_num   = (r6_kk_reg == 2'd0) ? centre_num : best_num_reg;
  assign base_hyp   = (r6_kk_reg == 2'd0) ? 4'd4 : best_hyp_reg;
  assign pair_wins  = (pair_num > base_num) || ((pair_num == base_num) && (pair_hyp < base_hyp));

  always @(posedge aclk) begin
    if (!aresetn || flush) begin
      best_valid_reg <= 1'b0;
    end else begin
      best_valid_reg <= scan && (r6_kk_reg == 2'd3);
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
