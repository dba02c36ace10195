`include "fi_defs.vh"
`include "fi_chest_defs.vh"

module fi_ls_tail (
    input  wire                      aclk,
    input  wire                      run,
    input  wire                      start,
    input  wire [     `FI_TAG_W-1:0] tag,
    input  wire [   `FI_ENTRY_W-1:0] entry,
    input  wire [     `FI_SYM_W-1:0] symbol,
    input  wire [    `FI_SLOT_W-1:0] slot,
    input  wire [   `FI_EPOCH_W-1:0] epoch,
    input  wire [`FI_HDR_TREF_W-1:0] tref,
    input  wire                      trs,
    input  wire [               3:0] span,
    input  wire [`FI_FFT_LOG2_W-1:0] fft_log2,
    input  wire                      scs,
    input  wire [     `FI_EXP_W-1:0] common_exp,
    input  wire [   `FI_SLOPE_W-1:0] slope,
    input  wire [              47:0] corr_re,
    input  wire [              47:0] corr_im,
    input  wire [              47:0] corr2_re,
    input  wire [              47:0] corr2_im,
    input  wire [              47:0] corr1s_re,
    input  wire [              47:0] corr1s_im,
    input  wire [              47:0] cross0_re,
    input  wire [              47:0] cross0_im,
    input  wire [              47:0] cross1_re,
    input  wire [              47:0] cross1_im,
    input  wire [              47:0] power,
    input  wire [              11:0] unit_count,
    input  wire                      noise_valid,
    input  wire [              21:0] noise,
    input  wire                      place_valid,
    input  wire [   `FI_EPOCH_W-1:0] place_epoch,
    output wire                      busy,
    output wire                      slope_valid,
    output wire [   `FI_SLOPE_W-1:0] slope_new,
    output wire [`FI_HDR_TREF_W-1:0] slope_tref,
    output wire                      done_valid,
    output wire [     `FI_TAG_W-1:0] done_tag,
    output wire [   `FI_ENTRY_W-1:0] done_entry,
    output wire                      rep_valid,
    input  wire                      rep_ready,
    output wire [     `FI_REP_W-1:0] rep_data,
    output wire                      pil_cfo_valid,
    output wire [              15:0] pil_cfo,
    output wire                      fpt_valid,
    output wire [              15:0] fpt_timing,
    output wire [     `FI_SYM_W-1:0] pil_sym,
    output wire [    `FI_SLOT_W-1:0] pil_slot,
    output wire [     `FI_SYM_W-1:0] pil_first,
    output wire [   `FI_EPOCH_W-1:0] pil_epoch
);

  // item in the tail, from the measurements to its report
  reg  [     `FI_TAG_W-1:0] tail_tag_reg;
  reg  [   `FI_ENTRY_W-1:0] tail_entry_reg;
  reg  [     `FI_SYM_W-1:0] tail_symbol_reg;
  reg  [    `FI_SLOT_W-1:0] tail_slot_reg;
  reg  [   `FI_EPOCH_W-1:0] tail_epoch_reg;
  reg  [`FI_HDR_TREF_W-1:0] tail_tref_reg;
  reg                       tail_trs_reg;
  reg  [              10:0] tail_count_reg;
  reg  [     `FI_EXP_W-1:0] tail_exp_reg;
  reg                       meas_seen_reg;
  reg                       done_reg;
  reg                       rep_valid_reg;
  reg  [     `FI_REP_W-1:0] rep_data_reg;
  reg                       cfo_pulse_reg;
  reg                       fpt_pulse_reg;
  reg  [              15:0] cfo_out_reg;
  reg  [              15:0] fpt_out_reg;
  reg                       busy_reg;
  wire                      finish;

  // The residuals of the next item can finish before the measurements of this one, so their
  // noise variance waits here.
  wire                      noise_ready;
  wire                      noise_take;
  wire [              21:0] noise_head;

  /* verilator lint_off PINCONNECTEMPTY */  // at most two items are past the front end
  fi_fifo #(
      .WIDTH     (22),
      .DEPTH_LOG2(1)
  ) u_noise (
      .aclk   (aclk),
      .aresetn(run),
      .s_valid(noise_valid),
      .s_ready(),
      .s_data (noise),
      .m_valid(noise_ready),
      .m_ready(noise_take),
      .m_data (noise_head),
      .count  ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // the previous rs symbol whose layer-0 units the front end keeps
  reg                    kept_valid_reg;
  reg  [  `FI_TAG_W-1:0] kept_tag_reg;
  reg  [ `FI_SLOT_W-1:0] kept_slot_reg;
  reg  [`FI_EPOCH_W-1:0] kept_epoch_reg;
  reg  [  `FI_SYM_W-1:0] kept_first_reg;
  reg  [  `FI_SYM_W-1:0] kept_symbol_reg;
  reg  [           10:0] kept_count_reg;
  reg  [  `FI_EXP_W-1:0] kept_exp_reg;
  wire [           10:0] stored_count;
  wire [  `FI_SYM_W-1:0] distance;
  wire                   cross_valid;

  assign stored_count = (unit_count > 12'd1024) ? 11'd1024 : unit_count[10:0];
  assign distance = symbol - kept_symbol_reg;
  assign cross_valid = kept_valid_reg && (kept_tag_reg == tag) && (kept_slot_reg == slot) &&
      (kept_epoch_reg == epoch) &&
      (kept_count_reg == stored_count) && (symbol > kept_symbol_reg);

  // measurements
  wire        meas_done;
  wire [15:0] mean_delay;
  wire [15:0] spread;
  wire [15:0] first_path;
  wire [21:0] rsrp;
  wire        cfo_valid;
  wire [15:0] cfo;
  wire [15:0] doppler;

  fi_ls_meas u_meas (
      .aclk       (aclk),
      .run        (run),
      .start      (start),
      .span       (span),
      .fft_log2   (fft_log2),
      .scs        (scs),
      .common_exp (common_exp),
      .slope      (slope),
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
      .count      (unit_count),
      .cross_valid(cross_valid),
      .kept_exp   (kept_exp_reg),
      .distance   (distance),
      .done       (meas_done),
      .slope_valid(slope_valid),
      .slope_new  (slope_new),
      .mean_delay (mean_delay),
      .spread     (spread),
      .first_path (first_path),
      .rsrp       (rsrp),
      .cfo_valid  (cfo_valid),
      .cfo        (cfo),
      .doppler    (doppler)
  );


  assign finish = busy_reg && meas_seen_reg && noise_ready && !rep_valid_reg;
  assign noise_take = finish;

  always @(posedge aclk) begin
    if (start) begin
      tail_tag_reg    <= tag;
      tail_entry_reg  <= entry;
      tail_symbol_reg <= symbol;
      tail_slot_reg   <= slot;
      tail_epoch_reg  <= epoch;
      tail_tref_reg   <= tref;
      tail_trs_reg    <= trs;
      tail_count_reg  <= stored_count;
      tail_exp_reg    <= common_exp;
    end
    if (meas_done) begin
      cfo_out_reg <= cfo;
      fpt_out_reg <= first_path;
    end
    if (finish) begin
      rep_data_reg <= {
        64'd0,
        doppler,
        cfo_valid ? cfo : 16'd0,
        spread,
        mean_delay,
        10'd0,
        rsrp,
        10'd0,
        noise_head[5:0],
        noise_head[21:6],
        13'd0,
        tail_entry_reg,
        tail_slot_reg,
        12'd0,
        tail_symbol_reg,
        tail_tag_reg,
        4'd6,
        `FI_REC_RS
      };
    end
  end

  always @(posedge aclk) begin
    if (!run) begin
      busy_reg       <= 1'b0;
      meas_seen_reg  <= 1'b0;
      done_reg       <= 1'b0;
      rep_valid_reg  <= 1'b0;
      cfo_pulse_reg  <= 1'b0;
      fpt_pulse_reg  <= 1'b0;
      kept_valid_reg <= 1'b0;
    end else begin
      done_reg      <= 1'b0;
      cfo_pulse_reg <= 1'b0;
      fpt_pulse_reg <= 1'b0;

      if (start) begin
        busy_reg      <= 1'b1;
        meas_seen_reg <= 1'b0;
      end else if (finish) begin
        busy_reg <= 1'b0;
      end

      if (meas_done) begin
        meas_seen_reg   <= 1'b1;
        kept_valid_reg  <= 1'b1;
        kept_tag_reg    <= tail_tag_reg;
        kept_slot_reg   <= tail_slot_reg;
        kept_epoch_reg  <= tail_epoch_reg;
        kept_first_reg  <= kept_symbol_reg;
        kept_symbol_reg <= tail_symbol_reg;
        kept_count_reg  <= tail_count_reg;
        kept_exp_reg    <= tail_exp_reg;
        cfo_pulse_reg   <= cfo_valid;
        fpt_pulse_reg   <= tail_trs_reg;
      end else if (place_valid && (kept_epoch_reg == place_epoch)) begin
        // a placement that starts the epoch of the kept symbol again, which its epoch alone
        // would no longer tell apart
        kept_valid_reg <= 1'b0;
      end

      if (rep_valid_reg && rep_ready) begin
        rep_valid_reg <= 1'b0;
      end
      if (finish) begin
        done_reg      <= 1'b1;
        rep_valid_reg <= 1'b1;
      end
    end
  end

  assign busy          = busy_reg;
  assign slope_tref    = tail_tref_reg;

  assign done_valid    = run && done_reg;
  assign done_tag      = tail_tag_reg;
  assign done_entry    = tail_entry_reg;

  assign rep_valid     = run && rep_valid_reg;
  assign rep_data      = rep_data_reg;

  assign pil_cfo_valid = run && cfo_pulse_reg;
  assign pil_cfo       = cfo_out_reg;
  assign fpt_valid     = run && fpt_pulse_reg;
  assign fpt_timing    = fpt_out_reg;
  assign pil_sym       = kept_symbol_reg;
  assign pil_slot      = kept_slot_reg;
  assign pil_first     = kept_first_reg;
  assign pil_epoch     = kept_epoch_reg;

endmodule
