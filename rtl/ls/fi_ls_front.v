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
    input  wire [               15:0] pattern,
    input  wire [               23:0] ports,
    input  wire [               39:0] shifts,
    input  wire [               15:0] scale_k,
    input  wire [     `FI_GAIN_W-1:0] gain,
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
    output wire                       layer0_valid,
    output wire                       layer0_first,
    output wire [`FI_PAGE_WORD_W-1:0] layer0_data,
    output wire [               31:0] layer0_phasor,
    output wire [       `FI_SC_W-1:0] pushed,
    output wire                       done
);

  localparam NANT = `FI_NANT;
  localparam NLAYER = `FI_NLAYER;
  localparam NGROUP = 3;
  localparam NCOMP = 2 * NANT;
  localparam WORD_W = `FI_PAGE_WORD_W;
  localparam UNIT_W = NLAYER * WORD_W;
  localparam ACC_W = 19;
  localparam DEPTH = 8;
  localparam OUT = 7;

  localparam [1:0] KIND_NONE = 2'd0;
  localparam [1:0] KIND_RE = 2'd1;
  localparam [1:0] KIND_UNIT = 2'd2;

  // the item, held from its start to the next
  /* verilator lint_off UNUSEDSIGNAL */  // offsets and group fields shape only the pilot stream
  reg [           15:0] pattern_reg;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [           23:0] ports_reg;
  reg [           39:0] shifts_reg;
  reg [           15:0] scale_k_reg;
  reg [ `FI_GAIN_W-1:0] gain_reg;
  reg [`FI_SLOPE_W-1:0] slope_reg;
  reg [   `FI_SC_W-1:0] seg_sc_reg;
  reg [            2:0] loo_reg;
  reg                   trs_reg;

  always @(posedge aclk) begin
    if (start) begin
      pattern_reg <= pattern;
      ports_reg   <= ports;
      shifts_reg  <= shifts;
      scale_k_reg <= scale_k;
      gain_reg    <= gain;
      slope_reg   <= slope;
      seg_sc_reg  <= seg_sc;
      loo_reg     <= loo;
      trs_reg     <= trs;
    end
  end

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

  assign pair         = pattern_reg[`FI_PW_PAIR];
  assign spacing      = pattern_reg[`FI_PW_SPACING_LSB+:3];
  assign double_sym   = pattern_reg[`FI_PW_DOUBLE];
  assign fcc          = pattern_reg[`FI_PW_FCC];
  assign unit_pair    = pair || fcc;
  assign span         = (fcc && !pair) ? {spacing, 1'b0} : {1'b0, spacing};
  assign rank         = ports_reg[`FI_D_RANK_LSB+:`FI_D_RANK_W];
  assign layer0_group = ports_reg[`FI_D_LMAP_LSB+:2];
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
  integer                     g;
  integer                     c;

  always @(*) begin
    for (g = 0; g < NGROUP; g = g + 1) begin
      for (l = 0; l < NLAYER; l = l + 1) begin
        in_group[NLAYER*g+l] = ({1'b0, rank} > l[3:0]) &&
            (ports_reg[`FI_D_LMAP_LSB+4*l+:2] == g[1:0]);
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
  assign group_loo = loo_reg[pil_group];
  assign beat_last_sym = (symbol_reg == double_sym);
  assign unit_first = useful && !pil_kprime && !symbol_reg;
  assign unit_done = useful && (pil_kprime == unit_pair) && beat_last_sym;
  assign seg_end = (seg_left_reg == 1) && beat_last_sym;
  assign sym_end = (left_reg == 1) && beat_last_sym;
  assign will_rec = (useful && !group_loo) || (unit_done && group_loo) || seg_end;
  assign will_comb = unit_done && !trs_reg;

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
      align_shift = shifts_reg[20*b0_symbol_reg+5*(c/2)+:5];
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
      p_next[35*c_2+:35] = $signed(b2_z_reg[18*c_2+:18]) * $signed({1'b0, scale_k_reg});
    end
  end

  always @(posedge aclk) begin
    b3_p_reg   <= p_next;
    b3_cos_reg <= b2_cos_reg;
    b3_sin_reg <= b2_sin_reg;
  end

  // b4: round to 16 bits, keeping the estimate gain
  reg [WORD_W-1:0] b4_v_reg;
  reg [      15:0] b4_cos_reg;
  reg [      15:0] b4_sin_reg;
  reg [WORD_W-1:0] v_next;
  reg [      34:0] v_round;
  reg [      34:0] v_half;
  reg [       4:0] v_shift;

  always @(*) begin
    v_shift = 5'd16 - {{(5 - `FI_GAIN_W) {1'b0}}, gain_reg};
    v_half  = 35'd32768 >> gain_reg;
    for (c_3 = 0; c_3 < NCOMP; c_3 = c_3 + 1) begin
      v_round = $signed(b3_p_reg[35*c_3+:35] + v_half) >>> v_shift;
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

  // layer-0 units with the phasor of their last pilot
  reg [31:0] b5_phasor_reg;
  reg [31:0] b6_phasor_reg;
  reg [31:0] b7_phasor_reg;
  reg [31:0] b8_phasor_reg;

  always @(posedge aclk) begin
    b5_phasor_reg <= {b4_sin_reg, b4_cos_reg};
    b6_phasor_reg <= b5_phasor_reg;
    b7_phasor_reg <= b6_phasor_reg;
    b8_phasor_reg <= b7_phasor_reg;
  end

  assign layer0_valid  = out_valid && done_pipe_reg[OUT] && (out_group == layer0_group);
  assign layer0_first  = seg_first_pipe_reg[OUT];
  assign layer0_data   = b8_h_reg[WORD_W-1:0];
  assign layer0_phasor = b8_phasor_reg;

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
          phase_reg  <= phase_reg + slope_reg;
          left_reg   <= left_reg - 1'b1;
          if (seg_left_reg == 1) begin
            seg_pos_reg <= {`FI_SC_W{1'b0}};
            if (left_reg - 1'b1 < seg_sc_reg) begin
              seg_left_reg <= left_reg - 1'b1;
            end else begin
              seg_left_reg <= seg_sc_reg;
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
