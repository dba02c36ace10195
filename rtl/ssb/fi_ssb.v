`include "fi_defs.vh"
`include "fi_ssb_defs.vh"

module fi_ssb (
    input  wire                           aclk,
    input  wire                           aresetn,
    input  wire                           flush,
    output wire                           idle,
    input  wire                           wi_valid,
    output wire                           wi_ready,
    input  wire [        `FI_SSBWI_W-1:0] wi,
    output wire                           done_valid,
    output wire [          `FI_TAG_W-1:0] done_tag,
    output wire                           rd_valid,
    input  wire                           rd_ready,
    output wire [         `FI_PAGE_W-1:0] rd_page,
    output wire [           `FI_SC_W-1:0] rd_addr,
    input  wire                           rd_rvalid,
    input  wire [    `FI_PAGE_WORD_W-1:0] rd_rdata,
    input  wire [`FI_NPAGE*`FI_HDR_W-1:0] page_hdr,
    output wire                           m_pbch_tvalid,
    input  wire                           m_pbch_tready,
    output wire [   `FI_PBCH_TDATA_W-1:0] m_pbch_tdata,
    output wire [   `FI_PBCH_TUSER_W-1:0] m_pbch_tuser,
    output wire                           m_pbch_tlast,
    output wire                           rep_valid,
    input  wire                           rep_ready,
    output wire [          `FI_REP_W-1:0] rep_data
);

  localparam NANT = `FI_NANT;
  localparam VEC_W = `FI_VEC_W;
  localparam NDMRS = 144;
  localparam NBITS = 2 * NDMRS;
  localparam SEQ_LEN = 127;
  localparam NPASS_ALL = 21;
  localparam ACC_W = 41;
  localparam [5:0] LAST_POS = 6'd59;
  localparam [2:0] LAST_HYP = 3'd7;

  // job states
  localparam [3:0] ST_IDLE = 4'd0;
  localparam [3:0] ST_SETUP = 4'd1;
  localparam [3:0] ST_SSS = 4'd2;
  localparam [3:0] ST_GOLD_LOAD = 4'd3;
  localparam [3:0] ST_GOLD_RUN = 4'd4;
  localparam [3:0] ST_DMRS = 4'd5;
  localparam [3:0] ST_DMRS_WAIT = 4'd6;
  localparam [3:0] ST_NOISE = 4'd7;
  localparam [3:0] ST_NOISE_WAIT = 4'd8;
  localparam [3:0] ST_CALIB = 4'd9;
  localparam [3:0] ST_OUT = 4'd10;
  localparam [3:0] ST_OUT_WAIT = 4'd11;
  localparam [3:0] ST_REPORT = 4'd12;
  localparam [3:0] ST_DONE = 4'd13;

  `include "fi_ssb_pss_tbl.vh"

  reg  [             3:0] state_reg;

  // work item
  reg  [   `FI_TAG_W-1:0] tag_reg;
  reg  [4*`FI_PAGE_W-1:0] pages_reg;
  reg  [    `FI_SC_W-1:0] kssb_reg;
  reg  [             1:0] nid2_reg;
  reg                     lmax_reg;
  reg                     nid1v_reg;
  reg  [             8:0] nid1_in_reg;
  reg  [  `FI_SLOT_W-1:0] slot_reg;
  reg  [   `FI_SYM_W-1:0] first_reg;
  reg  [        4*24-1:0] shift_reg;
  reg  [             5:0] common_exp_reg;

  wire                    wi_fire;

  assign wi_fire = wi_valid && wi_ready;

  // common exponent over the four pages and antennas, one setup step for the
  // header fields, one per level of the maximum and one for the shifts
  reg        [16*6-1:0] exps_reg;
  reg        [ 4*6-1:0] page_max_reg;
  reg        [     1:0] setup_step_reg;
  reg        [ 4*6-1:0] page_max;
  reg signed [     5:0] all_max;
  integer               e;
  integer               ant;

  always @(*) begin
    for (e = 0; e < 4; e = e + 1) begin
      page_max[6*e+:6] = fi_max(
        fi_max(
          exps_reg[24*e+:6], exps_reg[24*e+6+:6]
        ),
        fi_max(
          exps_reg[24*e+12+:6], exps_reg[24*e+18+:6])
      );
    end
    all_max = fi_max(
      fi_max(
        page_max_reg[0+:6], page_max_reg[6+:6]
      ),
      fi_max(
        page_max_reg[12+:6], page_max_reg[18+:6])
    );
  end

  // headers of the four ssb pages
  reg     [4*`FI_HDR_W-1:0] hdr_pick;
  integer                   pg;

  always @(*) begin
    hdr_pick = {4 * `FI_HDR_W{1'b0}};
    for (e = 0; e < 4; e = e + 1) begin
      for (pg = 0; pg < `FI_NPAGE; pg = pg + 1) begin
        if (pages_reg[e*`FI_PAGE_W+:`FI_PAGE_W] == pg[`FI_PAGE_W-1:0]) begin
          hdr_pick[e*`FI_HDR_W+:`FI_HDR_W] = page_hdr[pg*`FI_HDR_W+:`FI_HDR_W];
        end
      end
    end
  end

  function [5:0] fi_max;
    input [5:0] left;
    input [5:0] right;
    begin
      fi_max = ($signed(left) > $signed(right)) ? left : right;
    end
  endfunction

  always @(posedge aclk) begin
    if (wi_fire) begin
      tag_reg     <= wi[`FI_SSBWI_TAG_LSB+:`FI_TAG_W];
      pages_reg   <= wi[`FI_SSBWI_PAGES_LSB+:4*`FI_PAGE_W];
      kssb_reg    <= wi[`FI_SSBWI_KSSB_LSB+:`FI_SC_W];
      nid2_reg    <= wi[`FI_SSBWI_NID2_LSB+:2];
      lmax_reg    <= wi[`FI_SSBWI_LMAX_LSB];
      nid1v_reg   <= wi[`FI_SSBWI_NID1V_LSB];
      nid1_in_reg <= wi[`FI_SSBWI_NID1_LSB+:9];
      slot_reg    <= wi[`FI_SSBWI_SLOT_LSB+:`FI_SLOT_W];
      first_reg   <= wi[`FI_SSBWI_FIRST_LSB+:`FI_SYM_W];
    end
    if (state_reg == ST_SETUP) begin
      for (e = 0; e < 4; e = e + 1) begin
        for (ant = 0; ant < NANT; ant = ant + 1) begin
          exps_reg[6*(4*e+ant)+:6] <= hdr_pick[e*`FI_HDR_W+`FI_HDR_EXP_LSB+6*ant+:6];
        end
      end
      page_max_reg   <= page_max;
      common_exp_reg <= all_max;
      for (e = 0; e < 16; e = e + 1) begin
        shift_reg[6*e+:6] <= common_exp_reg - exps_reg[6*e+:6];
      end
    end
  end

  // page reads
  wire             rd_busy;
  wire             rd_pending;
  wire [      5:0] out_fill;
  wire             r_valid;
  wire [      2:0] r_kind;
  wire [      7:0] r_m;
  wire [      2:0] r_w;
  wire [VEC_W-1:0] r_y;
  reg  [      2:0] phase;
  reg  [      4:0] npass_reg;
  reg  [      9:0] nid_reg;
  reg  [NBITS-1:0] cbits_reg;
  reg  [NBITS-1:0] best_bits_reg;
  wire             gen_phase_start;
  wire             cm_valid;
  wire [      2:0] cm_kind;
  wire [VEC_W-1:0] cm_a;
  wire [VEC_W-1:0] cm_b;
  wire             eq_valid;

  always @(*) begin
    case (state_reg)
      ST_SSS:   phase = `FI_SSB_PH_SSS;
      ST_DMRS:  phase = `FI_SSB_PH_DMRS;
      ST_NOISE: phase = `FI_SSB_PH_NOISE;
      ST_OUT:   phase = `FI_SSB_PH_OUT;
      default:  phase = `FI_SSB_PH_NONE;
    endcase
  end

  fi_ssb_rd u_rd (
      .aclk     (aclk),
      .aresetn  (aresetn),
      .flush    (flush),
      .phase    (phase),
      .phase_go (gen_phase_start),
      .npass    (npass_reg),
      .v_in     (nid_reg[1:0]),
      .kssb     (kssb_reg),
      .pages    (pages_reg),
      .shifts   (shift_reg),
      .out_fill (out_fill),
      .elem_done(eq_valid),
      .busy     (rd_busy),
      .pending  (rd_pending),
      .rd_valid (rd_valid),
      .rd_ready (rd_ready),
      .rd_page  (rd_page),
      .rd_addr  (rd_addr),
      .rd_rvalid(rd_rvalid),
      .rd_rdata (rd_rdata),
      .r_valid  (r_valid),
      .r_kind   (r_kind),
      .r_m      (r_m),
      .r_w      (r_w),
      .r_y      (r_y)
  );

  // ls, pairing and interpolation
  fi_ssb_ls u_ls (
      .aclk     (aclk),
      .aresetn  (aresetn),
      .flush    (flush),
      .phase_go (gen_phase_start),
      .cbits    (cbits_reg),
      .best_bits(best_bits_reg),
      .r_valid  (r_valid),
      .r_kind   (r_kind),
      .r_m      (r_m),
      .r_w      (r_w),
      .r_y      (r_y),
      .cm_valid (cm_valid),
      .cm_kind  (cm_kind),
      .cm_a     (cm_a),
      .cm_b     (cm_b)
  );

  // products and energies
  wire        cmac_valid;
  wire [ 2:0] cmac_kind;
  wire [34:0] cmac_n_re;
  wire [34:0] cmac_n_im;
  wire [33:0] cmac_ga;
  wire [33:0] cmac_gb;

  fi_ssb_cmac u_cmac (
      .aclk     (aclk),
      .aresetn  (aresetn),
      .flush    (flush),
      .in_valid (cm_valid),
      .in_kind  (cm_kind),
      .in_a     (cm_a),
      .in_b     (cm_b),
      .out_valid(cmac_valid),
      .out_kind (cmac_kind),
      .out_n_re (cmac_n_re),
      .out_n_im (cmac_n_im),
      .out_ga   (cmac_ga),
      .out_gb   (cmac_gb)
  );

  // sss: rounded products, signed by the pss, into the lane correlator
  reg                sss_step_reg;
  reg  [       18:0] sss_z_re_reg;
  reg  [       18:0] sss_z_im_reg;
  reg  [        6:0] sss_n_reg;
  reg                sss_first_reg;
  reg  [  ACC_W-1:0] p_sss_reg;
  reg  [  ACC_W-1:0] score_reg;
  reg  [        5:0] score_cnt_reg;
  reg  [  ACC_W-1:0] noise_reg;
  reg  [  ACC_W-1:0] gsum_reg;
  reg  [        5:0] noise_cnt_reg;
  reg                sss_start_reg;

  /* verilator lint_off UNUSEDSIGNAL */  // z keeps bits 34:16, |N| < 2^33
  wire [       35:0] z_re_wide;
  wire [       35:0] z_im_wide;
  /* verilator lint_on UNUSEDSIGNAL */
  wire               pss_negative;
  wire [SEQ_LEN-1:0] pss_row;
  wire               sss_done;
  wire [        8:0] sss_nid1;
  /* verilator lint_off UNUSEDSIGNAL */  // the record keeps bits 39:8
  wire [       39:0] sss_metric;
  /* verilator lint_on UNUSEDSIGNAL */

  assign z_re_wide    = {cmac_n_re[34], cmac_n_re} + 36'sd32768;
  assign z_im_wide    = {cmac_n_im[34], cmac_n_im} + 36'sd32768;
  assign pss_row = ssb_pss_bits(nid2_reg);
  assign pss_negative = pss_row[sss_n_reg];

  always @(posedge aclk) begin
    if (!aresetn || flush) begin
      sss_step_reg  <= 1'b0;
      sss_n_reg     <= 7'd0;
      score_cnt_reg <= 6'd0;
      noise_cnt_reg <= 6'd0;
    end else begin
      sss_step_reg <= cmac_valid && (cmac_kind == `FI_SSB_K_SSS2);
      if (state_reg == ST_SETUP) begin
        sss_n_reg <= 7'd0;
      end else if (cmac_valid && (cmac_kind == `FI_SSB_K_SSS2)) begin
        sss_n_reg <= (sss_n_reg == 7'd126) ? 7'd0 : sss_n_reg + 1'b1;
      end
      if (gen_phase_start) begin
        score_cnt_reg <= 6'd0;
        noise_cnt_reg <= 6'd0;
      end else begin
        if (cmac_valid && (cmac_kind == `FI_SSB_K_DMRS)) begin
          score_cnt_reg <= score_cnt_reg + 1'b1;
        end
        if (cmac_valid && (cmac_kind == `FI_SSB_K_NOISE3)) begin
          noise_cnt_reg <= noise_cnt_reg + 1'b1;
        end
      end
    end
  end

  always @(posedge aclk) begin
    if (state_reg == ST_SETUP) begin
      sss_first_reg <= 1'b1;
      p_sss_reg     <= {ACC_W{1'b0}};
    end else if (cmac_valid && (cmac_kind == `FI_SSB_K_SSS2)) begin
      if (sss_n_reg == 7'd126) begin
        sss_first_reg <= 1'b0;
      end
      if (sss_first_reg) begin
        p_sss_reg <= p_sss_reg + {{(ACC_W - 34) {1'b0}}, cmac_ga};
      end
    end
    sss_z_re_reg <= pss_negative ? -z_re_wide[34:16] : z_re_wide[34:16];
    sss_z_im_reg <= pss_negative ? -z_im_wide[34:16] : z_im_wide[34:16];
    if (gen_phase_start && (state_reg == ST_DMRS)) begin
      score_reg <= {ACC_W{1'b0}};
    end
    if (gen_phase_start && (state_reg == ST_NOISE)) begin
      noise_reg <= {ACC_W{1'b0}};
      gsum_reg  <= {ACC_W{1'b0}};
    end
    if (!gen_phase_start) begin
      if (cmac_valid && (cmac_kind == `FI_SSB_K_DMRS)) begin
        score_reg <= score_reg + {{(ACC_W - 34) {1'b0}}, cmac_ga};
      end
      if (cmac_valid && (cmac_kind == `FI_SSB_K_NOISE3)) begin
        noise_reg <= noise_reg + {{(ACC_W - 34) {1'b0}}, cmac_ga};
        gsum_reg  <= gsum_reg + {{(ACC_W - 34) {1'b0}}, cmac_gb};
      end
    end
  end

  fi_ssb_sss u_sss (
      .aclk       (aclk),
      .aresetn    (aresetn),
      .flush      (flush),
      .start      (sss_start_reg),
      .nid2       (nid2_reg),
      .known      (nid1v_reg),
      .known_nid1 (nid1_in_reg),
      .step       (sss_step_reg),
      .z_re       (sss_z_re_reg),
      .z_im       (sss_z_im_reg),
      .done       (sss_done),
      .best_nid1  (sss_nid1),
      .best_metric(sss_metric)
  );

  // equalizer and output
  wire [      1:0] eq_calib;
  wire             calib_done;
  wire [     15:0] eq_re;
  wire [     15:0] eq_im;
  wire [     15:0] eq_sinr;
  wire             out_last_done;
  wire             out_busy;
  reg  [      2:0] hyp_reg;
  reg  [      2:0] best_hyp_reg;
  reg  [ACC_W-1:0] best_score_reg;

  reg  [      1:0] calib_go_reg;
  wire [     15:0] rep_sinr;

  assign eq_calib = calib_go_reg;

  fi_ssb_eq u_eq (
      .aclk(aclk),
      .aresetn(aresetn),
      .flush(flush),
      .in_valid((cmac_valid && (cmac_kind == `FI_SSB_K_DATA)) || (eq_calib != 2'd0)),
      .in_calib(eq_calib),
      .in_n_re(cmac_n_re),
      .in_n_im(cmac_n_im),
      .in_gain   ((eq_calib == 2'd1) ? noise_reg[39:0] : (eq_calib == 2'd2) ? gsum_reg[39:0] : {6'd0, cmac_ga}),
      .calib_done(calib_done),
      .rep_sinr(rep_sinr),
      .out_valid(eq_valid),
      .out_re(eq_re),
      .out_im(eq_im),
      .out_sinr(eq_sinr)
  );

  wire [2:0] ssb_index;
  wire       half_frame;

  assign ssb_index  = lmax_reg ? best_hyp_reg : {1'b0, best_hyp_reg[1:0]};
  assign half_frame = !lmax_reg && best_hyp_reg[2];

  fi_ssb_out u_out (
      .aclk         (aclk),
      .aresetn      (aresetn),
      .flush        (flush),
      .job_start    (state_reg == ST_SETUP),
      .tag          (tag_reg),
      .ssb_index    (ssb_index),
      .half_frame   (half_frame),
      .hf_known     (!lmax_reg),
      .nid          (nid_reg),
      .in_valid     (eq_valid),
      .in_re        (eq_re),
      .in_im        (eq_im),
      .in_sinr      (eq_sinr),
      .fill         (out_fill),
      .last_done    (out_last_done),
      .busy         (out_busy),
      .m_pbch_tvalid(m_pbch_tvalid),
      .m_pbch_tready(m_pbch_tready),
      .m_pbch_tdata (m_pbch_tdata),
      .m_pbch_tuser (m_pbch_tuser),
      .m_pbch_tlast (m_pbch_tlast)
  );

  // pbch dmrs sequences, one hypothesis at a time
  wire        gold_load_ready;
  wire        gold_busy;
  wire [ 1:0] gold_bits;
  wire        gold_valid;
  wire        gold_step;
  reg  [ 7:0] gold_steps_reg;
  reg  [ 7:0] gold_got_reg;
  wire [ 3:0] hyp_plus;
  wire [ 8:0] cell_plus;
  wire [30:0] cinit;
  wire [12:0] cinit_high;

  assign hyp_plus = {1'b0, hyp_reg} + 4'd1;
  assign cell_plus = {1'b0, nid_reg[9:2]} + 9'd1;
  assign cinit_high = hyp_plus * cell_plus;
  assign cinit = {7'd0, cinit_high, 11'd0} + {21'd0, hyp_plus, 6'd0} + {29'd0, nid_reg[1:0]};
  assign gold_step = (state_reg == ST_GOLD_RUN) && !gold_busy && (gold_steps_reg != NDMRS[7:0]);

  fi_gold u_gold (
      .aclk       (aclk),
      .aresetn    (aresetn && !flush),
      .load_valid (state_reg == ST_GOLD_LOAD),
      .load_ready (gold_load_ready),
      .load_cinit (cinit),
      .load_offset(16'd0),
      .busy       (gold_busy),
      .step       (gold_step),
      .out_bits   (gold_bits),
      .out_valid  (gold_valid)
  );

  always @(posedge aclk) begin
    if (state_reg == ST_GOLD_LOAD) begin
      gold_steps_reg <= 8'd0;
      gold_got_reg   <= 8'd0;
    end else begin
      if (gold_step) begin
        gold_steps_reg <= gold_steps_reg + 1'b1;
      end
      if (gold_valid) begin
        gold_got_reg <= gold_got_reg + 1'b1;
        cbits_reg    <= {gold_bits, cbits_reg[NBITS-1:2]};
      end
    end
  end

  // job sequence
  reg        phase_go_reg;
  reg [ 8:0] nid1_reg;
  reg [31:0] sss_metric_reg;
  reg        calib_seen_reg;
  reg        last_seen_reg;
  reg        done_reg;
  reg        rep_valid_reg;


  assign gen_phase_start = phase_go_reg;

  always @(posedge aclk) begin
    if (!aresetn || flush) begin
      state_reg      <= ST_IDLE;
      phase_go_reg   <= 1'b0;
      sss_start_reg  <= 1'b0;
      calib_go_reg   <= 2'd0;
      calib_seen_reg <= 1'b0;
      last_seen_reg  <= 1'b0;
      done_reg       <= 1'b0;
      rep_valid_reg  <= 1'b0;
      hyp_reg        <= 3'd0;
      npass_reg      <= 5'd0;
      setup_step_reg <= 2'd0;
    end else begin
      phase_go_reg  <= 1'b0;
      sss_start_reg <= 1'b0;
      calib_go_reg  <= (calib_go_reg == 2'd1) ? 2'd2 : 2'd0;
      done_reg      <= 1'b0;
      if (calib_done) begin
        calib_seen_reg <= 1'b1;
      end
      if (out_last_done) begin
        last_seen_reg <= 1'b1;
      end
      case (state_reg)
        ST_IDLE: begin
          if (wi_fire) begin
            state_reg      <= ST_SETUP;
            setup_step_reg <= 2'd0;
          end
        end
        ST_SETUP: begin
          setup_step_reg <= setup_step_reg + 1'b1;
          if (setup_step_reg == 2'd3) begin
            state_reg <= ST_SSS;
          end
          npass_reg      <= nid1v_reg ? 5'd1 : NPASS_ALL[4:0];
          calib_seen_reg <= 1'b0;
          last_seen_reg  <= 1'b0;
          hyp_reg        <= 3'd0;
          phase_go_reg   <= (setup_step_reg == 2'd3);
          sss_start_reg  <= (setup_step_reg == 2'd3);
        end
        ST_SSS: begin
          if (sss_done) begin
            state_reg <= ST_GOLD_LOAD;
          end
        end
        ST_GOLD_LOAD: begin
          if (gold_load_ready) begin
            state_reg <= ST_GOLD_RUN;
          end
        end
        ST_GOLD_RUN: begin
          if (gold_got_reg == NDMRS[7:0]) begin
            state_reg    <= ST_DMRS;
            phase_go_reg <= 1'b1;
          end
        end
        ST_DMRS: begin
          if (!rd_busy && !phase_go_reg) begin
            state_reg <= ST_DMRS_WAIT;
          end
        end
        ST_DMRS_WAIT: begin
          if (score_cnt_reg == 6'd36) begin
            if (hyp_reg == LAST_HYP) begin
              state_reg    <= ST_NOISE;
              phase_go_reg <= 1'b1;
            end else begin
              state_reg <= ST_GOLD_LOAD;
              hyp_reg   <= hyp_reg + 1'b1;
            end
          end
        end
        ST_NOISE: begin
          if (!rd_busy && !phase_go_reg) begin
            state_reg <= ST_NOISE_WAIT;
          end
        end
        ST_NOISE_WAIT: begin
          if (noise_cnt_reg == LAST_POS + 1'b1) begin
            state_reg    <= ST_CALIB;
            calib_go_reg <= 2'd1;
          end
        end
        ST_CALIB: begin
          if (calib_seen_reg) begin
            state_reg    <= ST_OUT;
            phase_go_reg <= 1'b1;
          end
        end
        ST_OUT: begin
          if (!rd_busy && !phase_go_reg) begin
            state_reg <= ST_OUT_WAIT;
          end
        end
        ST_OUT_WAIT: begin
          if (last_seen_reg) begin
            state_reg     <= ST_REPORT;
            rep_valid_reg <= 1'b1;
          end
        end
        ST_REPORT: begin
          if (rep_ready) begin
            rep_valid_reg <= 1'b0;
            state_reg     <= ST_DONE;
          end
        end
        default: begin
          done_reg  <= 1'b1;
          state_reg <= ST_IDLE;
        end
      endcase
    end
  end

  always @(posedge aclk) begin
    if (state_reg == ST_SSS && sss_done) begin
      nid1_reg       <= sss_nid1;
      sss_metric_reg <= sss_metric[39:8];
      nid_reg        <= {sss_nid1, 1'b0} + {1'b0, sss_nid1} + {8'd0, nid2_reg};
    end
    if ((state_reg == ST_DMRS_WAIT) && (score_cnt_reg == 6'd36) &&
        ((hyp_reg == 3'd0) || (score_reg > best_score_reg))) begin
      best_score_reg <= score_reg;
      best_hyp_reg   <= hyp_reg;
      best_bits_reg  <= cbits_reg;
    end
  end

  // ssb record
  reg [`FI_REP_W-1:0] record;

  always @(*) begin
    record = {`FI_REP_W{1'b0}};
    record[7:0] = `FI_REC_SSB;
    record[11:8] = 4'd8;
    record[15:12] = tag_reg;
    record[24:16] = nid1_reg;
    record[26:25] = nid2_reg;
    record[29:27] = ssb_index;
    record[30] = half_frame;
    record[31] = !lmax_reg;
    record[32+:16] = slot_reg;
    record[48+:4] = first_reg;
    record[52] = lmax_reg;
    record[53] = nid1v_reg;
    record[54+:6] = common_exp_reg;
    record[64+:32] = sss_metric_reg;
    record[96+:32] = fi_clip32(best_score_reg[ACC_W-1:7]);
    record[128+:32] = p_sss_reg[ACC_W-1:9];
    record[160+:16] = rep_sinr;
    record[192+:32] = fi_clip32(noise_reg[ACC_W-1:7]);
    record[224+:32] = fi_clip32(gsum_reg[ACC_W-1:7]);
  end

  function [31:0] fi_clip32;
    input [33:0] value;
    begin
      fi_clip32 = (value[33:32] != 2'd0) ? 32'hffffffff : value[31:0];
    end
  endfunction

  // closed in reset and in the first cycle after it
  reg live_reg;

  always @(posedge aclk) begin
    live_reg <= aresetn;
  end

  assign wi_ready   = (state_reg == ST_IDLE) && !flush && live_reg;
  assign done_valid = done_reg;
  assign done_tag   = tag_reg;
  assign rep_valid  = rep_valid_reg;
  assign rep_data   = record;
  assign idle       = (state_reg == ST_IDLE) && !rd_pending && !out_busy;

endmodule
