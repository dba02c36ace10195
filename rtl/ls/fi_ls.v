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
    output wire                            rep_valid,
    input  wire                            rep_ready,
    output wire [           `FI_REP_W-1:0] rep_data
);

  `include "fi_ls_tbl.vh"

  localparam NANT = `FI_NANT;
  localparam NLAYER = `FI_NLAYER;
  localparam RET_LOG2 = 4;
  localparam COMB_LOG2 = 4;
  localparam REC_LOG2 = 7;
  localparam SPACE_W = 8;

  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_SETUP = 3'd1;
  localparam [2:0] ST_ISSUE = 3'd2;
  localparam [2:0] ST_RUN = 3'd3;
  localparam [2:0] ST_WAIT = 3'd4;
  localparam [2:0] ST_DONE = 3'd5;

  wire run;

  assign run = aresetn && !flush;

  reg  [              2:0] state_reg;

  // work item fields; the rs index and the scale word's spare bits are not needed here
  /* verilator lint_off UNUSEDSIGNAL */
  reg  [   `FI_LSWI_W-1:0] wi_reg;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [    `FI_TAG_W-1:0] tag;
  wire [  `FI_ENTRY_W-1:0] entry;
  wire [   `FI_PAGE_W-1:0] page0;
  wire [   `FI_PAGE_W-1:0] page1;
  wire [    `FI_SYM_W-1:0] symbol;
  wire [              2:0] job_type;
  wire [             15:0] pattern;
  wire [             23:0] ports;
  wire [             20:0] prb;
  wire [              7:0] pscale;
  wire [             12:0] refoff;
  wire [              2:0] kernel;
  wire [3*`FI_CINIT_W-1:0] cinit;
  wire [3*`FI_CINIT_W-1:0] cinit1;

  assign tag      = wi_reg[`FI_LSWI_TAG_LSB+:`FI_TAG_W];
  assign entry    = wi_reg[`FI_LSWI_ENTRY_LSB+:`FI_ENTRY_W];
  assign page0    = wi_reg[`FI_LSWI_PAGE0_LSB+:`FI_PAGE_W];
  assign page1    = wi_reg[`FI_LSWI_PAGE1_LSB+:`FI_PAGE_W];
  assign symbol   = wi_reg[`FI_LSWI_SYM_LSB+:`FI_SYM_W];
  assign job_type = wi_reg[`FI_LSWI_TYPE_LSB+:3];
  assign pattern  = wi_reg[`FI_LSWI_PATTERN_LSB+:16];
  assign ports    = wi_reg[`FI_LSWI_PORTS_LSB+:24];
  assign prb      = wi_reg[`FI_LSWI_PRB_LSB+:21];
  assign pscale   = wi_reg[`FI_LSWI_SCALE_LSB+:8];
  assign refoff   = wi_reg[`FI_LSWI_SCALE_LSB+16+:13];
  assign kernel   = wi_reg[`FI_LSWI_KERNEL_LSB+:3];
  assign cinit    = wi_reg[`FI_LSWI_CINIT_LSB+:3*`FI_CINIT_W];
  assign cinit1   = wi_reg[`FI_LSWI_CINIT1_LSB+:3*`FI_CINIT_W];

  // pattern
  wire       pair;
  wire [2:0] spacing;
  wire       double_sym;
  wire       fcc;
  wire       unit_pair;
  wire [3:0] span;
  wire [1:0] length_log2;
  wire [2:0] rank;
  wire [8:0] prb_start;
  wire [8:0] prb_count;
  wire [2:0] bundle_code;
  wire       trs;

  assign pair        = pattern[`FI_PW_PAIR];
  assign spacing     = pattern[`FI_PW_SPACING_LSB+:3];
  assign double_sym  = pattern[`FI_PW_DOUBLE];
  assign fcc         = pattern[`FI_PW_FCC];
  assign unit_pair   = pair || fcc;
  assign span        = (fcc && !pair) ? {spacing, 1'b0} : {1'b0, spacing};
  assign length_log2 = {1'b0, unit_pair} + {1'b0, double_sym};
  assign rank        = ports[`FI_D_RANK_LSB+:`FI_D_RANK_W];
  assign prb_start   = prb[`FI_D_PRBSTART_LSB+:9];
  assign prb_count   = prb[`FI_D_PRBCOUNT_LSB+:9];
  assign bundle_code = prb[`FI_D_BUNDLE_LSB+:3];
  assign trs         = (job_type == `FI_JOB_TRS);

  // page headers
  wire [`FI_HDR_W-1:0] hdr0;
  wire [`FI_HDR_W-1:0] hdr1;

  assign hdr0 = page_hdr[page0*`FI_HDR_W+:`FI_HDR_W];
  assign hdr1 = page_hdr[page1*`FI_HDR_W+:`FI_HDR_W];

  // setup values
  reg     [     `FI_EXP_W-1:0] common_reg;
  reg     [              39:0] shifts_reg;
  reg     [              15:0] scale_k_reg;
  reg     [              15:0] start_reg;
  reg     [      `FI_SC_W-1:0] nsc_reg;
  reg     [      `FI_SC_W-1:0] first_sc_reg;
  reg     [      `FI_SC_W-1:0] first_seg_reg;
  reg     [      `FI_SC_W-1:0] seg_sc_reg;
  reg     [               2:0] loo_reg;
  reg     [   `FI_SLOPE_W-1:0] slope_use_reg;
  reg     [`FI_HDR_TREF_W-1:0] tref_reg;
  reg     [    `FI_SLOT_W-1:0] slot_reg;
  reg     [`FI_FFT_LOG2_W-1:0] fft_log2_reg;
  reg                          scs_reg;

  // running mean delay
  reg                          slope_valid_reg;
  reg     [   `FI_SLOPE_W-1:0] slope_reg;
  reg     [`FI_HDR_TREF_W-1:0] slope_tref_reg;

  reg     [     `FI_EXP_W-1:0] exp_max;
  reg     [     `FI_EXP_W-1:0] exp_value;
  reg     [               2:0] loo_next;
  reg     [               2:0] members         [0:2];
  reg     [               3:0] per_prb;
  reg     [              13:0] ref_diff;
  /* verilator lint_off UNUSEDSIGNAL */  // the pilot index wraps at 16 bits
  reg     [              17:0] start_wide;
  /* verilator lint_on UNUSEDSIGNAL */
  reg     [               8:0] first_seg_prb;
  reg     [               8:0] bundle_prb;
  reg     [               8:0] bundle_mask;
  reg     [               9:0] tref_diff;
  integer                      a;
  integer                      a_1;
  integer                      s_1;
  integer                      g_1;
  integer                      s;
  integer                      g;
  integer                      l;

  always @(*) begin
    exp_max = hdr0[`FI_HDR_EXP_LSB+:`FI_EXP_W];
    for (s = 0; s < 2; s = s + 1) begin
      for (a = 0; a < NANT; a = a + 1) begin
        exp_value = (s == 0) ? hdr0[`FI_HDR_EXP_LSB+`FI_EXP_W*a+:`FI_EXP_W] :
            hdr1[`FI_HDR_EXP_LSB+`FI_EXP_W*a+:`FI_EXP_W];
        if (((s == 0) || double_sym) && ($signed(exp_value) > $signed(exp_max))) begin
          exp_max = exp_value;
        end
      end
    end

    for (g = 0; g < 3; g = g + 1) begin
      members[g] = 3'd0;
      for (l = 0; l < NLAYER; l = l + 1) begin
        if (({1'b0, rank} > l[3:0]) && (ports[`FI_D_LMAP_LSB+4*l+:2] == g[1:0])) begin
          members[g] = members[g] + 3'd1;
        end
      end
    end

    // pilots of one group per prb
    case ({
      pair, spacing
    })
      4'b0_001: per_prb = 4'd12;
      4'b0_010: per_prb = 4'd6;
      4'b0_011: per_prb = 4'd4;
      4'b0_100: per_prb = 4'd3;
      4'b0_110: per_prb = 4'd2;
      4'b1_010: per_prb = 4'd12;
      4'b1_100: per_prb = 4'd6;
      4'b1_110: per_prb = 4'd4;
      default:  per_prb = 4'd0;
    endcase
    ref_diff = {5'd0, prb_start} - {refoff[12], refoff};
    start_wide = $signed(ref_diff) * $signed({1'b0, per_prb});

    // bundles
    bundle_prb = 9'd1 << bundle_code;
    bundle_mask = bundle_prb - 9'd1;
    if (bundle_code == 3'd0) begin
      first_seg_prb = prb_count;
    end else if (bundle_prb - (prb_start & bundle_mask) < prb_count) begin
      first_seg_prb = bundle_prb - (prb_start & bundle_mask);
    end else begin
      first_seg_prb = prb_count;
    end

    tref_diff = hdr0[`FI_HDR_TREF_LSB+:`FI_HDR_TREF_W] - slope_tref_reg;
  end

  // read sequencing
  reg  [       `FI_SC_W-1:0] rd_index_reg;
  reg                        rd_symbol_reg;
  reg                        rd_active_reg;
  reg  [         RET_LOG2:0] outstanding_reg;
  wire [         RET_LOG2:0] ret_count;
  wire                       rd_fire;
  wire                       ret_valid;
  wire                       ret_ready;
  wire [`FI_PAGE_WORD_W-1:0] ret_data;

  assign rd_valid = run && rd_active_reg && ((outstanding_reg + ret_count) < (1 << RET_LOG2));
  assign rd_fire  = rd_valid && rd_ready;
  assign rd_page  = rd_symbol_reg ? page1 : page0;
  assign rd_addr  = first_sc_reg + rd_index_reg;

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

  // comb fifo, fed by the header and by the front end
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
  reg                   hdr_sent_reg;
  reg                   pil_sent_reg;
  reg                   pil_part_reg;

  wire [ `FI_EXP_W-1:0] row_exp;

  assign row_exp = ($signed(common_reg) > 6'sd29) ? 6'sd31 : common_reg + 6'd2;
  assign hdr_push = (state_reg == ST_ISSUE) && !hdr_sent_reg && !trs && comb_s_ready;
  assign hdr_data = {
    1'b1, 2'b00, 418'd0, trs, slope_use_reg, row_exp, entry, kernel, prb, ports, pattern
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
  assign comb_data  = comb_m_data[`FI_NLINK*`FI_CPLX_W-1:0];
  assign comb_first = comb_m_data[`FI_CB_HDR];
  assign comb_ctrl  = {30'd0, comb_m_data[`FI_CB_GROUP_LSB+:2]};

  // residual records
  wire                 rec_push;
  wire [`FI_REC_W-1:0] rec_push_data;
  wire                 rec_valid;
  wire                 rec_ready;
  wire [`FI_REC_W-1:0] rec_data;
  wire [   REC_LOG2:0] rec_count;
  wire [  SPACE_W-1:0] rec_space;
  wire [  SPACE_W-1:0] comb_space;

  /* verilator lint_off PINCONNECTEMPTY */  // pushes are limited by the front end's credits
  fi_fifo #(
      .WIDTH     (`FI_REC_W),
      .DEPTH_LOG2(REC_LOG2)
  ) u_rec (
      .aclk   (aclk),
      .aresetn(run),
      .s_valid(rec_push),
      .s_ready(),
      .s_data (rec_push_data),
      .m_valid(rec_valid),
      .m_ready(rec_ready),
      .m_data (rec_data),
      .count  (rec_count)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign rec_space  = (1 << REC_LOG2) - {{(SPACE_W - REC_LOG2 - 1) {1'b0}}, rec_count};
  assign comb_space = (1 << COMB_LOG2) - {{(SPACE_W - COMB_LOG2 - 1) {1'b0}}, comb_count};

  // front end
  wire                start;
  wire [`FI_SC_W-1:0] pushed;
  wire                front_done;
  wire [        47:0] corr_re;
  wire [        47:0] corr_im;
  wire [        47:0] corr2_re;
  wire [        47:0] corr2_im;
  wire [        47:0] cross0_re;
  wire [        47:0] cross0_im;
  wire [        47:0] cross1_re;
  wire [        47:0] cross1_im;
  wire [        47:0] power;
  wire [        11:0] unit_count;

  assign start = (state_reg == ST_ISSUE) && (hdr_sent_reg || trs) && pil_sent_reg;

  fi_ls_front #(
      .REC_W  (`FI_REC_W),
      .COMB_W (`FI_COMB_W),
      .SPACE_W(SPACE_W)
  ) u_front (
      .aclk        (aclk),
      .run         (run),
      .start       (start),
      .pattern     (pattern),
      .ports       (ports),
      .shifts      (shifts_reg),
      .scale_k     (scale_k_reg),
      .slope       (slope_use_reg),
      .nsc         (nsc_reg),
      .first_seg_sc(first_seg_reg),
      .seg_sc      (seg_sc_reg),
      .loo         (loo_reg),
      .trs         (trs),
      .ret_valid   (ret_valid),
      .ret_ready   (ret_ready),
      .ret_data    (ret_data),
      .pil_valid   (pil_valid),
      .pil_ready   (pil_ready),
      .pil_data    (pil_data),
      .rec_space   (rec_space),
      .comb_space  (comb_space),
      .rec_push    (rec_push),
      .rec_data    (rec_push_data),
      .comb_push   (front_comb_push),
      .comb_data   (front_comb_data),
      .pushed      (pushed),
      .done        (front_done),
      .corr_re     (corr_re),
      .corr_im     (corr_im),
      .corr2_re    (corr2_re),
      .corr2_im    (corr2_im),
      .cross0_re   (cross0_re),
      .cross0_im   (cross0_im),
      .cross1_re   (cross1_re),
      .cross1_im   (cross1_im),
      .power       (power),
      .unit_count  (unit_count)
  );

  // residuals and covariance
  wire                     total_valid;
  /* verilator lint_off UNUSEDSIGNAL */  // the report carries only the noise variance of the symbol
  wire [`FI_COV_REC_W-1:0] total_rec;
  /* verilator lint_on UNUSEDSIGNAL */
  wire                     cov_out_valid;
  wire                     resid_row_ready;

  fi_ls_resid u_resid (
      .aclk       (aclk),
      .run        (run),
      .start      (start),
      .ports      (ports),
      .length_log2(length_log2),
      .pscale     (pscale),
      .common_exp (common_reg),
      .first_sc   (first_sc_reg),
      .rec_valid  (rec_valid),
      .rec_ready  (rec_ready),
      .rec_data   (rec_data),
      .pushed     (pushed),
      .row_valid  (row_valid),
      .row_ready  (resid_row_ready),
      .row_sc     (row_sc),
      .row_h      (row_h),
      .row_rscale (row_rscale),
      .cov_valid  (cov_out_valid),
      .cov_bundle (cov_bundle),
      .cov_rec    (cov_rec),
      .total_valid(total_valid),
      .total_rec  (total_rec)
  );

  assign cov_valid = run && cov_out_valid;
  assign row_ready = run && resid_row_ready;
  assign cov_entry = entry;

  // measurements
  wire                   meas_done;
  wire [`FI_SLOPE_W-1:0] slope_new;
  wire [           15:0] mean_delay;
  wire [           15:0] spread;
  wire [           15:0] first_path;
  wire [           21:0] rsrp;
  wire                   cfo_valid;
  wire [           15:0] cfo;
  wire [           15:0] doppler;
  reg  [            3:0] settle_reg;
  wire                   meas_start;

  // the previous rs symbol whose layer-0 units the front end keeps
  reg                    kept_valid_reg;
  reg  [  `FI_TAG_W-1:0] kept_tag_reg;
  reg  [ `FI_SLOT_W-1:0] kept_slot_reg;
  reg  [  `FI_SYM_W-1:0] kept_symbol_reg;
  reg  [           10:0] kept_count_reg;
  wire [           10:0] stored_count;
  wire [  `FI_SYM_W-1:0] distance;
  wire                   cross_valid;

  assign stored_count = (unit_count > 12'd1024) ? 11'd1024 : unit_count[10:0];
  assign distance = symbol - kept_symbol_reg;
  assign cross_valid = kept_valid_reg && (kept_tag_reg == tag) && (kept_slot_reg == slot_reg) &&
      (kept_count_reg == stored_count) && (symbol > kept_symbol_reg);

  assign meas_start = (state_reg == ST_RUN) && front_done && (settle_reg == 4'd10);

  fi_ls_meas u_meas (
      .aclk       (aclk),
      .run        (run),
      .start      (meas_start),
      .span       (span),
      .fft_log2   (fft_log2_reg),
      .scs        (scs_reg),
      .common_exp (common_reg),
      .slope      (slope_use_reg),
      .corr_re    (corr_re),
      .corr_im    (corr_im),
      .corr2_re   (corr2_re),
      .corr2_im   (corr2_im),
      .cross0_re  (cross0_re),
      .cross0_im  (cross0_im),
      .cross1_re  (cross1_re),
      .cross1_im  (cross1_im),
      .power      (power),
      .count      (unit_count),
      .cross_valid(cross_valid),
      .distance   (distance),
      .done       (meas_done),
      .slope_new  (slope_new),
      .mean_delay (mean_delay),
      .spread     (spread),
      .first_path (first_path),
      .rsrp       (rsrp),
      .cfo_valid  (cfo_valid),
      .cfo        (cfo),
      .doppler    (doppler)
  );

  // completion
  reg                 total_seen_reg;
  reg [         21:0] total_keep_reg;
  reg                 rows_seen_reg;
  reg                 meas_seen_reg;
  reg                 done_reg;
  reg                 rep_valid_reg;
  reg [`FI_REP_W-1:0] rep_data_reg;
  reg                 cfo_pulse_reg;
  reg                 fpt_pulse_reg;
  reg [         15:0] cfo_out_reg;
  reg [         15:0] fpt_out_reg;

  assign wi_ready = run && (state_reg == ST_IDLE) && !rep_valid_reg;

  always @(posedge aclk) begin
    if (wi_valid && wi_ready) begin
      wi_reg <= wi;
    end
  end

  reg [         39:0] shifts_next;
  reg [`FI_EXP_W-1:0] shift_exp;
  reg [          6:0] shift_diff;

  always @(*) begin
    for (s_1 = 0; s_1 < 2; s_1 = s_1 + 1) begin
      for (a_1 = 0; a_1 < NANT; a_1 = a_1 + 1) begin
        shift_exp = (s_1 == 0) ? hdr0[`FI_HDR_EXP_LSB+`FI_EXP_W*a_1+:`FI_EXP_W] :
            hdr1[`FI_HDR_EXP_LSB+`FI_EXP_W*a_1+:`FI_EXP_W];
        shift_diff = {exp_max[`FI_EXP_W-1], exp_max} - {shift_exp[`FI_EXP_W-1], shift_exp};
        shifts_next[20*s_1+5*a_1+:5] = (shift_diff > 7'd17) ? 5'd17 : shift_diff[4:0];
      end
    end
    for (g_1 = 0; g_1 < 3; g_1 = g_1 + 1) begin
      loo_next[g_1] = (members[g_1] == (3'd1 << length_log2));
    end
  end

  always @(posedge aclk) begin
    if (state_reg == ST_SETUP) begin
      common_reg    <= exp_max;
      shifts_reg    <= shifts_next;
      scale_k_reg   <= ls_scale_k(pscale);
      start_reg     <= start_wide[15:0];
      nsc_reg       <= {prb_count, 3'b000} + {1'b0, prb_count, 2'b00};
      first_sc_reg  <= {prb_start, 3'b000} + {1'b0, prb_start, 2'b00};
      first_seg_reg <= {first_seg_prb, 3'b000} + {1'b0, first_seg_prb, 2'b00};
      if (bundle_code == 3'd0) begin
        seg_sc_reg <= {prb_count, 3'b000} + {1'b0, prb_count, 2'b00};
      end else begin
        seg_sc_reg <= {bundle_prb, 3'b000} + {1'b0, bundle_prb, 2'b00};
      end
      loo_reg <= loo_next;
      if (slope_valid_reg) begin
        slope_use_reg <= slope_reg - {tref_diff, 10'd0};
      end else begin
        slope_use_reg <= {`FI_SLOPE_W{1'b0}};
      end
      tref_reg     <= hdr0[`FI_HDR_TREF_LSB+:`FI_HDR_TREF_W];
      slot_reg     <= hdr0[`FI_HDR_SLOT_LSB+:`FI_SLOT_W];
      fft_log2_reg <= hdr0[`FI_HDR_LOG2_LSB+:`FI_FFT_LOG2_W];
      scs_reg      <= hdr0[`FI_HDR_SCS_LSB];
    end
    if (total_valid) begin
      total_keep_reg <= total_rec[`FI_COV_REC_W-1:256];
    end
  end

  always @(posedge aclk) begin
    if (!run) begin
      state_reg       <= ST_IDLE;
      rd_active_reg   <= 1'b0;
      rd_index_reg    <= {`FI_SC_W{1'b0}};
      rd_symbol_reg   <= 1'b0;
      outstanding_reg <= {(RET_LOG2 + 1) {1'b0}};
      hdr_sent_reg    <= 1'b0;
      pil_sent_reg    <= 1'b0;
      pil_part_reg    <= 1'b0;
      settle_reg      <= 4'd0;
      total_seen_reg  <= 1'b0;
      rows_seen_reg   <= 1'b0;
      meas_seen_reg   <= 1'b0;
      done_reg        <= 1'b0;
      rep_valid_reg   <= 1'b0;
      cfo_pulse_reg   <= 1'b0;
      fpt_pulse_reg   <= 1'b0;
      kept_valid_reg  <= 1'b0;
      slope_valid_reg <= 1'b0;
      slope_reg       <= {`FI_SLOPE_W{1'b0}};
      slope_tref_reg  <= {`FI_HDR_TREF_W{1'b0}};
    end else begin
      done_reg <= 1'b0;
      cfo_pulse_reg <= 1'b0;
      fpt_pulse_reg <= 1'b0;
      outstanding_reg <= outstanding_reg + {{RET_LOG2{1'b0}}, rd_fire} -
          {{RET_LOG2{1'b0}}, rd_rvalid};

      if (rep_valid_reg && rep_ready) begin
        rep_valid_reg <= 1'b0;
      end

      case (state_reg)
        ST_IDLE: begin
          if (wi_valid && wi_ready) begin
            state_reg <= ST_SETUP;
          end
        end
        ST_SETUP: begin
          state_reg      <= ST_ISSUE;
          hdr_sent_reg   <= 1'b0;
          pil_sent_reg   <= 1'b0;
          pil_part_reg   <= 1'b0;
          total_seen_reg <= 1'b0;
          rows_seen_reg  <= trs;
          meas_seen_reg  <= 1'b0;
          settle_reg     <= 4'd0;
        end
        ST_ISSUE: begin
          if (hdr_push) begin
            hdr_sent_reg <= 1'b1;
          end
          // a double-symbol pair sends a second setup with the second symbol's c_init
          if (pil_setup_valid && pil_setup_ready) begin
            if (double_sym && !pil_part_reg) begin
              pil_part_reg <= 1'b1;
            end else begin
              pil_sent_reg <= 1'b1;
            end
          end
          if (start) begin
            state_reg     <= ST_RUN;
            rd_active_reg <= 1'b1;
            rd_index_reg  <= {`FI_SC_W{1'b0}};
            rd_symbol_reg <= 1'b0;
          end
        end
        ST_RUN: begin
          if (front_done && (settle_reg != 4'd10)) begin
            settle_reg <= settle_reg + 4'd1;
          end
          if (meas_start) begin
            state_reg <= ST_WAIT;
          end
        end
        ST_WAIT: begin
          if (meas_done) begin
            meas_seen_reg   <= 1'b1;
            slope_valid_reg <= 1'b1;
            slope_reg       <= slope_new;
            slope_tref_reg  <= tref_reg;
            kept_valid_reg  <= 1'b1;
            kept_tag_reg    <= tag;
            kept_slot_reg   <= slot_reg;
            kept_symbol_reg <= symbol;
            kept_count_reg  <= stored_count;
            cfo_pulse_reg   <= cfo_valid;
            fpt_pulse_reg   <= trs;
            cfo_out_reg     <= cfo;
            fpt_out_reg     <= first_path;
          end
          if (total_seen_reg && rows_seen_reg && meas_seen_reg && !rep_valid_reg) begin
            state_reg <= ST_DONE;
            done_reg <= 1'b1;
            rep_valid_reg <= 1'b1;
            rep_data_reg <= {
              64'd0,
              doppler,
              cfo_valid ? cfo : 16'd0,
              spread,
              mean_delay,
              10'd0,
              rsrp,
              10'd0,
              total_keep_reg[5:0],
              total_keep_reg[21:6],
              13'd0,
              entry,
              slot_reg,
              12'd0,
              symbol,
              tag,
              4'd6,
              `FI_REC_RS
            };
          end
        end
        default: begin
          state_reg <= ST_IDLE;
        end
      endcase

      if (rd_fire) begin
        if (double_sym && !rd_symbol_reg) begin
          rd_symbol_reg <= 1'b1;
        end else begin
          rd_symbol_reg <= 1'b0;
          rd_index_reg  <= rd_index_reg + 1'b1;
          if (rd_index_reg == nsc_reg - 1'b1) begin
            rd_active_reg <= 1'b0;
          end
        end
      end

      if (total_valid) begin
        total_seen_reg <= 1'b1;
      end
      if (row_valid && row_ready && row_last) begin
        rows_seen_reg <= 1'b1;
      end
    end
  end

  assign pil_setup_valid   = run && (state_reg == ST_ISSUE) && !pil_sent_reg;
  assign pil_setup_cinit   = pil_part_reg ? cinit1 : cinit;
  assign pil_setup_start   = start_reg;
  assign pil_setup_pattern = pattern;
  assign pil_setup_ports   = ports;
  assign pil_setup_nsc     = nsc_reg;

  assign done_valid        = run && done_reg;
  assign done_tag          = tag;
  assign done_entry        = entry;

  assign rep_valid         = run && rep_valid_reg;
  assign rep_data          = rep_data_reg;

  assign pil_cfo_valid     = run && cfo_pulse_reg;
  assign pil_cfo           = cfo_out_reg;
  assign fpt_valid         = run && fpt_pulse_reg;
  assign fpt_timing        = fpt_out_reg;
  assign pil_sym           = kept_symbol_reg;
  assign pil_slot          = kept_slot_reg;

endmodule
