module fi_reg_slice_sva #(
    parameter int WIDTH = 32
) (
    input logic             aclk,
    input logic             aresetn,
    input logic             s_valid,
    input logic             s_ready,
    input logic [WIDTH-1:0] s_data,
    input logic             m_valid,
    input logic             m_ready,
    input logic [WIDTH-1:0] m_data,
    input logic             skid_valid_reg
);

  logic live;

  always_ff @(posedge aclk) live <= aresetn;

  a_reset_closed :
  assert property (@(posedge aclk) !aresetn |=> !s_ready && !m_valid)
  else $error("fi_reg_slice: port open during reset");

  a_known :
  assert property (@(posedge aclk) disable iff (!aresetn) !$isunknown({s_ready, m_valid}))
  else $error("fi_reg_slice: unknown control output");

  a_s_stable :
  assert property (@(posedge aclk) disable iff (!aresetn || !live)
      s_valid && !s_ready |=> s_valid && $stable(
      s_data
  ))
  else $error("fi_reg_slice: input word changed while stalled");

  a_m_stable :
  assert property (@(posedge aclk) disable iff (!aresetn || !live)
      m_valid && !m_ready |=> m_valid && $stable(
      m_data
  ))
  else $error("fi_reg_slice: output word changed while stalled");

  // a full skid buffer only exists behind a full output
  a_skid_needs_output :
  assert property (@(posedge aclk) disable iff (!aresetn) skid_valid_reg |-> m_valid)
  else $error("fi_reg_slice: skid word without output word");

  a_ready_is_skid_empty :
  assert property (@(posedge aclk) disable iff (!aresetn || !live) s_ready == !skid_valid_reg)
  else $error("fi_reg_slice: ready does not follow the skid buffer");

endmodule

bind fi_reg_slice fi_reg_slice_sva #(
    .WIDTH(WIDTH)
) u_fi_reg_slice_sva (
    .aclk          (aclk),
    .aresetn       (aresetn),
    .s_valid       (s_valid),
    .s_ready       (s_ready),
    .s_data        (s_data),
    .m_valid       (m_valid),
    .m_ready       (m_ready),
    .m_data        (m_data),
    .skid_valid_reg(skid_valid_reg)
);
