`include "fi_eq_fields.vh"

module fi_eq_out (
    input  wire                      aclk,
    input  wire                      aresetn,
    input  wire                      flush,
    input  wire                      in_valid,
    input  wire [    `FI_EQEL_W-1:0] in_elem,
    output wire                      elem_release,
    output wire                      m_eq_tvalid,
    input  wire                      m_eq_tready,
    output wire [`FI_EQ_TDATA_W-1:0] m_eq_tdata,
    output wire [`FI_EQ_TUSER_W-1:0] m_eq_tuser,
    output wire                      m_eq_tlast,
    output wire                      done_valid,
    output wire [     `FI_TAG_W-1:0] done_tag,
    output wire                      rep_valid,
    input  wire                      rep_ready,
    output wire [     `FI_REP_W-1:0] rep_data,
    output wire                      busy
);

  localparam ELEM_W = `FI_EQEL_W;
  localparam ELEM_DEPTH_LOG2 = 8;
  localparam LAYER_W = `FI_EQEL_LAYER_W;
  localparam NTAG = 16;
  localparam CNT_W = 20;
  localparam SUM_W = 40;
  localparam MANT_W = 16;
  localparam REC_W = 160;
  localparam RECIP_LAT = 5;
  localparam [7:0] REC_TYPE = `FI_REC_EQ;
  localparam [3:0] REC_WORDS = 4'd5;

  wire work_resetn;

  assign work_resetn = aresetn && !flush;

  // element queue
  wire                     fifo_valid;
  wire [       ELEM_W-1:0] head;
  wire                     fifo_pop;
  /* verilator lint_off UNUSEDSIGNAL */  // space is guaranteed by the element credits
  wire                     fifo_in_ready;
  wire [ELEM_DEPTH_LOG2:0] fifo_count;
  /* verilator lint_on UNUSEDSIGNAL */

  fi_fifo #(
      .WIDTH     (ELEM_W),
      .DEPTH_LOG2(ELEM_DEPTH_LOG2)
  ) u_queue (
      .aclk   (aclk),
      .aresetn(work_resetn),
      .s_valid(in_valid),
      .s_ready(fifo_in_ready),
      .s_data (in_elem),
      .m_valid(fifo_valid),
      .m_ready(fifo_pop),
      .m_data (head),
      .count  (fifo_count)
  );

  assign elem_release = fifo_pop;

  // element fields
  wire [11:0] head_sc;
  wire [ 3:0] head_sym;
  wire [ 3:0] head_tag;
  wire        head_clip;
  wire        head_fail;
  wire        head_sym_last;
  wire        head_wi_last;
  wire [ 2:0] head_rank;

  assign head_sc       = head[`FI_EQEL_TAGS_LSB+`FI_EQT_SC_LSB+:12];
  assign head_sym      = head[`FI_EQEL_TAGS_LSB+`FI_EQT_SYM_LSB+:4];
  assign head_tag      = head[`FI_EQEL_TAGS_LSB+`FI_EQT_TAG_LSB+:4];
  assign head_clip     = head[`FI_EQEL_TAGS_LSB+`FI_EQT_CLIP];
  assign head_fail     = head[`FI_EQEL_TAGS_LSB+`FI_EQT_FAIL];
  assign head_sym_last = head[`FI_EQEL_TAGS_LSB+`FI_EQT_SYM_LAST];
  assign head_wi_last  = head[`FI_EQEL_TAGS_LSB+`FI_EQT_WI_LAST];
  assign head_rank     = head[`FI_EQEL_RANK_LSB+:`FI_EQMETA_RANK_W];

  // beat register
  reg                out_valid_reg;
  reg  [       63:0] out_data_reg;
  reg  [       31:0] out_user_reg;
  reg                out_last_reg;
  reg                out_job_last_reg;
  reg                out_done_reg;
  reg                out_abort_reg;
  reg  [        1:0] layer_reg;
  reg  [   NTAG-1:0] open_reg;
  reg                done_valid_reg;
  reg  [        3:0] done_tag_reg;
  reg                done_wait_reg;

  wire               load_free;
  wire               take;
  wire               normal_load;
  wire               abort_load;
  wire               last_layer;
  wire               head_item_last;
  wire               done_held;
  wire               rec_leave;
  wire [LAYER_W-1:0] layer_bits;
  wire [        3:0] out_tag;
  reg  [   NTAG-1:0] open_after;
  reg  [        3:0] abort_tag;
  reg                abort_any;


  assign load_free      = !out_valid_reg || m_eq_tready;
  assign take           = m_eq_tvalid && m_eq_tready;
  assign last_layer     = ({1'b0, layer_reg} == (head_rank - 3'd1));
  assign head_item_last = last_layer && head_sym_last;
  assign normal_load    = !flush && load_free && fifo_valid && (!head_item_last || !done_held);
  assign fifo_pop       = normal_load && last_layer;
  assign layer_bits     = head[layer_reg*LAYER_W+:LAYER_W];
  assign out_tag        = out_user_reg[`FI_EQU_TAG_LSB+:4];

  always @(*) begin : open_after_loop
    integer t;
    open_after = open_reg;
    if (take && !out_abort_reg) begin
      open_after[out_tag] = !out_last_reg;
    end
    abort_any = 1'b0;
    abort_tag = 4'd0;
    for (t = NTAG - 1; t >= 0; t = t - 1) begin
      if (open_after[t]) begin
        abort_any = 1'b1;
        abort_tag = t[3:0];
      end
    end
  end

  assign abort_load = flush && load_free && abort_any;

  always @(posedge aclk) begin
    if (!aresetn) begin
      out_valid_reg  <= 1'b0;
      open_reg       <= {NTAG{1'b0}};
      done_valid_reg <= 1'b0;
    end else begin
      if (load_free) begin
        out_valid_reg <= normal_load || abort_load;
      end
      if (abort_load) begin
        open_reg <= open_after & ~({{(NTAG - 1) {1'b0}}, 1'b1} << abort_tag);
      end else begin
        open_reg <= open_after;
      end
      done_valid_reg <= !flush && ((take && out_done_reg && !out_job_last_reg) || rec_leave);
    end
  end

  // The done of a job's last work item waits until the job's record has been taken, so
  // fi_ctrl ends the job after the merge has the record. Dones stay in work item order, so
  // the last beat of the next item waits as well.
  always @(posedge aclk) begin
    if (!work_resetn) begin
      done_wait_reg <= 1'b0;
    end else if (take && out_job_last_reg) begin
      done_wait_reg <= 1'b1;
    end else if (rec_leave) begin
      done_wait_reg <= 1'b0;
    end
  end

  assign done_held = done_wait_reg || (out_valid_reg && out_job_last_reg);

  always @(posedge aclk) begin
    if (!work_resetn) begin
      layer_reg <= 2'd0;
    end else if (normal_load) begin
      layer_reg <= last_layer ? 2'd0 : layer_reg + 2'd1;
    end
  end

  always @(posedge aclk) begin
    if (normal_load) begin
      out_data_reg <= layer_bits[0+:64];
      out_user_reg <= {
        6'd0, 1'b0, head_fail, layer_bits[64], head_clip, head_tag, layer_reg, head_sc, head_sym
      };
      out_last_reg <= last_layer && head_sym_last;
      out_job_last_reg <= last_layer && head_sym_last && head_wi_last;
      out_done_reg <= last_layer && head_sym_last;
      out_abort_reg <= 1'b0;
    end else if (abort_load) begin
      out_data_reg <= 64'd0;
      out_user_reg <= {6'd0, 1'b1, 3'd0, abort_tag, 18'd0};
      out_last_reg <= 1'b1;
      out_job_last_reg <= 1'b0;
      out_done_reg <= 1'b0;
      out_abort_reg <= 1'b1;
    end
  end

  // the valid falls with aresetn, ahead of the edge that clears it
  assign m_eq_tvalid = out_valid_reg && aresetn;
  assign m_eq_tdata  = out_data_reg;
  assign m_eq_tuser  = out_user_reg;
  assign m_eq_tlast  = out_last_reg;
  assign done_valid  = done_valid_reg;
  assign done_tag    = done_tag_reg;

  // statistics of every job, by tag
  reg  [CNT_W-1:0] beats_reg [0:NTAG-1];
  reg  [CNT_W-1:0] fails_reg [0:NTAG-1];
  reg  [CNT_W-1:0] ills_reg  [0:NTAG-1];
  reg  [SUM_W-1:0] sum_reg   [0:NTAG-1];

  wire             stat_take;
  wire             beat_fail;
  wire             beat_ill;
  wire [CNT_W-1:0] beats_now;
  wire [CNT_W-1:0] fails_now;
  wire [CNT_W-1:0] ills_now;
  wire [SUM_W-1:0] sum_now;

  assign stat_take = take && !out_abort_reg && !flush;
  assign beat_fail = out_user_reg[`FI_EQU_FAIL_LSB];
  assign beat_ill = out_user_reg[`FI_EQU_ILL_LSB];
  assign beats_now = beats_reg[out_tag] + 20'd1;
  assign fails_now = fails_reg[out_tag] + {19'd0, beat_fail};
  assign ills_now = ills_reg[out_tag] + {19'd0, beat_ill};
  assign sum_now   = (beat_fail || beat_ill) ? sum_reg[out_tag] :
      sum_reg[out_tag] + {{(SUM_W - MANT_W) {out_data_reg[47]}}, out_data_reg[32+:MANT_W]};

  always @(posedge aclk) begin : beats_loop
    integer t;
    if (!work_resetn) begin
      for (t = 0; t < NTAG; t = t + 1) begin
        beats_reg[t] <= {CNT_W{1'b0}};
        fails_reg[t] <= {CNT_W{1'b0}};
        ills_reg[t]  <= {CNT_W{1'b0}};
        sum_reg[t]   <= {SUM_W{1'b0}};
      end
    end else if (stat_take) begin
      if (out_job_last_reg) begin
        beats_reg[out_tag] <= {CNT_W{1'b0}};
        fails_reg[out_tag] <= {CNT_W{1'b0}};
        ills_reg[out_tag]  <= {CNT_W{1'b0}};
        sum_reg[out_tag]   <= {SUM_W{1'b0}};
      end else begin
        beats_reg[out_tag] <= beats_now;
        fails_reg[out_tag] <= fails_now;
        ills_reg[out_tag]  <= ills_now;
        sum_reg[out_tag]   <= sum_now;
      end
    end
  end

  // mean SINR of a finished job: sum times the reciprocal of the count
  function automatic [7:0] bit_length;
    input [SUM_W-1:0] value;
    integer b;
    reg found;
    begin
      bit_length = 8'd0;
      found = 1'b0;
      for (b = SUM_W - 1; b >= 0; b = b - 1) begin
        if (!found && value[b]) begin
          bit_length = b[7:0] + 8'd1;
          found = 1'b1;
        end
      end
    end
  endfunction

  reg             rec_1_valid_reg;
  reg [      3:0] rec_1_tag_reg;
  reg [CNT_W-1:0] rec_1_beats_reg;
  reg [CNT_W-1:0] rec_1_fails_reg;
  reg [CNT_W-1:0] rec_1_ills_reg;
  reg [SUM_W-1:0] rec_1_sum_reg;

  always @(posedge aclk) begin
    rec_1_tag_reg   <= out_tag;
    rec_1_beats_reg <= beats_now;
    rec_1_fails_reg <= fails_now;
    rec_1_ills_reg  <= ills_now;
    rec_1_sum_reg   <= sum_now;
  end

  reg             rec_2_valid_reg;
  reg [      3:0] rec_2_tag_reg;
  reg [CNT_W-1:0] rec_2_beats_reg;
  reg [CNT_W-1:0] rec_2_fails_reg;
  reg [CNT_W-1:0] rec_2_ills_reg;
  reg [CNT_W-1:0] rec_2_count_reg;
  reg [SUM_W-1:0] rec_2_sum_reg;

  always @(posedge aclk) begin
    rec_2_tag_reg   <= rec_1_tag_reg;
    rec_2_beats_reg <= rec_1_beats_reg;
    rec_2_fails_reg <= rec_1_fails_reg;
    rec_2_ills_reg  <= rec_1_ills_reg;
    rec_2_count_reg <= rec_1_beats_reg - rec_1_fails_reg - rec_1_ills_reg;
    rec_2_sum_reg   <= rec_1_sum_reg;
  end

  reg [MANT_W-1:0] rec_3_sum_reg;
  reg [MANT_W-1:0] rec_3_count_reg;
  reg signed [11:0] rec_3_shift_reg;
  reg rec_3_zero_reg;
  reg rec_3_valid_reg;

  wire [7:0] sum_bits;
  wire [7:0] count_bits;
  wire [7:0] sum_lrs;
  /* verilator lint_off UNUSEDSIGNAL */  // only 16 bits below the top are kept
  wire [SUM_W-1:0] sum_shifted;
  wire [SUM_W-1:0] count_up;
  wire [SUM_W-1:0] count_down;
  /* verilator lint_on UNUSEDSIGNAL */

  assign sum_bits    = bit_length(rec_2_sum_reg ^ {SUM_W{rec_2_sum_reg[SUM_W-1]}});
  assign count_bits  = bit_length({{(SUM_W - CNT_W) {1'b0}}, rec_2_count_reg});
  assign sum_lrs     = 8'd39 - sum_bits;
  assign sum_shifted = rec_2_sum_reg << sum_lrs;
  assign count_up    = {{(SUM_W - CNT_W) {1'b0}}, rec_2_count_reg} << (8'd16 - count_bits);
  assign count_down  = {{(SUM_W - CNT_W) {1'b0}}, rec_2_count_reg} >> (count_bits - 8'd16);

  always @(posedge aclk) begin
    rec_3_sum_reg <= sum_shifted[SUM_W-1-:MANT_W];
    if (rec_2_count_reg == {CNT_W{1'b0}}) begin
      rec_3_count_reg <= 16'h8000;
    end else if (count_bits >= 8'd16) begin
      rec_3_count_reg <= count_down[MANT_W-1:0];
    end else begin
      rec_3_count_reg <= count_up[MANT_W-1:0];
    end
    rec_3_shift_reg <= 12'sd10 - $signed({4'd0, sum_lrs}) - $signed({4'd0, count_bits});
    rec_3_zero_reg  <= (rec_2_count_reg == {CNT_W{1'b0}});
  end

  reg [      3:0] rec_3_tag_reg;
  reg [CNT_W-1:0] rec_3_beats_reg;
  reg [CNT_W-1:0] rec_3_fails_reg;
  reg [CNT_W-1:0] rec_3_ills_reg;

  always @(posedge aclk) begin
    rec_3_tag_reg   <= rec_2_tag_reg;
    rec_3_beats_reg <= rec_2_beats_reg;
    rec_3_fails_reg <= rec_2_fails_reg;
    rec_3_ills_reg  <= rec_2_ills_reg;
  end

  wire [MANT_W-1:0] count_recip;
  /* verilator lint_off UNUSEDSIGNAL */  // the record pipe keeps its own valid
  wire recip_valid;
  /* verilator lint_on UNUSEDSIGNAL */
  wire rec_3_valid;

  fi_recip #(
      .W(MANT_W)
  ) u_recip (
      .aclk     (aclk),
      .aresetn  (work_resetn),
      .in_valid (rec_3_valid),
      .in_mant  (rec_3_count_reg),
      .out_valid(recip_valid),
      .out_mant (count_recip)
  );

  localparam SIDE_W = 4 + 3 * CNT_W + MANT_W + 12 + 1;
  wire [SIDE_W-1:0] side_8;

  fi_eq_dline #(
      .W(SIDE_W),
      .N(RECIP_LAT)
  ) u_side (
      .aclk(aclk),
      .aresetn(aresetn),
      .in_data({
        rec_3_zero_reg,
        rec_3_shift_reg,
        rec_3_sum_reg,
        rec_3_ills_reg,
        rec_3_fails_reg,
        rec_3_beats_reg,
        rec_3_tag_reg
      }),
      .out_data(side_8)
  );

  reg signed [2*MANT_W:0] rec_9_prod_reg;
  reg [SIDE_W-1:0] rec_9_side_reg;

  always @(posedge aclk) begin
    rec_9_prod_reg <= $signed(side_8[4+3*CNT_W+:MANT_W]) * $signed({1'b0, count_recip});
    rec_9_side_reg <= side_8;
  end

  wire signed [MANT_W-1:0] mean;

  fi_eq_shsat #(
      .IN_W (2 * MANT_W + 1),
      .OUT_W(MANT_W),
      .SH_W (12)
  ) u_mean (
      .in_data (rec_9_prod_reg),
      .shift   (rec_9_side_reg[4+3*CNT_W+MANT_W+:12]),
      .out_data(mean)
  );

  reg [REC_W-1:0] rec_10_reg;

  // record valid chain
  wire rec_8_valid;
  reg rec_9_valid_reg;
  reg rec_10_valid_reg;

  // the record waits here for rep_ready, alone because the next one needs the done of this job
  always @(posedge aclk) begin
    if (rec_9_valid_reg) begin
      rec_10_reg[0+:32]   <= {16'd0, rec_9_side_reg[0+:4], REC_WORDS, REC_TYPE};
      rec_10_reg[32+:32]  <= {12'd0, rec_9_side_reg[4+:CNT_W]};
      rec_10_reg[64+:32]  <= {12'd0, rec_9_side_reg[4+CNT_W+:CNT_W]};
      rec_10_reg[96+:32]  <= {12'd0, rec_9_side_reg[4+2*CNT_W+:CNT_W]};
      rec_10_reg[128+:32] <= {16'd0, rec_9_side_reg[SIDE_W-1] ? 16'h8000 : mean};
    end
  end

  assign rec_3_valid = rec_3_valid_reg;

  always @(posedge aclk) begin
    if (!work_resetn) begin
      rec_1_valid_reg  <= 1'b0;
      rec_2_valid_reg  <= 1'b0;
      rec_3_valid_reg  <= 1'b0;
      rec_9_valid_reg  <= 1'b0;
      rec_10_valid_reg <= 1'b0;
    end else begin
      rec_1_valid_reg <= stat_take && out_job_last_reg;
      rec_2_valid_reg <= rec_1_valid_reg;
      rec_3_valid_reg <= rec_2_valid_reg;
      rec_9_valid_reg <= rec_8_valid;
      if (rec_9_valid_reg) begin
        rec_10_valid_reg <= 1'b1;
      end else if (rep_ready) begin
        rec_10_valid_reg <= 1'b0;
      end
    end
  end

  fi_eq_vpipe #(
      .N(RECIP_LAT)
  ) u_rec_valid (
      .aclk     (aclk),
      .aresetn  (work_resetn),
      .in_valid (rec_3_valid_reg),
      .out_valid(rec_8_valid)
  );

  assign rec_leave = rec_10_valid_reg && rep_ready;
  assign rep_valid = rec_10_valid_reg;
  assign rep_data  = {{(`FI_REP_W - REC_W) {1'b0}}, rec_10_reg};

  always @(posedge aclk) begin
    if (rec_leave) begin
      done_tag_reg <= rec_10_reg[12+:4];
    end else if (take) begin
      done_tag_reg <= out_tag;
    end
  end

  assign busy = out_valid_reg || fifo_valid || (flush && (open_reg != {NTAG{1'b0}}));

endmodule
