`include "fi_eq_fields.vh"

module fi_eq (
    input wire aclk,
    input wire aresetn,
    input wire flush,
    output wire idle,
    input wire wi_valid,
    output wire wi_ready,
    input wire [`FI_EQWI_W-1:0] wi,
    output wire done_valid,
    output wire [`FI_TAG_W-1:0] done_tag,
    output wire rd_valid,
    input wire rd_ready,
    output wire [`FI_PAGE_W-1:0] rd_page,
    output wire [`FI_SC_W-1:0] rd_addr,
    input wire rd_rvalid,
    input wire [`FI_PAGE_WORD_W-1:0] rd_rdata,
    input wire [`FI_NPAGE*`FI_HDR_W-1:0] page_hdr,
    output wire ti_set_valid,
    input wire ti_set_ready,
    output wire [`FI_TISET_W-1:0] ti_set,
    output wire ti_rd_valid,
    input wire ti_rd_ready,
    output wire [`FI_SC_W-1:0] ti_rd_sc,
    input wire ti_rsp_valid,
    input wire [`FI_NLINK*`FI_CPLX_W-1:0] ti_rsp_h,
    input wire [`FI_NLAYER*`FI_EXP_W-1:0] ti_rsp_exp,
    input wire [`FI_COV_REC_W-1:0] ti_rsp_cov,
    input wire ti_rsp_bstart,
    output wire m_eq_tvalid,
    input wire m_eq_tready,
    output wire [`FI_EQ_TDATA_W-1:0] m_eq_tdata,
    output wire [`FI_EQ_TUSER_W-1:0] m_eq_tuser,
    output wire m_eq_tlast,
    output wire rep_valid,
    input wire rep_ready,
    output wire [`FI_REP_W-1:0] rep_data
);

  localparam FAC_W = `FI_EQFAC_W;
  localparam FAC_DEPTH_LOG2 = 4;
  localparam TOK_W = `FI_EQTOK_W;
  localparam SIDE_W = `FI_EQSIDE_W;
  localparam SIDE_DEPTH_LOG2 = 8;
  localparam ELEM_W = `FI_EQEL_W;
  localparam MANT_W = `FI_EQ_MANT_W;
  localparam EXP_W = `FI_EQ_EXP_W;
  localparam META_W = `FI_EQMETA_W;
  localparam SUM_W = `FI_EQ_SUM_W;
  localparam Y_W = `FI_NANT * `FI_CPLX_W;
  localparam H_W = `FI_NLINK * `FI_CPLX_W;
  localparam X_W = `FI_EQ_NOFF * `FI_EQ_X_CPLX_W;

  wire work_resetn;

  assign work_resetn = aresetn && !flush;

  // control, reads and element assembly
  wire                            fac_in_valid;
  wire [       `FI_COV_REC_W-1:0] fac_in_cov;
  wire                            fac_in_irc;
  wire [           `FI_EXP_W-1:0] fac_in_yexp;
  wire                            fac_made;
  wire                            fac_used;
  wire                            el_valid;
  wire                            el_ready;
  wire [                 Y_W-1:0] el_y;
  wire [                 H_W-1:0] el_h;
  wire [`FI_NLAYER*`FI_EXP_W-1:0] el_hexp;
  wire [          `FI_NANT*5-1:0] el_yshift;
  wire [           `FI_EXP_W-1:0] el_yexp;
  wire [   `FI_EQMETA_RANK_W-1:0] el_rank;
  wire                            el_zf;
  wire                            el_pair;
  wire                            el_fail;
  wire                            el_bstart;
  wire [           `FI_EQT_W-1:0] el_tags;
  wire                            elem_release;
  wire                            ctl_busy;

  fi_eq_ctl u_ctl (
      .aclk         (aclk),
      .aresetn      (aresetn),
      .flush        (flush),
      .wi_valid     (wi_valid),
      .wi_ready     (wi_ready),
      .wi           (wi),
      .page_hdr     (page_hdr),
      .rd_valid     (rd_valid),
      .rd_ready     (rd_ready),
      .rd_page      (rd_page),
      .rd_addr      (rd_addr),
      .rd_rvalid    (rd_rvalid),
      .rd_rdata     (rd_rdata),
      .ti_set_valid (ti_set_valid),
      .ti_set_ready (ti_set_ready),
      .ti_set       (ti_set),
      .ti_rd_valid  (ti_rd_valid),
      .ti_rd_ready  (ti_rd_ready),
      .ti_rd_sc     (ti_rd_sc),
      .ti_rsp_valid (ti_rsp_valid),
      .ti_rsp_h     (ti_rsp_h),
      .ti_rsp_exp   (ti_rsp_exp),
      .ti_rsp_cov   (ti_rsp_cov),
      .ti_rsp_bstart(ti_rsp_bstart),
      .fac_in_valid (fac_in_valid),
      .fac_in_cov   (fac_in_cov),
      .fac_in_irc   (fac_in_irc),
      .fac_in_yexp  (fac_in_yexp),
      .fac_made     (fac_made),
      .fac_used     (fac_used),
      .el_valid     (el_valid),
      .el_ready     (el_ready),
      .el_y         (el_y),
      .el_h         (el_h),
      .el_hexp      (el_hexp),
      .el_yshift    (el_yshift),
      .el_yexp      (el_yexp),
      .el_rank      (el_rank),
      .el_zf        (el_zf),
      .el_pair      (el_pair),
      .el_fail      (el_fail),
      .el_bstart    (el_bstart),
      .el_tags      (el_tags),
      .elem_release (elem_release),
      .busy         (ctl_busy)
  );

  // bundle factors
  wire                      fac_out_valid;
  wire [         FAC_W-1:0] fac_out;
  /* verilator lint_off UNUSEDSIGNAL */  // the bound checker asserts a factor is there when taken
  wire                      fac_fifo_valid;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [         FAC_W-1:0] fac_fifo_data;
  /* verilator lint_off UNUSEDSIGNAL */  // space is guaranteed by the factor credits
  wire                      fac_fifo_in_ready;
  wire [  FAC_DEPTH_LOG2:0] fac_fifo_count;
  /* verilator lint_on UNUSEDSIGNAL */
  reg  [FAC_DEPTH_LOG2+1:0] fac_inflight_reg;

  fi_eq_fac u_fac (
      .aclk     (aclk),
      .aresetn  (work_resetn),
      .in_valid (fac_in_valid),
      .in_cov   (fac_in_cov),
      .in_irc   (fac_in_irc),
      .in_yexp  (fac_in_yexp),
      .out_valid(fac_out_valid),
      .out_fac  (fac_out)
  );

  fi_fifo #(
      .WIDTH     (FAC_W),
      .DEPTH_LOG2(FAC_DEPTH_LOG2)
  ) u_fac_fifo (
      .aclk   (aclk),
      .aresetn(work_resetn),
      .s_valid(fac_out_valid),
      .s_ready(fac_fifo_in_ready),
      .s_data (fac_out),
      .m_valid(fac_fifo_valid),
      .m_ready(fac_used),
      .m_data (fac_fifo_data),
      .count  (fac_fifo_count)
  );

  assign fac_made = fac_out_valid;

  always @(posedge aclk) begin
    if (!work_resetn) begin
      fac_inflight_reg <= {(FAC_DEPTH_LOG2 + 2) {1'b0}};
    end else begin
      fac_inflight_reg <= fac_inflight_reg + {{(FAC_DEPTH_LOG2 + 1) {1'b0}}, fac_in_valid} -
          {{(FAC_DEPTH_LOG2 + 1) {1'b0}}, fac_out_valid};
    end
  end

  // alignment and pairing
  wire              tok_valid;
  wire [ TOK_W-1:0] tok_data;
  wire              side_push;
  wire [SIDE_W-1:0] side_in;

  fi_eq_front u_front (
      .aclk      (aclk),
      .aresetn   (work_resetn),
      .in_valid  (el_valid),
      .in_ready  (el_ready),
      .in_y      (el_y),
      .in_h      (el_h),
      .in_hexp   (el_hexp),
      .in_yshift (el_yshift),
      .in_yexp   (el_yexp),
      .in_rank   (el_rank),
      .in_zf     (el_zf),
      .in_pair   (el_pair),
      .in_fail   (el_fail),
      .in_bstart (el_bstart),
      .in_tags   (el_tags),
      .tok_valid (tok_valid),
      .tok_data  (tok_data),
      .side_valid(side_push),
      .side_data (side_in)
  );

  // element queue to the weight application
  wire                     side_valid;
  wire [       SIDE_W-1:0] side_data;
  wire                     side_pop;
  /* verilator lint_off UNUSEDSIGNAL */  // space is guaranteed by the element credits
  wire                     side_in_ready;
  wire [SIDE_DEPTH_LOG2:0] side_count;
  /* verilator lint_on UNUSEDSIGNAL */

  fi_fifo #(
      .WIDTH     (SIDE_W),
      .DEPTH_LOG2(SIDE_DEPTH_LOG2)
  ) u_side (
      .aclk   (aclk),
      .aresetn(work_resetn),
      .s_valid(side_push),
      .s_ready(side_in_ready),
      .s_data (side_in),
      .m_valid(side_valid),
      .m_ready(side_pop),
      .m_data (side_data),
      .count  (side_count)
  );

  // solve
  wire                                ldl_valid;
  wire [       `FI_NLAYER*MANT_W-1:0] ldl_recip;
  wire [        `FI_NLAYER*EXP_W-1:0] ldl_exp;
  wire [              `FI_NLAYER-1:0] ldl_clamp;
  wire [                     X_W-1:0] ldl_x;
  wire [    `FI_NLINK*`FI_CPLX_W-1:0] q_data;
  wire [                   EXP_W-1:0] q_exp;
  wire [                   EXP_W-1:0] a_exp;
  wire [                  META_W-1:0] solve_meta;

  wire                                bq_valid;
  wire [`FI_EQ_NTRI*`FI_EQ_DOT_W-1:0] bq_b;
  wire [  `FI_NLINK*`FI_EQ_DOT_W-1:0] bq_q;
  wire [                  META_W-1:0] bq_meta;
  wire [                   EXP_W-1:0] bq_qbase;
  wire [            `FI_EQ_LAM_W-1:0] bq_lam;

  fi_eq_gram u_gram (
      .aclk     (aclk),
      .aresetn  (work_resetn),
      .in_valid (tok_valid),
      .in_tok   (tok_data),
      .fac_data (fac_fifo_data),
      .fac_pop  (fac_used),
      .out_valid(bq_valid),
      .out_b    (bq_b),
      .out_q    (bq_q),
      .out_meta (bq_meta),
      .out_qbase(bq_qbase),
      .out_lam  (bq_lam)
  );

  fi_eq_load u_load (
      .aclk     (aclk),
      .aresetn  (work_resetn),
      .in_valid (bq_valid),
      .in_b     (bq_b),
      .in_q     (bq_q),
      .in_meta  (bq_meta),
      .in_qbase (bq_qbase),
      .in_lam   (bq_lam),
      .out_valid(ldl_valid),
      .out_recip(ldl_recip),
      .out_exp  (ldl_exp),
      .out_clamp(ldl_clamp),
      .out_x    (ldl_x),
      .out_q    (q_data),
      .out_qexp (q_exp),
      .out_aexp (a_exp),
      .out_meta (solve_meta)
  );

  wire                            w_valid;
  wire [`FI_NLINK*`FI_CPLX_W-1:0] w_data;
  wire [    `FI_NLAYER*EXP_W-1:0] w_exp;
  wire [    `FI_NLAYER*SUM_W-1:0] w_mse;
  wire [    `FI_NLAYER*EXP_W-1:0] w_mexp;
  wire [          `FI_NLAYER-1:0] w_clamp;
  wire [              META_W-1:0] w_meta;

  fi_eq_wgt u_wgt (
      .aclk     (aclk),
      .aresetn  (work_resetn),
      .in_valid (ldl_valid),
      .in_recip (ldl_recip),
      .in_exp   (ldl_exp),
      .in_clamp (ldl_clamp),
      .in_x     (ldl_x),
      .in_q     (q_data),
      .in_qexp  (q_exp),
      .in_aexp  (a_exp),
      .in_meta  (solve_meta),
      .out_valid(w_valid),
      .out_w    (w_data),
      .out_wexp (w_exp),
      .out_mse  (w_mse),
      .out_mexp (w_mexp),
      .out_clamp(w_clamp),
      .out_meta (w_meta)
  );

  // weights applied, unbiased, SINR
  wire              elem_valid;
  wire [ELEM_W-1:0] elem_data;

  fi_eq_apply u_apply (
      .aclk      (aclk),
      .aresetn   (work_resetn),
      .w_valid   (w_valid),
      .w_data    (w_data),
      .w_exp     (w_exp),
      .w_mse     (w_mse),
      .w_mexp    (w_mexp),
      .w_clamp   (w_clamp),
      .w_meta    (w_meta),
      .side_valid(side_valid),
      .side_data (side_data),
      .side_ready(side_pop),
      .out_valid (elem_valid),
      .out_elem  (elem_data)
  );

  // output stream and reports
  wire out_busy;

  fi_eq_out u_out (
      .aclk        (aclk),
      .aresetn     (aresetn),
      .flush       (flush),
      .in_valid    (elem_valid),
      .in_elem     (elem_data),
      .elem_release(elem_release),
      .m_eq_tvalid (m_eq_tvalid),
      .m_eq_tready (m_eq_tready),
      .m_eq_tdata  (m_eq_tdata),
      .m_eq_tuser  (m_eq_tuser),
      .m_eq_tlast  (m_eq_tlast),
      .done_valid  (done_valid),
      .done_tag    (done_tag),
      .rep_valid   (rep_valid),
      .rep_ready   (rep_ready),
      .rep_data    (rep_data),
      .busy        (out_busy)
  );

  // idle
  reg idle_reg;

  always @(posedge aclk) begin
    if (!aresetn) begin
      idle_reg <= 1'b1;
    end else begin
      idle_reg <= !ctl_busy && !out_busy && (fac_inflight_reg == {(FAC_DEPTH_LOG2 + 2) {1'b0}});
    end
  end

  assign idle = idle_reg;

endmodule
