module fi_fifo_formal_sva #(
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
  localparam int FILL_WAIT = (WIDTH * DEPTH > 4096) ? 2 : 1;

  logic live;
  logic push;
  logic pop;
  logic [WIDTH-1:0] held[$];
  logic [WIDTH-1:0] head;
  int starve;

  assign push = s_valid && s_ready;
  assign pop  = m_valid && m_ready;
  assign head = (held.size() != 0) ? held[0] : '0;

  // words in flight, oldest first, and cycles with words held but none offered
  always_ff @(posedge aclk) begin
    live <= aresetn;
    if (!aresetn) begin
      held.delete();
      starve <= 0;
    end else begin
      if (pop && held.size() != 0) void'(held.pop_front());
      if (push) held.push_back(s_data);
      starve <= (m_valid || count == 0) ? 0 : starve + 1;
    end
  end

  a_ready_exact :
  assert property (@(posedge aclk) disable iff (!aresetn || !live) s_ready == (count != DEPTH))
  else $error("fi_fifo: input closed with room left");

  a_fill :
  assert property (@(posedge aclk) disable iff (!aresetn) starve < FILL_WAIT)
  else $error("fi_fifo: words held but none offered for %0d cycles", starve);

  a_order :
  assert property (@(posedge aclk) disable iff (!aresetn) pop |-> held.size() != 0 && m_data == head)
  else $error("fi_fifo: word out of order, lost or duplicated");

endmodule

bind fi_fifo fi_fifo_formal_sva #(
    .WIDTH     (WIDTH),
    .DEPTH_LOG2(DEPTH_LOG2)
) u_fi_fifo_formal_sva (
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
