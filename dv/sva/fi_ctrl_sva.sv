module fi_ctrl_sva (
    input logic        aclk,
    input logic        aresetn,
    input logic        s_axil_awvalid,
    input logic        s_axil_awready,
    input logic        s_axil_wvalid,
    input logic        s_axil_wready,
    input logic        s_axil_bvalid,
    input logic        s_axil_bready,
    input logic [ 1:0] s_axil_bresp,
    input logic        s_axil_arvalid,
    input logic        s_axil_arready,
    input logic        s_axil_rvalid,
    input logic        s_axil_rready,
    input logic [31:0] s_axil_rdata,
    input logic [ 1:0] s_axil_rresp,
    input logic        m_meas_tvalid,
    input logic        m_meas_tready,
    input logic [31:0] m_meas_tdata,
    input logic        m_meas_tlast,
    input logic        flush,
    input logic        ssb_idle,
    input logic        eq_idle,
    input logic        ls_wi_valid,
    input logic        ls_wi_ready,
    input logic        eq_wi_valid,
    input logic        eq_wi_ready,
    input logic        ssb_wi_valid,
    input logic        ssb_wi_ready
);

  // no handshake in reset or flush
  a_ready_reset :
  assert property (@(posedge aclk) !aresetn |-> !s_axil_awready && !s_axil_wready && !s_axil_arready);
  a_ready_flush :
  assert property (@(posedge aclk) disable iff (!aresetn)
                   flush |-> !s_axil_awready && !s_axil_wready && !s_axil_arready);

  // responses hold until taken
  a_b_stable :
  assert property (@(posedge aclk) disable iff (!aresetn)
                   s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid && $stable(
      s_axil_bresp
  ));
  a_r_stable :
  assert property (@(posedge aclk) disable iff (!aresetn) s_axil_rvalid && !s_axil_rready |=>
                   s_axil_rvalid && $stable(
      s_axil_rdata
  ) && $stable(
      s_axil_rresp
  ));
  a_bresp_legal :
  assert property (@(posedge aclk) disable iff (!aresetn)
                   s_axil_bvalid |-> s_axil_bresp == 2'b00 || s_axil_bresp == 2'b10);
  a_rresp_legal :
  assert property (@(posedge aclk) disable iff (!aresetn)
                   s_axil_rvalid |-> s_axil_rresp == 2'b00 || s_axil_rresp == 2'b10);

  // one write outstanding: no address accepted while a response is owed
  a_one_write :
  assert property (@(posedge aclk) disable iff (!aresetn) s_axil_bvalid |-> !s_axil_awready);
  a_one_read :
  assert property (@(posedge aclk) disable iff (!aresetn) s_axil_rvalid |-> !s_axil_arready);

  // m_meas stream stability
  a_meas_stable :
  assert property (@(posedge aclk) disable iff (!aresetn) m_meas_tvalid && !m_meas_tready |=>
                   m_meas_tvalid && $stable(
      m_meas_tdata
  ) && $stable(
      m_meas_tlast
  ));

  // work items hold until taken, except that a flush withdraws them
  a_ls_stable :
  assert property (@(posedge aclk) disable iff (!aresetn || flush)
                   ls_wi_valid && !ls_wi_ready |=> ls_wi_valid || flush);
  a_eq_stable :
  assert property (@(posedge aclk) disable iff (!aresetn || flush)
                   eq_wi_valid && !eq_wi_ready |=> eq_wi_valid || flush);
  a_ssb_stable :
  assert property (@(posedge aclk) disable iff (!aresetn || flush)
                   ssb_wi_valid && !ssb_wi_ready |=> ssb_wi_valid || flush);

  // flush lasts at least four cycles and ends only with both units idle
  a_flush_min :
  assert property (@(posedge aclk) disable iff (!aresetn) $rose(flush) |-> flush [* 4]);
  a_flush_end :
  assert property (@(posedge aclk) disable iff (!aresetn) flush ##1 !flush |-> $past(
      ssb_idle
  ) && $past(
      eq_idle
  ));

endmodule
