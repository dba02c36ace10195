`include "fi_defs.vh"

module fi_ctrl_regs (
    input wire aclk,
    input wire aresetn,

    // register access
    input  wire        wr_valid,
    input  wire [15:0] wr_addr,
    input  wire [31:0] wr_data,
    input  wire        wr_full,
    output wire        wr_done,
    output wire        wr_error,
    input  wire        rd_valid,
    input  wire [15:0] rd_addr,
    output reg  [31:0] rd_data,
    output wire        rd_error,

    // flush
    output wire flush,
    input  wire ssb_idle,
    input  wire eq_idle,

    // active configuration
    output wire                      cfg_scs,
    output wire [`FI_FFT_LOG2_W-1:0] cfg_fft_log2,
    output wire [     `FI_PRB_W-1:0] cfg_n_prb,
    output wire [ `FI_BACKOFF_W-1:0] cfg_backoff,
    output wire [              15:0] cfg_afc_gain,
    output wire [              15:0] cfg_tim_gain,
    output wire [               1:0] cfg_loop_en,
    output wire [   `FI_PHASE_W-1:0] cfg_carrier_step,
    output wire [               5:0] cfg_cpml_win,
    output wire [              15:0] cfg_gate,
    output wire [              11:0] cfg_clip_thr,
    output wire [               4:0] cfg_pwr_log2win,
    output wire [   `FI_PHASE_W-1:0] cfg_ssb_mix,

    // commands
    output wire                       place_valid,
    output wire [      `FI_IDX_W-1:0] place_index,
    output wire [      `FI_SYM_W-1:0] place_sym,
    output wire [     `FI_SLOT_W-1:0] place_slot,
    input  wire                       place_hold,
    output wire                       renum_valid,
    output wire [     `FI_SLOT_W-1:0] renum_slot,
    output wire                       fw_nco_valid,
    output wire [    `FI_PHASE_W-1:0] fw_nco_word,
    output wire                       tl_stop,
    output wire                       srch_start,
    output wire [               23:0] srch_window,
    output wire                       cpml_acq_start,
    output wire [                3:0] cpml_acq_log2n,
    output wire                       coef_valid,
    output wire [`FI_COEF_ADDR_W-1:0] coef_addr,
    output wire [`FI_COEF_DATA_W-1:0] coef_data,

    // timeline and unit status
    input wire                            tl_valid,
    input wire [           `FI_SYM_W-1:0] tl_sym,
    input wire [          `FI_SLOT_W-1:0] tl_slot,
    input wire                            tl_boundary,
    input wire                            tl_running,
    input wire [           `FI_IDX_W-1:0] sv_index,
    input wire                            lane_err,
    input wire [                    15:0] slip_count,
    input wire [                    15:0] insert_count,
    input wire [         `FI_PHASE_W-1:0] nco_phase,
    input wire                            pwr_valid,
    input wire [                4*32-1:0] pwr,
    input wire [                4*16-1:0] clip_count,
    input wire                            srch_busy,
    input wire                            srch_done,
    input wire [`FI_NPEAK*`FI_PEAK_W-1:0] srch_peaks,
    input wire                            est_valid,
    /* verilator lint_off UNUSEDSIGNAL */  // the placement epoch is for fi_loops
    input wire [           `FI_EST_W-1:0] est,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [                    15:0] cpml_sco,
    input wire [         `FI_PHASE_W-1:0] afc_word,
    input wire [                    15:0] tim_err,
    input wire                            pil_cfo_valid,
    input wire [                    15:0] pil_cfo,
    input wire                            fpt_valid,
    input wire [                    15:0] fpt_timing,
    input wire                            page_drop_valid,
    input wire [          `FI_SLOT_W-1:0] page_drop_slot,
    input wire [           `FI_SYM_W-1:0] page_drop_sym,

    // job queue
    output wire [`FI_DESC_WORDS*32-1:0] desc,
    output wire                         commit_valid,
    input  wire                         commit_done,
    input  wire                         commit_error,
    input  wire [                  4:0] commit_cause,
    input  wire [        `FI_TAG_W-1:0] commit_tag,
    input  wire [         `FI_NJOB-1:0] hold_active,
    output wire                         hold_release_valid,
    output wire [        `FI_TAG_W-1:0] hold_release_tag,
    output wire                         timeline_reset,
    input  wire [         `FI_NJOB-1:0] tag_busy,
    input  wire [       2*`FI_NJOB-1:0] job_state,
    input  wire [         `FI_NJOB-1:0] job_reserved,
    input  wire [       `FI_NENTRY-1:0] entry_used,
    input  wire [                  4:0] queue_count,
    input  wire [                  2:0] entry_free_count,
    input  wire [        `FI_NPAGE-1:0] page_free,
    input  wire [                  4:0] page_free_count,
    input  wire                         job_end,
    input  wire                         job_failed,
    input  wire [                  4:0] retire_count,

    // measurement merge
    input  wire [ 1:0] meas_drop_count,
    input  wire        cpml_capture,
    input  wire [31:0] cpml_count,
    input  wire [31:0] cpml_re,
    input  wire [31:0] cpml_im,
    input  wire [31:0] cpml_energy,
    output wire        err_drop_valid,
    output wire [31:0] err_drop_info,
    output wire        err_commit_valid,
    output wire [31:0] err_commit_info,
    output wire        err_lane_valid,
    output wire        err_arm_valid,
    output wire        err_bus_valid,
    output wire [31:0] err_bus_info,
    output wire [15:0] meas_limit,

    output wire irq_event,
    output wire irq_error
);

  localparam [31:0] ID_VALUE = 32'h46495258;
  localparam [31:0] VERSION_VALUE = 32'h00010000;
  localparam [31:0] CAPS_VALUE = {8'd24, 2'd0, 3'd4, 3'd4, 3'd6, 5'd16, 8'd18};
  localparam NEVENT = 11;
  localparam NERROR = 12;
  localparam NCOUNTER = 5;
  localparam DESC_WORDS = `FI_DESC_WORDS;
  localparam SYM_WIDTH = `FI_SYM_W;
  localparam IDX_W = `FI_IDX_W;

  // word addresses
  localparam [13:0] A_ID = 14'h0000;
  localparam [13:0] A_VERSION = 14'h0001;
  localparam [13:0] A_CAPS = 14'h0002;
  localparam [13:0] A_CTRL = 14'h0004;
  localparam [13:0] A_STATE = 14'h0005;
  localparam [13:0] A_EVT_STATUS = 14'h0008;
  localparam [13:0] A_ERR_STATUS = 14'h0009;
  localparam [13:0] A_EVT_ENABLE = 14'h000A;
  localparam [13:0] A_ERR_ENABLE = 14'h000B;
  localparam [13:0] A_CNT_BASE = 14'h0010;
  localparam [13:0] A_SLIP_COUNT = 14'h0015;
  localparam [13:0] A_NCO_PHASE = 14'h0016;
  localparam [13:0] A_MEAS_LIMIT = 14'h0018;
  localparam [13:0] A_SH_BASE = 14'h0040;
  localparam [13:0] A_SH_ARM = 14'h0048;
  localparam [13:0] A_ACT_BASE = 14'h0050;
  localparam [13:0] A_PLACE_INDEX = 14'h0060;
  localparam [13:0] A_PLACE_POS = 14'h0061;
  localparam [13:0] A_PLACE_CMD = 14'h0062;
  localparam [13:0] A_RENUM = 14'h0063;
  localparam [13:0] A_NCO_LOAD = 14'h0064;
  localparam [13:0] A_TL_POS = 14'h0065;
  localparam [13:0] A_SV_INDEX = 14'h0066;
  localparam [13:0] A_SRCH_WINDOW = 14'h0070;
  localparam [13:0] A_SRCH_STATUS = 14'h0071;
  localparam [13:0] A_PEAK_BASE = 14'h0080;
  localparam [13:0] A_EST_POS = 14'h0090;
  localparam [13:0] A_EST_TIMING = 14'h0091;
  localparam [13:0] A_EST_METRIC = 14'h0092;
  localparam [13:0] A_CPML_SCO = 14'h0093;
  localparam [13:0] A_CPML_ACQ_CFG = 14'h0094;
  localparam [13:0] A_CPML_ACQ_COUNT = 14'h0095;
  localparam [13:0] A_CPML_ACQ_RE = 14'h0096;
  localparam [13:0] A_CPML_ACQ_IM = 14'h0097;
  localparam [13:0] A_CPML_ACQ_ENERGY = 14'h0098;
  localparam [13:0] A_PWR_BASE = 14'h00A0;
  localparam [13:0] A_CLIP_BASE = 14'h00A4;
  localparam [13:0] A_AFC_WORD = 14'h00A8;
  localparam [13:0] A_TIM_ERR = 14'h00A9;
  localparam [13:0] A_PIL_CFO = 14'h00AA;
  localparam [13:0] A_FPT_TIMING = 14'h00AB;
  localparam [13:0] A_DESC_BASE = 14'h0100;
  localparam [13:0] A_COMMIT = 14'h0120;
  localparam [13:0] A_QUEUE = 14'h0121;
  localparam [13:0] A_JOB_STATE = 14'h0122;
  localparam [13:0] A_HOLD_RELEASE = 14'h0123;
  localparam [13:0] A_RESOURCES = 14'h0124;
  localparam [13:0] A_PAGE_FREE = 14'h0125;

  // status bits
  localparam EVT_SRCH_DONE = 0;
  localparam EVT_BOUNDARY = 1;
  localparam EVT_SHADOW_APPLIED = 2;
  localparam EVT_JOB_END = 3;
  localparam EVT_FLUSH_DONE = 4;
  localparam EVT_TL_STARTED = 5;
  localparam EVT_TL_STOPPED = 6;
  localparam EVT_PWR = 7;
  localparam EVT_EST = 8;
  localparam EVT_PILOT = 9;
  localparam EVT_CPML_ACQ = 10;
  localparam ERR_COMMIT_BAD = 0;
  localparam ERR_COMMIT_LATE = 1;
  localparam ERR_COMMIT_FULL = 2;
  localparam ERR_ARM_BAD = 3;
  localparam ERR_PAGE_DROP = 4;
  localparam ERR_MEAS_DROP = 5;
  localparam ERR_LANE = 6;
  localparam ERR_JOB_FAILED = 7;
  localparam ERR_JOB_RETIRED = 8;
  localparam ERR_BUS = 9;
  localparam ERR_CMD = 10;
  localparam ERR_PLACE_PAST = 11;

  localparam [4:0] CAUSE_FULL = 5'd1;
  localparam [4:0] CAUSE_LATE = 5'd11;

  localparam [2:0] FLUSH_MIN = 3'd3;
  localparam [15:0] MEAS_LIMIT_RESET = 16'd4096;

  // a placement 16 FFT lengths or more behind sv_index is refused
  localparam PAST_LOG2_LENGTHS = 4;

  localparam NSHADOW = 8;

  wire [13:0] wr_word = wr_addr[15:2];
  wire [13:0] rd_word = rd_addr[15:2];

  wire arm_ok_reg;
  wire armed_reg;
  wire [`FI_FFT_LOG2_W-1:0] armed_fft_log2;
  wire shadow_applied;
  wire [31:0] shadow_word;
  wire [31:0] active_word;

  reg [31:0] desc_reg[0:DESC_WORDS-1];
  reg [NEVENT-1:0] evt_status_reg;
  reg [NERROR-1:0] err_status_reg;
  reg [NEVENT-1:0] evt_enable_reg;
  reg [NERROR-1:0] err_enable_reg;
  reg irq_event_reg;
  reg irq_error_reg;
  reg [31:0] counter_reg[0:NCOUNTER-1];

  reg flush_reg;
  reg [2:0] flush_count_reg;
  reg tl_running_prev_reg;

  reg [31:0] place_index_reg;
  reg [31:0] place_pos_reg;
  reg place_wait_reg;
  reg [IDX_W-1:0] request_index_reg;
  reg [SYM_WIDTH-1:0] request_sym_reg;
  reg [15:0] request_slot_reg;
  reg [15:0] renum_reg;
  reg renum_pending_reg;
  reg [31:0] nco_load_reg;
  reg [15:0] meas_limit_reg;
  reg [23:0] srch_window_reg;
  reg srch_done_reg;
  reg [3:0] cpml_log2n_reg;
  reg [SYM_WIDTH-1:0] tl_sym_reg;
  reg [15:0] tl_slot_reg;
  reg [`FI_EST_EPOCH_LSB-1:0] est_reg;
  reg [4*32-1:0] pwr_reg;
  reg [15:0] pil_cfo_reg;
  reg [15:0] fpt_reg;
  reg [3:0] accepted_tag_reg;
  reg accepted_valid_reg;
  reg [4:0] refused_cause_reg;
  reg commit_pending_reg;
  reg commit_req_reg;

  // command pulses, driven in the cycle after the write
  reg place_pulse_reg;
  reg place_refused_reg;
  reg renum_pulse_reg;
  reg nco_pulse_reg;
  reg tl_stop_reg;
  reg srch_start_reg;
  reg cpml_start_reg;
  reg coef_valid_reg;
  reg [`FI_COEF_ADDR_W-1:0] coef_addr_reg;
  reg [31:0] coef_data_reg;

  // write decode
  wire wr_exec = wr_valid && wr_full;
  wire wr_partial = wr_valid && !wr_full;
  wire wr_coef = (wr_addr[15:14] == 2'b01);
  wire wr_is_desc = (wr_word >= A_DESC_BASE) && (wr_word < (A_DESC_BASE + DESC_WORDS));
  wire wr_is_shadow = (wr_word >= A_SH_BASE) && (wr_word < (A_SH_BASE + NSHADOW));
  wire wr_is_counter = (wr_word >= A_CNT_BASE) && (wr_word < (A_CNT_BASE + NCOUNTER));
  wire [4:0] wr_desc_index = wr_word[4:0];
  wire [2:0] wr_counter_index = wr_word[2:0] - A_CNT_BASE[2:0];
  reg wr_mapped;
  reg rd_mapped;

  always @(*) begin
    case (wr_word)
      A_ID, A_VERSION, A_CAPS, A_CTRL, A_STATE, A_EVT_STATUS, A_ERR_STATUS, A_EVT_ENABLE,
          A_ERR_ENABLE, A_SLIP_COUNT, A_NCO_PHASE, A_MEAS_LIMIT, A_SH_ARM, A_PLACE_INDEX, A_PLACE_POS,
          A_PLACE_CMD, A_RENUM, A_NCO_LOAD, A_TL_POS, A_SV_INDEX, A_SRCH_WINDOW, A_SRCH_STATUS,
          A_EST_POS, A_EST_TIMING, A_EST_METRIC, A_CPML_SCO, A_CPML_ACQ_CFG, A_CPML_ACQ_COUNT,
          A_CPML_ACQ_RE, A_CPML_ACQ_IM, A_CPML_ACQ_ENERGY, A_AFC_WORD, A_TIM_ERR, A_PIL_CFO,
          A_FPT_TIMING, A_COMMIT, A_QUEUE, A_JOB_STATE, A_HOLD_RELEASE, A_RESOURCES, A_PAGE_FREE:
      wr_mapped = 1'b1;
      default:
      wr_mapped = wr_coef || wr_is_desc || wr_is_shadow || wr_is_counter ||
          ((wr_word >= A_ACT_BASE) && (wr_word < (A_ACT_BASE + NSHADOW))) ||
          ((wr_word >= A_PEAK_BASE) && (wr_word < (A_PEAK_BASE + 2 * `FI_NPEAK))) ||
          ((wr_word >= A_PWR_BASE) && (wr_word < (A_PWR_BASE + 8)));
    endcase
  end

  wire hold_tag_ok = hold_active[wr_data[3:0]];
  wire write_commit = wr_exec && (wr_word == A_COMMIT);
  wire write_arm = wr_exec && (wr_word == A_SH_ARM) && wr_data[0];
  wire write_disarm = wr_exec && (wr_word == A_SH_ARM) && !wr_data[0] && wr_data[1];
  wire write_hold = wr_exec && (wr_word == A_HOLD_RELEASE);
  wire write_place = wr_exec && (wr_word == A_PLACE_CMD) && wr_data[0];
  wire place_request = write_place || place_wait_reg;
  wire place_blocked = place_hold || place_pulse_reg || flush_reg;
  wire write_unmapped = wr_valid && !wr_mapped;
  wire write_error = wr_partial || write_unmapped || (write_arm && !arm_ok_reg) ||
      (write_hold && !hold_tag_ok);
  wire write_simple_done = wr_valid && !(wr_exec && wr_mapped && (wr_word == A_COMMIT));

  assign wr_done = write_simple_done || (commit_pending_reg && commit_done);
  assign wr_error = (commit_pending_reg && commit_done) ? commit_error : write_error;
  assign hold_release_valid = write_hold && hold_tag_ok;
  assign hold_release_tag = wr_data[3:0];

  // shadow configuration
  fi_ctrl_shadow u_shadow (
      .aclk            (aclk),
      .aresetn         (aresetn),
      .write_valid     (wr_exec && wr_is_shadow),
      .write_index     (wr_word[2:0]),
      .write_data      (wr_data),
      .arm             (write_arm),
      .disarm          (write_disarm),
      .tl_boundary     (tl_boundary),
      .tl_running      (tl_running),
      .arm_ok          (arm_ok_reg),
      .armed           (armed_reg),
      .armed_fft_log2  (armed_fft_log2),
      .applied         (shadow_applied),
      .read_index      (rd_word[2:0]),
      .shadow_word     (shadow_word),
      .active_word     (active_word),
      .cfg_scs         (cfg_scs),
      .cfg_fft_log2    (cfg_fft_log2),
      .cfg_n_prb       (cfg_n_prb),
      .cfg_backoff     (cfg_backoff),
      .cfg_afc_gain    (cfg_afc_gain),
      .cfg_tim_gain    (cfg_tim_gain),
      .cfg_loop_en     (cfg_loop_en),
      .cfg_carrier_step(cfg_carrier_step),
      .cfg_cpml_win    (cfg_cpml_win),
      .cfg_gate        (cfg_gate),
      .cfg_clip_thr    (cfg_clip_thr),
      .cfg_pwr_log2win (cfg_pwr_log2win),
      .cfg_ssb_mix     (cfg_ssb_mix)
  );

  // placement into the past, decided in the cycle before the pulse with the smaller of the active
  // and an armed FFT size
  wire [IDX_W-1:0] request_index_next = write_place ? place_index_reg : request_index_reg;
  wire [IDX_W-1:0] place_lag = sv_index - request_index_next;
  wire [`FI_FFT_LOG2_W-1:0] past_fft_log2 =
      (armed_reg && (armed_fft_log2 < cfg_fft_log2)) ? armed_fft_log2 : cfg_fft_log2;
  wire [IDX_W-1:0] past_mask = {IDX_W{1'b1}} << (past_fft_log2 + PAST_LOG2_LENGTHS);
  wire place_past = !place_lag[IDX_W-1] && (|(place_lag & past_mask));

  // status sets of this cycle
  wire flush_ending = flush_reg && (flush_count_reg >= FLUSH_MIN) && ssb_idle && eq_idle;
  wire commit_refused = commit_pending_reg && commit_done && commit_error;
  reg [NEVENT-1:0] evt_set;
  reg [NERROR-1:0] err_set;

  always @(*) begin
    evt_set = {NEVENT{1'b0}};
    evt_set[EVT_SRCH_DONE] = srch_done;
    evt_set[EVT_BOUNDARY] = tl_boundary;
    evt_set[EVT_SHADOW_APPLIED] = shadow_applied;
    evt_set[EVT_JOB_END] = job_end;
    evt_set[EVT_FLUSH_DONE] = flush_ending;
    evt_set[EVT_TL_STARTED] = tl_running && !tl_running_prev_reg;
    evt_set[EVT_TL_STOPPED] = !tl_running && tl_running_prev_reg;
    evt_set[EVT_PWR] = pwr_valid;
    evt_set[EVT_EST] = est_valid;
    evt_set[EVT_PILOT] = pil_cfo_valid || fpt_valid;
    evt_set[EVT_CPML_ACQ] = cpml_capture;

    err_set = {NERROR{1'b0}};
    err_set[ERR_COMMIT_BAD] = commit_refused && (commit_cause != CAUSE_FULL) &&
        (commit_cause != CAUSE_LATE);
    err_set[ERR_COMMIT_LATE] = commit_refused && (commit_cause == CAUSE_LATE);
    err_set[ERR_COMMIT_FULL] = commit_refused && (commit_cause == CAUSE_FULL);
    err_set[ERR_ARM_BAD] = write_arm && !arm_ok_reg;
    err_set[ERR_PAGE_DROP] = page_drop_valid;
    err_set[ERR_MEAS_DROP] = (meas_drop_count != 2'd0);
    err_set[ERR_LANE] = lane_err;
    err_set[ERR_JOB_FAILED] = job_failed;
    err_set[ERR_JOB_RETIRED] = (retire_count != 5'd0);
    err_set[ERR_BUS] = wr_partial || write_unmapped || (rd_valid && !rd_mapped);
    err_set[ERR_CMD] = write_hold && !hold_tag_ok;
    err_set[ERR_PLACE_PAST] = place_refused_reg;
  end

  // counter increments
  reg [4:0] counter_inc[0:NCOUNTER-1];

  always @(*) begin
    counter_inc[0] = {3'd0, meas_drop_count};
    counter_inc[1] = {4'd0, page_drop_valid};
    counter_inc[2] = {4'd0, commit_refused};
    counter_inc[3] = {4'd0, lane_err};
    counter_inc[4] = retire_count;
  end

  integer n;
  reg [32:0] counter_sum;
  reg [31:0] counter_next[0:NCOUNTER-1];

  always @(*) begin
    for (n = 0; n < NCOUNTER; n = n + 1) begin
      counter_sum = ((wr_exec && wr_is_counter && (wr_counter_index == n[2:0])) ? 33'd0 :
                     {1'b0, counter_reg[n]}) + {28'd0, counter_inc[n]};
      counter_next[n] = counter_sum[32] ? 32'hffffffff : counter_sum[31:0];
    end
  end

  always @(posedge aclk) begin
    if (!aresetn) begin
      for (n = 0; n < DESC_WORDS; n = n + 1) begin
        desc_reg[n] <= 32'd0;
      end
      for (n = 0; n < NCOUNTER; n = n + 1) begin
        counter_reg[n] <= 32'd0;
      end
      evt_status_reg      <= {NEVENT{1'b0}};
      err_status_reg      <= {NERROR{1'b0}};
      evt_enable_reg      <= {NEVENT{1'b0}};
      err_enable_reg      <= {NERROR{1'b0}};
      irq_event_reg       <= 1'b0;
      irq_error_reg       <= 1'b0;
      flush_reg           <= 1'b0;
      flush_count_reg     <= 3'd0;
      tl_running_prev_reg <= 1'b0;
      place_index_reg     <= 32'd0;
      place_pos_reg       <= 32'd0;
      place_wait_reg      <= 1'b0;
      renum_reg           <= 16'd0;
      renum_pending_reg   <= 1'b0;
      nco_load_reg        <= 32'd0;
      meas_limit_reg      <= MEAS_LIMIT_RESET;
      srch_window_reg     <= 24'd0;
      srch_done_reg       <= 1'b0;
      cpml_log2n_reg      <= 4'd4;
      tl_sym_reg          <= {SYM_WIDTH{1'b0}};
      tl_slot_reg         <= 16'd0;
      est_reg             <= {`FI_EST_EPOCH_LSB{1'b0}};
      pwr_reg             <= {(4 * 32) {1'b0}};
      pil_cfo_reg         <= 16'd0;
      fpt_reg             <= 16'd0;
      accepted_tag_reg    <= 4'd0;
      accepted_valid_reg  <= 1'b0;
      refused_cause_reg   <= 5'd0;
      commit_pending_reg  <= 1'b0;
      commit_req_reg      <= 1'b0;
      place_pulse_reg     <= 1'b0;
      place_refused_reg   <= 1'b0;
      renum_pulse_reg     <= 1'b0;
      nco_pulse_reg       <= 1'b0;
      tl_stop_reg         <= 1'b0;
      srch_start_reg      <= 1'b0;
      cpml_start_reg      <= 1'b0;
      coef_valid_reg      <= 1'b0;
      coef_addr_reg       <= {`FI_COEF_ADDR_W{1'b0}};
      coef_data_reg       <= 32'd0;
    end else begin
      tl_running_prev_reg <= tl_running;

      // status, a set beats a clear of the same cycle
      evt_status_reg <= (evt_status_reg &
          ~((wr_exec && (wr_word == A_EVT_STATUS)) ? wr_data[NEVENT-1:0] : {NEVENT{1'b0}})) |
          evt_set;
      err_status_reg <= (err_status_reg &
          ~((wr_exec && (wr_word == A_ERR_STATUS)) ? wr_data[NERROR-1:0] : {NERROR{1'b0}})) |
          err_set;
      irq_event_reg <= |(evt_status_reg & evt_enable_reg);
      irq_error_reg <= |(err_status_reg & err_enable_reg);
      if (wr_exec && (wr_word == A_EVT_ENABLE)) begin
        evt_enable_reg <= wr_data[NEVENT-1:0];
      end
      if (wr_exec && (wr_word == A_ERR_ENABLE)) begin
        err_enable_reg <= wr_data[NERROR-1:0];
      end

      // counters
      for (n = 0; n < NCOUNTER; n = n + 1) begin
        counter_reg[n] <= counter_next[n];
      end

      // flush
      if (flush_reg) begin
        flush_count_reg <= (flush_count_reg == FLUSH_MIN) ? FLUSH_MIN : (flush_count_reg + 3'd1);
        if (flush_ending) begin
          flush_reg <= 1'b0;
        end
      end else if (wr_exec && (wr_word == A_CTRL) && wr_data[0]) begin
        flush_reg       <= 1'b1;
        flush_count_reg <= 3'd0;
      end

      // staging area
      if (wr_exec && wr_is_desc) begin
        desc_reg[wr_desc_index] <= wr_data;
      end

      // timeline and search registers
      if (wr_exec && (wr_word == A_PLACE_INDEX)) begin
        place_index_reg <= wr_data;
      end
      if (wr_exec && (wr_word == A_PLACE_POS)) begin
        place_pos_reg <= {wr_data[31:16], 12'd0, wr_data[3:0]};
      end
      if (wr_exec && (wr_word == A_RENUM)) begin
        renum_reg         <= wr_data[15:0];
        renum_pending_reg <= 1'b1;
      end else if (tl_boundary) begin
        renum_pending_reg <= 1'b0;
      end
      if (wr_exec && (wr_word == A_NCO_LOAD)) begin
        nco_load_reg <= wr_data;
      end
      if (wr_exec && (wr_word == A_MEAS_LIMIT)) begin
        meas_limit_reg <= wr_data[15:0];
      end
      if (wr_exec && (wr_word == A_SRCH_WINDOW)) begin
        srch_window_reg <= wr_data[23:0];
      end
      if (wr_exec && (wr_word == A_CPML_ACQ_CFG)) begin
        cpml_log2n_reg <= wr_data[3:0];
      end
      if (srch_done) begin
        srch_done_reg <= 1'b1;
      end else if (wr_exec && (wr_word == A_CTRL) && wr_data[1]) begin
        srch_done_reg <= 1'b0;
      end

      // captured unit values
      if (tl_valid) begin
        tl_sym_reg  <= tl_sym;
        tl_slot_reg <= tl_slot;
      end
      if (est_valid) begin
        est_reg <= est[`FI_EST_EPOCH_LSB-1:0];
      end
      if (pwr_valid) begin
        pwr_reg <= pwr;
      end
      if (pil_cfo_valid) begin
        pil_cfo_reg <= pil_cfo;
      end
      if (fpt_valid) begin
        fpt_reg <= fpt_timing;
      end

      // commit
      commit_req_reg <= write_commit;
      if (write_commit) begin
        commit_pending_reg <= 1'b1;
      end else if (commit_done) begin
        commit_pending_reg <= 1'b0;
      end
      if (commit_pending_reg && commit_done) begin
        if (commit_error) begin
          refused_cause_reg <= commit_cause;
        end else begin
          accepted_tag_reg   <= commit_tag;
          accepted_valid_reg <= 1'b1;
        end
      end

      // command pulses, a placement waits while its epoch is still in use
      place_pulse_reg <= place_request && !place_blocked && !place_past;
      place_refused_reg <= place_request && !place_blocked && place_past;
      place_wait_reg <= place_request && place_blocked && !flush_reg;
      renum_pulse_reg <= wr_exec && (wr_word == A_RENUM);
      nco_pulse_reg <= wr_exec && (wr_word == A_NCO_LOAD);
      tl_stop_reg <= wr_exec && (wr_word == A_CTRL) && wr_data[2];
      srch_start_reg <= wr_exec && (wr_word == A_CTRL) && wr_data[1];
      cpml_start_reg <= wr_exec && (wr_word == A_CPML_ACQ_CFG) && wr_data[31];
      coef_valid_reg <= wr_exec && wr_coef;
      if (wr_exec && wr_coef) begin
        coef_addr_reg <= wr_word[`FI_COEF_ADDR_W-1:0];
        coef_data_reg <= wr_data;
      end
    end
  end

  // latest placement request
  always @(posedge aclk) begin
    if (write_place) begin
      request_index_reg <= place_index_reg;
      request_sym_reg   <= place_pos_reg[SYM_WIDTH-1:0];
      request_slot_reg  <= place_pos_reg[31:16];
    end
  end

  // fi_ingress presents a new power with its strobe, so the strobe cycle reads it directly
  wire [4*32-1:0] pwr_now = pwr_valid ? pwr : pwr_reg;

  // read decode
  wire [3:0] peak_word = rd_word[3:0];
  wire rd_is_peak = (rd_word >= A_PEAK_BASE) && (rd_word < (A_PEAK_BASE + 2 * `FI_NPEAK));
  wire rd_is_shadow = (rd_word >= A_SH_BASE) && (rd_word < (A_SH_BASE + NSHADOW));
  wire rd_is_active = (rd_word >= A_ACT_BASE) && (rd_word < (A_ACT_BASE + NSHADOW));
  wire rd_is_desc = (rd_word >= A_DESC_BASE) && (rd_word < (A_DESC_BASE + DESC_WORDS));
  wire rd_is_counter = (rd_word >= A_CNT_BASE) && (rd_word < (A_CNT_BASE + NCOUNTER));
  wire rd_is_pwr = (rd_word >= A_PWR_BASE) && (rd_word < (A_PWR_BASE + 4));
  wire rd_is_clip = (rd_word >= A_CLIP_BASE) && (rd_word < (A_CLIP_BASE + 4));
  wire rd_coef = (rd_addr[15:14] == 2'b01);
  wire [4:0] desc_index = rd_word[4:0];
  wire [2:0] counter_index = rd_word[2:0] - A_CNT_BASE[2:0];

  always @(*) begin
    rd_mapped = 1'b1;
    rd_data   = 32'd0;
    case (rd_word)
      A_ID: rd_data = ID_VALUE;
      A_VERSION: rd_data = VERSION_VALUE;
      A_CAPS: rd_data = CAPS_VALUE;
      A_CTRL: rd_data = {31'd0, flush_reg};
      A_STATE:
      rd_data = {
        3'd0,
        page_free_count,
        5'd0,
        entry_free_count,
        3'd0,
        queue_count,
        2'd0,
        eq_idle,
        ssb_idle,
        armed_reg,
        srch_busy,
        tl_running,
        flush_reg
      };
      A_EVT_STATUS: rd_data[NEVENT-1:0] = evt_status_reg;
      A_ERR_STATUS: rd_data[NERROR-1:0] = err_status_reg;
      A_EVT_ENABLE: rd_data[NEVENT-1:0] = evt_enable_reg;
      A_ERR_ENABLE: rd_data[NERROR-1:0] = err_enable_reg;
      A_SLIP_COUNT: rd_data = {insert_count, slip_count};
      A_NCO_PHASE: rd_data = nco_phase;
      A_MEAS_LIMIT: rd_data = {16'd0, meas_limit_reg};
      A_SH_ARM: rd_data = {31'd0, armed_reg};
      A_PLACE_INDEX: rd_data = place_index_reg;
      A_PLACE_POS: rd_data = place_pos_reg;
      A_PLACE_CMD: rd_data = 32'd0;
      A_RENUM: rd_data = {renum_pending_reg, 15'd0, renum_reg};
      A_NCO_LOAD: rd_data = nco_load_reg;
      A_TL_POS: rd_data = {tl_slot_reg, 10'd0, place_wait_reg, tl_running, tl_sym_reg};
      A_SV_INDEX: rd_data = sv_index;
      A_SRCH_WINDOW: rd_data = {8'd0, srch_window_reg};
      A_SRCH_STATUS: rd_data = {30'd0, srch_done_reg, srch_busy};
      A_EST_POS:
      rd_data = {est_reg[`FI_EST_SLOT_LSB+:16], 12'd0, est_reg[`FI_EST_SYM_LSB+:SYM_WIDTH]};
      A_EST_TIMING: rd_data = {est_reg[`FI_EST_CFO_LSB+:16], 8'd0, est_reg[`FI_EST_TIME_LSB+:8]};
      A_EST_METRIC:
      rd_data = {
        13'd0,
        est_reg[`FI_EST_DRIFT_LSB+:2],
        est_reg[`FI_EST_GATE_LSB],
        est_reg[`FI_EST_METRIC_LSB+:16]
      };
      A_CPML_SCO: rd_data = {16'd0, cpml_sco};
      A_CPML_ACQ_CFG: rd_data = {28'd0, cpml_log2n_reg};
      A_CPML_ACQ_COUNT: rd_data = cpml_count;
      A_CPML_ACQ_RE: rd_data = cpml_re;
      A_CPML_ACQ_IM: rd_data = cpml_im;
      A_CPML_ACQ_ENERGY: rd_data = cpml_energy;
      A_AFC_WORD: rd_data = afc_word;
      A_TIM_ERR: rd_data = {16'd0, tim_err};
      A_PIL_CFO: rd_data = {16'd0, pil_cfo_reg};
      A_FPT_TIMING: rd_data = {16'd0, fpt_reg};
      A_COMMIT:
      rd_data = {11'd0, refused_cause_reg, 7'd0, accepted_valid_reg, 4'd0, accepted_tag_reg};
      A_QUEUE: rd_data = {tag_busy, 11'd0, queue_count};
      A_JOB_STATE: rd_data = job_state;
      A_HOLD_RELEASE: rd_data = 32'd0;
      A_RESOURCES: rd_data = {10'd0, entry_used, job_reserved};
      A_PAGE_FREE: rd_data[`FI_NPAGE-1:0] = page_free;
      default: begin
        if (rd_is_peak) begin
          rd_data = srch_peaks[32*peak_word+:32];
        end else if (rd_is_shadow) begin
          rd_data = shadow_word;
        end else if (rd_is_active) begin
          rd_data = active_word;
        end else if (rd_is_desc) begin
          rd_data = desc_reg[desc_index];
        end else if (rd_is_counter) begin
          rd_data = counter_reg[counter_index];
        end else if (rd_is_pwr) begin
          rd_data = pwr_now[32*rd_word[1:0]+:32];
        end else if (rd_is_clip) begin
          rd_data = {16'd0, clip_count[16*rd_word[1:0]+:16]};
        end else if (rd_coef) begin
          rd_data = 32'd0;
        end else begin
          rd_mapped = 1'b0;
        end
      end
    endcase
  end

  assign rd_error = !rd_mapped;

  assign flush = flush_reg;
  assign place_valid = place_pulse_reg;
  assign place_index = request_index_reg;
  assign place_sym = request_sym_reg;
  assign place_slot = request_slot_reg;
  assign renum_valid = renum_pulse_reg;
  assign renum_slot = renum_reg;
  assign fw_nco_valid = nco_pulse_reg;
  assign fw_nco_word = nco_load_reg;
  assign tl_stop = tl_stop_reg;
  assign srch_start = srch_start_reg;
  assign srch_window = srch_window_reg;
  assign cpml_acq_start = cpml_start_reg;
  assign cpml_acq_log2n = cpml_log2n_reg;
  assign coef_valid = coef_valid_reg;
  assign coef_addr = coef_addr_reg;
  assign coef_data = coef_data_reg;
  assign timeline_reset = place_pulse_reg || tl_stop_reg;

  genvar g;
  generate
    for (g = 0; g < DESC_WORDS; g = g + 1) begin : g_desc
      assign desc[32*g+:32] = desc_reg[g];
    end
  endgenerate

  assign commit_valid = commit_req_reg;

  // error records
  assign err_drop_valid = page_drop_valid;
  assign err_drop_info = {12'd0, page_drop_sym, page_drop_slot};
  assign err_commit_valid = commit_refused;
  assign err_commit_info = {
    5'd0, desc_reg[`FI_DW_HEAD][2:0], 3'd0, commit_cause, desc_reg[`FI_DW_HEAD][31:16]
  };
  assign err_lane_valid = lane_err;
  assign err_arm_valid = write_arm && !arm_ok_reg;
  assign err_bus_valid = wr_partial || write_unmapped || (rd_valid && !rd_mapped);
  assign err_bus_info = (wr_partial || write_unmapped) ? {15'd0, 1'b1, wr_addr} : {16'd0, rd_addr};

  assign meas_limit = meas_limit_reg;
  assign irq_event = irq_event_reg && aresetn;
  assign irq_error = irq_error_reg && aresetn;

endmodule
