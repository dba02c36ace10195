module fi_fifo_sva #(
    parameter int WIDTH      = 32,
    parameter int DEPTH_LOG2 = 4
) (
    input logic                aclk,
    input logic                aresetn,
    input logic                s_valid,
    input logic                s_ready,
    input logic [   WIDTH-1:0] s_data,
    input logic                m_valid,
    input logic                m_ready,
    input logic [   WIDTH-1:0] m_data,
    input logic [DEPTH_LOG2:0] count
);

  localparam int DEPTH = 1 << DEPTH_LOG2;

  logic live;
  logic push;
  logic pop;

  always_ff @(posedge aclk) live <= aresetn;

  assign push = s_valid && s_ready;
  assign pop  = m_valid && m_ready;

  // closed while in reset
  a_reset_closed :
  assert property (@(posedge aclk) !aresetn |=> !s_ready && !m_valid)
  else $error("fi_fifo: port open during reset");

  a_known :
  assert property (@(posedge aclk) disable iff (!aresetn) !$isunknown({s_ready, m_valid, count}))
  else $error("fi_fifo: unknown control output");

  // upstream holds an offered word
  a_s_stable :
  assert property (@(posedge aclk) disable iff (!aresetn || !live)
      s_valid && !s_ready |=> s_valid && $stable(
      s_data
  ))
  else $error("fi_fifo: input word changed while stalled");

  a_m_stable :
  assert property (@(posedge aclk) disable iff (!aresetn || !live)
      m_valid && !m_ready |=> m_valid && $stable(
      m_data
  ))
  else $error("fi_fifo: output word changed while stalled");

  a_count_range :
  assert property (@(posedge aclk) disable iff (!aresetn) count <= DEPTH)
  else $error("fi_fifo: count %0d over depth", count);

  a_no_overflow :
  assert property (@(posedge aclk) disable iff (!aresetn) push |-> count < DEPTH)
  else $error("fi_fifo: push while full");

  a_no_underflow :
  assert property (@(posedge aclk) disable iff (!aresetn) m_valid |-> count != 0)
  else $error("fi_fifo: output valid while empty");

  a_valid_held :
  assert property (@(posedge aclk) disable iff (!aresetn || !live) count != 0 |-> m_valid)
  else $error("fi_fifo: output valid low while words are held");

  a_count_step :
  assert property (@(posedge aclk) disable iff (!aresetn || !live) 1'b1 |=> count == $past(
      count
  ) + $past(
      push
  ) - $past(
      pop
  ))
  else $error("fi_fifo: count does not follow the transfers");

  a_full_closed :
  assert property (@(posedge aclk) disable iff (!aresetn || !live) !s_ready |-> count == DEPTH)
  else $error("fi_fifo: input closed below full");

endmodule

bind fi_fifo fi_fifo_sva #(
    .WIDTH     (WIDTH),
    .DEPTH_LOG2(DEPTH_LOG2)
) u_fi_fifo_sva (
    .aclk   (aclk),
    .aresetn(aresetn),
    .s_valid(s_valid),
    .s_ready(s_ready),
    .s_data (s_data),
    .m_valid(m_valid),
    .m_ready(m_ready),
    .m_data (m_data),
    .count  (count)
);
