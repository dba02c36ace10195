`include "fi_defs.vh"
`include "fi_eq_fields.vh"

`ifndef FI_GATE_NETLIST_U_CTL
module fi_eq_u_ctl (
    input  wire                            aclk,
    input  wire                            aresetn,
    input  wire                            flush,
    input  wire                            wi_valid,
    output wire                            wi_ready,
    input  wire [          `FI_EQWI_W-1:0] wi,
    input  wire [ `FI_NPAGE*`FI_HDR_W-1:0] page_hdr,
    output wire                            rd_valid,
    input  wire                            rd_ready,
    output wire [          `FI_PAGE_W-1:0] rd_page,
    output wire [            `FI_SC_W-1:0] rd_addr,
    input  wire                            rd_rvalid,
    input  wire [     `FI_PAGE_WORD_W-1:0] rd_rdata,
    output wire                            ti_set_valid,
    input  wire                            ti_set_ready,
    output wire [         `FI_TISET_W-1:0] ti_set,
    output wire                            ti_rd_valid,
    input  wire                            ti_rd_ready,
    output wire [            `FI_SC_W-1:0] ti_rd_sc,
    input  wire                            ti_rsp_valid,
    input  wire [`FI_NLINK*`FI_CPLX_W-1:0] ti_rsp_h,
    input  wire [`FI_NLAYER*`FI_EXP_W-1:0] ti_rsp_exp,
    input  wire [       `FI_COV_REC_W-1:0] ti_rsp_cov,
    input  wire                            ti_rsp_bstart,
    output wire                            fac_in_valid,
    output wire [       `FI_COV_REC_W-1:0] fac_in_cov,
    output wire                            fac_in_irc,
    output wire [                     5:0] fac_in_yexp,
    input  wire                            fac_made,
    input  wire                            fac_used,
    output wire                            el_valid,
    input  wire                            el_ready,
    output wire [                   127:0] el_y,
    output wire [                   511:0] el_h,
    output wire [                    23:0] el_hexp,
    output wire [                    19:0] el_yshift,
    output wire [                     5:0] el_yexp,
    output wire [                     2:0] el_rank,
    output wire                            el_zf,
    output wire                            el_pair,
    output wire                            el_fail,
    output wire                            el_bstart,
    output wire [                    23:0] el_tags,
    input  wire                            elem_release,
    output wire                            busy
);

  fi_eq_ctl part (
      .aclk(aclk),
      .aresetn(aresetn),
      .flush(flush),
      .wi_valid(wi_valid),
      .wi_ready(wi_ready),
      .wi(wi),
      .page_hdr(page_hdr),
      .rd_valid(rd_valid),
      .rd_ready(rd_ready),
      .rd_page(rd_page),
      .rd_addr(rd_addr),
      .rd_rvalid(rd_rvalid),
      .rd_rdata(rd_rdata),
      .ti_set_valid(ti_set_valid),
      .ti_set_ready(ti_set_ready),
      .ti_set(ti_set),
      .ti_rd_valid(ti_rd_valid),
      .ti_rd_ready(ti_rd_ready),
      .ti_rd_sc(ti_rd_sc),
      .ti_rsp_valid(ti_rsp_valid),
      .ti_rsp_h(ti_rsp_h),
      .ti_rsp_exp(ti_rsp_exp),
      .ti_rsp_cov(ti_rsp_cov),
      .ti_rsp_bstart(ti_rsp_bstart),
      .fac_in_valid(fac_in_valid),
      .fac_in_cov(fac_in_cov),
      .fac_in_irc(fac_in_irc),
      .fac_in_yexp(fac_in_yexp),
      .fac_made(fac_made),
      .fac_used(fac_used),
      .el_valid(el_valid),
      .el_ready(el_ready),
      .el_y(el_y),
      .el_h(el_h),
      .el_hexp(el_hexp),
      .el_yshift(el_yshift),
      .el_yexp(el_yexp),
      .el_rank(el_rank),
      .el_zf(el_zf),
      .el_pair(el_pair),
      .el_fail(el_fail),
      .el_bstart(el_bstart),
      .el_tags(el_tags),
      .elem_release(elem_release),
      .busy(busy)
  );

endmodule
`endif

`ifndef FI_GATE_NETLIST_U_FAC
module fi_eq_u_fac (
    input  wire                            aclk,
    input  wire                            aresetn,
    input  wire                            in_valid,
    input  wire        [`FI_COV_REC_W-1:0] in_cov,
    input  wire                            in_irc,
    input  wire signed [              5:0] in_yexp,
    output wire                            out_valid,
    output wire        [  `FI_EQFAC_W-1:0] out_fac
);

  fi_eq_fac part (
      .aclk(aclk),
      .aresetn(aresetn),
      .in_valid(in_valid),
      .in_cov(in_cov),
      .in_irc(in_irc),
      .in_yexp(in_yexp),
      .out_valid(out_valid),
      .out_fac(out_fac)
  );

endmodule
`endif

`ifndef FI_GATE_NETLIST_U_FAC_FIFO
module fi_eq_u_fac_fifo (
    input wire aclk,
    input wire aresetn,
    input wire s_valid,
    output wire s_ready,
    input wire [`FI_EQFAC_W-1:0] s_data,
    output wire m_valid,
    input wire m_ready,
    output wire [`FI_EQFAC_W-1:0] m_data,
    output wire [4:0] count
);

  fi_fifo #(
      .WIDTH(`FI_EQFAC_W),
      .DEPTH_LOG2(4)
  ) part (
      .aclk(aclk),
      .aresetn(aresetn),
      .s_valid(s_valid),
      .s_ready(s_ready),
      .s_data(s_data),
      .m_valid(m_valid),
      .m_ready(m_ready),
      .m_data(m_data),
      .count(count)
  );

endmodule
`endif

`ifndef FI_GATE_NETLIST_U_FRONT
module fi_eq_u_front (
    input  wire                    aclk,
    input  wire                    aresetn,
    input  wire                    in_valid,
    output wire                    in_ready,
    input  wire [           127:0] in_y,
    input  wire [           511:0] in_h,
    input  wire [            23:0] in_hexp,
    input  wire [            19:0] in_yshift,
    input  wire [             5:0] in_yexp,
    input  wire [             2:0] in_rank,
    input  wire                    in_zf,
    input  wire                    in_pair,
    input  wire                    in_fail,
    input  wire                    in_bstart,
    input  wire [            23:0] in_tags,
    output wire                    tok_valid,
    output wire [ `FI_EQTOK_W-1:0] tok_data,
    output wire                    side_valid,
    output wire [`FI_EQSIDE_W-1:0] side_data
);

  fi_eq_front part (
      .aclk(aclk),
      .aresetn(aresetn),
      .in_valid(in_valid),
      .in_ready(in_ready),
      .in_y(in_y),
      .in_h(in_h),
      .in_hexp(in_hexp),
      .in_yshift(in_yshift),
      .in_yexp(in_yexp),
      .in_rank(in_rank),
      .in_zf(in_zf),
      .in_pair(in_pair),
      .in_fail(in_fail),
      .in_bstart(in_bstart),
      .in_tags(in_tags),
      .tok_valid(tok_valid),
      .tok_data(tok_data),
      .side_valid(side_valid),
      .side_data(side_data)
  );

endmodule
`endif

`ifndef FI_GATE_NETLIST_U_SIDE
module fi_eq_u_side (
    input wire aclk,
    input wire aresetn,
    input wire s_valid,
    output wire s_ready,
    input wire [`FI_EQSIDE_W-1:0] s_data,
    output wire m_valid,
    input wire m_ready,
    output wire [`FI_EQSIDE_W-1:0] m_data,
    output wire [8:0] count
);

  fi_fifo #(
      .WIDTH(`FI_EQSIDE_W),
      .DEPTH_LOG2(8)
  ) part (
      .aclk(aclk),
      .aresetn(aresetn),
      .s_valid(s_valid),
      .s_ready(s_ready),
      .s_data(s_data),
      .m_valid(m_valid),
      .m_ready(m_ready),
      .m_data(m_data),
      .count(count)
  );

endmodule
`endif

`ifndef FI_GATE_NETLIST_U_GRAM
module fi_eq_u_gram (
    input  wire                                aclk,
    input  wire                                aresetn,
    input  wire                                in_valid,
    input  wire [             `FI_EQTOK_W-1:0] in_tok,
    input  wire [             `FI_EQFAC_W-1:0] fac_data,
    output wire                                fac_pop,
    output wire                                out_valid,
    output wire [`FI_EQ_NTRI*`FI_EQ_DOT_W-1:0] out_b,
    output wire [  `FI_NLINK*`FI_EQ_DOT_W-1:0] out_q,
    output wire [            `FI_EQMETA_W-1:0] out_meta,
    output wire [            `FI_EQ_EXP_W-1:0] out_qbase,
    output wire [            `FI_EQ_LAM_W-1:0] out_lam
);

  fi_eq_gram part (
      .aclk(aclk),
      .aresetn(aresetn),
      .in_valid(in_valid),
      .in_tok(in_tok),
      .fac_data(fac_data),
      .fac_pop(fac_pop),
      .out_valid(out_valid),
      .out_b(out_b),
      .out_q(out_q),
      .out_meta(out_meta),
      .out_qbase(out_qbase),
      .out_lam(out_lam)
  );

endmodule
`endif

`ifndef FI_GATE_NETLIST_U_LOAD
module fi_eq_u_load (
    input  wire                                   aclk,
    input  wire                                   aresetn,
    input  wire                                   in_valid,
    input  wire [   `FI_EQ_NTRI*`FI_EQ_DOT_W-1:0] in_b,
    input  wire [     `FI_NLINK*`FI_EQ_DOT_W-1:0] in_q,
    input  wire [               `FI_EQMETA_W-1:0] in_meta,
    input  wire [               `FI_EQ_EXP_W-1:0] in_qbase,
    input  wire [               `FI_EQ_LAM_W-1:0] in_lam,
    output wire                                   out_valid,
    output wire [   `FI_NLAYER*`FI_EQ_MANT_W-1:0] out_recip,
    output wire [    `FI_NLAYER*`FI_EQ_EXP_W-1:0] out_exp,
    output wire [                 `FI_NLAYER-1:0] out_clamp,
    output wire [`FI_EQ_NOFF*`FI_EQ_X_CPLX_W-1:0] out_x,
    output wire [       `FI_NLINK*`FI_CPLX_W-1:0] out_q,
    output wire [               `FI_EQ_EXP_W-1:0] out_qexp,
    output wire [               `FI_EQ_EXP_W-1:0] out_aexp,
    output wire [               `FI_EQMETA_W-1:0] out_meta
);

  fi_eq_load part (
      .aclk(aclk),
      .aresetn(aresetn),
      .in_valid(in_valid),
      .in_b(in_b),
      .in_q(in_q),
      .in_meta(in_meta),
      .in_qbase(in_qbase),
      .in_lam(in_lam),
      .out_valid(out_valid),
      .out_recip(out_recip),
      .out_exp(out_exp),
      .out_clamp(out_clamp),
      .out_x(out_x),
      .out_q(out_q),
      .out_qexp(out_qexp),
      .out_aexp(out_aexp),
      .out_meta(out_meta)
  );

endmodule
`endif

`ifndef FI_GATE_NETLIST_U_WGT
module fi_eq_u_wgt (
    input  wire                                   aclk,
    input  wire                                   aresetn,
    input  wire                                   in_valid,
    input  wire [   `FI_NLAYER*`FI_EQ_MANT_W-1:0] in_recip,
    input  wire [    `FI_NLAYER*`FI_EQ_EXP_W-1:0] in_exp,
    input  wire [                 `FI_NLAYER-1:0] in_clamp,
    input  wire [`FI_EQ_NOFF*`FI_EQ_X_CPLX_W-1:0] in_x,
    input  wire [       `FI_NLINK*`FI_CPLX_W-1:0] in_q,
    input  wire [               `FI_EQ_EXP_W-1:0] in_qexp,
    input  wire [               `FI_EQ_EXP_W-1:0] in_aexp,
    input  wire [               `FI_EQMETA_W-1:0] in_meta,
    output wire                                   out_valid,
    output wire [       `FI_NLINK*`FI_CPLX_W-1:0] out_w,
    output wire [    `FI_NLAYER*`FI_EQ_EXP_W-1:0] out_wexp,
    output wire [    `FI_NLAYER*`FI_EQ_SUM_W-1:0] out_mse,
    output wire [    `FI_NLAYER*`FI_EQ_EXP_W-1:0] out_mexp,
    output wire [                 `FI_NLAYER-1:0] out_clamp,
    output wire [               `FI_EQMETA_W-1:0] out_meta
);

  fi_eq_wgt part (
      .aclk(aclk),
      .aresetn(aresetn),
      .in_valid(in_valid),
      .in_recip(in_recip),
      .in_exp(in_exp),
      .in_clamp(in_clamp),
      .in_x(in_x),
      .in_q(in_q),
      .in_qexp(in_qexp),
      .in_aexp(in_aexp),
      .in_meta(in_meta),
      .out_valid(out_valid),
      .out_w(out_w),
      .out_wexp(out_wexp),
      .out_mse(out_mse),
      .out_mexp(out_mexp),
      .out_clamp(out_clamp),
      .out_meta(out_meta)
  );

endmodule
`endif

`ifndef FI_GATE_NETLIST_U_APPLY
module fi_eq_u_apply (
    input  wire                    aclk,
    input  wire                    aresetn,
    input  wire                    w_valid,
    input  wire [       16*32-1:0] w_data,
    input  wire [        4*12-1:0] w_exp,
    input  wire [        4*36-1:0] w_mse,
    input  wire [        4*12-1:0] w_mexp,
    input  wire [             3:0] w_clamp,
    input  wire [             5:0] w_meta,
    input  wire                    side_valid,
    input  wire [`FI_EQSIDE_W-1:0] side_data,
    output wire                    side_ready,
    output wire                    out_valid,
    output wire [  `FI_EQEL_W-1:0] out_elem
);

  fi_eq_apply part (
      .aclk(aclk),
      .aresetn(aresetn),
      .w_valid(w_valid),
      .w_data(w_data),
      .w_exp(w_exp),
      .w_mse(w_mse),
      .w_mexp(w_mexp),
      .w_clamp(w_clamp),
      .w_meta(w_meta),
      .side_valid(side_valid),
      .side_data(side_data),
      .side_ready(side_ready),
      .out_valid(out_valid),
      .out_elem(out_elem)
  );

endmodule
`endif

`ifndef FI_GATE_NETLIST_U_OUT
module fi_eq_u_out (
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

  fi_eq_out part (
      .aclk(aclk),
      .aresetn(aresetn),
      .flush(flush),
      .in_valid(in_valid),
      .in_elem(in_elem),
      .elem_release(elem_release),
      .m_eq_tvalid(m_eq_tvalid),
      .m_eq_tready(m_eq_tready),
      .m_eq_tdata(m_eq_tdata),
      .m_eq_tuser(m_eq_tuser),
      .m_eq_tlast(m_eq_tlast),
      .done_valid(done_valid),
      .done_tag(done_tag),
      .rep_valid(rep_valid),
      .rep_ready(rep_ready),
      .rep_data(rep_data),
      .busy(busy)
  );

endmodule
`endif
