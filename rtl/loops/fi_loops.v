`include "fi_defs.vh"

module fi_loops (
    input  wire                      aclk,
    input  wire                      aresetn,
    input  wire                      flush,
    input  wire                      sv_valid,
    input  wire [     `FI_IDX_W-1:0] sv_index,
    input  wire                      est_valid,
    input  wire [     `FI_EST_W-1:0] est,
    input  wire                      pil_cfo_valid,
    input  wire [              15:0] pil_cfo,
    input  wire                      fpt_valid,
    input  wire [              15:0] fpt_timing,
    input  wire [     `FI_SYM_W-1:0] pil_sym,
    input  wire [    `FI_SLOT_W-1:0] pil_slot,
    input  wire [     `FI_SYM_W-1:0] pil_first,
    input  wire [   `FI_EPOCH_W-1:0] pil_epoch,
    input  wire                      cfg_scs,
    input  wire [`FI_FFT_LOG2_W-1:0] cfg_fft_log2,
    input  wire [     `FI_PRB_W-1:0] cfg_n_prb,
    input  wire [ `FI_BACKOFF_W-1:0] cfg_backoff,
    /* verilator lint_off UNUSEDSIGNAL */  // two 5-bit shifts in each gain word
    input  wire [              15:0] cfg_afc_gain,
    input  wire [              15:0] cfg_tim_gain,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [               1:0] cfg_loop_en,
    input  wire [   `FI_PHASE_W-1:0] cfg_carrier_step,
    input  wire                      place_valid,
    input  wire [     `FI_IDX_W-1:0] place_index,
    input  wire [     `FI_SYM_W-1:0] place_sym,
    input  wire [    `FI_SLOT_W-1:0] place_slot,
    input  wire                      renum_valid,
    input  wire [    `FI_SLOT_W-1:0] renum_slot,
    input  wire                      fw_nco_valid,
    input  wire [   `FI_PHASE_W-1:0] fw_nco_word,
    input  wire                      tl_stop,
    input  wire                      events_room,
    input  wire                      acq_valid,
    input  wire [     `FI_ACQ_W-1:0] acq_data,
    output wire                      tl_valid,
    output wire [      `FI_TL_W-1:0] tl_event,
    output wire                      tl_boundary,
    output wire                      tl_running,
    output wire                      nco_valid,
    output wire [   `FI_PHASE_W-1:0] nco_word,
    output wire                      nco_immediate,
    output wire [     `FI_IDX_W-1:0] nco_index,
    output wire                      slip_valid,
    output wire                      slip_insert,
    output wire [     `FI_IDX_W-1:0] slip_index,
    output wire [   `FI_PHASE_W-1:0] afc_word,
    output wire [              15:0] tim_err,
    output wire                      rep_valid,
    input  wire                      rep_ready,
    output wire [     `FI_REP_W-1:0] rep_data,
    output wire [    `FI_NEPOCH-1:0] held_epochs
);

  localparam IDX_W = `FI_IDX_W;
  localparam SYM_W = `FI_SYM_W;
  localparam SLOT_W = `FI_SLOT_W;
  localparam CP_W = `FI_CP_W;
  localparam LOG2_W = `FI_FFT_LOG2_W;
  localparam EPOCH_W = `FI_EPOCH_W;
  localparam W = 32;
  localparam K_W = 12;
  localparam P_W = W + K_W;
  localparam [SYM_W-1:0] LAST_SYM = 4'd13;
  localparam [3:0] LOOP_WORDS = 4'd8;
  localparam [4:0] SHIFT_OFF = 5'd31;

  localparam S_IDLE = 4'd0;
  localparam S_NEXT = 4'd1;
  localparam S_SLIP = 4'd2;
  localparam S_REF = 4'd3;
  localparam S_REF_WAIT = 4'd4;
  localparam S_WIN = 4'd5;
  localparam S_WIN_WAIT = 4'd6;
  localparam S_CAR = 4'd7;
  localparam S_CAR_WAIT = 4'd8;
  localparam S_EMIT = 4'd9;
  localparam S_INPUT = 4'd10;
  localparam S_CONV = 4'd11;
  localparam S_CONV_WORD = 4'd12;

  reg         [          3:0] state_reg;

  // timeline
  reg                         running_reg;
  reg         [  EPOCH_W-1:0] epoch_reg;
  reg                         first_reg;
  reg                         armed_reg;
  reg                         due_reg;
  reg                         lead_reg;
  reg         [    IDX_W-1:0] ann_start_reg;
  reg         [    IDX_W-1:0] ann_len_reg;
  reg         [    SYM_W-1:0] ann_sym_reg;
  reg         [   SLOT_W-1:0] ann_slot_reg;
  reg         [          3:0] ann_class_reg;
  reg                         ann_scs_reg;
  reg         [   LOG2_W-1:0] ann_log2_reg;
  reg                         renum_pend_reg;
  reg         [   SLOT_W-1:0] renum_slot_reg;
  reg                         place_pend_reg;
  reg         [    IDX_W-1:0] new_start_reg;
  reg         [    SYM_W-1:0] new_sym_reg;
  reg         [   SLOT_W-1:0] new_slot_reg;
  reg         [          3:0] new_class_reg;
  reg         [     CP_W-1:0] new_cp_reg;
  reg                         new_scs_reg;
  reg         [   LOG2_W-1:0] new_log2_reg;
  reg         [          2:0] shift_h_reg;
  reg                         new_first_reg;

  reg         [    IDX_W-1:0] place_index_reg;
  reg         [    SYM_W-1:0] place_sym_reg;
  reg         [   SLOT_W-1:0] place_slot_reg;

  // loop state
  reg signed  [        W-1:0] freq_reg;
  reg signed  [        W-1:0] freq_int_reg;
  reg signed  [        W-1:0] time_reg;
  reg signed  [        W-1:0] time_int_reg;
  reg         [         15:0] net_slip_reg;
  reg         [         15:0] slips_reg;
  reg         [         15:0] inserts_reg;
  reg         [        W-1:0] base_reg;
  reg                         base_pend_reg;
  reg                         base_fresh_reg;
  reg                         conv_reg;
  reg         [        W-1:0] base_new_reg;
  reg signed  [        W-1:0] fn_cur_reg;
  reg signed  [        W-1:0] fn_next_reg;
  reg                         fn_switch_reg;
  reg                         acq_done_reg;
  reg signed  [        W-1:0] time_ref_reg;
  reg         [        W-1:0] phase_res_reg;
  reg         [        W-1:0] phase_win_reg;
  reg signed  [        W-1:0] delta_prev_reg;
  reg signed  [        W-1:0] delta_reg;
  reg         [        W-1:0] carrier_reg;
  reg         [        W-1:0] carrier_end_reg;
  reg         [          1:0] slip_adj_reg;

  // outputs
  reg                         tl_valid_reg;
  reg         [ `FI_TL_W-1:0] tl_event_reg;
  reg                         tl_boundary_reg;
  reg                         nco_valid_reg;
  reg         [        W-1:0] nco_word_reg;
  reg                         nco_immediate_reg;
  reg         [    IDX_W-1:0] nco_index_reg;
  reg                         slip_valid_reg;
  reg                         slip_insert_reg;
  reg         [    IDX_W-1:0] slip_index_reg;
  reg         [        W-1:0] afc_word_reg;
  reg         [         15:0] tim_err_reg;
  reg                         loop_rec_valid_reg;
  reg                         reissue_reg;
  wire                        reissue;
  reg         [`FI_REP_W-1:0] loop_rec_reg;

  // shift-and-add multiplier
  reg                         mul_start;
  reg signed  [        W-1:0] mul_a;
  reg signed  [      K_W-1:0] mul_k;
  wire                        mul_busy;
  wire signed [      P_W-1:0] mul_product;
  wire                        mul_done;

  fi_loops_mul #(
      .A_W(W),
      .K_W(K_W)
  ) u_mul (
      .aclk   (aclk),
      .aresetn(aresetn && !flush),
      .start  (mul_start),
      .a      (mul_a),
      .k      (mul_k),
      .busy   (mul_busy),
      .product(mul_product)
  );

  assign mul_done = !mul_start && !mul_busy;

  // symbol classes, cp = c * N / 128
  function [3:0] cp_class;
    input scs;
    input [SYM_W-1:0] sym;
    begin
      if (scs) begin
        cp_class = (sym == 4'd0) ? 4'd11 : 4'd9;
      end else begin
        cp_class = (sym == 4'd0 || sym == 4'd7) ? 4'd10 : 4'd9;
      end
    end
  endfunction

  // shifts of 31 remove a loop term
  function signed [W-1:0] scaled;
    input signed [W-1:0] value;
    input [4:0] shift;
    begin
      scaled = (shift == SHIFT_OFF) ? $signed({W{1'b0}}) : (value >>> shift);
    end
  endfunction

  // power-of-two rescaling, left for a positive amount
  function signed [W-1:0] rescaled;
    input signed [W-1:0] value;
    input signed [4:0] amount;
    begin
      if (amount[4]) begin
        rescaled = value >>> (-amount);
      end else begin
        rescaled = value <<< amount;
      end
    end
  endfunction

  wire        [ IDX_W-1:0] from_ann;
  wire        [ SYM_W-1:0] next_sym;
  wire                     wraps;
  wire        [       3:0] next_class;
  wire        [SLOT_W-1:0] next_slot;
  wire        [ IDX_W-1:0] fft_len;
  wire signed [     W-1:0] slip_scaled;
  wire signed [     W-1:0] time_dev;
  wire signed [     W-1:0] freq_rounded;
  wire        [     W-1:0] half_h;
  wire                     freq_en;
  wire                     time_en;

  assign from_ann = sv_index - ann_start_reg;
  assign wraps = (ann_sym_reg == LAST_SYM);
  assign next_sym = first_reg ? place_sym_reg : (wraps ? 4'd0 : ann_sym_reg + 1'b1);
  assign next_slot  = first_reg ? place_slot_reg : (!wraps ? ann_slot_reg : (renum_pend_reg ? renum_slot_reg : ann_slot_reg + 1'b1));
  assign next_class = cp_class(cfg_scs, next_sym);
  assign fft_len = {{(IDX_W - 1) {1'b0}}, 1'b1} << new_log2_reg;
  assign half_h     = (shift_h_reg == 3'd0) ? {W{1'b0}} : ({{(W - 1) {1'b0}}, 1'b1} << (shift_h_reg - 1'b1));
  assign freq_rounded = (freq_reg + $signed(half_h)) >>> shift_h_reg;
  assign slip_scaled = {net_slip_reg, 16'd0};
  assign time_dev = time_reg - slip_scaled;
  assign freq_en = cfg_loop_en[0];
  assign time_en = cfg_loop_en[1];

  // lead point of the first event, p - (128 + c) N / 128 with c of the placed symbol
  wire [      3:0] first_class;
  wire [IDX_W-1:0] lead_len;
  wire [IDX_W-1:0] lead_diff;
  wire             lead_reached;

  assign first_class = cp_class(cfg_scs, place_sym_reg);
  assign lead_len = {{(IDX_W - 8) {1'b0}}, 4'b1000, first_class} << (cfg_fft_log2 - 4'd7);
  assign lead_diff = sv_index + lead_len - place_index_reg;
  assign lead_reached = !lead_diff[IDX_W-1];

  // the log2 N - 8 conversion shift
  /* verilator lint_off UNUSEDSIGNAL */  // log2 N is 8 to 12
  wire [`FI_FFT_LOG2_W-1:0] log2_less;
  /* verilator lint_on UNUSEDSIGNAL */

  assign log2_less = cfg_fft_log2 - 4'd8;

  // loop inputs against the state of their symbols
  wire                input_pending;
  wire                input_take;
  wire                event_go;
  wire                err_valid;
  wire                err_cp;
  wire                err_freq_use;
  wire                err_time_use;
  wire signed [W-1:0] err_freq;
  wire signed [W-1:0] err_time;
  wire signed [W-1:0] err_acq;
  wire        [ 31:0] drops;
  wire                table_clear;
  wire                count_clear;
  wire                rec_valid;
  wire                abort;

  assign input_take = (state_reg == S_IDLE) && !place_pend_reg && !event_go && input_pending;
  assign count_clear = (state_reg == S_IDLE) && place_pend_reg;
  assign table_clear = count_clear || (state_reg == S_CONV);
  assign rec_valid = (state_reg == S_EMIT) && !abort;

  // a due event waits while fi_fft or fi_cpml has no room for it
  assign event_go = due_reg && running_reg && events_room;

  fi_loops_fuse u_fuse (
      .aclk         (aclk),
      .aresetn      (aresetn),
      .flush        (flush),
      .est_valid    (est_valid),
      .est          (est),
      .pil_cfo_valid(pil_cfo_valid),
      .pil_cfo      (pil_cfo),
      .fpt_valid    (fpt_valid),
      .fpt_timing   (fpt_timing),
      .pil_sym      (pil_sym),
      .pil_slot     (pil_slot),
      .pil_first    (pil_first),
      .pil_epoch    (pil_epoch),
      .epoch        (epoch_reg),
      .table_clear  (table_clear),
      .count_clear  (count_clear),
      .rec_valid    (rec_valid),
      .rec_sym      (new_sym_reg),
      .rec_slot     (new_slot_reg),
      .rec_class    (new_class_reg),
      .rec_scs      (new_scs_reg),
      .rec_slip     (net_slip_reg),
      .rec_freq     (freq_reg),
      .rec_fn       (fn_cur_reg),
      .rec_tref     (time_ref_reg),
      .freq         (freq_reg),
      .time_now     (time_reg),
      .pending      (input_pending),
      .take         (input_take),
      .err_valid    (err_valid),
      .err_cp       (err_cp),
      .err_freq_use (err_freq_use),
      .err_time_use (err_time_use),
      .err_freq     (err_freq),
      .err_time     (err_time),
      .err_acq      (err_acq),
      .drops        (drops),
      .held_epochs  (held_epochs)
  );

  // sequencer
  wire signed [  W-1:0] mul_low;
  /* verilator lint_off UNUSEDSIGNAL */  // the phase wraps at one turn
  wire signed [P_W-1:0] mul_shifted;
  wire        [  W-1:0] cpe_sum;
  wire        [  W-1:0] ramp_value;
  /* verilator lint_on UNUSEDSIGNAL */
  wire        [  W-1:0] step_shifted;
  wire        [  W-1:0] step_body;
  wire                  scs_up;
  wire                  scs_down;
  wire        [    4:0] new_rate;
  wire        [    4:0] ann_rate;
  wire signed [    4:0] rate_shift;
  wire signed [    4:0] size_shift;
  wire                  numerology_changed;
  wire                  in_event;
  wire        [   15:0] cpe_value;
  wire        [  W-1:0] ramp_sum;
  wire signed [  W-1:0] nco_offset;

  assign mul_low = mul_product[W-1:0];
  assign mul_shifted = mul_product >>> shift_h_reg;
  assign step_shifted = cfg_carrier_step << (shift_h_reg + 1'b1);
  assign step_body = cfg_carrier_step << new_log2_reg;
  assign cpe_sum = carrier_reg - phase_win_reg + 32'd32768;
  assign cpe_value = cpe_sum[31:16];
  assign ramp_sum     = {8'd0, cfg_backoff, 16'd0} + time_ref_reg - slip_scaled + (32'd1 << (shift_h_reg + 2'd3));
  assign ramp_value = ramp_sum >> ({1'b0, shift_h_reg} + 4'd4);
  assign nco_offset = freq_rounded <<< shift_h_reg;

  // numerology change between consecutive events
  assign numerology_changed = !first_reg && (cfg_scs != ann_scs_reg || cfg_fft_log2 != ann_log2_reg);
  assign scs_up = new_scs_reg && !ann_scs_reg;
  assign scs_down = !new_scs_reg && ann_scs_reg;
  assign new_rate = {1'b0, new_log2_reg} + {4'd0, new_scs_reg};
  assign ann_rate = {1'b0, ann_log2_reg} + {4'd0, ann_scs_reg};
  assign rate_shift = $signed(new_rate - ann_rate);
  assign size_shift = $signed({1'b0, new_log2_reg} - {1'b0, ann_log2_reg});

  // a stop or a new placement drops the event being computed
  assign abort = tl_stop || place_pend_reg;
  assign in_event = (state_reg >= S_NEXT && state_reg <= S_EMIT) || state_reg == S_CONV ||
      state_reg == S_CONV_WORD;

  always @(*) begin
    mul_start = 1'b0;
    mul_a     = {W{1'b0}};
    mul_k     = {K_W{1'b0}};
    case (state_reg)
      S_REF: begin
        mul_start = !(new_first_reg || new_sym_reg == 4'd0);
        mul_a     = delta_prev_reg;
        mul_k     = {K_W{1'b0}} + 12'd256 + {7'd0, ann_class_reg, 1'b0};
      end
      S_WIN: begin
        mul_start = 1'b1;
        mul_a     = delta_reg;
        mul_k     = ({7'd0, new_class_reg, 1'b0} << shift_h_reg) - {4'd0, cfg_backoff};
      end
      S_CAR: begin
        mul_start = 1'b1;
        mul_a     = step_shifted;
        mul_k     = {8'd0, new_class_reg};
      end
      default: begin
      end
    endcase
  end

  always @(posedge aclk) begin
    if (!aresetn || flush) begin
      state_reg          <= S_IDLE;
      running_reg        <= 1'b0;
      epoch_reg          <= {EPOCH_W{1'b0}};
      first_reg          <= 1'b0;
      armed_reg          <= 1'b0;
      due_reg            <= 1'b0;
      lead_reg           <= 1'b0;
      renum_pend_reg     <= 1'b0;
      place_pend_reg     <= 1'b0;
      freq_reg           <= {W{1'b0}};
      freq_int_reg       <= {W{1'b0}};
      time_reg           <= {W{1'b0}};
      time_int_reg       <= {W{1'b0}};
      net_slip_reg       <= 16'd0;
      slips_reg          <= 16'd0;
      inserts_reg        <= 16'd0;
      base_pend_reg      <= 1'b0;
      fn_cur_reg         <= {W{1'b0}};
      fn_next_reg        <= {W{1'b0}};
      fn_switch_reg      <= 1'b0;
      acq_done_reg       <= 1'b0;
      tl_valid_reg       <= 1'b0;
      tl_boundary_reg    <= 1'b0;
      nco_valid_reg      <= 1'b0;
      nco_immediate_reg  <= 1'b0;
      slip_valid_reg     <= 1'b0;
      loop_rec_valid_reg <= 1'b0;
      reissue_reg        <= aresetn;
      if (!aresetn) begin
        base_reg    <= {W{1'b0}};
        shift_h_reg <= 3'd0;
      end
    end else begin
      tl_valid_reg       <= 1'b0;
      tl_boundary_reg    <= 1'b0;
      nco_valid_reg      <= 1'b0;
      nco_immediate_reg  <= 1'b0;
      slip_valid_reg     <= 1'b0;
      loop_rec_valid_reg <= 1'b0;

      if (renum_valid) begin
        renum_pend_reg <= 1'b1;
      end
      if (place_valid) begin
        place_pend_reg <= 1'b1;
      end
      if (armed_reg && sv_valid && !from_ann[IDX_W-1]) begin
        due_reg   <= 1'b1;
        armed_reg <= 1'b0;
      end
      if (lead_reg && lead_reached) begin
        due_reg  <= 1'b1;
        lead_reg <= 1'b0;
      end

      reissue_reg <= 1'b0;

      // firmware nco word
      if (fw_nco_valid) begin
        if (running_reg) begin
          base_pend_reg <= 1'b1;
        end else begin
          base_reg          <= fw_nco_word;
          freq_reg          <= {W{1'b0}};
          freq_int_reg      <= {W{1'b0}};
          fn_cur_reg        <= {W{1'b0}};
          fn_next_reg       <= {W{1'b0}};
          fn_switch_reg     <= 1'b0;
          nco_valid_reg     <= 1'b1;
          nco_immediate_reg <= 1'b1;
          nco_word_reg      <= fw_nco_word;
        end
      end

      case (state_reg)
        S_IDLE: begin
          if (place_pend_reg) begin
            place_pend_reg <= place_valid;
            running_reg    <= 1'b1;
            epoch_reg      <= epoch_reg + 1'b1;
            first_reg      <= 1'b1;
            due_reg        <= lead_reached;
            lead_reg       <= !lead_reached;
            armed_reg      <= 1'b0;
            time_reg       <= {W{1'b0}};
            time_int_reg   <= {W{1'b0}};
            net_slip_reg   <= 16'd0;
            slips_reg      <= 16'd0;
            inserts_reg    <= 16'd0;
            acq_done_reg   <= 1'b0;
            renum_pend_reg <= 1'b0;
            base_fresh_reg <= 1'b0;
            conv_reg       <= 1'b0;
          end else if (event_go) begin
            state_reg <= S_NEXT;
            due_reg   <= 1'b0;
          end else if (input_pending) begin
            state_reg <= S_INPUT;
          end
        end

        // next symbol and propagation
        S_NEXT: begin
          new_first_reg <= first_reg;
          new_sym_reg   <= next_sym;
          new_slot_reg  <= next_slot;
          new_class_reg <= next_class;
          new_cp_reg    <= {6'd0, next_class} << (cfg_fft_log2 - 4'd7);
          new_scs_reg   <= cfg_scs;
          new_log2_reg  <= cfg_fft_log2;
          new_start_reg <= first_reg ? place_index_reg : ann_start_reg + ann_len_reg;
          shift_h_reg   <= log2_less[2:0];
          if (!first_reg && wraps) begin
            renum_pend_reg <= 1'b0;
          end
          if (!first_reg && freq_en) begin
            freq_reg <= freq_reg + freq_int_reg;
          end
          if (!first_reg && time_en) begin
            time_reg <= time_reg + time_int_reg;
          end
          if (!first_reg && wraps && fn_switch_reg) begin
            fn_cur_reg    <= fn_next_reg;
            fn_switch_reg <= 1'b0;
          end
          first_reg <= 1'b0;
          state_reg <= numerology_changed ? S_CONV : S_SLIP;
        end

        // loop state into the units of the new numerology
        S_CONV: begin
          if (scs_down) begin
            freq_reg     <= freq_reg <<< 1;
            freq_int_reg <= freq_int_reg <<< 2;
          end else if (scs_up) begin
            freq_reg     <= freq_reg >>> 1;
            freq_int_reg <= freq_int_reg >>> 2;
          end
          time_reg     <= rescaled(time_dev, rate_shift);
          time_int_reg <= rescaled(time_int_reg, size_shift);
          net_slip_reg <= 16'd0;
          conv_reg     <= 1'b1;
          if (!base_fresh_reg) begin
            base_reg <= rescaled(base_reg, -rate_shift);
          end
          state_reg <= S_CONV_WORD;
        end
        S_CONV_WORD: begin
          fn_cur_reg    <= nco_offset;
          fn_switch_reg <= 1'b0;
          nco_word_reg  <= base_reg + freq_rounded;
          state_reg     <= S_SLIP;
        end

        // at most one slip or insert, at the cp start, issued with the event
        S_SLIP: begin
          slip_adj_reg <= 2'd0;
          if (time_en && !new_first_reg) begin
            if (time_dev >= 32'sd65536) begin
              net_slip_reg    <= net_slip_reg + 1'b1;
              slips_reg       <= slips_reg + 1'b1;
              slip_insert_reg <= 1'b0;
              slip_index_reg  <= new_start_reg;
              slip_adj_reg    <= 2'b01;
            end else if (time_dev <= -32'sd65536) begin
              net_slip_reg    <= net_slip_reg - 1'b1;
              inserts_reg     <= inserts_reg + 1'b1;
              slip_insert_reg <= 1'b1;
              slip_index_reg  <= new_start_reg;
              slip_adj_reg    <= 2'b11;
            end
          end
          delta_reg <= freq_reg - fn_cur_reg;
          state_reg <= S_REF;
        end

        // residual phase at the symbol start
        S_REF: begin
          if (new_first_reg || new_sym_reg == 4'd0) begin
            time_ref_reg  <= time_reg;
            phase_res_reg <= {W{1'b0}};
            state_reg     <= S_WIN;
          end else begin
            state_reg <= S_REF_WAIT;
          end
        end
        S_REF_WAIT: begin
          if (mul_done) begin
            phase_res_reg <= phase_res_reg + mul_low;
            state_reg     <= S_WIN;
          end
        end

        // and at the fft window
        S_WIN: begin
          state_reg <= S_WIN_WAIT;
        end
        S_WIN_WAIT: begin
          if (mul_done) begin
            phase_win_reg <= phase_res_reg + mul_shifted[W-1:0];
            state_reg     <= S_CAR;
          end
        end

        // nr carrier phase at the useful part, from the end of the previous body
        S_CAR: begin
          state_reg <= S_CAR_WAIT;
        end
        S_CAR_WAIT: begin
          if (mul_done) begin
            carrier_reg <= (new_first_reg ? {W{1'b0}} : carrier_end_reg) + mul_low +
                ((slip_adj_reg == 2'b01) ? cfg_carrier_step : (slip_adj_reg == 2'b11) ? -cfg_carrier_step : {W{1'b0}});
            state_reg <= S_EMIT;
          end
        end

        S_EMIT: begin
          state_reg <= S_IDLE;
          if (!abort) begin
            tl_valid_reg <= 1'b1;
            tl_event_reg <= {
              epoch_reg,
              cfg_n_prb,
              cfg_backoff,
              cpe_value,
              ramp_value[19:0],
              new_slot_reg,
              new_sym_reg,
              new_scs_reg,
              new_log2_reg,
              new_cp_reg,
              new_start_reg
            };
            slip_valid_reg <= slip_adj_reg[0];
            carrier_end_reg <= carrier_reg + step_body;
            ann_start_reg <= new_start_reg;
            ann_len_reg <= fft_len + {{(IDX_W - CP_W) {1'b0}}, new_cp_reg};
            ann_sym_reg <= new_sym_reg;
            ann_slot_reg <= new_slot_reg;
            ann_class_reg <= new_class_reg;
            ann_scs_reg <= new_scs_reg;
            ann_log2_reg <= new_log2_reg;
            delta_prev_reg <= delta_reg;
            armed_reg <= 1'b1;
            base_fresh_reg <= 1'b0;
            if (conv_reg) begin
              nco_valid_reg <= 1'b1;
              nco_index_reg <= new_start_reg;
              conv_reg      <= 1'b0;
            end
            if (new_sym_reg == LAST_SYM) begin
              tl_boundary_reg    <= 1'b1;
              nco_valid_reg      <= 1'b1;
              nco_index_reg      <= new_start_reg + fft_len + {{(IDX_W - CP_W) {1'b0}}, new_cp_reg};
              fn_switch_reg      <= 1'b1;
              loop_rec_valid_reg <= 1'b1;
              if (base_pend_reg) begin
                base_reg       <= base_new_reg;
                base_pend_reg  <= 1'b0;
                base_fresh_reg <= 1'b1;
                freq_reg       <= {W{1'b0}};
                freq_int_reg   <= {W{1'b0}};
                fn_next_reg    <= {W{1'b0}};
                nco_word_reg   <= base_new_reg;
              end else begin
                fn_next_reg  <= nco_offset;
                nco_word_reg <= base_reg + freq_rounded;
              end
            end
          end
        end

        // one input, its errors come from the fusion pipeline
        S_INPUT: begin
          if (err_valid) begin
            state_reg <= S_IDLE;
            if (err_freq_use && freq_en) begin
              if (err_cp && !acq_done_reg) begin
                freq_reg     <= err_acq;
                freq_int_reg <= {W{1'b0}};
                acq_done_reg <= 1'b1;
              end else begin
                freq_reg     <= freq_reg + scaled(err_freq, cfg_afc_gain[4:0]);
                freq_int_reg <= freq_int_reg + scaled(err_freq, cfg_afc_gain[12:8]);
              end
            end
            if (err_time_use && time_en) begin
              time_reg     <= time_reg + scaled(err_time, cfg_tim_gain[4:0]);
              time_int_reg <= time_int_reg + scaled(err_time, cfg_tim_gain[12:8]);
            end
          end
        end

        default: begin
          state_reg <= S_IDLE;
        end
      endcase

      // stop and placement take effect between events and drop one being computed
      if (abort && in_event) begin
        state_reg <= S_IDLE;
      end
      if (tl_stop) begin
        running_reg <= 1'b0;
        due_reg     <= 1'b0;
        armed_reg   <= 1'b0;
        lead_reg    <= 1'b0;
      end
    end
  end

  always @(posedge aclk) begin
    if (renum_valid) begin
      renum_slot_reg <= renum_slot;
    end
    if (place_valid) begin
      place_index_reg <= place_index;
      place_sym_reg   <= place_sym;
      place_slot_reg  <= place_slot;
    end
    if (fw_nco_valid) begin
      base_new_reg <= fw_nco_word;
    end
    afc_word_reg <= base_reg + freq_rounded;
    if (time_dev[W-1] && time_dev[W-2:23] != {(W - 24) {1'b1}}) begin
      tim_err_reg <= 16'h8000;
    end else if (!time_dev[W-1] && time_dev[W-2:23] != {(W - 24) {1'b0}}) begin
      tim_err_reg <= 16'h7fff;
    end else begin
      tim_err_reg <= time_dev[23:8];
    end
    if (state_reg == S_EMIT && new_sym_reg == LAST_SYM) begin
      loop_rec_reg <= {
        drops,
        time_int_reg,
        freq_int_reg,
        inserts_reg,
        slips_reg,
        time_dev,
        freq_reg,
        base_pend_reg ? base_new_reg : base_reg + freq_rounded,
        new_slot_reg,
        4'd0,
        LOOP_WORDS,
        `FI_REC_LOOPS
      };
    end
  end

  fi_loops_rep u_rep (
      .aclk      (aclk),
      .aresetn   (aresetn),
      .flush     (flush),
      .loop_valid(loop_rec_valid_reg),
      .loop_data (loop_rec_reg),
      .acq_valid (acq_valid),
      .acq_data  (acq_data),
      .rep_valid (rep_valid),
      .rep_ready (rep_ready),
      .rep_data  (rep_data)
  );

  assign tl_valid      = tl_valid_reg;
  assign tl_event      = tl_event_reg;
  assign tl_boundary   = tl_boundary_reg;
  assign tl_running    = running_reg;

  // a flush clears F, so the base word alone goes to the nco. It leaves straight from
  // reissue_reg in the first cycle after the flush, because a beat accepted in that cycle
  // can be taken in the next one and must be rotated with the base word.
  assign reissue       = reissue_reg && !flush;
  assign nco_valid     = nco_valid_reg || reissue;
  assign nco_word      = reissue ? base_reg : nco_word_reg;
  assign nco_immediate = nco_immediate_reg || reissue;
  assign nco_index     = nco_index_reg;
  assign slip_valid    = slip_valid_reg;
  assign slip_insert   = slip_insert_reg;
  assign slip_index    = slip_index_reg;
  assign afc_word      = afc_word_reg;
  assign tim_err       = tim_err_reg;

endmodule
