module lib_stream_case #(
    parameter int          WIDTH      = 32,
    parameter int          DEPTH_LOG2 = 4,
    parameter bit          SLICE      = 1'b0,
    parameter int unsigned SEED       = 1,
    parameter string       NAME       = "stream"
) (
    input  logic aclk,
    output logic done
);
  import lib_tb_pkg::*;

  localparam int NCYCLE = 6000;
  localparam int STREAM_START = 3000;
  localparam int STREAM_END = 3300;
  localparam int RESET_AT = 4500;

  logic                aresetn;
  logic                s_valid;
  logic                s_ready;
  logic [   WIDTH-1:0] s_data;
  logic                m_valid;
  logic                m_ready;
  logic [   WIDTH-1:0] m_data;
  logic [DEPTH_LOG2:0] count;

  generate
    if (SLICE) begin : g_slice
      fi_reg_slice #(
          .WIDTH(WIDTH)
      ) u_dut (
          .aclk   (aclk),
          .aresetn(aresetn),
          .s_valid(s_valid),
          .s_ready(s_ready),
          .s_data (s_data),
          .m_valid(m_valid),
          .m_ready(m_ready),
          .m_data (m_data)
      );
      assign count = '0;
    end else begin : g_fifo
      fi_fifo #(
          .WIDTH     (WIDTH),
          .DEPTH_LOG2(DEPTH_LOG2)
      ) u_dut (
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
    end
  endgenerate

  Rng rng;
  logic [WIDTH-1:0] queue[$];
  int errors;
  int checks;
  int source_percent;
  int sink_percent;
  int reset_left;
  int stream_stalls;
  int reset_edges;
  bit full_seen;
  bit empty_after_full;
  bit expect_valid;

  task automatic fail(string what);
    errors++;
    if (errors <= 10) $display("%s: %s at %0t", NAME, what, $time);
  endtask

  initial begin
    rng = new(SEED);
    done = 1'b0;
    errors = 0;
    checks = 0;
    stream_stalls = 0;
    reset_edges = 0;
    full_seen = 1'b0;
    empty_after_full = 1'b0;
    expect_valid = 1'b0;
    aresetn = 1'b0;
    s_valid = 1'b0;
    s_data = '0;
    m_ready = 1'b0;
    reset_left = 3;

    for (int cycle = 0; cycle < NCYCLE; cycle++) begin
      @(posedge aclk);

      // phase of the traffic
      if (cycle < 1000) begin
        source_percent = 60;
        sink_percent   = 60;
      end else if (cycle < 1800) begin
        source_percent = 90;
        sink_percent   = 20;
      end else if (cycle < 2600) begin
        source_percent = 20;
        sink_percent   = 90;
      end else if (cycle >= STREAM_START && cycle < STREAM_END) begin
        source_percent = 100;
        sink_percent   = 100;
      end else begin
        source_percent = 10 + rng.below(90);
        sink_percent   = 10 + rng.below(90);
      end

      // outputs seen at this edge
      if (reset_left == 0 && aresetn) begin
        if (!SLICE) begin
          checks++;
          if (int'(count) != queue.size())
            fail($sformatf("count %0d, model %0d", count, queue.size()));
        end
        if (expect_valid) begin
          checks++;
          if (!m_valid) fail("first word did not fall through");
        end
        expect_valid = 1'b0;
        if (!SLICE && queue.size() != 0) begin
          checks++;
          if (!m_valid) fail($sformatf("output valid low with %0d words held", queue.size()));
        end
        if (!s_ready) full_seen = 1'b1;
        if (full_seen && queue.size() == 0) empty_after_full = 1'b1;
        if (m_valid && m_ready) begin
          checks++;
          if (queue.size() == 0) fail("output while empty");
          else begin
            logic [WIDTH-1:0] expected;
            expected = queue.pop_front();
            if (m_data !== expected) fail($sformatf("data %h, expected %h", m_data, expected));
          end
        end
        if (s_valid && s_ready) begin
          if (queue.size() == 0 && !(m_valid && m_ready)) expect_valid = 1'b1;
          queue.push_back(s_data);
        end
        if (cycle >= STREAM_START + 20 && cycle < STREAM_END) begin
          checks++;
          if (!(s_valid && s_ready && m_valid && m_ready)) stream_stalls++;
        end
      end else if (!aresetn) begin
        if (reset_edges > 0) begin
          checks++;
          if (s_ready || m_valid) fail("port open during reset");
        end
        reset_edges++;
      end
      if (aresetn) reset_edges = 0;

      // reset in mid-traffic
      if (cycle == RESET_AT) reset_left = 1 + rng.below(4);
      if (reset_left > 0) begin
        aresetn <= 1'b0;
        reset_left--;
        queue.delete();
        expect_valid = 1'b0;
      end else begin
        aresetn <= 1'b1;
      end

      // source keeps an offered word until it is taken
      if (!s_valid || s_ready || !aresetn) begin
        s_valid <= rng.chance(source_percent) || (aresetn == 1'b0);
        s_data  <= rng.bits(WIDTH);
      end
      m_ready <= rng.chance(sink_percent);
    end

    if (!full_seen) fail("never filled");
    if (!SLICE && !empty_after_full) fail("never emptied after filling");
    if (stream_stalls != 0) fail($sformatf("%0d stalls while streaming", stream_stalls));
    report(NAME, errors, checks);
    done = 1'b1;
  end

endmodule

module tb_lib_stream;
  logic aclk = 1'b0;
  logic [4:0] done;
  int cycles = 0;

  always #1 aclk = ~aclk;

  lib_stream_case #(
      .WIDTH     (32),
      .DEPTH_LOG2(4),
      .SEED      (11),
      .NAME      ("fifo_flop_32x16")
  ) u_flop (
      .aclk(aclk),
      .done(done[0])
  );

  lib_stream_case #(
      .WIDTH     (64),
      .DEPTH_LOG2(7),
      .SEED      (12),
      .NAME      ("fifo_ram_64x128")
  ) u_ram (
      .aclk(aclk),
      .done(done[1])
  );

  lib_stream_case #(
      .WIDTH     (100),
      .DEPTH_LOG2(8),
      .SEED      (13),
      .NAME      ("fifo_ram_100x256")
  ) u_ram_tiled (
      .aclk(aclk),
      .done(done[2])
  );

  lib_stream_case #(
      .WIDTH     (8),
      .DEPTH_LOG2(1),
      .SEED      (14),
      .NAME      ("fifo_flop_8x2")
  ) u_small (
      .aclk(aclk),
      .done(done[3])
  );

  lib_stream_case #(
      .WIDTH(40),
      .SLICE(1'b1),
      .SEED (15),
      .NAME ("reg_slice_40")
  ) u_slice (
      .aclk(aclk),
      .done(done[4])
  );

  // watchdog
  always @(posedge aclk) begin
    cycles <= cycles + 1;
    if (cycles > 20000) begin
      $display("TEST tb_lib_stream FAIL (watchdog)");
      $fatal(1, "watchdog");
    end
    if (&done) begin
      $display("DONE tb_lib_stream");
      $finish;
    end
  end

endmodule
