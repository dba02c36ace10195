module fi_ssb_sva (
    input logic         aclk,
    input logic         aresetn,
    input logic         flush,
    input logic         idle,
    input logic         wi_valid,
    input logic         wi_ready,
    input logic         done_valid,
    input logic         rd_valid,
    input logic         rd_ready,
    input logic [4:0]   rd_page,
    input logic [11:0]  rd_addr,
    input logic         rd_rvalid,
    input logic         meta_valid,
    input logic [11:0]  kssb,
    input logic         m_pbch_tvalid,
    input logic         m_pbch_tready,
    input logic [63:0]  m_pbch_tdata,
    input logic [31:0]  m_pbch_tuser,
    input logic         m_pbch_tlast,
    input logic         rep_valid,
    input logic         rep_ready,
    input logic [255:0] rep_data,
    input logic [6:0]   inflight,
    input logic [5:0]   out_fill,
    input logic         out_push,
    input logic         out_push_ready
);

  logic live;
  always_ff @(posedge aclk) live <= aresetn;

  a_reset_closed :
  assert property (@(posedge aclk) !aresetn |=> !wi_ready && !rd_valid && !m_pbch_tvalid && !rep_valid)
  else $error("fi_ssb: port open during reset");

  a_known :
  assert property (@(posedge aclk) disable iff (!aresetn)
      !$isunknown({idle, wi_ready, done_valid, rd_valid, m_pbch_tvalid, rep_valid}))
  else $error("fi_ssb: unknown control output");

  // stream and request handshakes
  a_pbch_stable :
  assert property (@(posedge aclk) disable iff (!aresetn || !live)
      m_pbch_tvalid && !m_pbch_tready |=> m_pbch_tvalid && $stable({m_pbch_tdata, m_pbch_tuser, m_pbch_tlast}))
  else $error("fi_ssb: m_pbch beat changed while stalled");

  a_rd_stable :
  assert property (@(posedge aclk) disable iff (!aresetn || !live)
      rd_valid && !rd_ready |=> rd_valid && $stable({rd_page, rd_addr}))
  else $error("fi_ssb: read request changed while stalled");

  a_rep_stable :
  assert property (@(posedge aclk) disable iff (!aresetn || flush || !live)
      rep_valid && !rep_ready |=> rep_valid && $stable(rep_data))
  else $error("fi_ssb: record changed while stalled");

  // every word returned was asked for
  a_rsp_expected :
  assert property (@(posedge aclk) disable iff (!aresetn) rd_rvalid |-> meta_valid)
  else $error("fi_ssb: page word without a request");

  a_rd_in_ssb :
  assert property (@(posedge aclk) disable iff (!aresetn) rd_valid |-> (rd_addr >= kssb) && (rd_addr < kssb + 12'd240))
  else $error("fi_ssb: read outside the ssb");

  // output credits cover the buffer
  a_credit :
  assert property (@(posedge aclk) disable iff (!aresetn) ({1'b0, inflight} + {2'b0, out_fill}) <= 8'd32)
  else $error("fi_ssb: more elements in flight than buffer space");

  a_push_room :
  assert property (@(posedge aclk) disable iff (!aresetn || flush) out_push |-> out_push_ready)
  else $error("fi_ssb: element pushed into a full buffer");

  a_last_tuser :
  assert property (@(posedge aclk) disable iff (!aresetn)
      m_pbch_tvalid && !m_pbch_tuser[28] |-> m_pbch_tlast == (m_pbch_tuser[8:0] == 9'd431))
  else $error("fi_ssb: tlast not on element 431");

  a_abort_flush :
  assert property (@(posedge aclk) disable iff (!aresetn) m_pbch_tvalid && m_pbch_tuser[28] |-> m_pbch_tlast &&
      (m_pbch_tdata == 64'd0))
  else $error("fi_ssb: malformed aborted beat");

  a_flush_closed :
  assert property (@(posedge aclk) disable iff (!aresetn) flush |-> !wi_ready && !done_valid)
  else $error("fi_ssb: work accepted or finished while flushing");

  a_idle_quiet :
  assert property (@(posedge aclk) disable iff (!aresetn) idle |-> !m_pbch_tvalid && !rd_valid && !meta_valid)
  else $error("fi_ssb: idle with work in flight");

endmodule

bind fi_ssb fi_ssb_sva u_fi_ssb_sva (
    .aclk          (aclk),
    .aresetn       (aresetn),
    .flush         (flush),
    .idle          (idle),
    .wi_valid      (wi_valid),
    .wi_ready      (wi_ready),
    .done_valid    (done_valid),
    .rd_valid      (rd_valid),
    .rd_ready      (rd_ready),
    .rd_page       (rd_page),
    .rd_addr       (rd_addr),
    .rd_rvalid     (rd_rvalid),
    .meta_valid    (u_rd.meta_valid),
    .kssb          (kssb_reg),
    .m_pbch_tvalid (m_pbch_tvalid),
    .m_pbch_tready (m_pbch_tready),
    .m_pbch_tdata  (m_pbch_tdata),
    .m_pbch_tuser  (m_pbch_tuser),
    .m_pbch_tlast  (m_pbch_tlast),
    .rep_valid     (rep_valid),
    .rep_ready     (rep_ready),
    .rep_data      (rep_data),
    .inflight      (u_rd.inflight_reg),
    .out_fill      (out_fill),
    .out_push      (eq_valid),
    .out_push_ready(u_out.fifo_in_ready)
);
