module fi_reg_slice_formal #(
    parameter int WIDTH = 4
) (
    input logic             aclk,
    input logic             aresetn,
    input logic             s_valid,
    input logic [WIDTH-1:0] s_data,
    input logic             m_ready,
    input logic             pick
);

  localparam int SLOTS = 2;

  logic             s_ready;
  logic             m_valid;
  logic [WIDTH-1:0] m_data;

  fi_reg_slice #(
      .WIDTH(WIDTH)
  ) dut (
      .aclk   (aclk),
      .aresetn(aresetn),
      .s_valid(s_valid),
      .s_ready(s_ready),
      .s_data (s_data),
      .m_valid(m_valid),
      .m_ready(m_ready),
      .m_data (m_data)
  );

  // reset in the first cycle
  logic first = 1'b1;
  logic live = 1'b0;
  logic was_reset = 1'b0;

  always @(posedge aclk) begin
    first     <= 1'b0;
    live      <= aresetn;
    was_reset <= !aresetn;
  end

  always @(*) begin
    if (first) assume (!aresetn);
  end

  logic push;
  logic pop;

  assign push = s_valid && s_ready;
  assign pop  = m_valid && m_ready;

  // words held, by counting transfers
  logic [1:0] held;

  always @(posedge aclk) begin
    if (!aresetn) held <= '0;
    else held <= held + 2'(push) - 2'(pop);
  end

  // one tracked word, chosen by pick, and the words ahead of it
  logic             tracking;
  logic [WIDTH-1:0] tracked_data;
  logic [      1:0] ahead;

  always @(posedge aclk) begin
    if (!aresetn) begin
      tracking <= 1'b0;
      ahead    <= '0;
    end else if (tracking) begin
      if (pop) begin
        if (ahead == '0) tracking <= 1'b0;
        else ahead <= ahead - 1'b1;
      end
    end else if (push && pick) begin
      tracking     <= 1'b1;
      tracked_data <= s_data;
      ahead        <= held - 2'(pop);
    end
  end

  always @(posedge aclk) begin
    if (live && aresetn) begin
      a_held_range : assert (held <= SLOTS);
      a_valid : assert (m_valid == (held != '0));
      a_ready : assert (s_ready == (held != SLOTS));
      a_ahead : assert (!tracking || ahead < held);
      a_order : assert (!(tracking && pop && ahead == '0) || m_data == tracked_data);
    end
    if (was_reset) begin
      a_reset_closed : assert (!s_ready && !m_valid);
    end
  end

  always @(posedge aclk) begin
    if (live && aresetn) begin
      c_full : cover (held == SLOTS && pop);
      c_deep : cover (tracking && pop && ahead == '0 && held == SLOTS);
    end
  end

endmodule
