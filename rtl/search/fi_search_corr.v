`include "fi_defs.vh"

module fi_search_corr (
    input  wire                 aclk,
    input  wire                 aresetn,
    input  wire                 flush,
    input  wire                 scs,
    input  wire                 in_valid,
    input  wire [         63:0] in_data,
    input  wire [         16:0] in_energy,
    input  wire [`FI_IDX_W-1:0] in_tag,
    input  wire                 job_mark,
    output wire                 job_start,
    output wire                 overrun,
    output wire                 cand_valid,
    output wire                 cand_mark,
    output wire [`FI_IDX_W-1:0] cand_tag,
    output wire [         25:0] cand_energy,
    input  wire [          4:0] num_sel,
    output wire [         39:0] num_out
);

  localparam NANT = `FI_NANT;
  localparam NID2 = 3;
  localparam NHYP = `FI_NHYP;
  localparam NBANK = 8;
  localparam SAMPLE_W = 8;
  localparam WORD_W = 2 * SAMPLE_W * NANT;
  localparam BANK_DEPTH = 32;
  localparam BANK_ADDR_W = 5;
  localparam PTR_W = 8;
  localparam FILL_W = 9;
  localparam ENERGY_W = 26;
  localparam TERM_W = 11;
  localparam PAIR_W = 12;
  localparam QUAD_W = 13;
  localparam PSUM_W = 14;
  localparam ROT_W = 9;
  localparam ROT_TERM_W = 19;
  localparam SEG_ACC_W = 22;
  localparam SEG_W = 18;
  localparam SQ_W = 35;
  localparam signed [SEG_ACC_W-1:0] ROUND_BIAS = 22'sd8;
  localparam NUM_W = 40;
  localparam NGROUP = NANT * NID2;
  localparam NCAND = NID2 * NHYP;
  localparam [4:0] LAST_SUB = 5'd31;
  localparam [2:0] LAST_IN_SEG = 3'd7;

  `include "fi_search_corr_tbl.vh"

  // pending sample and job control
  reg                  pend_valid_reg;
  reg  [   WORD_W-1:0] pend_data_reg;
  reg  [         16:0] pend_energy_reg;
  reg  [`FI_IDX_W-1:0] pend_tag_reg;
  reg                  job_active_reg;
  reg  [          4:0] sub_reg;
  reg  [    PTR_W-1:0] wptr_reg;
  reg  [    PTR_W-1:0] end_reg;
  reg  [   FILL_W-1:0] fill_reg;
  reg  [   FILL_W-1:0] job_fill_reg;
  reg  [ ENERGY_W-1:0] energy_reg;
  reg  [ ENERGY_W-1:0] job_energy_reg;
  reg  [ ENERGY_W-1:0] evict_reg;
  reg  [`FI_IDX_W-1:0] job_tag_reg;
  reg                  job_mark_reg;
  reg                  restart_reg;
  reg                  pend_restart_reg;
  reg                  overrun_reg;

  wire                 last_read;
  wire                 start;
  wire                 arrive_blocked;
  wire [   FILL_W-1:0] fill_inc;
  wire [ ENERGY_W-1:0] energy_next;

  assign last_read = job_active_reg && (sub_reg == LAST_SUB);
  assign start = pend_valid_reg && (!job_active_reg || last_read);
  assign arrive_blocked = in_valid && pend_valid_reg && !start;
  assign fill_inc = fill_reg[FILL_W-1] ? fill_reg : fill_reg + 1'b1;
  assign energy_next = energy_reg + {{(ENERGY_W - 17) {1'b0}}, pend_energy_reg} - evict_reg;

  always @(posedge aclk) begin
    if (!aresetn || flush) begin
      pend_valid_reg   <= 1'b0;
      job_active_reg   <= 1'b0;
      sub_reg          <= 5'd0;
      wptr_reg         <= {PTR_W{1'b0}};
      end_reg          <= {PTR_W{1'b0}};
      fill_reg         <= {FILL_W{1'b0}};
      job_fill_reg     <= {FILL_W{1'b0}};
      energy_reg       <= {ENERGY_W{1'b0}};
      job_energy_reg   <= {ENERGY_W{1'b0}};
      job_tag_reg      <= {`FI_IDX_W{1'b0}};
      job_mark_reg     <= 1'b0;
      restart_reg      <= 1'b0;
      pend_restart_reg <= 1'b0;
      overrun_reg      <= 1'b0;
    end else begin
      overrun_reg <= arrive_blocked;

      // the first sample queued after a dropped one starts a new history
      if (start || !pend_valid_reg) begin
        pend_valid_reg <= in_valid;
        if (in_valid) begin
          pend_restart_reg <= restart_reg;
          restart_reg      <= 1'b0;
        end
      end
      if (arrive_blocked) begin
        restart_reg <= 1'b1;
      end

      if (job_active_reg) begin
        sub_reg <= sub_reg + 1'b1;
        if (last_read && !start) begin
          job_active_reg <= 1'b0;
        end
      end

      if (start) begin
        job_active_reg <= 1'b1;
        sub_reg        <= 5'd0;
        wptr_reg       <= wptr_reg + 1'b1;
        end_reg        <= wptr_reg;
        job_tag_reg    <= pend_tag_reg;
        job_mark_reg   <= job_mark;
        if (pend_restart_reg) begin
          fill_reg       <= {{(FILL_W - 1) {1'b0}}, 1'b1};
          job_fill_reg   <= {{(FILL_W - 1) {1'b0}}, 1'b1};
          energy_reg     <= {{(ENERGY_W - 17) {1'b0}}, pend_energy_reg};
          job_energy_reg <= {{(ENERGY_W - 17) {1'b0}}, pend_energy_reg};
        end else begin
          fill_reg       <= fill_inc;
          job_fill_reg   <= fill_inc;
          energy_reg     <= energy_next;
          job_energy_reg <= energy_next;
        end
      end
    end
  end

  always @(posedge aclk) begin
    if ((start || !pend_valid_reg) && in_valid) begin
      pend_data_reg   <= in_data;
      pend_energy_reg <= in_energy;
      pend_tag_reg    <= in_tag;
    end
  end

  assign job_start = start;
  assign overrun   = overrun_reg;

  // delay line, sample m in bank m mod 8
  wire [       PTR_W-1:0] read_base;
  wire [             2:0] read_first;
  wire [NBANK*WORD_W-1:0] bank_data;

  assign read_base  = end_reg + 1'b1 + {sub_reg, 3'b000};
  assign read_first = read_base[2:0];

  genvar b;
  generate
    for (b = 0; b < NBANK; b = b + 1) begin : g_bank
      wire [            2:0] lane;
      /* verilator lint_off UNUSEDSIGNAL */  // the low bits are this bank's own number
      wire [      PTR_W-1:0] sample;
      /* verilator lint_on UNUSEDSIGNAL */
      wire [BANK_ADDR_W-1:0] row;

      assign lane   = b[2:0] - read_first;
      assign sample = read_base + {5'd0, lane};
      assign row    = sample[PTR_W-1:3];

      fi_ram_1r1w #(
          .WIDTH (WORD_W),
          .DEPTH (BANK_DEPTH),
          .ADDR_W(BANK_ADDR_W)
      ) u_line (
          .aclk   (aclk),
          .wr_en  (start && (wptr_reg[2:0] == b[2:0])),
          .wr_addr(wptr_reg[PTR_W-1:3]),
          .wr_data(pend_data_reg),
          .rd_en  (job_active_reg),
          .rd_addr(row),
          .rd_data(bank_data[b*WORD_W+:WORD_W])
      );
    end
  endgenerate

  // pipeline control: c1 samples, c2 pairs, c3 quads, c4 sums, c5 rotation,
  // c6 accumulation
  reg [6:1] valid_pipe_reg;
  reg [4:0] sub_pipe_reg   [1:6];
  reg [2:0] first1_reg;
  reg [FILL_W-1:0] fill1_reg;
  reg meta_mark_reg;
  reg [`FI_IDX_W-1:0] meta_tag_reg;
  reg [ENERGY_W-1:0] meta_energy_reg;

  integer p;

  always @(posedge aclk) begin
    if (!aresetn || flush) begin
      valid_pipe_reg <= 6'd0;
    end else begin
      valid_pipe_reg <= {valid_pipe_reg[5:1], job_active_reg};
    end
  end

  always @(posedge aclk) begin
    sub_pipe_reg[1] <= sub_reg;
    for (p = 2; p <= 6; p = p + 1) begin
      sub_pipe_reg[p] <= sub_pipe_reg[p-1];
    end
    first1_reg <= read_first;
    fill1_reg  <= job_fill_reg;
    if (last_read) begin
      meta_mark_reg   <= job_mark_reg;
      meta_tag_reg    <= job_tag_reg;
      meta_energy_reg <= job_energy_reg;
    end
  end

  // c1: order the lanes and blank samples not yet written
  reg  [NBANK*WORD_W-1:0] sample1_reg;
  wire [      FILL_W-1:0] blank_below;
  wire [             4:0] sub_reg_c1;

  assign sub_reg_c1  = sub_pipe_reg[1];

  assign blank_below = 9'd256 - fill1_reg;

  genvar i;
  generate
    for (i = 0; i < NBANK; i = i + 1) begin : g_order
      wire [2:0] src;
      wire [8:0] position;

      assign src      = first1_reg + i[2:0];
      assign position = {1'b0, sub_reg_c1, i[2:0]};

      always @(posedge aclk) begin
        if (position >= blank_below) begin
          sample1_reg[i*WORD_W+:WORD_W] <= fi_bank(bank_data, src);
        end else begin
          sample1_reg[i*WORD_W+:WORD_W] <= {WORD_W{1'b0}};
        end
      end
    end
  endgenerate

  // eviction energy: sample 0 of sub-block 0 leaves at the next write
  reg     [2*NANT*16-1:0] evict_sq_reg;
  reg                     evict_load_reg;
  reg     [         16:0] evict_sum;
  integer                 q;

  always @(*) begin
    evict_sum = 17'd0;
    for (q = 0; q < 2 * NANT; q = q + 1) begin
      evict_sum = evict_sum + {1'b0, evict_sq_reg[q*16+:16]};
    end
  end

  always @(posedge aclk) begin
    for (q = 0; q < 2 * NANT; q = q + 1) begin
      evict_sq_reg[q*16+:16] <= fi_square8(sample1_reg[q*SAMPLE_W+:SAMPLE_W]);
    end
  end

  always @(posedge aclk) begin
    if (!aresetn || flush) begin
      evict_load_reg <= 1'b0;
      evict_reg      <= {ENERGY_W{1'b0}};
    end else begin
      evict_load_reg <= valid_pipe_reg[2] && (sub_pipe_reg[2] == 5'd0);
      if (evict_load_reg) begin
        evict_reg <= {{(ENERGY_W - 17) {1'b0}}, evict_sum};
      end
    end
  end

  // replica of the sub-block and rotations of its segment position, one
  // stage ahead of their use
  reg [ NID2*8*6-1:0] replica_reg;
  reg [4*2*ROT_W-1:0] rot_row_reg;

  always @(posedge aclk) begin
    for (q = 0; q < NID2; q = q + 1) begin
      replica_reg[q*48+:48] <= srch_replica_row({q[1:0], sub_pipe_reg[1]});
    end
    rot_row_reg <= srch_rot_row({scs, sub_pipe_reg[4][2:0]});
  end

  function [WORD_W-1:0] fi_bank;
    input [NBANK*WORD_W-1:0] words;
    input [2:0] index;
    integer w;
    begin
      fi_bank = {WORD_W{1'b0}};
      for (w = 0; w < NBANK; w = w + 1) begin
        if (index == w[2:0]) begin
          fi_bank = words[w*WORD_W+:WORD_W];
        end
      end
    end
  endfunction

  function [15:0] fi_square8;
    input [SAMPLE_W-1:0] value;
    reg signed [SAMPLE_W-1:0] s;
    begin
      s = value;
      fi_square8 = s * s;
    end
  endfunction

  // c2..c4: partial sums against the replica, c5: rotation, c6: segments
  wire [2:0] in_seg6;

  assign in_seg6 = sub_pipe_reg[6][2:0];

  wire [NGROUP*NHYP*2*SEG_ACC_W-1:0] seg_acc;

  genvar a;
  genvar u;
  genvar h;
  generate
    for (a = 0; a < NANT; a = a + 1) begin : g_ant
      for (u = 0; u < NID2; u = u + 1) begin : g_nid
        reg signed [PAIR_W-1:0] pair_re_reg[0:3];
        reg signed [PAIR_W-1:0] pair_im_reg[0:3];
        reg signed [QUAD_W-1:0] quad_re_reg[0:1];
        reg signed [QUAD_W-1:0] quad_im_reg[0:1];
        reg signed [PSUM_W-1:0] psum_re_reg;
        reg signed [PSUM_W-1:0] psum_im_reg;
        wire signed [TERM_W-1:0] term_re[0:7];
        wire signed [TERM_W-1:0] term_im[0:7];

        for (i = 0; i < NBANK; i = i + 1) begin : g_term
          wire signed [         2:0] rep_re;
          wire signed [         2:0] rep_im;
          wire signed [SAMPLE_W-1:0] smp_re;
          wire signed [SAMPLE_W-1:0] smp_im;

          assign rep_re = replica_reg[u*48+i*6+:3];
          assign rep_im = replica_reg[u*48+i*6+3+:3];
          assign smp_re = sample1_reg[i*WORD_W+a*2*SAMPLE_W+:SAMPLE_W];
          assign smp_im = sample1_reg[i*WORD_W+a*2*SAMPLE_W+SAMPLE_W+:SAMPLE_W];
          assign term_re[i] = rep_re * smp_re + rep_im * smp_im;
          assign term_im[i] = rep_re * smp_im - rep_im * smp_re;
        end

        always @(posedge aclk) begin
          for (p = 0; p < 4; p = p + 1) begin
            pair_re_reg[p] <= term_re[2*p] + term_re[2*p+1];
            pair_im_reg[p] <= term_im[2*p] + term_im[2*p+1];
          end
          for (p = 0; p < 2; p = p + 1) begin
            quad_re_reg[p] <= pair_re_reg[2*p] + pair_re_reg[2*p+1];
            quad_im_reg[p] <= pair_im_reg[2*p] + pair_im_reg[2*p+1];
          end
          psum_re_reg <= quad_re_reg[0] + quad_re_reg[1];
          psum_im_reg <= quad_im_reg[0] + quad_im_reg[1];
        end

        // hypothesis 4 is unrotated, 4+k and 4-k share their products
        for (h = 0; h < NHYP; h = h + 1) begin : g_hyp
          reg signed  [ROT_TERM_W-1:0] rot_re_reg;
          reg signed  [ROT_TERM_W-1:0] rot_im_reg;
          reg signed  [ SEG_ACC_W-1:0] acc_re_reg;
          reg signed  [ SEG_ACC_W-1:0] acc_im_reg;
          wire signed [ SEG_ACC_W-1:0] term_re_wide;
          wire signed [ SEG_ACC_W-1:0] term_im_wide;

          assign term_re_wide = {{(SEG_ACC_W - ROT_TERM_W) {rot_re_reg[ROT_TERM_W-1]}}, rot_re_reg};
          assign term_im_wide = {{(SEG_ACC_W - ROT_TERM_W) {rot_im_reg[ROT_TERM_W-1]}}, rot_im_reg};

          if (h == 4) begin : g_centre
            always @(posedge aclk) begin
              rot_re_reg <= {
                {(ROT_TERM_W - PSUM_W - 4) {psum_re_reg[PSUM_W-1]}}, psum_re_reg, 4'd0
              };
              rot_im_reg <= {
                {(ROT_TERM_W - PSUM_W - 4) {psum_im_reg[PSUM_W-1]}}, psum_im_reg, 4'd0
              };
            end
          end else begin : g_turn
            localparam KPAIR = (h > 4) ? h - 5 : 3 - h;
            wire signed [ROT_W-1:0] rot_cos;
            wire signed [ROT_W-1:0] rot_sin;
            wire signed [PSUM_W+ROT_W-1:0] re_cos;
            wire signed [PSUM_W+ROT_W-1:0] im_sin;
            wire signed [PSUM_W+ROT_W-1:0] im_cos;
            wire signed [PSUM_W+ROT_W-1:0] re_sin;
            wire signed [PSUM_W+ROT_W:0] sum_re;
            wire signed [PSUM_W+ROT_W:0] sum_im;

            assign rot_cos = rot_row_reg[KPAIR*2*ROT_W+:ROT_W];
            assign rot_sin = rot_row_reg[KPAIR*2*ROT_W+ROT_W+:ROT_W];
            assign re_cos  = psum_re_reg * rot_cos;
            assign im_sin  = psum_im_reg * rot_sin;
            assign im_cos  = psum_im_reg * rot_cos;
            assign re_sin  = psum_re_reg * rot_sin;

            if (h > 4) begin : g_down
              assign sum_re = re_cos + im_sin;
              assign sum_im = im_cos - re_sin;
            end else begin : g_up
              assign sum_re = re_cos - im_sin;
              assign sum_im = im_cos + re_sin;
            end

            /* verilator lint_off UNUSEDSIGNAL */  // |P| |w| < 2^21, so 19 bits remain after the shift
            wire signed [PSUM_W+ROT_W:0] shift_re;
            wire signed [PSUM_W+ROT_W:0] shift_im;
            /* verilator lint_on UNUSEDSIGNAL */

            assign shift_re = sum_re >>> 4;
            assign shift_im = sum_im >>> 4;

            always @(posedge aclk) begin
              rot_re_reg <= shift_re[ROT_TERM_W-1:0];
              rot_im_reg <= shift_im[ROT_TERM_W-1:0];
            end
          end

          always @(posedge aclk) begin
            if (valid_pipe_reg[6]) begin
              acc_re_reg <= ((in_seg6 == 3'd0) ? ROUND_BIAS : acc_re_reg) + term_re_wide;
              acc_im_reg <= ((in_seg6 == 3'd0) ? ROUND_BIAS : acc_im_reg) + term_im_wide;
            end
          end

          assign seg_acc[(((a*NID2+u)*NHYP+h)*2)*SEG_ACC_W+:SEG_ACC_W]   = acc_re_reg;
          assign seg_acc[(((a*NID2+u)*NHYP+h)*2+1)*SEG_ACC_W+:SEG_ACC_W] = acc_im_reg;
        end
      end
    end
  endgenerate

  // segment results into the hold bank, then eight cycles of squares, one
  // antenna and component a cycle, into the per-candidate sums
  reg                               seg_done_reg;
  reg     [                    1:0] seg_index_reg;
  reg     [                    1:0] hold_seg_reg;
  reg     [NGROUP*NHYP*2*SEG_W-1:0] hold_reg;
  reg                               mag_run_reg;
  reg     [                    2:0] mag_step_reg;
  reg                               mag_valid_reg;
  reg     [                    2:0] mag_step_pipe_reg;
  reg     [                    1:0] mag_seg_pipe_reg;
  reg                               window_done_reg;
  reg                               cand_valid_reg;
  reg                               cand_mark_reg;
  reg     [          `FI_IDX_W-1:0] cand_tag_reg;
  reg     [           ENERGY_W-1:0] cand_energy_reg;
  reg     [        NCAND*NUM_W-1:0] num_reg;
  reg     [        NCAND*NUM_W-1:0] num_out_reg;

  integer                           s;

  always @(posedge aclk) begin
    if (!aresetn || flush) begin
      seg_done_reg    <= 1'b0;
      seg_index_reg   <= 2'd0;
      hold_seg_reg    <= 2'd0;
      mag_run_reg     <= 1'b0;
      mag_step_reg    <= 3'd0;
      mag_valid_reg   <= 1'b0;
      window_done_reg <= 1'b0;
      cand_valid_reg  <= 1'b0;
    end else begin
      seg_done_reg <= valid_pipe_reg[6] && (in_seg6 == LAST_IN_SEG);
      if (valid_pipe_reg[6] && (in_seg6 == LAST_IN_SEG)) begin
        seg_index_reg <= sub_pipe_reg[6][4:3];
      end
      if (seg_done_reg) begin
        hold_seg_reg <= seg_index_reg;
        mag_run_reg  <= 1'b1;
        mag_step_reg <= 3'd0;
      end else if (mag_run_reg) begin
        mag_step_reg <= mag_step_reg + 1'b1;
        if (mag_step_reg == 3'd7) begin
          mag_run_reg <= 1'b0;
        end
      end
      mag_valid_reg <= mag_run_reg;
      window_done_reg <= mag_valid_reg && (mag_step_pipe_reg == 3'd7) && (mag_seg_pipe_reg == 2'd3);
      cand_valid_reg <= window_done_reg;
    end
  end

  // the accumulators start at 8, so the shift by four rounds
  always @(posedge aclk) begin
    if (seg_done_reg) begin
      for (s = 0; s < NGROUP * NHYP * 2; s = s + 1) begin
        hold_reg[s*SEG_W+:SEG_W] <= seg_acc[s*SEG_ACC_W+4+:SEG_W];
      end
    end
    mag_step_pipe_reg <= mag_step_reg;
    mag_seg_pipe_reg  <= hold_seg_reg;
    if (window_done_reg) begin
      num_out_reg     <= num_reg;
      cand_mark_reg   <= meta_mark_reg;
      cand_tag_reg    <= meta_tag_reg;
      cand_energy_reg <= meta_energy_reg;
    end
  end

  genvar c;
  generate
    for (c = 0; c < NCAND; c = c + 1) begin : g_cand
      reg         [   SQ_W-1:0] sq_reg;
      reg signed  [  SEG_W-1:0] part;
      /* verilator lint_off UNUSEDSIGNAL */  // a square has no sign bit
      wire signed [2*SEG_W-1:0] square;
      /* verilator lint_on UNUSEDSIGNAL */

      // step 2a + i takes antenna a, component i
      always @(*) begin
        case (mag_step_reg)
          3'd0: part = hold_reg[(2*c)*SEG_W+:SEG_W];
          3'd1: part = hold_reg[(2*c+1)*SEG_W+:SEG_W];
          3'd2: part = hold_reg[(2*(NCAND+c))*SEG_W+:SEG_W];
          3'd3: part = hold_reg[(2*(NCAND+c)+1)*SEG_W+:SEG_W];
          3'd4: part = hold_reg[(2*(2*NCAND+c))*SEG_W+:SEG_W];
          3'd5: part = hold_reg[(2*(2*NCAND+c)+1)*SEG_W+:SEG_W];
          3'd6: part = hold_reg[(2*(3*NCAND+c))*SEG_W+:SEG_W];
          default: part = hold_reg[(2*(3*NCAND+c)+1)*SEG_W+:SEG_W];
        endcase
      end

      assign square = part * part;

      always @(posedge aclk) begin
        sq_reg <= square[SQ_W-1:0];
        if (mag_valid_reg) begin
          if ((mag_step_pipe_reg == 3'd0) && (mag_seg_pipe_reg == 2'd0)) begin
            num_reg[c*NUM_W+:NUM_W] <= {{(NUM_W - SQ_W) {1'b0}}, sq_reg};
          end else begin
            num_reg[c*NUM_W+:NUM_W] <= num_reg[c*NUM_W+:NUM_W] + {{(NUM_W - SQ_W) {1'b0}}, sq_reg};
          end
        end
      end
    end
  endgenerate

  // read port of the candidate sums
  reg     [NUM_W-1:0] num_pick;
  integer             m;

  always @(*) begin
    num_pick = {NUM_W{1'b0}};
    for (m = 0; m < NCAND; m = m + 1) begin
      if (num_sel == m[4:0]) begin
        num_pick = num_out_reg[m*NUM_W+:NUM_W];
      end
    end
  end

  assign cand_valid  = cand_valid_reg;
  assign cand_mark   = cand_mark_reg;
  assign cand_tag    = cand_tag_reg;
  assign cand_energy = cand_energy_reg;
  assign num_out     = num_pick;

endmodule
