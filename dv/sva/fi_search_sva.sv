`include "fi_defs.vh"

module fi_search_sva (
    input logic         aclk,
    input logic         aresetn,
    input logic         flush,
    input logic [  3:0] cfg_fft_log2,
    input logic         srch_start,
    input logic         srch_busy,
    input logic         srch_done,
    input logic [511:0] srch_peaks,
    input logic         rep_valid,
    input logic         rep_ready,
    input logic [255:0] rep_data,
    input logic         job_start,
    input logic         job_buf,
    input logic         hist_busy,
    input logic [  1:0] buf_busy,
    input logic         cand_valid,
    input logic         defer_clash
);

  logic live;
  always_ff @(posedge aclk) live <= aresetn && !flush;

  a_known :
  assert property (@(posedge aclk) disable iff (!aresetn) !$isunknown(
      {srch_busy, srch_done, rep_valid}
  ))
  else $error("fi_search: unknown control output");

  // the decimation depth is taken from the low bits of the size
  a_size_legal :
  assert property (@(posedge aclk) disable iff (!aresetn)
      cfg_fft_log2 >= `FI_FFT_LOG2_MIN && cfg_fft_log2 <= `FI_FFT_LOG2_MAX)
  else $error("fi_search: FFT size 2^%0d outside the supported sizes", cfg_fft_log2);

  // record handshake
  a_rep_stable :
  assert property (@(posedge aclk) disable iff (!aresetn || flush || !live)
      rep_valid && !rep_ready |=> rep_valid && $stable(
      rep_data
  ))
  else $error("fi_search: record changed while stalled");

  a_done_busy :
  assert property (@(posedge aclk) disable iff (!aresetn) srch_done |-> srch_busy)
  else $error("fi_search: done outside a search");

  a_rep_busy :
  assert property (@(posedge aclk) disable iff (!aresetn) rep_valid |-> srch_busy)
  else $error("fi_search: record outside a search");

  // the list stays ranked with its valid entries first
  for (genvar r = 1; r < 8; r++) begin : g_rank
    a_ranked :
    assert property (@(posedge aclk) disable iff (!aresetn)
        srch_peaks[64*r+38] |-> srch_peaks[64*(r-1)+38] &&
        (srch_peaks[64*(r-1)+48+:16] >= srch_peaks[64*r+48+:16]))
    else $error("fi_search: peak list out of order at rank %0d", r);
  end

  // a window starts only on an idle history and a free half of the pair
  // memory, and windows leave the rotation at least 44 cycles apart
  a_job_idle :
  assert property (@(posedge aclk) disable iff (!aresetn) job_start |-> !hist_busy && !buf_busy[job_buf])
  else $error("fi_search: window started over a running one");

  a_cand_spacing :
  assert property (@(posedge aclk) disable iff (!aresetn || flush) cand_valid |=> !cand_valid [* 43])
  else $error("fi_search: candidates closer than the rotation schedule");

  // the second run never completes in two frames in a row, so a deferred
  // magnitude never meets a new one
  a_defer_free :
  assert property (@(posedge aclk) disable iff (!aresetn || flush) !defer_clash)
  else $error("fi_search: deferred magnitude met a new completion");

endmodule

bind fi_search fi_search_sva u_fi_search_sva (
    .aclk       (aclk),
    .aresetn    (aresetn),
    .flush      (flush),
    .cfg_fft_log2(cfg_fft_log2),
    .srch_start (srch_start),
    .srch_busy  (srch_busy),
    .srch_done  (srch_done),
    .srch_peaks (srch_peaks),
    .rep_valid  (rep_valid),
    .rep_ready  (rep_ready),
    .rep_data   (rep_data),
    .job_start  (u_corr.job_start),
    .job_buf    (u_corr.job_buf),
    .hist_busy  (u_corr.hist_busy),
    .buf_busy   (u_corr.busy_reg),
    .cand_valid (u_corr.cand_valid),
    .defer_clash(u_corr.g_nid[0].u_rot.q_done1_reg && u_corr.g_nid[0].u_rot.defer_reg[3][24])
);
