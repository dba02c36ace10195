`timescale 1ns / 1ps

module tb_top;
  import fi_tb_pkg::*;

  logic aclk = 1'b0;
  always #1.389 aclk = ~aclk;

  fi_tb_if vif (.aclk(aclk));

  always @(posedge aclk) vif.cycle <= vif.cycle + 1;

  fi_irx dut (
      .aclk          (aclk),
      .aresetn       (vif.aresetn),
      .s_rx0_tvalid  (vif.rx_tvalid[0]),
      .s_rx0_tready  (vif.rx_tready[0]),
      .s_rx0_tdata   (vif.rx_tdata[0]),
      .s_rx1_tvalid  (vif.rx_tvalid[1]),
      .s_rx1_tready  (vif.rx_tready[1]),
      .s_rx1_tdata   (vif.rx_tdata[1]),
      .s_rx2_tvalid  (vif.rx_tvalid[2]),
      .s_rx2_tready  (vif.rx_tready[2]),
      .s_rx2_tdata   (vif.rx_tdata[2]),
      .s_rx3_tvalid  (vif.rx_tvalid[3]),
      .s_rx3_tready  (vif.rx_tready[3]),
      .s_rx3_tdata   (vif.rx_tdata[3]),
      .s_axil_awvalid(vif.awvalid),
      .s_axil_awready(vif.awready),
      .s_axil_awaddr (vif.awaddr),
      .s_axil_awprot (3'b000),
      .s_axil_wvalid (vif.wvalid),
      .s_axil_wready (vif.wready),
      .s_axil_wdata  (vif.wdata),
      .s_axil_wstrb  (vif.wstrb),
      .s_axil_bvalid (vif.bvalid),
      .s_axil_bready (vif.bready),
      .s_axil_bresp  (vif.bresp),
      .s_axil_arvalid(vif.arvalid),
      .s_axil_arready(vif.arready),
      .s_axil_araddr (vif.araddr),
      .s_axil_arprot (3'b000),
      .s_axil_rvalid (vif.rvalid),
      .s_axil_rready (vif.rready),
      .s_axil_rdata  (vif.rdata),
      .s_axil_rresp  (vif.rresp),
      .irq_event     (vif.irq_event),
      .irq_error     (vif.irq_error),
      .m_eq_tvalid   (vif.eq_tvalid),
      .m_eq_tready   (vif.eq_tready),
      .m_eq_tdata    (vif.eq_tdata),
      .m_eq_tuser    (vif.eq_tuser),
      .m_eq_tlast    (vif.eq_tlast),
      .m_pbch_tvalid (vif.pbch_tvalid),
      .m_pbch_tready (vif.pbch_tready),
      .m_pbch_tdata  (vif.pbch_tdata),
      .m_pbch_tuser  (vif.pbch_tuser),
      .m_pbch_tlast  (vif.pbch_tlast),
      .m_meas_tvalid (vif.meas_tvalid),
      .m_meas_tready (vif.meas_tready),
      .m_meas_tdata  (vif.meas_tdata),
      .m_meas_tlast  (vif.meas_tlast)
  );

  // internal events for the latency breakdown
  assign vif.page_start_valid   = dut.page_start_valid;
  assign vif.page_start_page    = dut.page_start_page;
  assign vif.page_start_sym     = dut.page_start_sym;
  assign vif.page_written_valid = dut.page_written_valid;
  assign vif.page_written_page  = dut.page_written_page;
  assign vif.ls_wi_taken        = dut.ls_wi_valid && dut.ls_wi_ready;
  assign vif.ls_done_valid      = dut.ls_done_valid;
  assign vif.eq_wi_taken        = dut.eq_wi_valid && dut.eq_wi_ready;
  assign vif.sv_valid           = dut.sv_valid;
  assign vif.sv_index           = dut.sv_index;

  // stream masters hold their beat until it is taken
  property p_stream_stable(logic valid, logic ready, logic [127:0] payload);
    @(posedge aclk) disable iff (!vif.aresetn) valid && !ready |=> valid && $stable(
        payload
    );
  endproperty

  a_eq_stable :
  assert property (p_stream_stable(
      vif.eq_tvalid, vif.eq_tready, {31'd0, vif.eq_tlast, vif.eq_tuser, vif.eq_tdata}
  ));
  a_pbch_stable :
  assert property (p_stream_stable(
      vif.pbch_tvalid, vif.pbch_tready, {31'd0, vif.pbch_tlast, vif.pbch_tuser, vif.pbch_tdata}
  ));
  a_meas_stable :
  assert property (p_stream_stable(
      vif.meas_tvalid, vif.meas_tready, {95'd0, vif.meas_tlast, vif.meas_tdata}
  ));
  a_bresp_stable :
  assert property (p_stream_stable(vif.bvalid, vif.bready, {126'd0, vif.bresp}));
  a_rresp_stable :
  assert property (p_stream_stable(vif.rvalid, vif.rready, {94'd0, vif.rresp, vif.rdata}));

  // every port is idle at each edge in reset, the first one included
  a_reset_ready :
  assert property (@(posedge aclk) !vif.aresetn |->
      vif.rx_tready == 4'd0 && !vif.awready && !vif.wready && !vif.arready);
  a_reset_idle :
  assert property (@(posedge aclk) !vif.aresetn |-> !vif.bvalid && !vif.rvalid &&
      !vif.eq_tvalid && !vif.pbch_tvalid && !vif.meas_tvalid && !vif.irq_event && !vif.irq_error);

  // outputs are never unknown out of reset
  a_known :
  assert property (@(posedge aclk) vif.aresetn |-> !$isunknown(
      {
        vif.rx_tready,
        vif.awready,
        vif.wready,
        vif.arready,
        vif.bvalid,
        vif.rvalid,
        vif.eq_tvalid,
        vif.pbch_tvalid,
        vif.meas_tvalid,
        vif.irq_event,
        vif.irq_error
      }
  ));

  // reserved bits of the stream sidebands
  a_eq_reserved :
  assert property (@(posedge aclk) disable iff (!vif.aresetn) vif.eq_tvalid |->
      vif.eq_tuser[31:26] == 6'd0);
  a_pbch_reserved :
  assert property (@(posedge aclk) disable iff (!vif.aresetn) vif.pbch_tvalid |->
      vif.pbch_tuser[31:29] == 3'd0);

  initial begin
    string name;
    fi_test test;
    longint unsigned max_cycles;
    vif.cycle = 0;
    vif.aresetn = 1'b0;
    vif.rx_tvalid = '0;
    vif.rx_tdata = '0;
    vif.awvalid = 1'b0;
    vif.awaddr = '0;
    vif.wvalid = 1'b0;
    vif.wdata = '0;
    vif.wstrb = '0;
    vif.bready = 1'b0;
    vif.arvalid = 1'b0;
    vif.araddr = '0;
    vif.rready = 1'b0;
    vif.eq_tready = 1'b0;
    vif.pbch_tready = 1'b0;
    vif.meas_tready = 1'b0;
    if (!$value$plusargs("test=%s", name)) name = "reg_reset";
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 64'd2_000_000;
    test = fi_test_factory::create(name, vif);
    if (test == null) begin
      $display("TEST %s FAIL unknown test", name);
      $finish;
    end
    fork
      begin
        test.run_all();
      end
      begin
        wait (vif.cycle >= max_cycles);
        fi_log::error($sformatf("watchdog after %0d cycles", max_cycles));
      end
    join_any
    fi_log::finish(name);
    $finish;
  end
endmodule
