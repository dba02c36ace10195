module fi_ctrl_meas_sva (
    input logic       aclk,
    input logic       aresetn,
    input logic       push,
    input logic       fifo_s_ready,
    input logic       dropped,
    input logic       take,
    input logic       out_valid_reg,
    input logic       out_last_reg,
    input logic       m_meas_tready,
    input logic [2:0] word_index_reg
);

  // whole records only: a record is pushed or dropped, never both
  a_push_room :
  assert property (@(posedge aclk) disable iff (!aresetn) push |-> fifo_s_ready);
  a_push_or_drop :
  assert property (@(posedge aclk) disable iff (!aresetn) take |-> push != dropped);

  // the word index is zero whenever the serializer is idle
  a_word_index :
  assert property (@(posedge aclk) disable iff (!aresetn) !out_valid_reg && !$past(
      out_valid_reg
  ) |-> word_index_reg == 3'd0);

endmodule
