`include "fi_defs.vh"

module fi_search (
    input  wire                            aclk,
    input  wire                            aresetn,
    input  wire                            flush,
    input  wire                            sv_valid,
    input  wire [           `FI_VEC_W-1:0] sv_data,
    input  wire [           `FI_IDX_W-1:0] sv_index,
    input  wire                            cfg_scs,
    /* verilator lint_off UNUSEDSIGNAL */  // the size is taken from its low bits
    input  wire [      `FI_FFT_LOG2_W-1:0] cfg_fft_log2,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [         `FI_PHASE_W-1:0] cfg_ssb_mix,
    input  wire                            srch_start,
    input  wire [                    23:0] srch_window,
    output wire                            srch_busy,
    output wire                            srch_done,
    output wire [`FI_NPEAK*`FI_PEAK_W-1:0] srch_peaks,
    output wire                            rep_valid,
    input  wire                            rep_ready,
    output wire [           `FI_REP_W-1:0] rep_data
);

  localparam NSTAGE = 4;
  localparam IQ_W = `FI_IQ_W;
  localparam NCHAN = 2 * `FI_NANT;
  localparam SAMPLE_W = 8;
  localparam WINDOW_W = 24;
  localparam REP_WORDS = 7;
  localparam [2:0] DRAIN_LAST = 3'd3;
  localparam [2:0] SETTLE_LAST = 3'd3;

  // mixer to the ssb centre
  wire                 mix_valid;
  wire [`FI_VEC_W-1:0] mix_data;
  wire [`FI_IDX_W-1:0] mix_index;

  fi_search_mix u_mix (
      .aclk     (aclk),
      .aresetn  (aresetn),
      .flush    (flush),
      .in_valid (sv_valid),
      .in_data  (sv_data),
      .in_index (sv_index),
      .mix_word (cfg_ssb_mix),
      .out_valid(mix_valid),
      .out_data (mix_data),
      .out_index(mix_index)
  );

  // half-band cascade, N/256 selects the tap point
  wire [                NSTAGE:0] hb_valid;
  wire [(NSTAGE+1)*`FI_VEC_W-1:0] hb_data;
  wire [(NSTAGE+1)*`FI_IDX_W-1:0] hb_index;

  assign hb_valid[0] = mix_valid;
  assign hb_data[0+:`FI_VEC_W] = mix_data;
  assign hb_index[0+:`FI_IDX_W] = mix_index;

  genvar s;
  generate
    for (s = 0; s < NSTAGE; s = s + 1) begin : g_stage
      fi_search_hb #(
          .LANES((s == 0) ? 2 : 1)
      ) u_hb (
          .aclk     (aclk),
          .aresetn  (aresetn),
          .flush    (flush),
          .in_valid (hb_valid[s]),
          .in_data  (hb_data[s*`FI_VEC_W+:`FI_VEC_W]),
          .in_index (hb_index[s*`FI_IDX_W+:`FI_IDX_W]),
          .out_valid(hb_valid[s+1]),
          .out_data (hb_data[(s+1)*`FI_VEC_W+:`FI_VEC_W]),
          .out_index(hb_index[(s+1)*`FI_IDX_W+:`FI_IDX_W])
      );
    end
  endgenerate

  // sizes of 256 to 4096 points need zero to four stages, which are the low
  // three bits of their log2 size. The shadow registers refuse other sizes.
  wire [2:0] stages;

  assign stages = cfg_fft_log2[2:0];

  // decimated sample, requantized to 8 bits
  wire [`FI_VEC_W-1:0] dec_data;
  reg                  q_valid_reg;
  reg  [         63:0] q_data_reg;
  reg  [`FI_IDX_W-1:0] q_index_reg;
  reg  [          3:0] round_shift;

  assign dec_data = hb_data[stages*`FI_VEC_W+:`FI_VEC_W];

  always @(*) begin
    round_shift = 4'd8 - {2'd0, stages[2:1]};
  end

  always @(posedge aclk) begin
    if (!aresetn || flush) begin
      q_valid_reg <= 1'b0;
    end else begin
      q_valid_reg <= hb_valid[stages];
    end
  end

  always @(posedge aclk) begin
    q_index_reg <= hb_index[stages*`FI_IDX_W+:`FI_IDX_W];
  end

  genvar c;
  generate
    for (c = 0; c < NCHAN; c = c + 1) begin : g_quant
      wire signed [IQ_W:0] rounded;
      wire signed [IQ_W:0] shifted;
      wire [SAMPLE_W-1:0] narrow;

      assign rounded = $signed(
          dec_data[c*IQ_W+:IQ_W]
      ) + $signed(
          {1'b0, 16'd1 << (round_shift - 1'b1)}
      );
      assign shifted = rounded >>> round_shift;

      fi_search_sat #(
          .IN_W (IQ_W + 1),
          .OUT_W(SAMPLE_W)
      ) u_sat (
          .in_data (shifted),
          .out_data(narrow)
      );

      always @(posedge aclk) begin
        q_data_reg[c*SAMPLE_W+:SAMPLE_W] <= narrow;
      end
    end
  endgenerate


  // search control
  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_RUN = 3'd1;
  localparam [2:0] ST_DRAIN = 3'd2;
  localparam [2:0] ST_SETTLE = 3'd3;
  localparam [2:0] ST_REPORT = 3'd4;

  reg  [          2:0] state_reg;
  reg  [ WINDOW_W-1:0] window_reg;
  reg  [ WINDOW_W-1:0] jobs_reg;
  reg  [ WINDOW_W-1:0] cands_reg;
  reg  [          2:0] step_reg;
  reg                  overrun_seen_reg;
  reg                  done_reg;
  reg                  rep_valid_reg;
  reg                  clear_reg;

  wire                 job_start;
  wire                 job_mark;
  wire                 overrun;
  wire                 cand_valid;
  wire                 cand_mark;
  wire [`FI_IDX_W-1:0] cand_tag;
  wire [         25:0] cand_energy;
  wire [         83:0] cand_num;
  wire [         11:0] cand_hyp;
  wire                 norm_valid;
  wire                 norm_mark;
  wire [`FI_IDX_W-1:0] norm_tag;
  wire [         15:0] norm_metric;
  wire [          1:0] norm_nid2;
  wire [          3:0] norm_hyp;
  wire [          3:0] peak_count;
  wire                 drain;

  assign job_mark = (state_reg == ST_RUN) && (jobs_reg != window_reg);
  assign drain    = (state_reg == ST_DRAIN);

  always @(posedge aclk) begin
    if (!aresetn || flush) begin
      state_reg        <= ST_IDLE;
      window_reg       <= {WINDOW_W{1'b0}};
      jobs_reg         <= {WINDOW_W{1'b0}};
      cands_reg        <= {WINDOW_W{1'b0}};
      step_reg         <= 3'd0;
      overrun_seen_reg <= 1'b0;
      done_reg         <= 1'b0;
      rep_valid_reg    <= 1'b0;
      clear_reg        <= 1'b0;
    end else begin
      done_reg  <= 1'b0;
      clear_reg <= 1'b0;
      if (overrun && (state_reg != ST_IDLE)) begin
        overrun_seen_reg <= 1'b1;
      end
      if (job_start && job_mark) begin
        jobs_reg <= jobs_reg + 1'b1;
      end
      if (norm_valid && norm_mark) begin
        cands_reg <= cands_reg + 1'b1;
      end
      case (state_reg)
        ST_IDLE: begin
          if (srch_start) begin
            state_reg        <= ST_RUN;
            window_reg       <= srch_window;
            jobs_reg         <= {WINDOW_W{1'b0}};
            cands_reg        <= {WINDOW_W{1'b0}};
            overrun_seen_reg <= 1'b0;
            clear_reg        <= 1'b1;
          end
        end
        ST_RUN: begin
          if ((jobs_reg == window_reg) && (cands_reg == window_reg)) begin
            state_reg <= ST_DRAIN;
            step_reg  <= 3'd0;
          end
        end
        ST_DRAIN: begin
          step_reg <= step_reg + 1'b1;
          if (step_reg == DRAIN_LAST) begin
            state_reg <= ST_SETTLE;
            step_reg  <= 3'd0;
          end
        end
        ST_SETTLE: begin
          step_reg <= step_reg + 1'b1;
          if (step_reg == SETTLE_LAST) begin
            state_reg     <= ST_REPORT;
            done_reg      <= 1'b1;
            rep_valid_reg <= 1'b1;
          end
        end
        default: begin
          if (rep_ready) begin
            rep_valid_reg <= 1'b0;
            state_reg     <= ST_IDLE;
          end
        end
      endcase
    end
  end

  fi_search_corr u_corr (
      .aclk       (aclk),
      .aresetn    (aresetn),
      .flush      (flush),
      .scs        (cfg_scs),
      .in_valid   (q_valid_reg),
      .in_data    (q_data_reg),
      .in_tag     (q_index_reg),
      .job_mark   (job_mark),
      .job_start  (job_start),
      .overrun    (overrun),
      .cand_valid (cand_valid),
      .cand_mark  (cand_mark),
      .cand_tag   (cand_tag),
      .cand_energy(cand_energy),
      .cand_num   (cand_num),
      .cand_hyp   (cand_hyp)
  );

  fi_search_norm u_norm (
      .aclk      (aclk),
      .aresetn   (aresetn),
      .flush     (flush),
      .in_valid  (cand_valid),
      .in_num    (cand_num),
      .in_hyp    (cand_hyp),
      .in_energy (cand_energy),
      .in_mark   (cand_mark),
      .in_tag    (cand_tag),
      .out_valid (norm_valid),
      .out_mark  (norm_mark),
      .out_tag   (norm_tag),
      .out_metric(norm_metric),
      .out_nid2  (norm_nid2),
      .out_hyp   (norm_hyp)
  );

  // window end back to the full-rate start of the pss useful part
  reg [`FI_IDX_W-1:0] back_offset;

  always @(*) begin
    case (stages)
      3'd0: back_offset = 32'd255;
      3'd1: back_offset = 32'd515;
      3'd2: back_offset = 32'd1035;
      3'd3: back_offset = 32'd2075;
      default: back_offset = 32'd4155;
    endcase
  end

  fi_search_peak u_peak (
      .aclk      (aclk),
      .aresetn   (aresetn),
      .clear     (clear_reg || flush),
      .in_valid  (norm_valid && norm_mark),
      .in_metric (norm_metric),
      .in_nid2   (norm_nid2),
      .in_hyp    (norm_hyp),
      .in_start  (norm_tag - back_offset),
      .drain     (drain),
      .peaks     (srch_peaks),
      .peak_count(peak_count)
  );

  // search record: header, then the three best peaks
  reg [`FI_REP_W-1:0] rep_data_reg;

  always @(*) begin
    rep_data_reg = {`FI_REP_W{1'b0}};
    rep_data_reg[7:0] = `FI_REC_SEARCH;
    rep_data_reg[11:8] = REP_WORDS[3:0];
    rep_data_reg[19:16] = peak_count;
    rep_data_reg[20] = overrun_seen_reg;
    rep_data_reg[32+:3*`FI_PEAK_W] = srch_peaks[0+:3*`FI_PEAK_W];
  end

  assign srch_busy = (state_reg != ST_IDLE);
  assign srch_done = done_reg;
  assign rep_valid = rep_valid_reg;
  assign rep_data  = rep_data_reg;

endmodule
