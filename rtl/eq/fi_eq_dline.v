module fi_eq_dline #(
    parameter W = 8,
    parameter N = 1
) (
    input  wire         aclk,
    input  wire         aresetn,
    input  wire [W-1:0] in_data,
    output wire [W-1:0] out_data
);

  // short lines are flop chains, long wide ones a circular buffer in RAM
  localparam FLOP_LIMIT = 4096;
  localparam RAM_DEPTH_MIN = 16;
  localparam USE_RAM = ((W * N > FLOP_LIMIT) && (N >= RAM_DEPTH_MIN)) ? 1 : 0;

  genvar n;

  generate
    if (N == 0) begin : g_wire

      assign out_data = in_data;

      /* verilator lint_off UNUSEDSIGNAL */  // a zero-length line needs no clock
      wire unused_clock;
      /* verilator lint_on UNUSEDSIGNAL */
      assign unused_clock = aclk ^ aresetn;

    end else if (USE_RAM == 0) begin : g_flop

      wire [(N+1)*W-1:0] chain;

      assign chain[0+:W] = in_data;

      for (n = 0; n < N; n = n + 1) begin : g_stage
        reg [W-1:0] stage_reg;

        always @(posedge aclk) begin
          stage_reg <= chain[n*W+:W];
        end

        assign chain[(n+1)*W+:W] = stage_reg;
      end

      assign out_data = chain[N*W+:W];

      /* verilator lint_off UNUSEDSIGNAL */  // flops need no reset
      wire unused_reset;
      /* verilator lint_on UNUSEDSIGNAL */
      assign unused_reset = aresetn;

    end else begin : g_ram

      // circular buffer: the read address trails the write address so that
      // the word read with one cycle of latency was written N cycles earlier
      localparam ADDR_W = $clog2(N);
      localparam DEPTH = 1 << ADDR_W;
      localparam integer LAG = N - 1;

      reg  [ADDR_W-1:0] wr_addr_reg;
      wire [ADDR_W-1:0] rd_addr;

      assign rd_addr = wr_addr_reg - LAG[ADDR_W-1:0];

      always @(posedge aclk) begin
        if (!aresetn) begin
          wr_addr_reg <= {ADDR_W{1'b0}};
        end else begin
          wr_addr_reg <= wr_addr_reg + 1'b1;
        end
      end

      fi_ram_1r1w #(
          .WIDTH (W),
          .DEPTH (DEPTH),
          .ADDR_W(ADDR_W)
      ) u_ram (
          .aclk   (aclk),
          .wr_en  (1'b1),
          .wr_addr(wr_addr_reg),
          .wr_data(in_data),
          .rd_en  (1'b1),
          .rd_addr(rd_addr),
          .rd_data(out_data)
      );

    end
  endgenerate

endmodule
