`include "fi_defs.vh"

module fi_loops_fuse (
    input  wire                   aclk,
    input  wire                   aresetn,
    input  wire                   flush,
    input  wire                   est_valid,
    /* verilator lint_off UNUSEDSIGNAL */  // the drift is not needed here
    input  wire [  `FI_EST_W-1:0] est,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                   pil_cfo_valid,
    input  wire [           15:0] pil_cfo,
    input  wire                   fpt_valid,
    input  wire [           15:0] fpt_timing,
    input  wire [  `FI_SYM_W-1:0] pil_sym,
    input  wire [ `FI_SLOT_W-1:0] pil_slot,
    input  wire [  `FI_SYM_W-1:0] pil_first,
    input  wire [`FI_EPOCH_W-1:0] pil_epoch,
    input  wire [`FI_EPOCH_W-1:0] epoch,
    input  wire                   table_clear,
    input  wire                   count_clear,
    input  wire                   rec_valid,
    input  wire [  `FI_SYM_W-1:0] rec_sym,
    input  wire [ `FI_SLOT_W-1:0] rec_slot,
    input  wire [            3:0] rec_class,
    input  wire                   rec_scs,
    input  wire [           15:0] rec_slip,
    input  wire [           31:0] rec_freq,
    input  wire [           31:0] rec_fn,
    input  wire [           31:0] rec_tref,
    input  wire [           31:0] freq,
    input  wire [           31:0] time_now,
    output wire                   pending,
    input  wire                   take,
    output wire                   err_valid,
    output wire                   err_cp,
    output wire                   err_freq_use,
    output wire                   err_time_use,
    output wire [           31:0] err_freq,
    output wire [           31:0] err_time,
    output wire [           31:0] err_acq,
    output wire [           31:0] drops,
    output wire [ `FI_NEPOCH-1:0] held_epochs
);

  localparam W = 32;
  localparam SYM_W = `FI_SYM_W;
  localparam SLOT_W = `FI_SLOT_W;
  localparam EPOCH_W = `FI_EPOCH_W;
  localparam TAG_W = EPOCH_W + SYM_W + SLOT_W;
  localparam EST_Q_W = TAG_W + 8 + 16 + 1;
  localparam PIL_Q_W = SYM_W + TAG_W + 16;
  localparam FPT_Q_W = TAG_W + 16;
  localparam ADDR_W = 1 + SYM_W;
  localparam NENTRY = 1 << ADDR_W;
  localparam SUM_W = 44;
  localparam REC_W = 16 + SUM_W;
  localparam RECIP_W = 16;
  localparam [SYM_W-1:0] LONG_SYM = 4'd7;
  localparam COUNT_W = 8;
  localparam METRIC_W = 16;

  `include "fi_loops_recip_tbl.vh"

  localparam [1:0] KIND_EST = 2'd0;
  localparam [1:0] KIND_PIL = 2'd1;
  localparam [1:0] KIND_FPT = 2'd2;

  // input queues, two entries each
  wire               est_ready;
  wire               est_wait;
  wire [EST_Q_W-1:0] est_head;
  wire               pil_ready;
  wire               pil_wait;
  wire [PIL_Q_W-1:0] pil_head;
  wire               fpt_ready;
  wire               fpt_wait;
  wire [FPT_Q_W-1:0] fpt_head;
  wire               pop_est;
  wire               pop_pil;
  wire               pop_fpt;

  // A late estimate (metric and gate 0) is discarded at the port, and any other input enters only
  // while its queue has room. s_ready of fi_fifo is a register, so this adds no loop through it.
  wire               est_late;
  wire               est_enter;
  wire               pil_enter;
  wire               fpt_enter;

  assign est_late = est_valid && (est[`FI_EST_METRIC_LSB+:METRIC_W] == {METRIC_W{1'b0}}) &&
      !est[`FI_EST_GATE_LSB];
  assign est_enter = est_valid && !est_late && est_ready;
  assign pil_enter = pil_cfo_valid && pil_ready;
  assign fpt_enter = fpt_valid && fpt_ready;

  /* verilator lint_off UNUSEDSIGNAL */  // the queue fill is not needed
  wire [1:0] est_count;
  wire [1:0] pil_count;
  wire [1:0] fpt_count;
  /* verilator lint_on UNUSEDSIGNAL */

  fi_fifo #(
      .WIDTH     (EST_Q_W),
      .DEPTH_LOG2(1)
  ) u_est_queue (
      .aclk(aclk),
      .aresetn(aresetn && !flush),
      .s_valid(est_enter),
      .s_ready(est_ready),
      .s_data({
        est[`FI_EST_GATE_LSB],
        est[`FI_EST_CFO_LSB+:16],
        est[`FI_EST_TIME_LSB+:8],
        est[`FI_EST_EPOCH_LSB+:EPOCH_W],
        est[`FI_EST_SLOT_LSB+:SLOT_W],
        est[`FI_EST_SYM_LSB+:SYM_W]
      }),
      .m_valid(est_wait),
      .m_ready(pop_est),
      .m_data(est_head),
      .count(est_count)
  );

  fi_fifo #(
      .WIDTH     (PIL_Q_W),
      .DEPTH_LOG2(1)
  ) u_pil_queue (
      .aclk   (aclk),
      .aresetn(aresetn && !flush),
      .s_valid(pil_enter),
      .s_ready(pil_ready),
      .s_data ({pil_first, pil_cfo, pil_epoch, pil_slot, pil_sym}),
      .m_valid(pil_wait),
      .m_ready(pop_pil),
      .m_data (pil_head),
      .count  (pil_count)
  );

  fi_fifo #(
      .WIDTH     (FPT_Q_W),
      .DEPTH_LOG2(1)
  ) u_fpt_queue (
      .aclk   (aclk),
      .aresetn(aresetn && !flush),
      .s_valid(fpt_enter),
      .s_ready(fpt_ready),
      .s_data ({fpt_timing, pil_epoch, pil_slot, pil_sym}),
      .m_valid(fpt_wait),
      .m_ready(pop_fpt),
      .m_data (fpt_head),
      .count  (fpt_count)
  );

  assign pending = est_wait || pil_wait || fpt_wait;
  assign pop_est = take && est_wait;
  assign pop_pil = take && !est_wait && pil_wait;
  assign pop_fpt = take && !est_wait && !pil_wait && fpt_wait;

  // symbol table: the latest slot and the one before it
  reg                 cur_reg;
  reg  [         1:0] slot_valid_reg;
  reg  [  SLOT_W-1:0] slot_num_reg   [0:1];
  reg  [       W-1:0] slot_fn_reg    [0:1];
  reg  [       W-1:0] slot_tref_reg  [0:1];
  reg  [       W-1:0] slot_first_reg [0:1];
  reg  [         1:0] slot_scs_reg;
  reg  [  NENTRY-1:0] sym_valid_reg;

  wire                same_slot;
  wire                target;
  wire [  ADDR_W-1:0] rec_addr;
  wire [NENTRY/2-1:0] half_clear;

  assign same_slot  = slot_valid_reg[cur_reg] && (slot_num_reg[cur_reg] == rec_slot);
  assign target     = (same_slot || !slot_valid_reg[cur_reg]) ? cur_reg : !cur_reg;
  assign rec_addr   = {target, rec_sym};
  assign half_clear = {(NENTRY / 2) {1'b0}};

  always @(posedge aclk) begin
    if (!aresetn || flush || table_clear) begin
      cur_reg        <= 1'b0;
      slot_valid_reg <= 2'b00;
      sym_valid_reg  <= {NENTRY{1'b0}};
    end else if (rec_valid) begin
      cur_reg                <= target;
      slot_valid_reg[target] <= 1'b1;
      if (!same_slot) begin
        if (target) begin
          sym_valid_reg[NENTRY-1:NENTRY/2] <= half_clear;
        end else begin
          sym_valid_reg[NENTRY/2-1:0] <= half_clear;
        end
      end
      sym_valid_reg[rec_addr] <= 1'b1;
    end
  end

  always @(posedge aclk) begin
    if (rec_valid) begin
      slot_num_reg[target]  <= rec_slot;
      slot_fn_reg[target]   <= rec_fn;
      slot_tref_reg[target] <= rec_tref;
      if (!same_slot) begin
        slot_first_reg[target] <= rec_freq;
        slot_scs_reg[target]   <= rec_scs;
      end
    end
  end

  // weighted frequency sum of the next record, ready four cycles after a record
  reg         [SUM_W-1:0] sum_last_reg;
  reg         [SUM_W-1:0] sum_next_reg;
  reg signed  [    W-1:0] dev_reg;
  reg         [      3:0] dev_class_reg;
  reg         [SUM_W-1:0] part_long_reg;
  reg         [SUM_W-1:0] part_short_reg;
  reg         [SUM_W-1:0] weighted_reg;

  wire        [SUM_W-1:0] rec_sum;
  wire signed [SUM_W-1:0] dev_wide;

  assign rec_sum  = same_slot ? sum_next_reg : {SUM_W{1'b0}};
  assign dev_wide = {{(SUM_W - W) {dev_reg[W-1]}}, dev_reg};

  always @(posedge aclk) begin
    if (rec_valid) begin
      sum_last_reg  <= rec_sum;
      dev_reg       <= same_slot ? rec_freq - slot_first_reg[target] : {W{1'b0}};
      dev_class_reg <= rec_class;
    end
    part_long_reg <= (dev_wide <<< 7) + (dev_class_reg[3] ? dev_wide <<< 3 : {SUM_W{1'b0}});
    part_short_reg <= (dev_class_reg[2] ? dev_wide <<< 2 : {SUM_W{1'b0}}) +
        (dev_class_reg[1] ? dev_wide <<< 1 : {SUM_W{1'b0}}) +
        (dev_class_reg[0] ? dev_wide : {SUM_W{1'b0}});
    weighted_reg <= part_long_reg + part_short_reg;
    sum_next_reg <= sum_last_reg + weighted_reg;
  end

  // served input
  reg               s1_valid_reg;
  reg [        1:0] s1_kind_reg;
  reg [  SYM_W-1:0] s1_sym_reg;
  reg [  SYM_W-1:0] s1_first_reg;
  reg [ SLOT_W-1:0] s1_slot_reg;
  reg [EPOCH_W-1:0] s1_epoch_reg;
  reg [       15:0] s1_value_reg;
  reg [        7:0] s1_time_reg;
  reg               s1_gate_reg;

  always @(posedge aclk) begin
    if (!aresetn || flush) begin
      s1_valid_reg <= 1'b0;
    end else begin
      s1_valid_reg <= take && pending;
    end
  end

  always @(posedge aclk) begin
    if (pop_est) begin
      s1_kind_reg <= KIND_EST;
      s1_first_reg <= {SYM_W{1'b0}};
      {s1_gate_reg, s1_value_reg, s1_time_reg, s1_epoch_reg, s1_slot_reg, s1_sym_reg} <= est_head;
    end else if (pop_pil) begin
      s1_kind_reg <= KIND_PIL;
      {s1_first_reg, s1_value_reg, s1_epoch_reg, s1_slot_reg, s1_sym_reg} <= pil_head;
    end else if (pop_fpt) begin
      s1_kind_reg <= KIND_FPT;
      s1_first_reg <= {SYM_W{1'b0}};
      {s1_value_reg, s1_epoch_reg, s1_slot_reg, s1_sym_reg} <= fpt_head;
    end
  end

  // lookup of the symbol, and for a pilot cfo of the earlier rs symbol too
  wire             match_0;
  wire             match_1;
  wire             which;
  wire             found;
  wire             found_first;
  wire             s1_pil;
  wire             hit;
  wire [SYM_W-1:0] span_distance;
  wire [      1:0] span_extra;
  wire             long_first;
  wire             long_inside;
  wire [REC_W-1:0] rec_data;

  assign match_0 = slot_valid_reg[0] && (slot_num_reg[0] == s1_slot_reg);
  assign match_1 = slot_valid_reg[1] && (slot_num_reg[1] == s1_slot_reg);
  assign which = !match_0;
  assign found = (match_0 || match_1) && sym_valid_reg[{which, s1_sym_reg}];
  assign found_first = sym_valid_reg[{which, s1_first_reg}] && (s1_first_reg < s1_sym_reg);
  assign s1_pil = (s1_kind_reg == KIND_PIL);
  assign hit = found && (s1_epoch_reg == epoch) && (!s1_pil || found_first);

  // span of the pilot cfo as 137 d + x in units of N/128 samples
  assign span_distance = s1_sym_reg - s1_first_reg;
  assign long_first = (s1_first_reg == 4'd0);
  assign long_inside = (s1_first_reg <= LONG_SYM) && (s1_sym_reg > LONG_SYM);
  assign span_extra = slot_scs_reg[which] ? {long_first, 1'b0} :
      {1'b0, long_first} + {1'b0, long_inside};

  // a pilot cfo reads the record of its earlier symbol in the cycle it leaves its queue
  wire [SLOT_W-1:0] pil_head_slot;
  wire [ SYM_W-1:0] pil_head_first;
  wire              pil_which;
  wire              rd_en;
  wire [ADDR_W-1:0] rd_addr;
  reg  [ SUM_W-1:0] first_sum_reg;

  assign pil_head_slot = pil_head[SYM_W+:SLOT_W];
  assign pil_head_first = pil_head[PIL_Q_W-1-:SYM_W];
  assign pil_which = !(slot_valid_reg[0] && (slot_num_reg[0] == pil_head_slot));
  assign rd_en = s1_valid_reg || pop_pil;
  assign rd_addr = s1_valid_reg ? {which, s1_sym_reg} : {pil_which, pil_head_first};

  fi_ram_1r1w #(
      .WIDTH (REC_W),
      .DEPTH (NENTRY),
      .ADDR_W(ADDR_W)
  ) u_records (
      .aclk   (aclk),
      .wr_en  (rec_valid),
      .wr_addr(rec_addr),
      .wr_data({rec_slip, rec_sum}),
      .rd_en  (rd_en),
      .rd_addr(rd_addr),
      .rd_data(rec_data)
  );

  always @(posedge aclk) begin
    if (s1_valid_reg && s1_pil) begin
      first_sum_reg <= rec_data[SUM_W-1:0];
    end
  end

  reg                      s2_valid_reg;
  reg        [        1:0] s2_kind_reg;
  reg                      s2_hit_reg;
  reg                      s2_gate_reg;
  reg signed [       15:0] s2_value_reg;
  reg signed [        7:0] s2_time_reg;
  reg        [      W-1:0] s2_fn_reg;
  reg        [      W-1:0] s2_tref_reg;
  reg        [      W-1:0] s2_first_reg;
  reg        [RECIP_W-1:0] s2_recip_reg;

  always @(posedge aclk) begin
    if (!aresetn || flush) begin
      s2_valid_reg <= 1'b0;
    end else begin
      s2_valid_reg <= s1_valid_reg;
    end
  end

  always @(posedge aclk) begin
    s2_kind_reg  <= s1_kind_reg;
    s2_hit_reg   <= hit;
    s2_gate_reg  <= s1_gate_reg;
    s2_value_reg <= s1_value_reg;
    s2_time_reg  <= s1_time_reg;
    s2_fn_reg    <= slot_fn_reg[which];
    s2_tref_reg  <= slot_tref_reg[which];
    s2_first_reg <= slot_first_reg[which];
    s2_recip_reg <= span_recip(span_distance, span_extra);
  end

  // value measured on the symbol, and the frequency it is measured against
  wire        [     15:0] rec_slip_then;
  wire        [SUM_W-1:0] rec_sum_then;
  wire signed [    W-1:0] value_scaled;
  wire        [     15:0] slip_time;
  wire        [    W-1:0] freq_base;

  assign {rec_slip_then, rec_sum_then} = rec_data;
  assign value_scaled = {{8{s2_value_reg[15]}}, s2_value_reg, 8'd0};
  assign slip_time = rec_slip_then + {{8{s2_time_reg[7]}}, s2_time_reg};
  assign freq_base = (s2_kind_reg == KIND_EST) ? s2_fn_reg : s2_first_reg;

  reg               s3_valid_reg;
  reg [        1:0] s3_kind_reg;
  reg               s3_hit_reg;
  reg               s3_gate_reg;
  reg [      W-1:0] s3_freq_reg;
  reg [      W-1:0] s3_time_reg;
  reg [  SUM_W-1:0] s3_sum_reg;
  reg [RECIP_W-1:0] s3_recip_reg;

  always @(posedge aclk) begin
    if (!aresetn || flush) begin
      s3_valid_reg <= 1'b0;
    end else begin
      s3_valid_reg <= s2_valid_reg;
    end
  end

  always @(posedge aclk) begin
    s3_kind_reg  <= s2_kind_reg;
    s3_hit_reg   <= s2_hit_reg;
    s3_gate_reg  <= s2_gate_reg;
    s3_freq_reg  <= freq_base + value_scaled;
    s3_time_reg  <= (s2_kind_reg == KIND_EST) ? {slip_time, 16'd0} : s2_tref_reg + value_scaled;
    s3_sum_reg   <= (s2_kind_reg == KIND_PIL) ? rec_sum_then - first_sum_reg : {SUM_W{1'b0}};
    s3_recip_reg <= s2_recip_reg;
  end

  // weighted mean: three partial products of the sum difference and the span reciprocal
  localparam LOW_W = 49;
  localparam MEAN_SHIFT = 23;
  localparam MEAN_W = LOW_W - MEAN_SHIFT;
  localparam TOP_SHIFT = 32;
  localparam KEEP_W = W - (TOP_SHIFT - MEAN_SHIFT);
  localparam TOP_W = SUM_W - TOP_SHIFT;
  localparam [LOW_W-1:0] ROUND = 49'd1 << (MEAN_SHIFT - 1);

  reg                          s4_valid_reg;
  reg        [            1:0] s4_kind_reg;
  reg                          s4_hit_reg;
  reg                          s4_gate_reg;
  reg        [          W-1:0] s4_freq_reg;
  reg        [          W-1:0] s4_time_reg;
  reg        [           31:0] s4_prod_0_reg;
  reg        [           31:0] s4_prod_1_reg;
  /* verilator lint_off UNUSEDSIGNAL */  // the mean wraps at 2^32
  reg signed [TOP_W+RECIP_W:0] s4_prod_2_reg;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge aclk) begin
    if (!aresetn || flush) begin
      s4_valid_reg <= 1'b0;
    end else begin
      s4_valid_reg <= s3_valid_reg;
    end
  end

  always @(posedge aclk) begin
    s4_kind_reg   <= s3_kind_reg;
    s4_hit_reg    <= s3_hit_reg;
    s4_gate_reg   <= s3_gate_reg;
    s4_freq_reg   <= s3_freq_reg;
    s4_time_reg   <= s3_time_reg;
    s4_prod_0_reg <= s3_sum_reg[15:0] * s3_recip_reg;
    s4_prod_1_reg <= s3_sum_reg[31:16] * s3_recip_reg;
    s4_prod_2_reg <= $signed(s3_sum_reg[SUM_W-1:TOP_SHIFT]) * $signed({1'b0, s3_recip_reg});
  end

  reg               s5_valid_reg;
  reg  [       1:0] s5_kind_reg;
  reg               s5_hit_reg;
  reg               s5_gate_reg;
  reg  [     W-1:0] s5_freq_reg;
  reg  [     W-1:0] s5_time_reg;
  reg  [MEAN_W-1:0] s5_mean_reg;
  reg  [KEEP_W-1:0] s5_top_reg;
  /* verilator lint_off UNUSEDSIGNAL */  // bits below the rounding point

  wire [ LOW_W-1:0] low_sum;
  /* verilator lint_on UNUSEDSIGNAL */

  assign low_sum = {17'd0, s4_prod_0_reg} + {1'b0, s4_prod_1_reg, 16'd0} + ROUND;

  always @(posedge aclk) begin
    if (!aresetn || flush) begin
      s5_valid_reg <= 1'b0;
    end else begin
      s5_valid_reg <= s4_valid_reg;
    end
  end

  always @(posedge aclk) begin
    s5_kind_reg <= s4_kind_reg;
    s5_hit_reg  <= s4_hit_reg;
    s5_gate_reg <= s4_gate_reg;
    s5_freq_reg <= s4_freq_reg;
    s5_time_reg <= s4_time_reg;
    s5_mean_reg <= low_sum[LOW_W-1:MEAN_SHIFT];
    s5_top_reg  <= s4_prod_2_reg[KEEP_W-1:0];
  end

  // the top product is a multiple of 2^32, so it adds to the rounded mean without carries below
  wire [W-1:0] mean_offset;

  assign mean_offset = {{(W - MEAN_W) {1'b0}}, s5_mean_reg} + {s5_top_reg, {(TOP_SHIFT - MEAN_SHIFT) {1'b0}}};

  reg         s6_valid_reg;
  reg [  1:0] s6_kind_reg;
  reg         s6_hit_reg;
  reg         s6_gate_reg;
  reg [W-1:0] s6_freq_reg;
  reg [W-1:0] s6_time_reg;

  always @(posedge aclk) begin
    if (!aresetn || flush) begin
      s6_valid_reg <= 1'b0;
    end else begin
      s6_valid_reg <= s5_valid_reg;
    end
  end

  always @(posedge aclk) begin
    s6_kind_reg <= s5_kind_reg;
    s6_hit_reg  <= s5_hit_reg;
    s6_gate_reg <= s5_gate_reg;
    s6_freq_reg <= s5_freq_reg + mean_offset;
    s6_time_reg <= s5_time_reg;
  end

  // errors against the state now
  reg          out_valid_reg;
  reg          out_cp_reg;
  reg          out_freq_use_reg;
  reg          out_time_use_reg;
  reg  [W-1:0] out_freq_reg;
  reg  [W-1:0] out_time_reg;
  reg  [W-1:0] out_acq_reg;

  wire         s6_cp;

  assign s6_cp = (s6_kind_reg == KIND_EST);

  always @(posedge aclk) begin
    if (!aresetn || flush) begin
      out_valid_reg <= 1'b0;
    end else begin
      out_valid_reg <= s6_valid_reg;
    end
  end

  always @(posedge aclk) begin
    out_cp_reg       <= s6_cp;
    out_freq_use_reg <= s6_hit_reg && (s6_cp ? s6_gate_reg : (s6_kind_reg == KIND_PIL));
    out_time_use_reg <= s6_hit_reg && (s6_cp ? s6_gate_reg : (s6_kind_reg == KIND_FPT));
    out_freq_reg     <= s6_freq_reg - freq;
    out_time_reg     <= s6_time_reg - time_now;
    out_acq_reg      <= {{8{s6_freq_reg[23]}}, s6_freq_reg[23:0]};
  end

  assign err_valid    = out_valid_reg;
  assign err_cp       = out_cp_reg;
  assign err_freq_use = out_freq_use_reg;
  assign err_time_use = out_time_use_reg;
  assign err_freq     = out_freq_reg;
  assign err_time     = out_time_reg;
  assign err_acq      = out_acq_reg;

  // dropped inputs: a full queue, another epoch or no record
  reg  [COUNT_W-1:0] drop_reg  [0:2];
  wire [        2:0] full_drop;
  wire [        2:0] miss_drop;

  assign full_drop = {
    fpt_valid && !fpt_ready, pil_cfo_valid && !pil_ready, est_valid && !est_late && !est_ready
  };
  assign miss_drop = {3{s3_valid_reg && !s3_hit_reg}} & {
    s3_kind_reg == KIND_FPT, s3_kind_reg == KIND_PIL, s3_kind_reg == KIND_EST
  };

  integer k;

  always @(posedge aclk) begin
    for (k = 0; k < 3; k = k + 1) begin
      if (!aresetn || flush || count_clear) begin
        drop_reg[k] <= {COUNT_W{1'b0}};
      end else if (full_drop[k] || miss_drop[k]) begin
        if (drop_reg[k] == {COUNT_W{1'b1}}) begin
          drop_reg[k] <= drop_reg[k];
        end else if (full_drop[k] && miss_drop[k] && drop_reg[k] != {{(COUNT_W - 1) {1'b1}}, 1'b0}) begin
          drop_reg[k] <= drop_reg[k] + 8'd2;
        end else begin
          drop_reg[k] <= drop_reg[k] + 1'b1;
        end
      end
    end
  end

  // late estimates discarded at the port
  reg [COUNT_W-1:0] late_count_reg;

  always @(posedge aclk) begin
    if (!aresetn || flush || count_clear) begin
      late_count_reg <= {COUNT_W{1'b0}};
    end else if (est_late && late_count_reg != {COUNT_W{1'b1}}) begin
      late_count_reg <= late_count_reg + 1'b1;
    end
  end

  assign drops = {late_count_reg, drop_reg[2], drop_reg[1], drop_reg[0]};

  // Inputs held per epoch, from the cycle after they enter their queue through the cycle in which
  // their errors are applied. The input being served keeps its epoch in s1_epoch_reg, because the
  // sequencer takes the next one only after the errors of the last.
  localparam NEPOCH = `FI_NEPOCH;
  localparam HELD_W = 3;

  wire [EPOCH_W-1:0] est_epoch;
  reg  [ HELD_W-1:0] held_count_reg [0:NEPOCH-1];
  reg  [ HELD_W-1:0] held_count_next[0:NEPOCH-1];
  reg  [ NEPOCH-1:0] held_reg;

  assign est_epoch = est[`FI_EST_EPOCH_LSB+:EPOCH_W];

  integer e;

  always @(*) begin
    for (e = 0; e < NEPOCH; e = e + 1) begin
      held_count_next[e] = held_count_reg[e] +
          {{(HELD_W - 1) {1'b0}}, est_enter && (est_epoch == e[EPOCH_W-1:0])} +
          {{(HELD_W - 1) {1'b0}}, pil_enter && (pil_epoch == e[EPOCH_W-1:0])} +
          {{(HELD_W - 1) {1'b0}}, fpt_enter && (pil_epoch == e[EPOCH_W-1:0])} -
          {{(HELD_W - 1) {1'b0}}, out_valid_reg && (s1_epoch_reg == e[EPOCH_W-1:0])};
    end
  end

  always @(posedge aclk) begin
    for (e = 0; e < NEPOCH; e = e + 1) begin
      if (!aresetn || flush) begin
        held_count_reg[e] <= {HELD_W{1'b0}};
        held_reg[e]       <= 1'b0;
      end else begin
        held_count_reg[e] <= held_count_next[e];
        held_reg[e]       <= (held_count_next[e] != {HELD_W{1'b0}});
      end
    end
  end

  assign held_epochs = held_reg;

endmodule
