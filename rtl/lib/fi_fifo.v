module fi_fifo #(
    parameter WIDTH      = 32,
    parameter DEPTH_LOG2 = 4
) (
    input  wire                aclk,
    input  wire                aresetn,
    input  wire                s_valid,
    output wire                s_ready,
    input  wire [   WIDTH-1:0] s_data,
    output wire                m_valid,
    input  wire                m_ready,
    output wire [   WIDTH-1:0] m_data,
    output wire [DEPTH_LOG2:0] count
);

  localparam DEPTH = 1 << DEPTH_LOG2;
  localparam FLOP_LIMIT = 4096;
  localparam USE_RAM = (WIDTH * DEPTH > FLOP_LIMIT) ? 1 : 0;
  localparam COUNT_W = DEPTH_LOG2 + 1;

  reg  [COUNT_W-1:0] count_reg;
  reg  [COUNT_W-1:0] count_next;
  reg                s_ready_reg;

  wire               push;

  assign push    = s_valid && s_ready_reg;
  assign s_ready = s_ready_reg;
  assign count   = count_reg;

  generate
    if (USE_RAM == 0) begin : g_flop

      reg  [     WIDTH-1:0] mem_reg     [0:DEPTH-1];
      reg  [DEPTH_LOG2-1:0] wr_ptr_reg;
      reg  [DEPTH_LOG2-1:0] rd_ptr_reg;
      reg                   m_valid_reg;

      wire                  pop;

      assign pop     = m_valid_reg && m_ready;
      assign m_valid = m_valid_reg;
      assign m_data  = mem_reg[rd_ptr_reg];

      always @(*) begin
        count_next = count_reg;
        if (push && !pop) begin
          count_next = count_reg + 1'b1;
        end else if (pop && !push) begin
          count_next = count_reg - 1'b1;
        end
      end

      always @(posedge aclk) begin
        if (!aresetn) begin
          wr_ptr_reg  <= {DEPTH_LOG2{1'b0}};
          rd_ptr_reg  <= {DEPTH_LOG2{1'b0}};
          count_reg   <= {COUNT_W{1'b0}};
          m_valid_reg <= 1'b0;
          s_ready_reg <= 1'b0;
        end else begin
          if (push) begin
            wr_ptr_reg <= wr_ptr_reg + 1'b1;
          end
          if (pop) begin
            rd_ptr_reg <= rd_ptr_reg + 1'b1;
          end
          count_reg   <= count_next;
          m_valid_reg <= (count_next != {COUNT_W{1'b0}});
          s_ready_reg <= (count_next != DEPTH[COUNT_W-1:0]);
        end
      end

      always @(posedge aclk) begin
        if (push) begin
          mem_reg[wr_ptr_reg] <= s_data;
        end
      end

    end else begin : g_ram

      // the ram has one cycle of read latency, so words are prefetched into a
      // two-entry output queue that keeps the fifo first-word-fall-through
      localparam OUT_DEPTH = 2;

      reg  [DEPTH_LOG2-1:0] wr_ptr_reg;
      reg  [DEPTH_LOG2-1:0] rd_ptr_reg;
      reg  [   COUNT_W-1:0] ram_count_reg;
      reg  [   COUNT_W-1:0] ram_count_next;
      reg                   read_pending_reg;
      reg  [           1:0] out_count_reg;
      reg  [           1:0] out_count_next;
      reg  [     WIDTH-1:0] out_head_reg;
      reg  [     WIDTH-1:0] out_head_next;
      reg  [     WIDTH-1:0] out_tail_reg;
      reg  [     WIDTH-1:0] out_tail_next;

      wire                  pop;
      wire [           1:0] out_after_pop;
      wire [           1:0] out_free_at;
      wire                  bypass;
      wire                  ram_write;
      wire                  ram_read;
      wire [     WIDTH-1:0] ram_rd_data;

      assign pop = (out_count_reg != 2'd0) && m_ready;
      assign out_after_pop = out_count_reg - {1'b0, pop};
      assign out_free_at = out_after_pop + {1'b0, read_pending_reg};

      // a push into an empty ram goes to the queue behind the word being read, so the queue
      // never runs dry while the ram holds words
      assign bypass = push && (ram_count_reg == {COUNT_W{1'b0}}) && (out_free_at < OUT_DEPTH[1:0]);
      assign ram_write = push && !bypass;

      // issue a read only if its word is sure to find room
      assign ram_read = (ram_count_reg != {COUNT_W{1'b0}}) && (out_free_at < OUT_DEPTH[1:0]);

      assign m_valid = (out_count_reg != 2'd0);
      assign m_data = out_head_reg;

      fi_ram_1r1w #(
          .WIDTH (WIDTH),
          .DEPTH (DEPTH),
          .ADDR_W(DEPTH_LOG2)
      ) u_ram (
          .aclk   (aclk),
          .wr_en  (ram_write),
          .wr_addr(wr_ptr_reg),
          .wr_data(s_data),
          .rd_en  (ram_read),
          .rd_addr(rd_ptr_reg),
          .rd_data(ram_rd_data)
      );

      always @(*) begin
        ram_count_next = ram_count_reg;
        if (ram_write && !ram_read) begin
          ram_count_next = ram_count_reg + 1'b1;
        end else if (ram_read && !ram_write) begin
          ram_count_next = ram_count_reg - 1'b1;
        end

        count_next = count_reg;
        if (push && !pop) begin
          count_next = count_reg + 1'b1;
        end else if (pop && !push) begin
          count_next = count_reg - 1'b1;
        end

        out_count_next = out_free_at + {1'b0, bypass};

        // read word first, then the bypassed one
        out_head_next  = pop ? out_tail_reg : out_head_reg;
        out_tail_next  = out_tail_reg;
        if (read_pending_reg) begin
          if (out_after_pop == 2'd0) begin
            out_head_next = ram_rd_data;
          end else begin
            out_tail_next = ram_rd_data;
          end
        end
        if (bypass) begin
          if (out_free_at == 2'd0) begin
            out_head_next = s_data;
          end else begin
            out_tail_next = s_data;
          end
        end
      end

      always @(posedge aclk) begin
        if (!aresetn) begin
          wr_ptr_reg       <= {DEPTH_LOG2{1'b0}};
          rd_ptr_reg       <= {DEPTH_LOG2{1'b0}};
          ram_count_reg    <= {COUNT_W{1'b0}};
          read_pending_reg <= 1'b0;
          out_count_reg    <= 2'd0;
          count_reg        <= {COUNT_W{1'b0}};
          s_ready_reg      <= 1'b0;
        end else begin
          if (ram_write) begin
            wr_ptr_reg <= wr_ptr_reg + 1'b1;
          end
          if (ram_read) begin
            rd_ptr_reg <= rd_ptr_reg + 1'b1;
          end
          ram_count_reg    <= ram_count_next;
          read_pending_reg <= ram_read;
          out_count_reg    <= out_count_next;
          count_reg        <= count_next;
          s_ready_reg      <= (count_next != DEPTH[COUNT_W-1:0]);
        end
      end

      always @(posedge aclk) begin
        out_head_reg <= out_head_next;
        out_tail_reg <= out_tail_next;
      end

    end
  endgenerate

endmodule
