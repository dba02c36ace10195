module fi_fifo_formal #(
    parameter int WIDTH      = 4,
    parameter int DEPTH_LOG2 = 2,
    parameter int CHECK_W    = WIDTH
) (
    input logic             aclk,
    input logic             aresetn,
    input logic             s_valid,
    input logic [WIDTH-1:0] s_data,
    input logic             m_ready,
    input logic             pick
);

  localparam int DEPTH = 1 << DEPTH_LOG2;
  localparam int COUNT_W = DEPTH_LOG2 + 1;
  // a memory-backed fifo may show one empty cycle while its read is in flight
  localparam int FILL_WAIT = (WIDTH * DEPTH > 4096) ? 2 : 1;

  logic               s_ready;
  logic               m_valid;
  logic [  WIDTH-1:0] m_data;
  logic [COUNT_W-1:0] count;

  fi_fifo #(
      .WIDTH     (WIDTH),
      .DEPTH_LOG2(DEPTH_LOG2)
  ) dut (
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
  logic [COUNT_W-1:0] held;

  always @(posedge aclk) begin
    if (!aresetn) held <= '0;
    else held <= held + COUNT_W'(push) - COUNT_W'(pop);
  end

  // one tracked word, chosen by pick, and the words ahead of it
  logic               tracking;
  logic [CHECK_W-1:0] tracked_data;
  logic [COUNT_W-1:0] ahead;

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
      tracked_data <= s_data[CHECK_W-1:0];
      ahead        <= held - COUNT_W'(pop);
    end
  end

  // cycles with words held but none offered
  logic [1:0] starve;

  always @(posedge aclk) begin
    if (!aresetn || m_valid || held == '0) starve <= '0;
    else starve <= starve + 1'b1;
  end

  always @(posedge aclk) begin
    if (live && aresetn) begin
      a_count : assert (count == held);
      a_count_range : assert (held <= DEPTH);
      a_ready : assert (s_ready == (held != DEPTH));
      a_valid_held : assert (!m_valid || held != '0);
      a_fill : assert (starve < FILL_WAIT);
      a_ahead : assert (!tracking || ahead < held);
      a_order : assert (!(tracking && pop && ahead == '0) || m_data[CHECK_W-1:0] == tracked_data);
    end
    if (was_reset) begin
      a_reset_closed : assert (!s_ready && !m_valid);
    end
  end

  always @(posedge aclk) begin
    if (live && aresetn) begin
      c_full : cover (held == DEPTH && pop);
      c_deep : cover (tracking && pop && ahead == '0 && held == DEPTH);
    end
  end

endmodule
