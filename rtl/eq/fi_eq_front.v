`include "fi_eq_fields.vh"

module fi_eq_front (
    input  wire                    aclk,
    input  wire                    aresetn,
    input  wire                    in_valid,
    output wire                    in_ready,
    input  wire [           127:0] in_y,
    input  wire [           511:0] in_h,
    input  wire [            23:0] in_hexp,
    input  wire [            19:0] in_yshift,
    input  wire [             5:0] in_yexp,
    input  wire [             2:0] in_rank,
    input  wire                    in_zf,
    input  wire                    in_pair,
    input  wire                    in_fail,
    input  wire                    in_bstart,
    input  wire [            23:0] in_tags,
    output wire                    tok_valid,
    output wire [ `FI_EQTOK_W-1:0] tok_data,
    output wire                    side_valid,
    output wire [`FI_EQSIDE_W-1:0] side_data
);

  localparam MANT_W = 16;
  localparam CPLX_W = 32;
  localparam EXP_W = 12;
  localparam HE_W = 8;
  localparam H_W = 16 * CPLX_W;
  localparam [EXP_W-1:0] MAX_SHIFT = 12'd16;

  // kinds of solve issued for an accepted element
  localparam [2:0] KIND_NONE = 3'd0;
  localparam [2:0] KIND_CUR = 3'd1;
  localparam [2:0] KIND_PAIR = 3'd2;
  localparam [2:0] KIND_HELD = 3'd3;
  localparam [2:0] KIND_HELD_CUR = 3'd4;

  // tag fields: sc [11:0], symbol [15:12], tag [19:16], clip, failed, last of symbol, last of job
  wire sym_last;

  assign sym_last = in_tags[`FI_EQT_SYM_LAST];

  // pairing decision at the input
  reg        held_reg;
  reg  [1:0] block_reg;
  reg  [2:0] kind;
  reg        held_next;
  wire       accept;
  wire       pairing;
  wire       four_layer;

  assign in_ready   = (block_reg == 2'd0);
  assign accept     = in_valid && in_ready;
  assign pairing    = in_pair && !in_fail;
  assign four_layer = (in_rank > 3'd2);

  always @(*) begin
    kind      = KIND_CUR;
    held_next = held_reg;
    if (pairing) begin
      if (!held_reg) begin
        if (sym_last) begin
          kind = KIND_CUR;
        end else begin
          kind      = KIND_NONE;
          held_next = 1'b1;
        end
      end else if (in_bstart) begin
        if (sym_last) begin
          kind      = KIND_HELD_CUR;
          held_next = 1'b0;
        end else begin
          kind = KIND_HELD;
        end
      end else begin
        kind      = KIND_PAIR;
        held_next = 1'b0;
      end
    end
  end

  // A 4x4 solve holds the solver for two cycles, so an element that starts
  // one blocks the next cycle. An element that also releases the held one
  // starts two solves two cycles apart and blocks three cycles.
  always @(posedge aclk) begin
    if (!aresetn) begin
      held_reg  <= 1'b0;
      block_reg <= 2'd0;
    end else begin
      if (accept) begin
        held_reg <= held_next;
      end
      if (accept && (kind == KIND_HELD_CUR)) begin
        block_reg <= 2'd3;
      end else if (accept && (kind == KIND_PAIR || (four_layer && kind != KIND_NONE))) begin
        block_reg <= 2'd1;
      end else if (block_reg != 2'd0) begin
        block_reg <= block_reg - 2'd1;
      end
    end
  end

  // stage 1: accepted element
  reg           valid_1_reg;
  reg [    2:0] kind_1_reg;
  reg [  127:0] y_1_reg;
  reg [H_W-1:0] h_1_reg;
  reg [   23:0] hexp_1_reg;
  reg [   19:0] yshift_1_reg;
  reg [    5:0] yexp_1_reg;
  reg [    2:0] rank_1_reg;
  reg           zf_1_reg;
  reg           fail_1_reg;
  reg           bstart_1_reg;
  reg [   23:0] tags_1_reg;

  always @(posedge aclk) begin
    kind_1_reg   <= kind;
    y_1_reg      <= in_y;
    h_1_reg      <= in_h;
    hexp_1_reg   <= in_hexp;
    yshift_1_reg <= in_yshift;
    yexp_1_reg   <= in_yexp;
    rank_1_reg   <= in_rank;
    zf_1_reg     <= in_zf;
    fail_1_reg   <= in_fail;
    bstart_1_reg <= in_bstart && !in_fail;
    tags_1_reg   <= in_tags;
  end

  // stage 2: channel exponent and shifts
  reg                    valid_2_reg;
  reg        [      2:0] kind_2_reg;
  reg        [    127:0] y_2_reg;
  reg        [  H_W-1:0] h_2_reg;
  reg        [  4*5-1:0] hshift_2_reg;
  reg        [      3:0] active_2_reg;
  reg signed [ HE_W-1:0] hexp_2_reg;
  reg        [     19:0] yshift_2_reg;
  reg        [      5:0] yexp_2_reg;
  reg        [      2:0] rank_2_reg;
  reg                    zf_2_reg;
  reg                    fail_2_reg;
  reg                    bstart_2_reg;
  reg        [     23:0] tags_2_reg;

  reg signed [EXP_W-1:0] layer_exp    [0:3];
  reg signed [EXP_W-1:0] exp_max;
  reg        [      3:0] active;
  reg        [EXP_W-1:0] gap          [0:3];


  always @(*) begin : layer_exp_loop
    integer l;
    for (l = 0; l < 4; l = l + 1) begin
      layer_exp[l] = {{(EXP_W - 6) {hexp_1_reg[l*6+5]}}, hexp_1_reg[l*6+:6]};
      active[l]    = (rank_1_reg > l[2:0]);
    end
    exp_max = layer_exp[0];
    for (l = 1; l < 4; l = l + 1) begin
      if (active[l] && (layer_exp[l] > exp_max)) begin
        exp_max = layer_exp[l];
      end
    end
    for (l = 0; l < 4; l = l + 1) begin
      gap[l] = exp_max - layer_exp[l];
    end
  end

  always @(posedge aclk) begin : kind_loop
    integer l;
    kind_2_reg   <= kind_1_reg;
    y_2_reg      <= y_1_reg;
    h_2_reg      <= h_1_reg;
    active_2_reg <= active;
    hexp_2_reg   <= exp_max[HE_W-1:0];
    for (l = 0; l < 4; l = l + 1) begin
      hshift_2_reg[l*5+:5] <= (gap[l] > MAX_SHIFT) ? 5'd16 : gap[l][4:0];
    end
    yshift_2_reg <= yshift_1_reg;
    yexp_2_reg   <= yexp_1_reg;
    rank_2_reg   <= rank_1_reg;
    zf_2_reg     <= zf_1_reg;
    fail_2_reg   <= fail_1_reg;
    bstart_2_reg <= bstart_1_reg;
    tags_2_reg   <= tags_1_reg;
  end

  // stage 3: aligned y and H
  function automatic [MANT_W-1:0] round_shift;
    input [MANT_W-1:0] value;
    input [4:0] amount;
    /* verilator lint_off UNUSEDSIGNAL */  // a rounded right shift always fits 16 bits
    reg signed [MANT_W:0] wide;
    /* verilator lint_on UNUSEDSIGNAL */
    begin
      if (amount == 5'd0) begin
        round_shift = value;
      end else begin
        wide = ($signed({value[MANT_W-1], value}) + (17'sd1 <<< (amount - 5'd1))) >>> amount;
        round_shift = wide[MANT_W-1:0];
      end
    end
  endfunction

  reg                   valid_3_reg;
  reg        [     2:0] kind_3_reg;
  reg        [   127:0] y_3_reg;
  reg        [ H_W-1:0] h_3_reg;
  reg signed [HE_W-1:0] hexp_3_reg;
  reg        [     5:0] yexp_3_reg;
  reg        [     2:0] rank_3_reg;
  reg                   zf_3_reg;
  reg                   fail_3_reg;
  reg                   bstart_3_reg;
  reg        [    23:0] tags_3_reg;


  always @(posedge aclk) begin : y_loop
    integer a;
    integer l;
    for (a = 0; a < 4; a = a + 1) begin
      y_3_reg[a*CPLX_W+:MANT_W] <= round_shift(y_2_reg[a*CPLX_W+:MANT_W], yshift_2_reg[a*5+:5]);
      y_3_reg[a*CPLX_W+MANT_W+:MANT_W] <= round_shift(
          y_2_reg[a*CPLX_W+MANT_W+:MANT_W], yshift_2_reg[a*5+:5]
      );
    end
    for (l = 0; l < 4; l = l + 1) begin
      for (a = 0; a < 4; a = a + 1) begin
        if (active_2_reg[l]) begin
          h_3_reg[(l*4+a)*CPLX_W+:MANT_W] <= round_shift(
              h_2_reg[(l*4+a)*CPLX_W+:MANT_W], hshift_2_reg[l*5+:5]
          );
          h_3_reg[(l*4+a)*CPLX_W+MANT_W+:MANT_W] <= round_shift(
              h_2_reg[(l*4+a)*CPLX_W+MANT_W+:MANT_W], hshift_2_reg[l*5+:5]
          );
        end else begin
          h_3_reg[(l*4+a)*CPLX_W+:CPLX_W] <= {CPLX_W{1'b0}};
        end
      end
    end
    kind_3_reg   <= kind_2_reg;
    hexp_3_reg   <= hexp_2_reg;
    yexp_3_reg   <= yexp_2_reg;
    rank_3_reg   <= rank_2_reg;
    zf_3_reg     <= zf_2_reg;
    fail_3_reg   <= fail_2_reg;
    bstart_3_reg <= bstart_2_reg;
    tags_3_reg   <= tags_2_reg;
  end

  // every element goes to the side queue
  assign side_valid = valid_3_reg;
  assign side_data = {
    tags_3_reg, hexp_3_reg, {(HE_W - 6) {yexp_3_reg[5]}}, yexp_3_reg, h_3_reg, y_3_reg
  };

  // stage 4: solves, with the held element of a pair
  reg         [        H_W-1:0] hold_h_reg;
  reg signed  [       HE_W-1:0] hold_exp_reg;
  reg                           hold_bstart_reg;

  reg                           tok_valid_reg;
  reg         [`FI_EQTOK_W-1:0] tok_reg;
  reg                           pend_wait_reg;
  reg                           pend_valid_reg;
  reg         [`FI_EQTOK_W-1:0] pend_reg;

  wire        [            4:0] pair_shift_held;
  wire        [            4:0] pair_shift_cur;
  wire signed [       HE_W-1:0] pair_exp;
  reg         [        H_W-1:0] pair_h;
  wire        [            5:0] meta_single;
  wire        [            5:0] meta_pair;
  wire        [`FI_EQTOK_W-1:0] tok_cur;
  wire        [`FI_EQTOK_W-1:0] tok_held;
  wire        [`FI_EQTOK_W-1:0] tok_pair;

  assign pair_exp = (hold_exp_reg > hexp_3_reg) ? hold_exp_reg : hexp_3_reg;
  assign pair_shift_held = ((pair_exp - hold_exp_reg) > 8'sd16) ? 5'd16 : pair_exp[4:0] - hold_exp_reg[4:0];
  assign pair_shift_cur = ((pair_exp - hexp_3_reg) > 8'sd16) ? 5'd16 : pair_exp[4:0] - hexp_3_reg[4:0];

  function automatic [MANT_W-1:0] mean_round;
    input [MANT_W-1:0] first;
    input [MANT_W-1:0] second;
    /* verilator lint_off UNUSEDSIGNAL */  // the mean of two 16-bit values fits 16 bits
    reg signed [MANT_W+1:0] total;
    /* verilator lint_on UNUSEDSIGNAL */
    begin
      total = $signed({{2{first[MANT_W-1]}}, first}) + $signed({{2{second[MANT_W-1]}}, second}) +
          18'sd1;
      mean_round = total[MANT_W:1];
    end
  endfunction

  always @(*) begin : pair_h_loop
    integer a;
    for (a = 0; a < 32; a = a + 1) begin
      pair_h[a*MANT_W+:MANT_W] = mean_round(
        round_shift(
          hold_h_reg[a*MANT_W+:MANT_W], pair_shift_held
        ),
        round_shift(
          h_3_reg[a*MANT_W+:MANT_W], pair_shift_cur)
      );
    end
  end

  assign meta_single = {1'b0, fail_3_reg, zf_3_reg, rank_3_reg};
  assign meta_pair = {1'b1, fail_3_reg, zf_3_reg, rank_3_reg};
  assign tok_cur = {
    meta_single, bstart_3_reg, {(EXP_W - HE_W) {hexp_3_reg[HE_W-1]}}, hexp_3_reg, h_3_reg
  };
  assign tok_held = {
    meta_single, hold_bstart_reg, {(EXP_W - HE_W) {hold_exp_reg[HE_W-1]}}, hold_exp_reg, hold_h_reg
  };
  assign tok_pair = {
    meta_pair, hold_bstart_reg, {(EXP_W - HE_W) {pair_exp[HE_W-1]}}, pair_exp, pair_h
  };

  always @(posedge aclk) begin
    if (valid_3_reg && (kind_3_reg == KIND_NONE || kind_3_reg == KIND_HELD)) begin
      hold_h_reg      <= h_3_reg;
      hold_exp_reg    <= hexp_3_reg;
      hold_bstart_reg <= bstart_3_reg;
    end
    if (pend_valid_reg) begin
      tok_reg <= pend_reg;
    end else begin
      case (kind_3_reg)
        KIND_PAIR: tok_reg <= tok_pair;
        KIND_HELD: tok_reg <= tok_held;
        KIND_HELD_CUR: tok_reg <= tok_held;
        default: tok_reg <= tok_cur;
      endcase
    end
    if (valid_3_reg && (kind_3_reg == KIND_HELD_CUR)) begin
      pend_reg <= tok_cur;
    end
  end

  always @(posedge aclk) begin
    if (!aresetn) begin
      valid_1_reg    <= 1'b0;
      valid_2_reg    <= 1'b0;
      valid_3_reg    <= 1'b0;
      tok_valid_reg  <= 1'b0;
      pend_wait_reg  <= 1'b0;
      pend_valid_reg <= 1'b0;
    end else begin
      valid_1_reg    <= accept;
      valid_2_reg    <= valid_1_reg;
      valid_3_reg    <= valid_2_reg;
      tok_valid_reg  <= pend_valid_reg || (valid_3_reg && (kind_3_reg != KIND_NONE));
      pend_wait_reg  <= valid_3_reg && (kind_3_reg == KIND_HELD_CUR);
      pend_valid_reg <= pend_wait_reg;
    end
  end

  assign tok_valid = tok_valid_reg;
  assign tok_data  = tok_reg;

endmodule
