`include "fi_defs.vh"
`include "fi_chest_defs.vh"

module fi_ls (
    input  wire                            aclk,
    input  wire                            aresetn,
    input  wire                            flush,
    input  wire                            wi_valid,
    output wire                            wi_ready,
    input  wire [          `FI_LSWI_W-1:0] wi,
    output wire                            done_valid,
    output wire [           `FI_TAG_W-1:0] done_tag,
    output wire [         `FI_ENTRY_W-1:0] done_entry,
    output wire                            rd_valid,
    input  wire                            rd_ready,
    output wire [          `FI_PAGE_W-1:0] rd_page,
    output wire [            `FI_SC_W-1:0] rd_addr,
    input  wire                            rd_rvalid,
    input  wire [     `FI_PAGE_WORD_W-1:0] rd_rdata,
    input  wire [ `FI_NPAGE*`FI_HDR_W-1:0] page_hdr,
    output wire                            pil_setup_valid,
    input  wire                            pil_setup_ready,
    output wire [       3*`FI_CINIT_W-1:0] pil_setup_cinit,
    output wire [                    15:0] pil_setup_start,
    output wire [                    15:0] pil_setup_pattern,
    output wire [                    23:0] pil_setup_ports,
    output wire [            `FI_SC_W-1:0] pil_setup_nsc,
    input  wire                            pil_valid,
    output wire                            pil_ready,
    input  wire [           `FI_PIL_W-1:0] pil_data,
    output wire                            comb_valid,
    input  wire                            comb_ready,
    output wire [`FI_NLINK*`FI_CPLX_W-1:0] comb_data,
    output wire                            comb_first,
    output wire [                    31:0] comb_ctrl,
    input  wire                            row_valid,
    output wire                            row_ready,
    input  wire [            `FI_SC_W-1:0] row_sc,
    input  wire [`FI_NLINK*`FI_CPLX_W-1:0] row_h,
    input  wire                            row_last,
    input  wire [        `FI_RSCALE_W-1:0] row_rscale,
    output wire                            cov_valid,
    output wire [         `FI_ENTRY_W-1:0] cov_entry,
    output wire [                     7:0] cov_bundle,
    output wire [       `FI_COV_REC_W-1:0] cov_rec,
    output wire                            pil_cfo_valid,
    output wire [                    15:0] pil_cfo,
    output wire                            fpt_valid,
    output wire [                    15:0] fpt_timing,
    output wire [           `FI_SYM_W-1:0] pil_sym,
    output wire [          `FI_SLOT_W-1:0] pil_slot,
    output wire [           `FI_SYM_W-1:0] pil_first,
    output wire [         `FI_EPOCH_W-1:0] pil_epoch,
    input  wire                            place_valid,
    input  wire [         `FI_EPOCH_W-1:0] place_epoch,
    output wire                            rep_valid,
    input  wire                            rep_ready,
    output wire [           `FI_REP_W-1:0] rep_data
);

  localparam RET_LOG2 = 4;
  localparam COMB_LOG2 = 4;
  localparam REC_LOG2 = 7;
  localparam SPACE_W = 8;

  // The cross sums take the last unit of an item six cycles after the front end reports done.
  localparam [2:0] SETTLE = 3'd6;

  wire run;

  assign run = aresetn && !flush;

  // next item
  wire                      item_valid;
  wire                      pilots_sent;
  wire [     `FI_TAG_W-1:0] item_tag;
  wire [   `FI_ENTRY_W-1:0] item_entry;
  wire [    `FI_PAGE_W-1:0] item_page0;
  wire [    `FI_PAGE_W-1:0] item_page1;
  wire [     `FI_SYM_W-1:0] item_symbol;
  wire                      item_trs;
  wire [              15:0] item_pattern;
  wire [              23:0] item_ports;
  wire [              20:0] item_prb;
  wire [               7:0] item_pscale;
  wire [               2:0] item_kernel;
  wire [     `FI_EXP_W-1:0] item_common;
  wire [    `FI_GAIN_W-1:0] item_gain;
  wire [              39:0] item_shifts;
  wire [              15:0] item_scale_k;
  wire [      `FI_SC_W-1:0] item_nsc;
  wire [      `FI_SC_W-1:0] item_first_sc;
  wire [      `FI_SC_W-1:0] item_first_seg;
  wire [      `FI_SC_W-1:0] item_seg_sc;
  wire [               2:0] item_loo;
  wire [`FI_HDR_TREF_W-1:0] item_tref;
  wire [    `FI_SLOT_W-1:0] item_slot;
  wire [   `FI_EPOCH_W-1:0] item_epoch;
  wire [`FI_FFT_LOG2_W-1:0] item_fft_log2;
  wire                      item_scs;
  wire                      start;

  fi_ls_setup u_setup (
      .aclk             (aclk),
      .run              (run),
      .wi_valid         (wi_valid),
      .wi_ready         (wi_ready),
      .wi               (wi),
      .page_hdr         (page_hdr),
      .take             (start),
      .item_valid       (item_valid),
      .pilots_sent      (pilots_sent),
      .tag              (item_tag),
      .entry            (item_entry),
      .page0            (item_page0),
      .page1            (item_page1),
      .symbol           (item_symbol),
      .trs              (item_trs),
      .pattern          (item_pattern),
      .ports            (item_ports),
      .prb              (item_prb),
      .pscale           (item_pscale),
      .kernel           (item_kernel),
      .common_exp       (item_common),
      .gain             (item_gain),
      .shifts           (item_shifts),
      .scale_k          (item_scale_k),
      .nsc              (item_nsc),
      .first_sc         (item_first_sc),
      .first_seg_sc     (item_first_seg),
      .seg_sc           (item_seg_sc),
      .loo              (item_loo),
      .tref             (item_tref),
      .slot             (item_slot),
      .epoch            (item_epoch),
      .fft_log2         (item_fft_log2),
      .scs              (item_scs),
      .pil_setup_valid  (pil_setup_valid),
      .pil_setup_ready  (pil_setup_ready),
      .pil_setup_cinit  (pil_setup_cinit),
      .pil_setup_start  (pil_setup_start),
      .pil_setup_pattern(pil_setup_pattern),
      .pil_setup_ports  (pil_setup_ports),
      .pil_setup_nsc    (pil_setup_nsc)
  );

  wire       item_double;
  wire       item_pair;
  wire [1:0] item_length_log2;
  wire [3:0] item_span;

  assign item_double = item_pattern[`FI_PW_DOUBLE];
  assign item_pair = item_pattern[`FI_PW_PAIR] || item_pattern[`FI_PW_FCC];
  assign item_length_log2 = {1'b0, item_pair} + {1'b0, item_double};
  assign item_span        = (item_pattern[`FI_PW_FCC] && !item_pattern[`FI_PW_PAIR]) ?
      {item_pattern[`FI_PW_SPACING_LSB+:3], 1'b0} : {1'b0, item_pattern[`FI_PW_SPACING_LSB+:3]};

  // page reads run ahead into the next item as soon as the last one is issued
  reg                        rd_active_reg;
  reg                        rd_claimed_reg;
  reg  [     `FI_PAGE_W-1:0] rd_page0_reg;
  reg  [     `FI_PAGE_W-1:0] rd_page1_reg;
  reg  [       `FI_SC_W-1:0] rd_first_reg;
  reg  [       `FI_SC_W-1:0] rd_last_reg;
  reg                        rd_double_reg;
  reg  [       `FI_SC_W-1:0] rd_index_reg;
  reg                        rd_symbol_reg;
  reg  [         RET_LOG2:0] outstanding_reg;
  wire [         RET_LOG2:0] ret_count;
  wire                       rd_fire;
  wire                       rd_load;
  wire                       ret_valid;
  wire                       ret_ready;
  wire [`FI_PAGE_WORD_W-1:0] ret_data;

  assign rd_load  = item_valid && !rd_claimed_reg && !rd_active_reg;
  assign rd_valid = run && rd_active_reg && ((outstanding_reg + ret_count) < (1 << RET_LOG2));
  assign rd_fire  = rd_valid && rd_ready;
  assign rd_page  = rd_symbol_reg ? rd_page1_reg : rd_page0_reg;
  assign rd_addr  = rd_first_reg + rd_index_reg;

  always @(posedge aclk) begin
    if (rd_load) begin
      rd_page0_reg  <= item_page0;
      rd_page1_reg  <= item_page1;
      rd_first_reg  <= item_first_sc;
      rd_last_reg   <= item_nsc - 1'b1;
      rd_double_reg <= item_double;
    end
  end

  always @(posedge aclk) begin
    if (!run) begin
      rd_active_reg   <= 1'b0;
      rd_claimed_reg  <= 1'b0;
      rd_index_reg    <= {`FI_SC_W{1'b0}};
      rd_symbol_reg   <= 1'b0;
      outstanding_reg <= {(RET_LOG2 + 1) {1'b0}};
    end else begin
      outstanding_reg <= outstanding_reg + {{RET_LOG2{1'b0}}, rd_fire} -
          {{RET_LOG2{1'b0}}, rd_rvalid};

      if (rd_load) begin
        rd_active_reg  <= 1'b1;
        rd_claimed_reg <= 1'b1;
        rd_index_reg   <= {`FI_SC_W{1'b0}};
        rd_symbol_reg  <= 1'b0;
      end else if (start) begin
        rd_claimed_reg <= 1'b0;
      end

      if (rd_fire) begin
        if (rd_double_reg && !rd_symbol_reg) begin
          rd_symbol_reg <= 1'b1;
        end else begin
          rd_symbol_reg <= 1'b0;
          rd_index_reg  <= rd_index_reg + 1'b1;
          if (rd_index_reg == rd_last_reg) begin
            rd_active_reg <= 1'b0;
          end
        end
      end
    end
  end

  /* verilator lint_off PINCONNECTEMPTY */  // the return fifo is sized by the read credits
  fi_fifo #(
      .WIDTH     (`FI_PAGE_WORD_W),
      .DEPTH_LOG2(RET_LOG2)
  ) u_ret (
      .aclk   (aclk),
      .aresetn(run),
      .s_valid(rd_rvalid),
      .s_ready(),
      .s_data (rd_rdata),
      .m_valid(ret_valid),
      .m_ready(ret_ready),
      .m_data (ret_data),
      .count  (ret_count)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // running mean delay
  reg                       slope_valid_reg;
  reg  [   `FI_SLOPE_W-1:0] slope_reg;
  reg  [`FI_HDR_TREF_W-1:0] slope_tref_reg;
  reg                       slope_wait_reg;
  reg                       slope_ready_reg;
  reg  [   `FI_SLOPE_W-1:0] slope_use_reg;
  wire [`FI_HDR_TREF_W-1:0] tref_diff;
  wire                      meas_slope_valid;
  wire [   `FI_SLOPE_W-1:0] meas_slope;
  wire [`FI_HDR_TREF_W-1:0] meas_slope_tref;

  assign tref_diff = item_tref - slope_tref_reg;

  // front end and tail occupancy
  reg                   front_busy_reg;
  reg  [           2:0] settle_reg;
  wire                  tail_busy;
  wire                  front_done;
  wire                  meas_start;

  // comb fifo, fed by the item header and by the front end
  wire                  comb_push;
  wire [`FI_COMB_W-1:0] comb_push_data;
  wire                  front_comb_push;
  wire [`FI_COMB_W-1:0] front_comb_data;
  wire                  hdr_push;
  wire [`FI_COMB_W-1:0] hdr_data;
  wire [   COMB_LOG2:0] comb_count;
  wire                  comb_s_ready;
  wire                  comb_m_valid;
  wire [`FI_COMB_W-1:0] comb_m_data;
  wire [ `FI_EXP_W-1:0] row_exp;

  // residual records, led by a head record per item
  wire                  rec_push;
  wire [ `FI_REC_W-1:0] rec_push_data;
  wire                  front_rec_push;
  wire [ `FI_REC_W-1:0] front_rec_data;
  wire [ `FI_REC_W-1:0] head_data;
  wire                  rec_s_ready;
  wire                  rec_valid;
  wire                  rec_ready;
  wire [ `FI_REC_W-1:0] rec_data;
  wire [    REC_LOG2:0] rec_count;
  wire [   SPACE_W-1:0] rec_space;
  wire [   SPACE_W-1:0] comb_space;

  // An item starts once its reads and pilots are under way and the slope of the item before it
  // is known. Its comb header and head record enter their fifos in the same cycle.
  assign start = run && item_valid && rd_claimed_reg && pilots_sent && slope_ready_reg &&
      !front_busy_reg && comb_s_ready && rec_s_ready;

  always @(posedge aclk) begin
    if (!run) begin
      slope_valid_reg <= 1'b0;
      slope_reg       <= {`FI_SLOPE_W{1'b0}};
      slope_tref_reg  <= {`FI_HDR_TREF_W{1'b0}};
      slope_wait_reg  <= 1'b0;
      slope_ready_reg <= 1'b0;
    end else begin
      if (start) begin
        slope_wait_reg  <= 1'b1;
        slope_ready_reg <= 1'b0;
      end else if (item_valid && !slope_wait_reg && !slope_ready_reg) begin
        slope_ready_reg <= 1'b1;
      end
      if (meas_slope_valid) begin
        slope_wait_reg  <= 1'b0;
        slope_valid_reg <= 1'b1;
        slope_reg       <= meas_slope;
        slope_tref_reg  <= meas_slope_tref;
      end
    end
  end

  always @(posedge aclk) begin
    if (slope_valid_reg) begin
      slope_use_reg <= slope_reg - {tref_diff, 10'd0};
    end else begin
      slope_use_reg <= {`FI_SLOPE_W{1'b0}};
    end
  end

  assign row_exp = ($signed(item_common) > 6'sd29) ? 6'sd31 : item_common + 6'd2;
  assign hdr_push = start && !item_trs;
  assign hdr_data = {
    1'b1,
    2'b00,
    418'd0,
    item_trs,
    slope_use_reg,
    row_exp,
    item_entry,
    item_kernel,
    item_prb,
    item_ports,
    item_pattern
  };
  assign comb_push = hdr_push || front_comb_push;
  assign comb_push_data = hdr_push ? hdr_data : front_comb_data;

  fi_fifo #(
      .WIDTH     (`FI_COMB_W),
      .DEPTH_LOG2(COMB_LOG2)
  ) u_comb (
      .aclk   (aclk),
      .aresetn(run),
      .s_valid(comb_push),
      .s_ready(comb_s_ready),
      .s_data (comb_push_data),
      .m_valid(comb_m_valid),
      .m_ready(comb_ready),
      .m_data (comb_m_data),
      .count  (comb_count)
  );

  assign comb_valid = run && comb_m_valid;
  assign comb_data = comb_m_data[`FI_NLINK*`FI_CPLX_W-1:0];
  assign comb_first = comb_m_data[`FI_CB_HDR];
  assign comb_ctrl = {30'd0, comb_m_data[`FI_CB_GROUP_LSB+:2]};

  assign head_data = {
    {(`FI_REC_W - `FI_RH_TRS - 1) {1'b0}},
    item_trs,
    item_entry,
    item_first_sc,
    item_common,
    item_pscale,
    item_length_log2,
    item_ports,
    {(`FI_RH_PORTS_LSB - 2) {1'b0}},
    `FI_RK_HEAD
  };
  assign rec_push = start || front_rec_push;
  assign rec_push_data = start ? head_data : front_rec_data;

  fi_fifo #(
      .WIDTH     (`FI_REC_W),
      .DEPTH_LOG2(REC_LOG2)
  ) u_rec (
      .aclk   (aclk),
      .aresetn(run),
      .s_valid(rec_push),
      .s_ready(rec_s_ready),
      .s_data (rec_push_data),
      .m_valid(rec_valid),
      .m_ready(rec_ready),
      .m_data (rec_data),
      .count  (rec_count)
  );

  assign rec_space  = (1 << REC_LOG2) - {{(SPACE_W - REC_LOG2 - 1) {1'b0}}, rec_count};
  assign comb_space = (1 << COMB_LOG2) - {{(SPACE_W - COMB_LOG2 - 1) {1'b0}}, comb_count};

  // front end
  wire                       layer0_valid;
  wire                       layer0_first;
  wire [`FI_PAGE_WORD_W-1:0] layer0_data;
  wire [               31:0] layer0_phasor;
  wire [       `FI_SC_W-1:0] pushed;

  fi_ls_front #(
      .REC_W  (`FI_REC_W),
      .COMB_W (`FI_COMB_W),
      .SPACE_W(SPACE_W)
  ) u_front (
      .aclk         (aclk),
      .run          (run),
      .start        (start),
      .pattern      (item_pattern),
      .ports        (item_ports),
      .shifts       (item_shifts),
      .scale_k      (item_scale_k),
      .gain         (item_gain),
      .slope        (slope_use_reg),
      .nsc          (item_nsc),
      .first_seg_sc (item_first_seg),
      .seg_sc       (item_seg_sc),
      .loo          (item_loo),
      .trs          (item_trs),
      .ret_valid    (ret_valid),
      .ret_ready    (ret_ready),
      .ret_data     (ret_data),
      .pil_valid    (pil_valid),
      .pil_ready    (pil_ready),
      .pil_data     (pil_data),
      .rec_space    (rec_space),
      .comb_space   (comb_space),
      .rec_push     (front_rec_push),
      .rec_data     (front_rec_data),
      .comb_push    (front_comb_push),
      .comb_data    (front_comb_data),
      .layer0_valid (layer0_valid),
      .layer0_first (layer0_first),
      .layer0_data  (layer0_data),
      .layer0_phasor(layer0_phasor),
      .pushed       (pushed),
      .done         (front_done)
  );

  // layer-0 sums for the measurements
  wire [47:0] corr_re;
  wire [47:0] corr_im;
  wire [47:0] corr2_re;
  wire [47:0] corr2_im;
  wire [47:0] corr1s_re;
  wire [47:0] corr1s_im;
  wire [47:0] cross0_re;
  wire [47:0] cross0_im;
  wire [47:0] cross1_re;
  wire [47:0] cross1_im;
  wire [47:0] power;
  wire [11:0] unit_count;

  fi_ls_corr u_corr (
      .aclk       (aclk),
      .run        (run),
      .start      (start),
      .unit_valid (layer0_valid),
      .unit_first (layer0_first),
      .unit_data  (layer0_data),
      .unit_phasor(layer0_phasor),
      .corr_re    (corr_re),
      .corr_im    (corr_im),
      .corr2_re   (corr2_re),
      .corr2_im   (corr2_im),
      .corr1s_re  (corr1s_re),
      .corr1s_im  (corr1s_im),
      .cross0_re  (cross0_re),
      .cross0_im  (cross0_im),
      .cross1_re  (cross1_re),
      .cross1_im  (cross1_im),
      .power      (power),
      .unit_count (unit_count)
  );

  // residuals and covariance, one item after another from the record stream
  reg                 front_seq_reg;
  reg                 resid_seq_reg;
  wire [`FI_SC_W-1:0] resid_pushed;
  wire                head_taken;
  wire                cov_out_valid;
  wire                resid_row_ready;
  wire                resid_done;
  wire [        21:0] resid_noise;

  // rows of an item that the front end has finished can all be matched
  assign resid_pushed = (front_seq_reg == resid_seq_reg) ? pushed : {`FI_SC_W{1'b1}};
  assign head_taken   = rec_valid && rec_ready && (rec_data[`FI_RK_KIND_LSB+:2] == `FI_RK_HEAD);

  fi_ls_resid u_resid (
      .aclk      (aclk),
      .run       (run),
      .rec_valid (rec_valid),
      .rec_ready (rec_ready),
      .rec_data  (rec_data),
      .pushed    (resid_pushed),
      .row_valid (row_valid),
      .row_ready (resid_row_ready),
      .row_sc    (row_sc),
      .row_h     (row_h),
      .row_last  (row_last),
      .row_rscale(row_rscale),
      .cov_valid (cov_out_valid),
      .cov_entry (cov_entry),
      .cov_bundle(cov_bundle),
      .cov_rec   (cov_rec),
      .item_done (resid_done),
      .item_noise(resid_noise)
  );

  assign cov_valid = run && cov_out_valid;
  assign row_ready = run && resid_row_ready;

  // item in the front end
  reg [     `FI_TAG_W-1:0] front_tag_reg;
  reg [   `FI_ENTRY_W-1:0] front_entry_reg;
  reg [     `FI_SYM_W-1:0] front_symbol_reg;
  reg [    `FI_SLOT_W-1:0] front_slot_reg;
  reg [   `FI_EPOCH_W-1:0] front_epoch_reg;
  reg [`FI_HDR_TREF_W-1:0] front_tref_reg;
  reg                      front_trs_reg;
  reg [               3:0] front_span_reg;
  reg [`FI_FFT_LOG2_W-1:0] front_fft_log2_reg;
  reg                      front_scs_reg;
  reg [     `FI_EXP_W-1:0] front_common_reg;
  reg [   `FI_SLOPE_W-1:0] front_slope_reg;

  always @(posedge aclk) begin
    if (start) begin
      front_tag_reg      <= item_tag;
      front_entry_reg    <= item_entry;
      front_symbol_reg   <= item_symbol;
      front_slot_reg     <= item_slot;
      front_epoch_reg    <= item_epoch;
      front_tref_reg     <= item_tref;
      front_trs_reg      <= item_trs;
      front_span_reg     <= item_span;
      front_fft_log2_reg <= item_fft_log2;
      front_scs_reg      <= item_scs;
      front_common_reg   <= item_common;
      front_slope_reg    <= slope_use_reg;
    end
  end

  assign meas_start = front_busy_reg && front_done && (settle_reg == SETTLE) && !tail_busy;

  always @(posedge aclk) begin
    if (!run) begin
      front_busy_reg <= 1'b0;
      settle_reg     <= 3'd0;
      front_seq_reg  <= 1'b0;
      resid_seq_reg  <= 1'b0;
    end else begin
      if (start) begin
        front_busy_reg <= 1'b1;
        settle_reg     <= 3'd0;
        front_seq_reg  <= !front_seq_reg;
      end else if (meas_start) begin
        front_busy_reg <= 1'b0;
      end else if (front_busy_reg && front_done && (settle_reg != SETTLE)) begin
        settle_reg <= settle_reg + 3'd1;
      end

      if (head_taken) begin
        resid_seq_reg <= !resid_seq_reg;
      end
    end
  end

  // measurements and report
  fi_ls_tail u_tail (
      .aclk         (aclk),
      .run          (run),
      .start        (meas_start),
      .tag          (front_tag_reg),
      .entry        (front_entry_reg),
      .symbol       (front_symbol_reg),
      .slot         (front_slot_reg),
      .epoch        (front_epoch_reg),
      .tref         (front_tref_reg),
      .trs          (front_trs_reg),
      .span         (front_span_reg),
      .fft_log2     (front_fft_log2_reg),
      .scs          (front_scs_reg),
      .common_exp   (front_common_reg),
      .slope        (front_slope_reg),
      .corr_re      (corr_re),
      .corr_im      (corr_im),
      .corr2_re     (corr2_re),
      .corr2_im     (corr2_im),
      .corr1s_re    (corr1s_re),
      .corr1s_im    (corr1s_im),
      .cross0_re    (cross0_re),
      .cross0_im    (cross0_im),
      .cross1_re    (cross1_re),
      .cross1_im    (cross1_im),
      .power        (power),
      .unit_count   (unit_count),
      .noise_valid  (resid_done),
      .noise        (resid_noise),
      .place_valid  (place_valid),
      .place_epoch  (place_epoch),
      .busy         (tail_busy),
      .slope_valid  (meas_slope_valid),
      .slope_new    (meas_slope),
      .slope_tref   (meas_slope_tref),
      .done_valid   (done_valid),
      .done_tag     (done_tag),
      .done_entry   (done_entry),
      .rep_valid    (rep_valid),
      .rep_ready    (rep_ready),
      .rep_data     (rep_data),
      .pil_cfo_valid(pil_cfo_valid),
      .pil_cfo      (pil_cfo),
      .fpt_valid    (fpt_valid),
      .fpt_timing   (fpt_timing),
      .pil_sym      (pil_sym),
      .pil_slot     (pil_slot),
      .pil_first    (pil_first),
      .pil_epoch    (pil_epoch)
  );

endmodule
