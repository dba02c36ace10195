module fi_reg_slice_formal_sva #(
    parameter int WIDTH = 32
) (
    input logic             aclk,
    input logic             aresetn,
    input logic             s_valid,
    input logic             s_ready,
    input logic [WIDTH-1:0] s_data,
    input logic             m_valid,
    input logic             m_ready,
    input logic [WIDTH-1:0] m_data
);

  localparam int SLOTS = 2;

  logic live;
  logic push;
  logic pop;
  logic [WIDTH-1:0] held[$];
  logic [WIDTH-1:0] head;

  assign push = s_valid && s_ready;
  assign pop  = m_valid && m_ready;
  assign head = (held.size() != 0) ? held[0] : '0;

  always_ff @(posedge aclk) begin
    live <= aresetn;
    if (!aresetn) begin
      held.delete();
    end else begin
      if (pop && held.size() != 0) void'(held.pop_front());
      if (push) held.push_back(s_data);
    end
  end

  a_held_range :
  assert property (@(posedge aclk) disable iff (!aresetn) held.size() <= SLOTS)
  else $error("fi_reg_slice: more than two words held");

  a_valid_held :
  assert property (@(posedge aclk) disable iff (!aresetn || !live) m_valid == (held.size() != 0))
  else $error("fi_reg_slice: output valid does not follow the words held");

  a_ready_room :
  assert property (@(posedge aclk) disable iff (!aresetn || !live) s_ready == (held.size() != SLOTS))
  else $error("fi_reg_slice: input ready does not follow the room left");

  a_order :
  assert property (@(posedge aclk) disable iff (!aresetn) pop |-> held.size() != 0 && m_data == head)
  else $error("fi_reg_slice: word out of order, lost or duplicated");

endmodule

bind fi_reg_slice fi_reg_slice_formal_sva #(
    .WIDTH(WIDTH)
) u_fi_reg_slice_formal_sva (
    .aclk   (aclk),
    .aresetn(aresetn),
    .s_valid(s_valid),
    .s_ready(s_ready),
    .s_data (s_data),
    .m_valid(m_valid),
    .m_ready(m_ready),
    .m_data (m_data)
);
