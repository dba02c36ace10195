module fi_ingress_sva (
    input logic        aclk,
    input logic        aresetn,
    input logic        flush,
    input logic        s_rx0_tready,
    input logic        s_rx1_tready,
    input logic        s_rx2_tready,
    input logic        s_rx3_tready,
    input logic        sv_valid,
    input logic [31:0] sv_index,
    input logic [15:0] slip_count,
    input logic [15:0] insert_count,
    input logic        take,
    input logic        lanes_valid
);

  logic        live;
  logic        seen;
  logic [31:0] last_index;

  always_ff @(posedge aclk) begin
    live <= aresetn;
    if (!aresetn) begin
      seen <= 1'b0;
    end else if (sv_valid) begin
      seen       <= 1'b1;
      last_index <= sv_index;
    end
  end

  // no beat accepted in reset or flush
  a_closed :
  assert property (@(posedge aclk) !aresetn || flush |-> !s_rx0_tready && !s_rx1_tready && !s_rx2_tready && !s_rx3_tready)
  else $error("fi_ingress: tready high in reset or flush");

  a_open :
  assert property (@(posedge aclk) disable iff (!aresetn || !live) !flush |-> s_rx0_tready && s_rx1_tready && s_rx2_tready && s_rx3_tready)
  else $error("fi_ingress: backpressure outside flush");

  // at most one vector every two cycles, indices in sequence
  a_spacing :
  assert property (@(posedge aclk) disable iff (!aresetn) sv_valid |=> !sv_valid)
  else $error("fi_ingress: vectors in consecutive cycles");

  a_sequence :
  assert property (@(posedge aclk) disable iff (!aresetn || flush) sv_valid && seen |-> sv_index == last_index + 32'd1)
  else $error("fi_ingress: sample index out of sequence");

  a_take :
  assert property (@(posedge aclk) disable iff (!aresetn) take |-> lanes_valid)
  else $error("fi_ingress: vector taken from an empty lane");

  // counters move by one
  a_slip_step :
  assert property (@(posedge aclk) disable iff (!aresetn || !live) slip_count == $past(
      slip_count
  ) || slip_count == $past(
      slip_count
  ) + 16'd1)
  else $error("fi_ingress: slip count jumped");

  a_insert_step :
  assert property (@(posedge aclk) disable iff (!aresetn || !live) insert_count == $past(
      insert_count
  ) || insert_count == $past(
      insert_count
  ) + 16'd1)
  else $error("fi_ingress: insert count jumped");

  a_known :
  assert property (@(posedge aclk) disable iff (!aresetn) !$isunknown(
      {sv_valid, s_rx0_tready, slip_count, insert_count}
  ))
  else $error("fi_ingress: unknown control output");

endmodule

bind fi_ingress fi_ingress_sva u_fi_ingress_sva (
    .aclk        (aclk),
    .aresetn     (aresetn),
    .flush       (flush),
    .s_rx0_tready(s_rx0_tready),
    .s_rx1_tready(s_rx1_tready),
    .s_rx2_tready(s_rx2_tready),
    .s_rx3_tready(s_rx3_tready),
    .sv_valid    (sv_valid),
    .sv_index    (sv_index),
    .slip_count  (slip_count),
    .insert_count(insert_count),
    .take        (take),
    .lanes_valid (lanes_valid)
);
