module fi_ssb_sss (
    input  wire        aclk,
    input  wire        aresetn,
    input  wire        flush,
    input  wire        start,
    input  wire [ 1:0] nid2,
    input  wire        known,
    input  wire [ 8:0] known_nid1,
    input  wire        step,
    input  wire [18:0] z_re,
    input  wire [18:0] z_im,
    output wire        done,
    output wire [ 8:0] best_nid1,
    output wire [39:0] best_metric
);

  localparam SEQ_LEN = 127;
  localparam NLANE = 16;
  localparam Z_W = 19;
  localparam ACC_W = 26;
  localparam CS_W = 20;
  localparam METRIC_W = 40;
  localparam [6:0] LAST_STEP = 7'd126;
  localparam [2:0] LAST_PASS = 3'd6;
  localparam [1:0] LAST_GROUP = 2'd2;
  localparam [3:0] LAST_LANE = 4'd15;

  `include "fi_ssb_sss_tbl.vh"

  // pass of 16 lanes: group q sets m0 = 15q + 5 N_ID2, pass r sets m1 = 16r + lane
  reg  [SEQ_LEN-1:0] x0_reg;
  reg  [SEQ_LEN-1:0] x1_reg;
  reg  [        1:0] group_reg;
  reg  [        2:0] pass_reg;
  reg  [        6:0] step_reg;
  reg                active_reg;
  reg                last_pass_reg;
  reg                known_reg;
  reg  [        3:0] known_lane_reg;
  reg  [        1:0] nid2_reg;

  wire [        1:0] start_group;
  wire [        6:0] start_m1;
  wire [        1:0] next_group;
  wire [        2:0] next_pass;
  wire               pass_end;

  assign start_group = !known ? 2'd0 : (known_nid1 >= 9'd224) ? 2'd2 : (known_nid1 >= 9'd112) ? 2'd1 : 2'd0;
  assign start_m1 = known_nid1[6:0] - fi_group_base(start_group);
  assign next_group = (pass_reg == LAST_PASS) ? group_reg + 1'b1 : group_reg;
  assign next_pass = (pass_reg == LAST_PASS) ? 3'd0 : pass_reg + 1'b1;
  assign pass_end = active_reg && step && (step_reg == LAST_STEP);

  always @(posedge aclk) begin
    if (!aresetn || flush) begin
      active_reg     <= 1'b0;
      group_reg      <= 2'd0;
      pass_reg       <= 3'd0;
      step_reg       <= 7'd0;
      last_pass_reg  <= 1'b0;
      known_reg      <= 1'b0;
      known_lane_reg <= 4'd0;
      nid2_reg       <= 2'd0;
    end else if (start) begin
      active_reg     <= 1'b1;
      group_reg      <= start_group;
      pass_reg       <= known ? start_m1[6:4] : 3'd0;
      step_reg       <= 7'd0;
      last_pass_reg  <= known;
      known_reg      <= known;
      known_lane_reg <= start_m1[3:0];
      nid2_reg       <= nid2;
    end else if (active_reg && step) begin
      step_reg <= (step_reg == LAST_STEP) ? 7'd0 : step_reg + 1'b1;
      if (pass_end) begin
        group_reg     <= next_group;
        pass_reg      <= next_pass;
        last_pass_reg <= (next_group == LAST_GROUP) && (next_pass == LAST_PASS);
        if (last_pass_reg) begin
          active_reg <= 1'b0;
        end
      end
    end
  end

  // 112 q modulo 128
  function [6:0] fi_group_base;
    input [1:0] group;
    begin
      case (group)
        2'd1: fi_group_base = 7'd112;
        2'd2: fi_group_base = 7'd96;
        default: fi_group_base = 7'd0;
      endcase
    end
  endfunction

  // sequence registers rotate one place a step
  wire [2:0] x1_sel;

  assign x1_sel = !start ? next_pass : known ? start_m1[6:4] : 3'd0;

  always @(posedge aclk) begin
    if (start || pass_end) begin
      x0_reg <= ssb_x0_start(fi_x0_sel(start ? start_group : next_group, start ? nid2 : nid2_reg));
      x1_reg <= ssb_x1_start(x1_sel);
    end else if (active_reg && step) begin
      x0_reg <= {x0_reg[0], x0_reg[SEQ_LEN-1:1]};
      x1_reg <= {x1_reg[0], x1_reg[SEQ_LEN-1:1]};
    end
  end

  function [3:0] fi_x0_sel;
    input [1:0] group;
    input [1:0] id2;
    begin
      fi_x0_sel = {2'd0, group} * 4'd3 + {2'd0, id2};
    end
  endfunction

  // lanes
  reg [NLANE*ACC_W-1:0] acc_reg;
  reg [NLANE*ACC_W-1:0] acc_im_reg;

  genvar l;
  generate
    for (l = 0; l < NLANE; l = l + 1) begin : g_lane
      wire                  negate;
      wire signed [Z_W-1:0] term_re;
      wire signed [Z_W-1:0] term_im;

      assign negate  = x0_reg[0] ^ x1_reg[l];
      assign term_re = negate ? -$signed(z_re) : $signed(z_re);
      assign term_im = negate ? -$signed(z_im) : $signed(z_im);

      always @(posedge aclk) begin
        if (active_reg && step) begin
          if (step_reg == 7'd0) begin
            acc_reg[l*ACC_W+:ACC_W]    <= {{(ACC_W - Z_W) {term_re[Z_W-1]}}, term_re};
            acc_im_reg[l*ACC_W+:ACC_W] <= {{(ACC_W - Z_W) {term_im[Z_W-1]}}, term_im};
          end else begin
            acc_reg[l*ACC_W+:ACC_W] <= acc_reg[l*ACC_W+:ACC_W] + {{(ACC_W - Z_W) {term_re[Z_W-1]}}, term_re};
            acc_im_reg[l*ACC_W+:ACC_W] <= acc_im_reg[l*ACC_W+:ACC_W] +
                {{(ACC_W - Z_W) {term_im[Z_W-1]}}, term_im};
          end
        end
      end
    end
  endgenerate

  // lane metrics, one a cycle, after each pass
  reg  [NLANE*ACC_W-1:0] held_re_reg;
  reg  [NLANE*ACC_W-1:0] held_im_reg;
  reg                    eval_reg;
  reg                    held_load_reg;
  reg  [            3:0] lane_reg;
  reg  [            8:0] base_reg;
  reg                    eval_last_reg;
  reg                    eval_known_reg;
  reg  [            3:0] eval_known_lane_reg;
  reg  [            2:0] sq_valid_reg;
  reg  [       CS_W-1:0] cs_re_reg;
  reg  [       CS_W-1:0] cs_im_reg;
  reg  [            8:0] cand_reg            [0:2];
  reg  [            2:0] cand_ok_reg;
  reg  [            2:0] cand_last_reg;
  reg  [     2*CS_W-1:0] sq_re_reg;
  reg  [     2*CS_W-1:0] sq_im_reg;
  reg  [   METRIC_W-1:0] metric_reg;
  reg  [   METRIC_W-1:0] best_metric_reg;
  reg  [            8:0] best_nid1_reg;
  reg                    have_best_reg;
  reg                    done_reg;

  /* verilator lint_off UNUSEDSIGNAL */  // the shift by six drops the low bits
  wire [      ACC_W-1:0] sel_re;
  wire [      ACC_W-1:0] sel_im;
  /* verilator lint_on UNUSEDSIGNAL */

  assign sel_re = fi_lane(held_re_reg, lane_reg);
  assign sel_im = fi_lane(held_im_reg, lane_reg);

  function [ACC_W-1:0] fi_lane;
    input [NLANE*ACC_W-1:0] lanes;
    input [3:0] index;
    integer j;
    begin
      fi_lane = {ACC_W{1'b0}};
      for (j = 0; j < NLANE; j = j + 1) begin
        if (index == j[3:0]) begin
          fi_lane = lanes[j*ACC_W+:ACC_W];
        end
      end
    end
  endfunction

  always @(posedge aclk) begin
    if (!aresetn || flush) begin
      eval_reg      <= 1'b0;
      held_load_reg <= 1'b0;
      lane_reg      <= 4'd0;
      sq_valid_reg  <= 3'd0;
      have_best_reg <= 1'b0;
      done_reg      <= 1'b0;
    end else begin
      done_reg     <= 1'b0;
      sq_valid_reg <= {sq_valid_reg[1:0], eval_reg};
      if (start) begin
        have_best_reg <= 1'b0;
      end
      held_load_reg <= pass_end;
      if (held_load_reg) begin
        eval_reg <= 1'b1;
        lane_reg <= 4'd0;
      end else if (eval_reg) begin
        lane_reg <= lane_reg + 1'b1;
        if (lane_reg == LAST_LANE) begin
          eval_reg <= 1'b0;
        end
      end
      if (sq_valid_reg[2] && cand_ok_reg[2]) begin
        if (!have_best_reg || (metric_reg > best_metric_reg)) begin
          have_best_reg <= 1'b1;
        end
      end
      if (sq_valid_reg[2] && cand_last_reg[2]) begin
        done_reg <= 1'b1;
      end
    end
  end

  // the lanes take their last term in the pass_end cycle, so they are held
  // one cycle later
  always @(posedge aclk) begin
    if (held_load_reg) begin
      held_re_reg <= acc_reg;
      held_im_reg <= acc_im_reg;
    end
    if (pass_end) begin
      base_reg            <= fi_base(group_reg, pass_reg);
      eval_last_reg       <= last_pass_reg;
      eval_known_reg      <= known_reg;
      eval_known_lane_reg <= known_lane_reg;
    end
    cs_re_reg <= sel_re[ACC_W-1:ACC_W-CS_W];
    cs_im_reg <= sel_im[ACC_W-1:ACC_W-CS_W];
    cand_reg[0] <= base_reg + {5'd0, lane_reg};
    cand_ok_reg[0] <= !eval_known_reg || (lane_reg == eval_known_lane_reg);
    cand_last_reg[0] <= eval_last_reg && (lane_reg == LAST_LANE);
    cand_reg[1] <= cand_reg[0];
    cand_reg[2] <= cand_reg[1];
    cand_ok_reg[2:1] <= cand_ok_reg[1:0];
    cand_last_reg[2:1] <= cand_last_reg[1:0];
    sq_re_reg <= $signed(cs_re_reg) * $signed(cs_re_reg);
    sq_im_reg <= $signed(cs_im_reg) * $signed(cs_im_reg);
    metric_reg <= sq_re_reg + sq_im_reg;
    if (sq_valid_reg[2] && cand_ok_reg[2] && (!have_best_reg || (metric_reg > best_metric_reg))) begin
      best_metric_reg <= metric_reg;
      best_nid1_reg   <= cand_reg[2];
    end
  end

  function [8:0] fi_base;
    input [1:0] group;
    input [2:0] pass;
    begin
      case (group)
        2'd1: fi_base = 9'd112 + {2'd0, pass, 4'd0};
        2'd2: fi_base = 9'd224 + {2'd0, pass, 4'd0};
        default: fi_base = {2'd0, pass, 4'd0};
      endcase
    end
  endfunction

  assign done        = done_reg;
  assign best_nid1   = best_nid1_reg;
  assign best_metric = best_metric_reg;

endmodule
