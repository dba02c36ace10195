`include "fi_defs.vh"
`include "fi_chest_defs.vh"

module fi_ls_front #(
    parameter REC_W   = 538,
    parameter COMB_W  = 515,
    parameter SPACE_W = 8
) (
    input  wire                       aclk,
    input  wire                       run,
    input  wire                       start,
    /* verilator lint_off UNUSEDSIGNAL */  // offsets and group fields shape only the pilot stream
    input  wire [               15:0] pattern,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [               23:0] ports,
    input  wire [               39:0] shifts,
    input  wire [               15:0] scale_k,
    input  wire [    `FI_SLOPE_W-1:0] slope,
    input  wire [       `FI_SC_W-1:0] nsc,
    input  wire [       `FI_SC_W-1:0] first_seg_sc,
    input  wire [       `FI_SC_W-1:0] seg_sc,
    input  wire [                2:0] loo,
    input  wire                       trs,
    input  wire                       ret_valid,
    output wire                       ret_ready,
    input  wire [`FI_PAGE_WORD_W-1:0] ret_data,
    input  wire                       pil_valid,
    output wire                       pil_ready,
    /* verilator lint_off UNUSEDSIGNAL */  // the last flag is implied by the beat count
    input  wire [      `FI_PIL_W-1:0] pil_data,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [        SPACE_W-1:0] rec_space,
    input  wire [        SPACE_W-1:0] comb_space,
    output wire                       rec_push,
    output wire [          REC_W-1:0] rec_data,
    output wire                       comb_push,
    output wire [         COMB_W-1:0] comb_data,
    output wire [       `FI_SC_W-1:0] pushed,
    output wire                       done,
    output wire [               47:0] corr_re,
    output wire [               47:0] corr_im,
    output wire [               47:0] corr2_re,
    output wire [               47:0] corr2_im,
    output wire [               47:0] cross0_re,
    output wire [               47:0] cross0_im,
    output wire [               47:0] cross1_re,
    output wire [               47:0] cross1_im,
    output wire [               47:0] power,
    output wire [               11:0] unit_count
);

  localparam NANT = `FI_NANT;
  localparam NLAYER = `FI_NLAYER;
  localparam NGROUP = 3;
  localparam NCOMP = 2 * NANT;
  localparam WORD_W = `FI_PAGE_WORD_W;
  localparam UNIT_W = NLAYER * WORD_W;
  localparam ACC_W = 19;
  localparam SUM_W = 48;
  localparam DEPTH = 8;
  localparam OUT = 7;

  localparam [1:0] KIND_NONE = 2'd0;
  localparam [1:0] KIND_RE = 2'd1;
  localparam [1:0] KIND_UNIT = 2'd2;

  // pattern
  wire       pair;
  wire [2:0] spacing;
  wire       double_sym;
  wire       fcc;
  wire       unit_pair;
  wire [3:0] span;
  wire [2:0] rank;
  wire [1:0] layer0_group;
  wire [1:0] length_log2;

  assign pair         = pattern[`FI_PW_PAIR];
  assign spacing      = pattern[`FI_PW_SPACING_LSB+:3];
  assign double_sym   = pattern[`FI_PW_DOUBLE];
  assign fcc          = pattern[`FI_PW_FCC];
  assign unit_pair    = pair || fcc;
  assign span         = (fcc && !pair) ? {spacing, 1'b0} : {1'b0, spacing};
  assign rank         = ports[`FI_D_RANK_LSB+:`FI_D_RANK_W];
  assign layer0_group = ports[`FI_D_LMAP_LSB+:2];
  assign length_log2  = {1'b0, unit_pair} + {1'b0, double_sym};

  // layers of each group
  reg     [NLAYER*NGROUP-1:0] in_group;
  reg     [       NGROUP-1:0] used;
  integer                     l;
  integer                     l_1;
  integer                     l_2;
  integer                     c_1;
  integer                     c_2;
  integer                     c_3;
  integer                     c_4;
  integer                     c_5;
  integer                     c_6;
  integer                     c_7;
  integer                     c_8;
  integer                     c_9;
  integer                     c_10;
  integer                     g;
  integer                     c;

  always @(*) begin
    for (g = 0; g < NGROUP; g = g + 1) begin
      for (l = 0; l < NLAYER; l = l + 1) begin
        in_group[NLAYER*g+l] = ({1'b0, rank} > l[3:0]) && (ports[`FI_D_LMAP_LSB+4*l+:2] == g[1:0]);
      end
      used[g] = |in_group[NLAYER*g+:NLAYER];
    end
  end

  // beat position
  reg  [   `FI_SC_W-1:0] index_reg;
  reg                    symbol_reg;
  reg  [   `FI_SC_W-1:0] seg_left_reg;
  reg  [   `FI_SC_W-1:0] seg_pos_reg;
  reg  [   `FI_SC_W-1:0] left_reg;
  reg  [`FI_SLOPE_W-1:0] phase_reg;
  reg                    active_reg;
  reg  [   `FI_SC_W-1:0] pushed_reg;
  reg                    done_reg;
  reg  [    SPACE_W-1:0] rec_flight_reg;
  reg  [    SPACE_W-1:0] comb_flight_reg;

  wire                   pil_pilot;
  wire [            1:0] pil_group;
  wire                   pil_kprime;
  wire [            1:0] pil_qpsk;
  wire                   useful;
  wire                   group_loo;
  wire                   beat_last_sym;
  wire                   unit_first;
  wire                   unit_done;
  wire                   seg_end;
  wire                   sym_end;
  wire                   will_rec;
  wire                   will_comb;
  wire                   fire;

  assign pil_pilot = pil_data[`FI_PIL_PILOT];
  assign pil_group = pil_data[`FI_PIL_GROUP_LSB+:2];
  assign pil_kprime = pil_data[`FI_PIL_KPRIME];
  assign pil_qpsk = symbol_reg ? pil_data[`FI_PIL_QPSK1_LSB+:2] : pil_data[`FI_PIL_QPSK_LSB+:2];
  assign useful = pil_pilot && used[pil_group];
  assign group_loo = loo[pil_group];
  assign beat_last_sym = (symbol_reg == double_sym);
  assign unit_first = useful && !pil_kprime && !symbol_reg;
  assign unit_done = useful && (pil_kprime == unit_pair) && beat_last_sym;
  assign seg_end = (seg_left_reg == 1) && beat_last_sym;
  assign sym_end = (left_reg == 1) && beat_last_sym;
  assign will_rec = (useful && !group_loo) || (unit_done && group_loo) || seg_end;
  assign will_comb = unit_done && !trs;

  // every beat may push one record and one comb beat
  assign fire = active_reg && ret_valid && pil_valid && (rec_space > rec_flight_reg) &&
      (comb_space > comb_flight_reg);
  assign ret_ready = fire;
  assign pil_ready = fire && beat_last_sym;

  // control along the pipeline, element n is beat stage n + 1
  reg [         DEPTH-1:0] valid_reg;
  reg [         DEPTH-1:0] symbol_pipe_reg;
  reg [         DEPTH-1:0] useful_pipe_reg;
  reg [         DEPTH-1:0] loo_pipe_reg;
  /* verilator lint_off UNUSEDSIGNAL */  // the last stage of this control bit is not read
  reg [         DEPTH-1:0] first_pipe_reg;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [         DEPTH-1:0] done_pipe_reg;
  reg [         DEPTH-1:0] seg_end_pipe_reg;
  reg [         DEPTH-1:0] sym_end_pipe_reg;
  reg [         DEPTH-1:0] seg_first_pipe_reg;
  reg [         DEPTH-1:0] seg_last_pipe_reg;
  reg [         DEPTH-1:0] rec_pipe_reg;
  reg [         DEPTH-1:0] comb_pipe_reg;
  /* verilator lint_off UNUSEDSIGNAL */  // the last stage of this control bit is not read
  reg [         DEPTH-1:0] neg_re_pipe_reg;
  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_off UNUSEDSIGNAL */  // the last stage of this control bit is not read
  reg [         DEPTH-1:0] neg_im_pipe_reg;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [       2*DEPTH-1:0] group_pipe_reg;
  reg [       8*DEPTH-1:0] neg_pipe_reg;
  reg [`FI_SC_W*DEPTH-1:0] index_pipe_reg;

  // b0: beat accepted
  reg                      b0_valid_reg;
  reg [        WORD_W-1:0] b0_word_reg;
  reg                      b0_symbol_reg;
  reg                      b0_neg_re_reg;
  reg                      b0_neg_im_reg;
  reg [               1:0] b0_group_reg;
  reg [               7:0] b0_neg_reg;
  reg [      `FI_SC_W-1:0] b0_index_reg;
  reg                      b0_useful_reg;
  reg                      b0_loo_reg;
  reg                      b0_first_reg;
  reg                      b0_done_reg;
  reg                      b0_seg_end_reg;
  reg                      b0_sym_end_reg;
  reg                      b0_seg_first_reg;
  reg                      b0_seg_last_reg;
  reg                      b0_rec_reg;
  reg                      b0_comb_reg;

  always @(posedge aclk) begin
    b0_word_reg      <= ret_data;
    b0_symbol_reg    <= symbol_reg;
    b0_neg_re_reg    <= pil_qpsk[0];
    b0_neg_im_reg    <= pil_qpsk[1];
    b0_group_reg     <= pil_group;
    b0_neg_reg       <= {pil_data[`FI_PIL_NEG1_LSB+:4], pil_data[`FI_PIL_NEG0_LSB+:4]};
    b0_index_reg     <= index_reg;
    b0_useful_reg    <= useful;
    b0_loo_reg       <= group_loo;
    b0_first_reg     <= unit_first;
    b0_done_reg      <= unit_done;
    b0_seg_end_reg   <= seg_end;
    b0_sym_end_reg   <= sym_end;
    b0_seg_first_reg <= (seg_pos_reg < {{(`FI_SC_W - 4) {1'b0}}, span});
    b0_seg_last_reg  <= (seg_left_reg <= {{(`FI_SC_W - 4) {1'b0}}, span});
    b0_rec_reg       <= will_rec;
    b0_comb_reg      <= will_comb;
  end

  always @(posedge aclk) begin
    symbol_pipe_reg    <= {symbol_pipe_reg[DEPTH-2:0], b0_symbol_reg};
    useful_pipe_reg    <= {useful_pipe_reg[DEPTH-2:0], b0_useful_reg};
    loo_pipe_reg       <= {loo_pipe_reg[DEPTH-2:0], b0_loo_reg};
    first_pipe_reg     <= {first_pipe_reg[DEPTH-2:0], b0_first_reg};
    done_pipe_reg      <= {done_pipe_reg[DEPTH-2:0], b0_done_reg};
    seg_end_pipe_reg   <= {seg_end_pipe_reg[DEPTH-2:0], b0_seg_end_reg};
    sym_end_pipe_reg   <= {sym_end_pipe_reg[DEPTH-2:0], b0_sym_end_reg};
    seg_first_pipe_reg <= {seg_first_pipe_reg[DEPTH-2:0], b0_seg_first_reg};
    seg_last_pipe_reg  <= {seg_last_pipe_reg[DEPTH-2:0], b0_seg_last_reg};
    rec_pipe_reg       <= {rec_pipe_reg[DEPTH-2:0], b0_rec_reg};
    comb_pipe_reg      <= {comb_pipe_reg[DEPTH-2:0], b0_comb_reg};
    neg_re_pipe_reg    <= {neg_re_pipe_reg[DEPTH-2:0], b0_neg_re_reg};
    neg_im_pipe_reg    <= {neg_im_pipe_reg[DEPTH-2:0], b0_neg_im_reg};
    group_pipe_reg     <= {group_pipe_reg[2*(DEPTH-1)-1:0], b0_group_reg};
    neg_pipe_reg       <= {neg_pipe_reg[8*(DEPTH-1)-1:0], b0_neg_reg};
    index_pipe_reg     <= {index_pipe_reg[`FI_SC_W*(DEPTH-1)-1:0], b0_index_reg};
  end

  // phasor of the beat's subcarrier, ready with b0
  wire [15:0] phasor_cos;
  wire [15:0] phasor_sin;

  fi_chest_phasor u_phasor (
      .aclk   (aclk),
      .index  (phase_reg[`FI_SLOPE_W-1-:10]),
      .cos_out(phasor_cos),
      .sin_out(phasor_sin)
  );

  // b1: exponent alignment; a shift of 17 leaves only the sign, which rounds to zero
  reg [WORD_W-1:0] b1_u_reg;
  reg [      15:0] b1_cos_reg;
  reg [      15:0] b1_sin_reg;
  reg [WORD_W-1:0] align_next;
  reg [      17:0] align_wide;
  reg [      17:0] align_round;
  reg [       4:0] align_shift;

  always @(*) begin
    for (c = 0; c < NCOMP; c = c + 1) begin
      align_shift = shifts[20*b0_symbol_reg+5*(c/2)+:5];
      align_wide = {b0_word_reg[16*c+15], b0_word_reg[16*c+:16], 1'b0};
      align_round = $signed(align_wide) >>> align_shift;
      align_round = align_round + 18'd1;
      align_next[16*c+:16] = align_round[16:1];
    end
  end

  always @(posedge aclk) begin
    b1_u_reg   <= align_next;
    b1_cos_reg <= phasor_cos;
    b1_sin_reg <= phasor_sin;
  end

  // b2: least squares by sign changes
  reg [NCOMP*18-1:0] b2_z_reg;
  reg [        15:0] b2_cos_reg;
  reg [        15:0] b2_sin_reg;
  reg [NCOMP*18-1:0] z_next;
  reg [        17:0] part_re;
  reg [        17:0] part_im;
  reg [        17:0] cross_re;
  reg [        17:0] cross_im;

  always @(*) begin
    for (c_1 = 0; c_1 < NANT; c_1 = c_1 + 1) begin
      part_re = {{2{b1_u_reg[32*c_1+15]}}, b1_u_reg[32*c_1+:16]};
      part_im = {{2{b1_u_reg[32*c_1+31]}}, b1_u_reg[32*c_1+16+:16]};
      cross_re = neg_re_pipe_reg[0] ? -part_re : part_re;
      cross_im = neg_im_pipe_reg[0] ? -part_im : part_im;
      z_next[36*c_1+:18] = cross_re + cross_im;
      cross_re = neg_re_pipe_reg[0] ? -part_im : part_im;
      cross_im = neg_im_pipe_reg[0] ? -part_re : part_re;
      z_next[36*c_1+18+:18] = cross_re - cross_im;
    end
  end

  always @(posedge aclk) begin
    b2_z_reg   <= z_next;
    b2_cos_reg <= b1_cos_reg;
    b2_sin_reg <= b1_sin_reg;
  end

  // b3: power scale
  reg [NCOMP*35-1:0] b3_p_reg;
  reg [        15:0] b3_cos_reg;
  reg [        15:0] b3_sin_reg;
  reg [NCOMP*35-1:0] p_next;

  always @(*) begin
    for (c_2 = 0; c_2 < NCOMP; c_2 = c_2 + 1) begin
      p_next[35*c_2+:35] = $signed(b2_z_reg[18*c_2+:18]) * $signed({1'b0, scale_k});
    end
  end

  always @(posedge aclk) begin
    b3_p_reg   <= p_next;
    b3_cos_reg <= b2_cos_reg;
    b3_sin_reg <= b2_sin_reg;
  end

  // b4: round to 16 bits
  reg [WORD_W-1:0] b4_v_reg;
  reg [      15:0] b4_cos_reg;
  reg [      15:0] b4_sin_reg;
  reg [WORD_W-1:0] v_next;
  reg [      34:0] v_round;

  always @(*) begin
    for (c_3 = 0; c_3 < NCOMP; c_3 = c_3 + 1) begin
      v_round = $signed(b3_p_reg[35*c_3+:35] + 35'd32768) >>> 16;
      if (v_round[34:15] == {20{v_round[15]}}) begin
        v_next[16*c_3+:16] = v_round[15:0];
      end else begin
        v_next[16*c_3+:16] = v_round[34] ? 16'h8000 : 16'h7fff;
      end
    end
  end

  always @(posedge aclk) begin
    b4_v_reg   <= v_next;
    b4_cos_reg <= b3_cos_reg;
    b4_sin_reg <= b3_sin_reg;
  end

  // b5: derotation products
  reg [4*NANT*32-1:0] b5_prod_reg;
  reg [   WORD_W-1:0] b5_v_reg;
  reg [4*NANT*32-1:0] rot_next;

  always @(*) begin
    for (c_4 = 0; c_4 < NANT; c_4 = c_4 + 1) begin
      rot_next[128*c_4+:32]    = $signed(b4_v_reg[32*c_4+:16]) * $signed(b4_cos_reg);
      rot_next[128*c_4+32+:32] = $signed(b4_v_reg[32*c_4+16+:16]) * $signed(b4_sin_reg);
      rot_next[128*c_4+64+:32] = $signed(b4_v_reg[32*c_4+:16]) * $signed(b4_sin_reg);
      rot_next[128*c_4+96+:32] = $signed(b4_v_reg[32*c_4+16+:16]) * $signed(b4_cos_reg);
    end
  end

  always @(posedge aclk) begin
    b5_prod_reg <= rot_next;
    b5_v_reg    <= b4_v_reg;
  end

  // b6: derotated products
  reg [WORD_W-1:0] b6_w_reg;
  reg [WORD_W-1:0] b6_v_reg;
  reg [WORD_W-1:0] w_next;
  reg [      32:0] rot_sum;
  reg [      32:0] rot_round;

  // saturation reads the high bits, so the rounding add before it is the only carry chain
  function automatic [15:0] clip16;
    input [32:0] value;
    begin
      if (value[32:15] == {18{value[15]}}) begin
        clip16 = value[15:0];
      end else begin
        clip16 = value[32] ? 16'h8000 : 16'h7fff;
      end
    end
  endfunction

  always @(*) begin
    for (c_5 = 0; c_5 < NANT; c_5 = c_5 + 1) begin
      rot_sum = {b5_prod_reg[128*c_5+31], b5_prod_reg[128*c_5+:32]} -
          {b5_prod_reg[128*c_5+63], b5_prod_reg[128*c_5+32+:32]};
      rot_round = $signed(rot_sum + 33'd8192) >>> 14;
      w_next[32*c_5+:16] = clip16(rot_round);
      rot_sum = {b5_prod_reg[128*c_5+95], b5_prod_reg[128*c_5+64+:32]} +
          {b5_prod_reg[128*c_5+127], b5_prod_reg[128*c_5+96+:32]};
      rot_round = $signed(rot_sum + 33'd8192) >>> 14;
      w_next[32*c_5+16+:16] = clip16(rot_round);
    end
  end

  always @(posedge aclk) begin
    b6_w_reg <= w_next;
    b6_v_reg <= b5_v_reg;
  end

  // b7: despreading accumulators
  reg  [NLAYER*NCOMP*ACC_W-1:0] acc_reg;
  reg  [NLAYER*NCOMP*ACC_W-1:0] b7_sum_reg;
  reg  [            WORD_W-1:0] b7_v_reg;
  reg  [NLAYER*NCOMP*ACC_W-1:0] acc_next;
  reg  [NLAYER*NCOMP*ACC_W-1:0] sum_next;
  reg  [             ACC_W-1:0] term;
  reg  [             ACC_W-1:0] total;
  wire [                   1:0] b6_group;
  wire [                   3:0] b6_neg;

  assign b6_group = group_pipe_reg[2*5+:2];
  assign b6_neg   = symbol_pipe_reg[5] ? neg_pipe_reg[8*5+4+:4] : neg_pipe_reg[8*5+:4];

  always @(*) begin
    acc_next = acc_reg;
    for (l_1 = 0; l_1 < NLAYER; l_1 = l_1 + 1) begin
      for (c_6 = 0; c_6 < NCOMP; c_6 = c_6 + 1) begin
        term = {{(ACC_W - 16) {b6_w_reg[16*c_6+15]}}, b6_w_reg[16*c_6+:16]};
        if (b6_neg[l_1]) begin
          term = -term;
        end
        if (first_pipe_reg[5]) begin
          total = term;
        end else begin
          total = acc_reg[(l_1*NCOMP+c_6)*ACC_W+:ACC_W] + term;
        end
        sum_next[(l_1*NCOMP+c_6)*ACC_W+:ACC_W] = total;
        if (valid_reg[5] && useful_pipe_reg[5] && in_group[NLAYER*b6_group+l_1]) begin
          acc_next[(l_1*NCOMP+c_6)*ACC_W+:ACC_W] = total;
        end
      end
    end
  end

  always @(posedge aclk) begin
    acc_reg    <= acc_next;
    b7_sum_reg <= sum_next;
    b7_v_reg   <= b6_v_reg;
  end

  // b8: unit estimates
  reg  [UNIT_W-1:0] b8_h_reg;
  reg  [WORD_W-1:0] b8_v_reg;
  reg  [UNIT_W-1:0] h_next;
  reg  [   ACC_W:0] h_round;
  wire [       1:0] b7_group;

  assign b7_group = group_pipe_reg[2*6+:2];

  always @(*) begin
    for (l_2 = 0; l_2 < NLAYER; l_2 = l_2 + 1) begin
      for (c_7 = 0; c_7 < NCOMP; c_7 = c_7 + 1) begin
        h_round = {
          b7_sum_reg[(l_2*NCOMP+c_7)*ACC_W+ACC_W-1], b7_sum_reg[(l_2*NCOMP+c_7)*ACC_W+:ACC_W]
        };
        if (length_log2 != 2'd0) begin
          h_round = $signed(h_round + ({{ACC_W{1'b0}}, 1'b1} << (length_log2 - 2'd1))) >>>
              length_log2;
        end
        if (done_pipe_reg[6] && in_group[NLAYER*b7_group+l_2]) begin
          h_next[(l_2*NCOMP+c_7)*16+:16] = clip16({{(33 - ACC_W - 1) {h_round[ACC_W]}}, h_round});
        end else begin
          h_next[(l_2*NCOMP+c_7)*16+:16] = 16'd0;
        end
      end
    end
  end

  always @(posedge aclk) begin
    b8_h_reg <= h_next;
    b8_v_reg <= b7_v_reg;
  end

  // outputs of b8
  wire       out_valid;
  wire [1:0] out_kind;
  wire       out_symbol;
  wire [1:0] out_group;

  assign out_valid = valid_reg[OUT];
  assign out_symbol = symbol_pipe_reg[OUT];
  assign out_group = group_pipe_reg[2*OUT+:2];
  assign out_kind   = (useful_pipe_reg[OUT] && !loo_pipe_reg[OUT]) ? KIND_RE :
      (done_pipe_reg[OUT] && loo_pipe_reg[OUT]) ? KIND_UNIT : KIND_NONE;

  assign rec_push = out_valid && rec_pipe_reg[OUT];
  assign rec_data = {
    (out_kind == KIND_UNIT) ? b8_h_reg : {{(UNIT_W - WORD_W) {1'b0}}, b8_v_reg},
    index_pipe_reg[`FI_SC_W*OUT+:`FI_SC_W],
    seg_last_pipe_reg[OUT],
    seg_first_pipe_reg[OUT],
    out_symbol ? neg_pipe_reg[8*OUT+4+:4] : neg_pipe_reg[8*OUT+:4],
    out_symbol == double_sym,
    out_symbol,
    out_group,
    sym_end_pipe_reg[OUT],
    seg_end_pipe_reg[OUT],
    out_kind
  };

  assign comb_push = out_valid && comb_pipe_reg[OUT];
  assign comb_data = {1'b0, out_group, b8_h_reg};

  // layer-0 measurements: lag-1 and lag-2 correlations along frequency and
  // the products with the same units of the previous rs symbol
  localparam STORE_W = 10;

  // control of the measurement stages and the sums
  reg               m1_valid_reg;
  reg               m2_valid_reg;
  reg               m3_valid_reg;
  reg               m4_valid_reg;
  reg               m5_valid_reg;
  reg               m1_pair1_reg;
  reg               m1_pair2_reg;
  reg               m2_pair1_reg;
  reg               m2_pair2_reg;
  reg               m4_lag_reg;
  reg               m5_lag_reg;

  reg  [WORD_W-1:0] prev1_reg;
  reg  [WORD_W-1:0] prev2_reg;
  reg  [       1:0] run0_reg;
  reg  [      10:0] number_reg;
  reg  [      11:0] total_reg;
  reg  [      31:0] phasor_pipe_reg;
  reg  [      31:0] b6_phasor_reg;
  reg  [      31:0] b7_phasor_reg;
  reg  [      31:0] b8_phasor_reg;

  wire              layer0_unit;
  wire [WORD_W-1:0] cur0;
  wire              stored;

  assign layer0_unit = out_valid && done_pipe_reg[OUT] && (out_group == layer0_group);
  assign cur0        = b8_h_reg[WORD_W-1:0];
  assign stored      = !number_reg[10];

  always @(posedge aclk) begin
    phasor_pipe_reg <= {b4_sin_reg, b4_cos_reg};
    b6_phasor_reg   <= phasor_pipe_reg;
    b7_phasor_reg   <= b6_phasor_reg;
    b8_phasor_reg   <= b7_phasor_reg;
  end

  // m1: products
  reg                  m1_first_reg;
  reg  [         10:0] m1_number_reg;
  reg  [4*NANT*32-1:0] m1_lag1_prod_reg;
  reg  [4*NANT*32-1:0] m1_lag2_prod_reg;
  reg  [4*NANT*32-1:0] m1_orig_prod_reg;
  reg  [NANT*2*32-1:0] m1_pow_reg;
  reg  [4*NANT*32-1:0] lag1_next;
  reg  [4*NANT*32-1:0] lag2_next;
  reg  [4*NANT*32-1:0] orig_next;
  reg  [NANT*2*32-1:0] pow_next;
  wire [         15:0] unit_cos;
  wire [         15:0] unit_sin;

  assign unit_cos = b8_phasor_reg[15:0];
  assign unit_sin = b8_phasor_reg[31:16];

  function automatic [4*32-1:0] conj_product;
    input [31:0] first;
    input [31:0] second;
    begin
      conj_product[31:0]   = $signed(first[15:0]) * $signed(second[15:0]);
      conj_product[63:32]  = $signed(first[31:16]) * $signed(second[31:16]);
      conj_product[95:64]  = $signed(first[31:16]) * $signed(second[15:0]);
      conj_product[127:96] = $signed(first[15:0]) * $signed(second[31:16]);
    end
  endfunction

  always @(*) begin
    for (c_8 = 0; c_8 < NANT; c_8 = c_8 + 1) begin
      lag1_next[128*c_8+:128] = conj_product(cur0[32*c_8+:32], prev1_reg[32*c_8+:32]);
      lag2_next[128*c_8+:128] = conj_product(cur0[32*c_8+:32], prev2_reg[32*c_8+:32]);
      orig_next[128*c_8+:32] = $signed(cur0[32*c_8+:16]) * $signed(unit_cos);
      orig_next[128*c_8+32+:32] = $signed(cur0[32*c_8+16+:16]) * $signed(unit_sin);
      orig_next[128*c_8+64+:32] = $signed(cur0[32*c_8+16+:16]) * $signed(unit_cos);
      orig_next[128*c_8+96+:32] = $signed(cur0[32*c_8+:16]) * $signed(unit_sin);
      pow_next[64*c_8+:32] = $signed(cur0[32*c_8+:16]) * $signed(cur0[32*c_8+:16]);
      pow_next[64*c_8+32+:32] = $signed(cur0[32*c_8+16+:16]) * $signed(cur0[32*c_8+16+:16]);
    end
  end

  always @(posedge aclk) begin
    m1_lag1_prod_reg <= lag1_next;
    m1_lag2_prod_reg <= lag2_next;
    m1_orig_prod_reg <= orig_next;
    m1_pow_reg       <= pow_next;
    m1_number_reg    <= number_reg;
    m1_first_reg     <= seg_first_pipe_reg[OUT];
    if (layer0_unit) begin
      prev1_reg <= cur0;
      prev2_reg <= prev1_reg;
    end
  end

  // m2: sums and the original-domain unit
  reg [      35:0] m2_lag1_re_reg;
  reg [      35:0] m2_lag1_im_reg;
  reg [      35:0] m2_lag2_re_reg;
  reg [      35:0] m2_lag2_im_reg;
  reg [      35:0] m2_pow_reg;
  reg [WORD_W-1:0] m2_orig_reg;
  reg [      10:0] m2_number_reg;
  reg              m2_first_reg;
  reg [      35:0] lag1_re;
  reg [      35:0] lag1_im;
  reg [      35:0] lag2_re;
  reg [      35:0] lag2_im;
  reg [      35:0] pow_sum;
  reg [WORD_W-1:0] orig_value;
  reg [      32:0] orig_sum;
  reg [      32:0] orig_round;

  function automatic [35:0] widen32;
    input [31:0] value;
    begin
      widen32 = {{4{value[31]}}, value};
    end
  endfunction

  always @(*) begin
    lag1_re = 36'd0;
    lag1_im = 36'd0;
    lag2_re = 36'd0;
    lag2_im = 36'd0;
    pow_sum = 36'd0;
    for (c_9 = 0; c_9 < NANT; c_9 = c_9 + 1) begin
      lag1_re = lag1_re + widen32(m1_lag1_prod_reg[128*c_9+:32]) +
          widen32(m1_lag1_prod_reg[128*c_9+32+:32]);
      lag1_im = lag1_im + widen32(m1_lag1_prod_reg[128*c_9+64+:32]) -
          widen32(m1_lag1_prod_reg[128*c_9+96+:32]);
      lag2_re = lag2_re + widen32(m1_lag2_prod_reg[128*c_9+:32]) +
          widen32(m1_lag2_prod_reg[128*c_9+32+:32]);
      lag2_im = lag2_im + widen32(m1_lag2_prod_reg[128*c_9+64+:32]) -
          widen32(m1_lag2_prod_reg[128*c_9+96+:32]);
      pow_sum = pow_sum + {4'd0, m1_pow_reg[64*c_9+:32]} + {4'd0, m1_pow_reg[64*c_9+32+:32]};
      orig_sum = {m1_orig_prod_reg[128*c_9+31], m1_orig_prod_reg[128*c_9+:32]} +
          {m1_orig_prod_reg[128*c_9+63], m1_orig_prod_reg[128*c_9+32+:32]};
      orig_round = $signed(orig_sum + 33'd8192) >>> 14;
      orig_value[32*c_9+:16] = clip16(orig_round);
      orig_sum = {m1_orig_prod_reg[128*c_9+95], m1_orig_prod_reg[128*c_9+64+:32]} -
          {m1_orig_prod_reg[128*c_9+127], m1_orig_prod_reg[128*c_9+96+:32]};
      orig_round = $signed(orig_sum + 33'd8192) >>> 14;
      orig_value[32*c_9+16+:16] = clip16(orig_round);
    end
  end

  always @(posedge aclk) begin
    m2_lag1_re_reg <= lag1_re;
    m2_lag1_im_reg <= lag1_im;
    m2_lag2_re_reg <= lag2_re;
    m2_lag2_im_reg <= lag2_im;
    m2_pow_reg     <= pow_sum;
    m2_orig_reg    <= orig_value;
    m2_number_reg  <= m1_number_reg;
    m2_first_reg   <= m1_first_reg;
  end

  // m3: unit store, read before written, so the previous symbol's unit returns
  wire [WORD_W-1:0] prev_unit;
  reg  [WORD_W-1:0] m3_orig_reg;
  reg               m3_first_reg;

  fi_ram_1r1w #(
      .WIDTH (WORD_W),
      .DEPTH (1 << STORE_W),
      .ADDR_W(STORE_W)
  ) u_store (
      .aclk   (aclk),
      .wr_en  (m2_valid_reg && !m2_number_reg[10]),
      .wr_addr(m2_number_reg[STORE_W-1:0]),
      .wr_data(m2_orig_reg),
      .rd_en  (m2_valid_reg && !m2_number_reg[10]),
      .rd_addr(m2_number_reg[STORE_W-1:0]),
      .rd_data(prev_unit)
  );

  always @(posedge aclk) begin
    m3_orig_reg  <= m2_orig_reg;
    m3_first_reg <= m2_first_reg;
  end

  // m4: products with the previous symbol, m5: sums
  reg [   WORD_W-1:0] before_reg;
  reg [4*NANT*32-1:0] m4_x0_reg;
  reg [4*NANT*32-1:0] m4_x1_reg;
  reg [4*NANT*32-1:0] x0_next;
  reg [4*NANT*32-1:0] x1_next;
  reg [         35:0] m5_x0_re_reg;
  reg [         35:0] m5_x0_im_reg;
  reg [         35:0] m5_x1_re_reg;
  reg [         35:0] m5_x1_im_reg;
  reg [         35:0] x0_re;
  reg [         35:0] x0_im;
  reg [         35:0] x1_re;
  reg [         35:0] x1_im;

  always @(*) begin
    for (c_10 = 0; c_10 < NANT; c_10 = c_10 + 1) begin
      x0_next[128*c_10+:128] = conj_product(m3_orig_reg[32*c_10+:32], prev_unit[32*c_10+:32]);
      x1_next[128*c_10+:128] = conj_product(m3_orig_reg[32*c_10+:32], before_reg[32*c_10+:32]);
    end
    x0_re = 36'd0;
    x0_im = 36'd0;
    x1_re = 36'd0;
    x1_im = 36'd0;
    for (c_10 = 0; c_10 < NANT; c_10 = c_10 + 1) begin
      x0_re = x0_re + widen32(m4_x0_reg[128*c_10+:32]) + widen32(m4_x0_reg[128*c_10+32+:32]);
      x0_im = x0_im + widen32(m4_x0_reg[128*c_10+64+:32]) - widen32(m4_x0_reg[128*c_10+96+:32]);
      x1_re = x1_re + widen32(m4_x1_reg[128*c_10+:32]) + widen32(m4_x1_reg[128*c_10+32+:32]);
      x1_im = x1_im + widen32(m4_x1_reg[128*c_10+64+:32]) - widen32(m4_x1_reg[128*c_10+96+:32]);
    end
  end

  always @(posedge aclk) begin
    m4_x0_reg    <= x0_next;
    m4_x1_reg    <= x1_next;
    m5_x0_re_reg <= x0_re;
    m5_x0_im_reg <= x0_im;
    m5_x1_re_reg <= x1_re;
    m5_x1_im_reg <= x1_im;
    if (m3_valid_reg) begin
      before_reg <= prev_unit;
    end
  end

  always @(posedge aclk) begin
    if (!run || start) begin
      m1_valid_reg <= 1'b0;
      m2_valid_reg <= 1'b0;
      m3_valid_reg <= 1'b0;
      m4_valid_reg <= 1'b0;
      m5_valid_reg <= 1'b0;
      m1_pair1_reg <= 1'b0;
      m1_pair2_reg <= 1'b0;
      m2_pair1_reg <= 1'b0;
      m2_pair2_reg <= 1'b0;
      m4_lag_reg   <= 1'b0;
      m5_lag_reg   <= 1'b0;
      run0_reg     <= 2'd0;
      number_reg   <= 11'd0;
      total_reg    <= 12'd0;
    end else begin
      m1_valid_reg <= layer0_unit;
      m1_pair1_reg <= layer0_unit && stored && !seg_first_pipe_reg[OUT];
      m1_pair2_reg <= layer0_unit && stored && !seg_first_pipe_reg[OUT] && (run0_reg == 2'd2);
      m2_valid_reg <= m1_valid_reg;
      m2_pair1_reg <= m1_pair1_reg;
      m2_pair2_reg <= m1_pair2_reg;
      m3_valid_reg <= m2_valid_reg && !m2_number_reg[10];
      m4_valid_reg <= m3_valid_reg;
      m4_lag_reg   <= m3_valid_reg && !m3_first_reg;
      m5_valid_reg <= m4_valid_reg;
      m5_lag_reg   <= m4_lag_reg;

      if (layer0_unit) begin
        number_reg <= stored ? number_reg + 11'd1 : number_reg;
        total_reg  <= total_reg + 12'd1;
        if (seg_first_pipe_reg[OUT]) begin
          run0_reg <= 2'd1;
        end else if (run0_reg != 2'd2) begin
          run0_reg <= run0_reg + 2'd1;
        end
      end
    end
  end

  // measurement sums, settled well before the measurements read them
  wire [9*SUM_W-1:0] sum_terms;
  wire [        8:0] sum_enable;
  wire [9*SUM_W-1:0] sums;
  wire               sum_clear;

  assign sum_clear = !run || start;
  assign sum_terms = {
    {{(SUM_W - 36) {1'b0}}, m2_pow_reg},
    {{(SUM_W - 36) {m5_x1_im_reg[35]}}, m5_x1_im_reg},
    {{(SUM_W - 36) {m5_x1_re_reg[35]}}, m5_x1_re_reg},
    {{(SUM_W - 36) {m5_x0_im_reg[35]}}, m5_x0_im_reg},
    {{(SUM_W - 36) {m5_x0_re_reg[35]}}, m5_x0_re_reg},
    {{(SUM_W - 36) {m2_lag2_im_reg[35]}}, m2_lag2_im_reg},
    {{(SUM_W - 36) {m2_lag2_re_reg[35]}}, m2_lag2_re_reg},
    {{(SUM_W - 36) {m2_lag1_im_reg[35]}}, m2_lag1_im_reg},
    {{(SUM_W - 36) {m2_lag1_re_reg[35]}}, m2_lag1_re_reg}
  };
  assign sum_enable = {
    m2_valid_reg,
    m5_lag_reg,
    m5_lag_reg,
    m5_valid_reg,
    m5_valid_reg,
    m2_pair2_reg,
    m2_pair2_reg,
    m2_pair1_reg,
    m2_pair1_reg
  };

  genvar k;
  generate
    for (k = 0; k < 9; k = k + 1) begin : g_sum
      fi_ls_acc #(
          .WIDTH(SUM_W),
          .LOW_W(SUM_W / 2)
      ) u_acc (
          .aclk   (aclk),
          .clear  (sum_clear),
          .restart(1'b0),
          .enable (sum_enable[k]),
          .addend (sum_terms[SUM_W*k+:SUM_W]),
          .sum    (sums[SUM_W*k+:SUM_W])
      );
    end
  endgenerate

  assign corr_re    = sums[0+:SUM_W];
  assign corr_im    = sums[SUM_W+:SUM_W];
  assign corr2_re   = sums[2*SUM_W+:SUM_W];
  assign corr2_im   = sums[3*SUM_W+:SUM_W];
  assign cross0_re  = sums[4*SUM_W+:SUM_W];
  assign cross0_im  = sums[5*SUM_W+:SUM_W];
  assign cross1_re  = sums[6*SUM_W+:SUM_W];
  assign cross1_im  = sums[7*SUM_W+:SUM_W];
  assign power      = sums[8*SUM_W+:SUM_W];
  assign unit_count = total_reg;

  // beat position and credits
  always @(posedge aclk) begin
    if (!run) begin
      active_reg      <= 1'b0;
      index_reg       <= {`FI_SC_W{1'b0}};
      symbol_reg      <= 1'b0;
      seg_left_reg    <= {`FI_SC_W{1'b0}};
      seg_pos_reg     <= {`FI_SC_W{1'b0}};
      left_reg        <= {`FI_SC_W{1'b0}};
      phase_reg       <= {`FI_SLOPE_W{1'b0}};
      valid_reg       <= {DEPTH{1'b0}};
      b0_valid_reg    <= 1'b0;
      rec_flight_reg  <= {SPACE_W{1'b0}};
      comb_flight_reg <= {SPACE_W{1'b0}};
      pushed_reg      <= {`FI_SC_W{1'b0}};
      done_reg        <= 1'b0;
    end else begin
      b0_valid_reg <= fire;
      valid_reg <= {valid_reg[DEPTH-2:0], b0_valid_reg};

      rec_flight_reg <= rec_flight_reg + {{(SPACE_W - 1) {1'b0}}, fire && will_rec} -
          {{(SPACE_W - 1) {1'b0}}, rec_push};
      comb_flight_reg <= comb_flight_reg + {{(SPACE_W - 1) {1'b0}}, fire && will_comb} -
          {{(SPACE_W - 1) {1'b0}}, comb_push};

      if (start) begin
        active_reg   <= 1'b1;
        index_reg    <= {`FI_SC_W{1'b0}};
        symbol_reg   <= 1'b0;
        seg_left_reg <= first_seg_sc;
        seg_pos_reg  <= {`FI_SC_W{1'b0}};
        left_reg     <= nsc;
        phase_reg    <= {`FI_SLOPE_W{1'b0}};
        pushed_reg   <= {`FI_SC_W{1'b0}};
        done_reg     <= 1'b0;
      end else if (fire) begin
        if (double_sym && !symbol_reg) begin
          symbol_reg <= 1'b1;
        end else begin
          symbol_reg <= 1'b0;
          index_reg  <= index_reg + 1'b1;
          phase_reg  <= phase_reg + slope;
          left_reg   <= left_reg - 1'b1;
          if (seg_left_reg == 1) begin
            seg_pos_reg <= {`FI_SC_W{1'b0}};
            if (left_reg - 1'b1 < seg_sc) begin
              seg_left_reg <= left_reg - 1'b1;
            end else begin
              seg_left_reg <= seg_sc;
            end
          end else begin
            seg_pos_reg  <= seg_pos_reg + 1'b1;
            seg_left_reg <= seg_left_reg - 1'b1;
          end
          if (left_reg == 1) begin
            active_reg <= 1'b0;
          end
        end
      end

      // a subcarrier counts as pushed once its last beat has left b8
      if (out_valid && (out_symbol == double_sym)) begin
        pushed_reg <= index_pipe_reg[`FI_SC_W*OUT+:`FI_SC_W] + 1'b1;
        if (sym_end_pipe_reg[OUT]) begin
          done_reg <= 1'b1;
        end
      end
    end
  end

  assign pushed = pushed_reg;
  assign done   = done_reg;

endmodule
