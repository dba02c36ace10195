`timescale 1ns / 10ps
`include "fi_defs.vh"
`include "fi_eq_fields.vh"

module tb_gate_eq_out;

  localparam UNIT = "fi_eq.u_out";

  reg aclk;
  reg aresetn;
  reg flush;
  reg in_valid;
  reg [`FI_EQEL_W-1:0] in_elem;
  reg m_eq_tready;
  reg rep_ready;

  wire elem_release;
  wire m_eq_tvalid;
  wire [`FI_EQ_TDATA_W-1:0] m_eq_tdata;
  wire [`FI_EQ_TUSER_W-1:0] m_eq_tuser;
  wire m_eq_tlast;
  wire done_valid;
  wire [`FI_TAG_W-1:0] done_tag;
  wire rep_valid;
  wire [`FI_REP_W-1:0] rep_data;
  wire busy;

  fi_eq_u_out dut (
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

  wire [4:0] watched = {
    `include "tb_gate_eq_out.ports"
  };

  wire low_in_reset = m_eq_tvalid;

  task show_outputs;
    $display("  elem_release=%b m_eq_tvalid=%b done_valid=%b rep_valid=%b busy=%b", elem_release,
             m_eq_tvalid, done_valid, rep_valid, busy);
  endtask

  `include "fi_gate_run.vh"

  initial begin
    flush = 1'b0;
    in_valid = 1'b0;
    in_elem = 'bx;
    m_eq_tready = 1'b1;
    rep_ready = 1'b1;

    reset_and_check;
  end

endmodule
