`include "fi_defs.vh"

module fi_eq_sva (
    input logic                      aclk,
    input logic                      aresetn,
    input logic                      flush,
    input logic                      idle,
    input logic                      wi_valid,
    input logic                      wi_ready,
    input logic                      rd_valid,
    input logic                      rd_ready,
    input logic [    `FI_PAGE_W-1:0] rd_page,
    input logic [      `FI_SC_W-1:0] rd_addr,
    input logic                      ti_set_valid,
    input logic                      ti_set_ready,
    input logic [   `FI_TISET_W-1:0] ti_set,
    input logic                      ti_rd_valid,
    input logic                      ti_rd_ready,
    input logic [      `FI_SC_W-1:0] ti_rd_sc,
    input logic                      m_eq_tvalid,
    input logic                      m_eq_tready,
    input logic [`FI_EQ_TDATA_W-1:0] m_eq_tdata,
    input logic [`FI_EQ_TUSER_W-1:0] m_eq_tuser,
    input logic                      m_eq_tlast,
    input logic                      done_valid,
    input logic                      rep_valid,
    input logic                      rep_ready,
    input logic [     `FI_REP_W-1:0] rep_data,
    input logic                      fac_used,
    input logic                      fac_fifo_valid,
    input logic                      side_pop,
    input logic                      side_valid
);

  logic live;

  always_ff @(posedge aclk) live <= aresetn;

  // no transfer accepted in reset or flush
  a_closed :
  assert property (@(posedge aclk) !aresetn || flush |-> !wi_ready)
  else $error("fi_eq: work item port open in reset or flush");

  a_reset_quiet :
  assert property (@(posedge aclk) !aresetn |=> !m_eq_tvalid && !rd_valid && !ti_rd_valid && !ti_set_valid &&
                                             !rep_valid && !done_valid)
  else $error("fi_eq: output active after reset");

  a_known :
  assert property (@(posedge aclk) disable iff (!aresetn) !$isunknown(
      {m_eq_tvalid, rd_valid, ti_rd_valid, ti_set_valid, rep_valid, done_valid, wi_ready, idle}
  ))
  else $error("fi_eq: unknown control output");

  // m_eq keeps an offered beat until it is taken, flush included
  a_eq_stable :
  assert property (@(posedge aclk) disable iff (!aresetn || !live)
      m_eq_tvalid && !m_eq_tready |=> m_eq_tvalid && $stable(
      {m_eq_tdata, m_eq_tuser, m_eq_tlast}
  ))
  else $error("fi_eq: m_eq beat changed while held off");

  a_abort_beat :
  assert property (@(posedge aclk) disable iff (!aresetn)
      m_eq_tvalid && m_eq_tuser[`FI_EQU_ABORT_LSB] |-> m_eq_tlast && (m_eq_tdata == '0))
  else $error("fi_eq: abort beat without TLAST or with data");

  a_abort_only_in_flush :
  assert property (@(posedge aclk) disable iff (!aresetn)
      m_eq_tvalid && m_eq_tuser[`FI_EQU_ABORT_LSB] && !$past(
      m_eq_tvalid
  ) |-> $past(
      flush
  ))
  else $error("fi_eq: abort beat outside a flush");

  // internal request ports hold their request outside a flush
  a_rd_stable :
  assert property (@(posedge aclk) disable iff (!aresetn || flush)
      rd_valid && !rd_ready |=> flush || (rd_valid && $stable(
      {rd_page, rd_addr}
  )))
  else $error("fi_eq: page read request changed while stalled");

  a_ti_rd_stable :
  assert property (@(posedge aclk) disable iff (!aresetn || flush)
      ti_rd_valid && !ti_rd_ready |=> flush || (ti_rd_valid && $stable(
      ti_rd_sc
  )))
  else $error("fi_eq: channel read request changed while stalled");

  a_ti_set_stable :
  assert property (@(posedge aclk) disable iff (!aresetn || flush)
      ti_set_valid && !ti_set_ready |=> flush || (ti_set_valid && $stable(
      ti_set
  )))
  else $error("fi_eq: ti_set changed while stalled");

  a_ti_set_alone :
  assert property (@(posedge aclk) disable iff (!aresetn) !(ti_set_valid && ti_rd_valid))
  else $error("fi_eq: ti_set offered with a read pending");

  a_rep_stable :
  assert property (@(posedge aclk) disable iff (!aresetn || flush)
      rep_valid && !rep_ready |=> flush || (rep_valid && $stable(
      rep_data
  )))
  else $error("fi_eq: report changed while held off");

  // idle means nothing is offered
  a_idle_quiet :
  assert property (@(posedge aclk) disable iff (!aresetn) idle |-> !m_eq_tvalid && !rd_valid && !ti_rd_valid)
  else $error("fi_eq: idle with a transfer offered");

  // a factor and a queued element are always there when needed
  a_factor_ready :
  assert property (@(posedge aclk) disable iff (!aresetn || flush) fac_used |-> fac_fifo_valid)
  else $error("fi_eq: bundle factor taken before it was made");

  a_side_ready :
  assert property (@(posedge aclk) disable iff (!aresetn || flush) side_pop |-> side_valid)
  else $error("fi_eq: element taken from an empty queue");

  c_abort :
  cover property (@(posedge aclk) m_eq_tvalid && m_eq_tready && m_eq_tuser[`FI_EQU_ABORT_LSB]);

  c_ill :
  cover property (@(posedge aclk) m_eq_tvalid && m_eq_tready && m_eq_tuser[`FI_EQU_ILL_LSB]);

  c_failed :
  cover property (@(posedge aclk) m_eq_tvalid && m_eq_tready && m_eq_tuser[`FI_EQU_FAIL_LSB]);

  c_held_off_in_flush :
  cover property (@(posedge aclk) flush && m_eq_tvalid && !m_eq_tready);

endmodule

bind fi_eq fi_eq_sva u_fi_eq_sva (.*);
