`include "fi_defs.vh"

module fi_search_psum (
    input  wire         aclk,
    input  wire         aresetn,
    input  wire         flush,
    input  wire         scs,
    input  wire         step_valid,
    input  wire [511:0] step_data,
    input  wire [  7:0] step_live,
    input  wire [  4:0] step_row,
    input  wire         step_first,
    input  wire         step_last,
    input  wire         step_high,
    input  wire [  1:0] step_seg,
    input  wire [  1:0] step_pair,
    input  wire         step_end,
    input  wire         step_buf,
    output wire         sd_valid,
    output wire [  4:0] sd_addr,
    output wire [623:0] sd_data,
    output wire         centre_valid,
    output wire         centre_buf,
    output wire [ 83:0] centre_num
);

  localparam NANT = `FI_NANT;
  localparam NID2 = 3;
  localparam NGROUP = NANT * NID2;
  localparam TERM_W = 11;
  localparam PAIR_W = 12;
  localparam QUAD_W = 13;
  localparam STEP_W = 14;
  localparam PSUM_W = 15;
  localparam SD_W = 16;
  localparam CSUM_W = 16;
  localparam CUT_W = 13;
  localparam Q_W = 12;
  localparam SQ_W = 24;
  localparam NUM_W = 28;
  localparam [CSUM_W-1:0] CSUM_BIAS = 16'd1;

  `include "fi_search_corr_tbl.vh"

  // replica rows of the step for the three N_ID2
  wire [NID2*48-1:0] replica;

  genvar u;
  genvar a;
  genvar i;
  generate
    for (u = 0; u < NID2; u = u + 1) begin : g_rep
      localparam [1:0] U = u;

      wire [47:0] row;

      assign row = srch_replica_row({U, step_row});

      for (i = 0; i < 8; i = i + 1) begin : g_live
        assign replica[u*48+i*6+:6] = step_live[i] ? row[i*6+:6] : 6'd0;
      end
    end
  endgenerate

  // ones to add back for the negative products of each N_ID2
  reg     [NID2*5-1:0] fix_re_reg;
  reg     [NID2*5-1:0] fix_im_reg;
  reg     [NID2*5-1:0] fix_re;
  reg     [NID2*5-1:0] fix_im;
  integer              fu;
  integer              fi;

  always @(*) begin
    for (fu = 0; fu < NID2; fu = fu + 1) begin
      fix_re[fu*5+:5] = 5'd0;
      fix_im[fu*5+:5] = 5'd0;
      for (fi = 0; fi < 8; fi = fi + 1) begin
        fix_re[fu*5+:5] = fix_re[fu*5+:5] + {4'd0, fi_neg(replica[fu*48+fi*6+:3], 1'b0)} +
            {4'd0, fi_neg(replica[fu*48+fi*6+3+:3], 1'b0)};
        fix_im[fu*5+:5] = fix_im[fu*5+:5] + {4'd0, fi_neg(replica[fu*48+fi*6+:3], 1'b0)} +
            {4'd0, fi_neg(replica[fu*48+fi*6+3+:3], 1'b1)};
      end
    end
  end

  always @(posedge aclk) begin
    fix_re_reg <= fix_re;
    fix_im_reg <= fix_im;
  end

  // step control along the pipe
  reg       d_valid_reg;
  reg       d_first_reg;
  reg       d_last_reg;
  reg       d_high_reg;
  reg [1:0] d_seg_reg;
  reg [1:0] d_pair_reg;
  reg       d_end_reg;
  reg       d_buf_reg;
  reg       e_valid_reg;
  reg       e_high_reg;
  reg [1:0] e_seg_reg;
  reg [1:0] e_pair_reg;
  reg       e_end_reg;
  reg       e_buf_reg;

  always @(posedge aclk) begin
    if (!aresetn || flush) begin
      d_valid_reg <= 1'b0;
      e_valid_reg <= 1'b0;
    end else begin
      d_valid_reg <= step_valid;
      e_valid_reg <= d_valid_reg && d_last_reg;
    end
  end

  always @(posedge aclk) begin
    d_first_reg <= step_first;
    d_last_reg  <= step_last;
    d_high_reg  <= step_high;
    d_seg_reg   <= step_seg;
    d_pair_reg  <= step_pair;
    d_end_reg   <= step_end;
    d_buf_reg   <= step_buf;
    e_high_reg  <= d_high_reg;
    e_seg_reg   <= d_seg_reg;
    e_pair_reg  <= d_pair_reg;
    e_end_reg   <= d_end_reg;
    e_buf_reg   <= d_buf_reg;
  end

  wire              pair_done;
  wire [PSUM_W-1:0] block_start;
  wire              seg_done;
  wire [       1:0] last_pair;

  assign last_pair = scs ? 2'd1 : 2'd3;
  assign pair_done = e_valid_reg && e_high_reg;
  assign block_start = d_high_reg ? {PSUM_W{1'b0}} : 15'd4;
  assign seg_done = pair_done && (e_pair_reg == last_pair);

  // partial sums, pair sums and differences, centre sum of every group
  wire [NGROUP*2*Q_W-1:0] centre_q;

  generate
    for (u = 0; u < NID2; u = u + 1) begin : g_nid
      for (a = 0; a < NANT; a = a + 1) begin : g_ant
        localparam G = u * NANT + a;

        wire signed [TERM_W-1:0] term_re     [0:7];
        wire signed [TERM_W-1:0] term_im     [0:7];
        reg signed  [STEP_W-1:0] step_re_reg;
        reg signed  [STEP_W-1:0] step_im_reg;
        reg signed  [PSUM_W-1:0] acc_re_reg;
        reg signed  [PSUM_W-1:0] acc_im_reg;
        reg signed  [PSUM_W-1:0] low_re_reg;
        reg signed  [PSUM_W-1:0] low_im_reg;
        reg signed  [CSUM_W-1:0] csum_re_reg;
        reg signed  [CSUM_W-1:0] csum_im_reg;
        reg         [   Q_W-1:0] cq_re_reg;
        reg         [   Q_W-1:0] cq_im_reg;
        wire signed [STEP_W-1:0] step_re;
        wire signed [STEP_W-1:0] step_im;
        /* verilator lint_off UNUSEDSIGNAL */  // S and D are cut by 8 before the memory
        wire signed [  SD_W-1:0] s_re;
        wire signed [  SD_W-1:0] s_im;
        wire signed [  SD_W-1:0] d_re;
        wire signed [  SD_W-1:0] d_im;
        /* verilator lint_on UNUSEDSIGNAL */
        wire signed [ CUT_W-1:0] cut_s_re;
        wire signed [ CUT_W-1:0] cut_s_im;
        wire signed [ CUT_W-1:0] cut_d_re;
        wire signed [ CUT_W-1:0] cut_d_im;
        wire signed [CSUM_W-1:0] csum_re;
        wire signed [CSUM_W-1:0] csum_im;
        wire        [   Q_W-1:0] cq_re;
        wire        [   Q_W-1:0] cq_im;

        for (i = 0; i < 8; i = i + 1) begin : g_term
          wire [2:0] rep_re;
          wire [2:0] rep_im;
          wire [7:0] smp_re;
          wire [7:0] smp_im;

          assign rep_re = replica[u*48+i*6+:3];
          assign rep_im = replica[u*48+i*6+3+:3];
          assign smp_re = step_data[i*64+a*16+:8];
          assign smp_im = step_data[i*64+a*16+8+:8];
          assign term_re[i] = fi_ones(rep_re, 1'b0, smp_re) + fi_ones(rep_im, 1'b0, smp_im);
          assign term_im[i] = fi_ones(rep_re, 1'b0, smp_im) + fi_ones(rep_im, 1'b1, smp_re);
        end

        always @(posedge aclk) begin
          step_re_reg <= fi_quad(
              term_re[0], term_re[1], term_re[2], term_re[3]
          ) + fi_quad(
              term_re[4], term_re[5], term_re[6], term_re[7]
          );
          step_im_reg <= fi_quad(
              term_im[0], term_im[1], term_im[2], term_im[3]
          ) + fi_quad(
              term_im[4], term_im[5], term_im[6], term_im[7]
          );
        end

        assign step_re = step_re_reg;
        assign step_im = step_im_reg;

        // At 30 kHz a block is two steps. The low block of a pair starts at 4,
        // which rounds both S and D before their cut by 8.
        always @(posedge aclk) begin
          if (d_valid_reg) begin
            acc_re_reg <= (d_first_reg ? block_start : acc_re_reg) + {step_re[STEP_W-1], step_re} +
                {{(PSUM_W - 5) {1'b0}}, fix_re_reg[u*5+:5]};
            acc_im_reg <= (d_first_reg ? block_start : acc_im_reg) + {step_im[STEP_W-1], step_im} +
                {{(PSUM_W - 5) {1'b0}}, fix_im_reg[u*5+:5]};
          end
        end

        assign s_re = low_re_reg + acc_re_reg;
        assign s_im = low_im_reg + acc_im_reg;
        assign d_re = low_re_reg - acc_re_reg;
        assign d_im = low_im_reg - acc_im_reg;
        assign cut_s_re = s_re[SD_W-1:3];
        assign cut_s_im = s_im[SD_W-1:3];
        assign cut_d_re = d_re[SD_W-1:3];
        assign cut_d_im = d_im[SD_W-1:3];

        always @(posedge aclk) begin
          if (e_valid_reg && !e_high_reg) begin
            low_re_reg <= acc_re_reg;
            low_im_reg <= acc_im_reg;
          end
        end

        assign csum_re = ((e_pair_reg == 2'd0) ? CSUM_BIAS : csum_re_reg) + {{(CSUM_W - CUT_W) {cut_s_re[CUT_W-1]}}, cut_s_re};
        assign csum_im = ((e_pair_reg == 2'd0) ? CSUM_BIAS : csum_im_reg) + {{(CSUM_W - CUT_W) {cut_s_im[CUT_W-1]}}, cut_s_im};

        // h = 4 has no rotation, Q = sat12(floor((256 sum S + 2^8) / 2^9)),
        // with the rounding one carried in the sum from its first pair
        wire signed [CSUM_W-1:0] cround_re;
        wire signed [CSUM_W-1:0] cround_im;

        assign cround_re = csum_re >>> 1;
        assign cround_im = csum_im >>> 1;

        fi_search_sat #(
            .IN_W (CSUM_W),
            .OUT_W(Q_W)
        ) u_sat_re (
            .in_data (cround_re),
            .out_data(cq_re)
        );

        fi_search_sat #(
            .IN_W (CSUM_W),
            .OUT_W(Q_W)
        ) u_sat_im (
            .in_data (cround_im),
            .out_data(cq_im)
        );

        always @(posedge aclk) begin
          if (pair_done) begin
            csum_re_reg <= csum_re;
            csum_im_reg <= csum_im;
          end
          if (seg_done) begin
            cq_re_reg <= cq_re[Q_W-1] ? {Q_W{1'b0}} - cq_re : cq_re;
            cq_im_reg <= cq_im[Q_W-1] ? {Q_W{1'b0}} - cq_im : cq_im;
          end
        end

        assign sd_data[G*52+:52] = {cut_d_im, cut_d_re, cut_s_im, cut_s_re};
        assign centre_q[G*2*Q_W+:2*Q_W] = {cq_im_reg, cq_re_reg};
      end
    end
  endgenerate

  // a replica product q x as (|q| x) in one's complement when it is
  // negative; the missing ones are added once per step from fix_re and fix_im
  function fi_neg;
    input [2:0] rep;
    input flip;
    begin
      fi_neg = (rep != 3'b000) && (rep[2] ^ flip);
    end
  endfunction

  function signed [TERM_W-2:0] fi_ones;
    input [2:0] rep;
    input flip;
    input [7:0] smp;
    reg [TERM_W-2:0] value;
    begin
      case (rep)
        3'b001, 3'b111: value = {{(TERM_W - 9) {smp[7]}}, smp};
        3'b010, 3'b110: value = {{(TERM_W - 10) {smp[7]}}, smp, 1'b0};
        default: value = {(TERM_W - 1) {1'b0}};
      endcase
      fi_ones = value ^ {(TERM_W - 1) {fi_neg(rep, flip)}};
    end
  endfunction

  function signed [QUAD_W-1:0] fi_quad;
    input signed [TERM_W-1:0] t0;
    input signed [TERM_W-1:0] t1;
    input signed [TERM_W-1:0] t2;
    input signed [TERM_W-1:0] t3;
    reg signed [PAIR_W-1:0] lo;
    reg signed [PAIR_W-1:0] hi;
    begin
      lo      = t0 + t1;
      hi      = t2 + t3;
      fi_quad = lo + hi;
    end
  endfunction

  // centre magnitudes, two groups a cycle over six cycles
  reg                   cq_valid_reg;
  reg                   cq_first_reg;
  reg                   cq_end_reg;
  reg                   cq_buf_reg;
  reg  [           2:0] cq_step_reg;
  reg                   sq_valid_reg;
  reg  [           1:0] sq_nid_reg;
  reg                   sq_clear_reg;
  reg                   sq_end_reg;
  reg  [    4*SQ_W-1:0] sq_reg;
  reg                   sum_valid_reg;
  reg  [           1:0] sum_nid_reg;
  reg                   sum_clear_reg;
  reg                   sum_end_reg;
  reg  [      SQ_W+1:0] sum_reg;
  reg  [NID2*NUM_W-1:0] num_reg;
  reg                   done_reg;
  reg                   done_buf_reg;
  reg                   sq_buf_reg;
  reg                   sum_buf_reg;

  wire [     4*Q_W-1:0] pick;

  assign pick = centre_q[cq_step_reg*4*Q_W+:4*Q_W];

  always @(posedge aclk) begin
    if (!aresetn || flush) begin
      cq_valid_reg  <= 1'b0;
      cq_step_reg   <= 3'd0;
      sq_valid_reg  <= 1'b0;
      sum_valid_reg <= 1'b0;
      done_reg      <= 1'b0;
    end else begin
      if (seg_done) begin
        cq_valid_reg <= 1'b1;
        cq_step_reg  <= 3'd0;
      end else if (cq_valid_reg) begin
        cq_step_reg <= cq_step_reg + 1'b1;
        if (cq_step_reg == 3'd5) begin
          cq_valid_reg <= 1'b0;
        end
      end
      sq_valid_reg  <= cq_valid_reg;
      sum_valid_reg <= sq_valid_reg;
      done_reg      <= sum_valid_reg && sum_end_reg;
    end
  end

  integer n;
  always @(posedge aclk) begin
    if (seg_done) begin
      cq_first_reg <= e_seg_reg == 2'd0;
      cq_end_reg   <= e_end_reg;
      cq_buf_reg   <= e_buf_reg;
    end
    for (n = 0; n < 4; n = n + 1) begin
      sq_reg[n*SQ_W+:SQ_W] <= fi_square(pick[n*Q_W+:Q_W]);
    end
    sq_nid_reg <= cq_step_reg[2:1];
    sq_clear_reg <= cq_first_reg && !cq_step_reg[0];
    sq_end_reg <= cq_end_reg && (cq_step_reg == 3'd5);
    sq_buf_reg <= cq_buf_reg;
    sum_reg       <= ({2'b00, sq_reg[0+:SQ_W]} + {2'b00, sq_reg[SQ_W+:SQ_W]}) +
        ({2'b00, sq_reg[2*SQ_W+:SQ_W]} + {2'b00, sq_reg[3*SQ_W+:SQ_W]});
    sum_nid_reg <= sq_nid_reg;
    sum_clear_reg <= sq_clear_reg;
    sum_end_reg <= sq_end_reg;
    sum_buf_reg <= sq_buf_reg;
    if (sum_valid_reg) begin
      for (n = 0; n < NID2; n = n + 1) begin
        if (sum_nid_reg == n[1:0]) begin
          num_reg[n*NUM_W+:NUM_W] <= (sum_clear_reg ? {NUM_W{1'b0}} : num_reg[n*NUM_W+:NUM_W]) +
              {{(NUM_W - SQ_W - 2) {1'b0}}, sum_reg};
        end
      end
    end
    done_buf_reg <= sum_buf_reg;
  end

  function [SQ_W-1:0] fi_square;
    input [Q_W-1:0] value;
    begin
      fi_square = value * value;
    end
  endfunction

  assign sd_valid     = pair_done;
  assign sd_addr      = {e_buf_reg, e_seg_reg, e_pair_reg};
  assign centre_valid = done_reg;
  assign centre_buf   = done_buf_reg;
  assign centre_num   = num_reg;

endmodule
