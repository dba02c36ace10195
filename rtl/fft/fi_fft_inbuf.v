`include "fi_defs.vh"
`include "fi_fft_defs.vh"

module fi_fft_inbuf #(
    parameter IDLE_CYCLES = 96
) (
    input  wire                      aclk,
    input  wire                      aresetn,
    input  wire                      flush,
    input  wire                      wr_valid,
    input  wire [     `FI_VEC_W-1:0] wr_data,
    input  wire                      frame_valid,
    input  wire [`FI_FFT_DESC_W-1:0] frame_desc,
    output wire                      sdf_restart,
    output wire [`FI_FFT_LOG2_W-1:0] sdf_log2,
    output wire                      sdf_valid,
    output wire                      sdf_tag,
    output wire [     `FI_VEC_W-1:0] sdf_data,
    output wire                      desc_valid,
    output wire [`FI_FFT_DESC_W-1:0] desc_data
);

  localparam VEC_W = `FI_VEC_W;
  localparam WORD_W = 2 * VEC_W;
  localparam ADDR_W = 11;
  localparam DEPTH = 1 << ADDR_W;
  localparam PTR_W = ADDR_W + 1;
  localparam COUNT_W = 12;
  localparam LOG2_W = `FI_FFT_LOG2_W;
  localparam IDLE_W = 8;
  localparam FRAME_DEPTH_LOG2 = 4;
  localparam [IDLE_W-1:0] IDLE_START = IDLE_CYCLES;

  localparam [1:0] ST_IDLE = 2'd0;
  localparam [1:0] ST_FRAME = 2'd1;
  localparam [1:0] ST_DRAIN = 2'd2;

  wire clear_n;

  assign clear_n = aresetn && !flush;

  // writer, two vectors a word
  reg              half_reg;
  reg [ VEC_W-1:0] low_reg;
  reg              write_reg;
  reg [WORD_W-1:0] write_data_reg;
  reg [ PTR_W-1:0] wr_ptr_reg;

  always @(posedge aclk) begin
    if (!clear_n) begin
      half_reg   <= 1'b0;
      write_reg  <= 1'b0;
      wr_ptr_reg <= {PTR_W{1'b0}};
    end else begin
      write_reg <= wr_valid && half_reg;
      if (wr_valid) begin
        half_reg <= !half_reg;
      end
      if (write_reg) begin
        wr_ptr_reg <= wr_ptr_reg + 1'b1;
      end
    end
  end

  always @(posedge aclk) begin
    if (wr_valid && !half_reg) begin
      low_reg <= wr_data;
    end
    if (wr_valid && half_reg) begin
      write_data_reg <= {wr_data, low_reg};
    end
  end

  // pending transforms
  wire                      frame_head_valid;
  wire [`FI_FFT_DESC_W-1:0] frame_head;
  wire                      entry;
  /* verilator lint_off UNUSEDSIGNAL */  // a push never meets a full queue, checked by the checker
  wire                      frame_ready;
  wire [FRAME_DEPTH_LOG2:0] frame_count;
  /* verilator lint_on UNUSEDSIGNAL */

  fi_fifo #(
      .WIDTH     (`FI_FFT_DESC_W),
      .DEPTH_LOG2(FRAME_DEPTH_LOG2)
  ) u_frames (
      .aclk   (aclk),
      .aresetn(clear_n),
      .s_valid(frame_valid),
      .s_ready(frame_ready),
      .s_data (frame_desc),
      .m_valid(frame_head_valid),
      .m_ready(entry),
      .m_data (frame_head),
      .count  (frame_count)
  );

  // reader state
  reg  [        1:0] state_reg;
  reg  [ LOG2_W-1:0] log2_reg;
  reg  [COUNT_W-1:0] mask_reg;
  reg  [  PTR_W-1:0] rd_ptr_reg;
  reg  [COUNT_W-1:0] words_left_reg;
  reg  [COUNT_W-1:0] count_reg;
  reg                read_pending_reg;
  reg                select_reg;
  reg  [ IDLE_W-1:0] idle_count_reg;
  reg                restart_reg;

  wire [ LOG2_W-1:0] head_log2;
  wire [COUNT_W-1:0] head_mask;
  wire [  PTR_W-1:0] available;
  wire [  PTR_W-1:0] quarter;
  wire               pipe_idle;
  wire               head_ready;
  wire               chain;
  wire               issue;
  wire               queue_valid;
  wire               queue_pop;
  wire [ WORD_W-1:0] queue_data;
  wire [        1:0] queue_count;
  wire [ WORD_W-1:0] ram_rdata;
  wire               feed;
  wire               last;
  /* verilator lint_off UNUSEDSIGNAL */  // reads are issued only with room, checked by the checker
  wire               queue_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  assign feed = (state_reg == ST_FRAME) && queue_valid;
  assign last = (count_reg == mask_reg);
  assign queue_pop = feed && select_reg;

  assign head_log2 = frame_head[`FI_FFT_D_LOG2_LSB+:LOG2_W];
  assign head_mask = ({{(COUNT_W - 1) {1'b0}}, 1'b1} << head_log2) - 1'b1;
  assign available = wr_ptr_reg - rd_ptr_reg;
  assign quarter = {{(PTR_W - 1) {1'b0}}, 1'b1} << (head_log2 - 4'd2);
  assign pipe_idle = (idle_count_reg == {IDLE_W{1'b0}});

  // a transform starts once half of its window is in, and a new size also
  // waits for the pipeline to empty. A transform that is ready when the one
  // before ends follows it at once and pushes its bins out instead of zeros.
  assign head_ready = frame_head_valid && (available >= quarter);
  assign chain = (state_reg == ST_FRAME) && feed && last && head_ready && (head_log2 == log2_reg);
  assign entry = ((state_reg == ST_IDLE) && head_ready && (pipe_idle || (head_log2 == log2_reg))) ||
      chain;

  assign issue = (state_reg == ST_FRAME) && (words_left_reg != {COUNT_W{1'b0}}) && !write_reg &&
      (available != {PTR_W{1'b0}}) && ((queue_count + {1'b0, read_pending_reg}) < 2'd2);


  fi_ram_sp #(
      .WIDTH (WORD_W),
      .DEPTH (DEPTH),
      .ADDR_W(ADDR_W)
  ) u_ram (
      .aclk (aclk),
      .en   (write_reg || issue),
      .we   (write_reg),
      .addr (write_reg ? wr_ptr_reg[ADDR_W-1:0] : rd_ptr_reg[ADDR_W-1:0]),
      .wdata(write_data_reg),
      .rdata(ram_rdata)
  );

  fi_fifo #(
      .WIDTH     (WORD_W),
      .DEPTH_LOG2(1)
  ) u_queue (
      .aclk   (aclk),
      .aresetn(clear_n),
      .s_valid(read_pending_reg),
      .s_ready(queue_ready),
      .s_data (ram_rdata),
      .m_valid(queue_valid),
      .m_ready(queue_pop),
      .m_data (queue_data),
      .count  (queue_count)
  );

  always @(posedge aclk) begin
    if (!clear_n) begin
      state_reg        <= ST_IDLE;
      log2_reg         <= {LOG2_W{1'b0}};
      mask_reg         <= {COUNT_W{1'b0}};
      rd_ptr_reg       <= {PTR_W{1'b0}};
      words_left_reg   <= {COUNT_W{1'b0}};
      count_reg        <= {COUNT_W{1'b0}};
      read_pending_reg <= 1'b0;
      select_reg       <= 1'b0;
      restart_reg      <= 1'b0;
    end else begin
      read_pending_reg <= issue;
      restart_reg      <= entry && !chain && pipe_idle;
      if (issue) begin
        rd_ptr_reg     <= rd_ptr_reg + 1'b1;
        words_left_reg <= words_left_reg - 1'b1;
      end

      case (state_reg)
        ST_IDLE: begin
          if (entry) begin
            state_reg      <= ST_FRAME;
            log2_reg       <= head_log2;
            mask_reg       <= head_mask;
            words_left_reg <= {1'b0, head_mask[COUNT_W-1:1]} + 1'b1;
            count_reg      <= {COUNT_W{1'b0}};
          end
        end
        ST_FRAME: begin
          if (feed) begin
            select_reg <= !select_reg;
            count_reg  <= count_reg + 1'b1;
            if (chain) begin
              words_left_reg <= {1'b0, head_mask[COUNT_W-1:1]} + 1'b1;
              count_reg      <= {COUNT_W{1'b0}};
            end else if (last) begin
              state_reg <= ST_DRAIN;
              count_reg <= {COUNT_W{1'b0}};
            end
          end
        end
        default: begin
          count_reg <= count_reg + 1'b1;
          if (last) begin
            state_reg <= ST_IDLE;
          end
        end
      endcase
    end
  end

  // pipeline input
  reg                      sdf_valid_reg;
  reg                      sdf_tag_reg;
  reg [         VEC_W-1:0] sdf_data_reg;
  reg                      desc_valid_reg;
  reg [`FI_FFT_DESC_W-1:0] desc_data_reg;

  always @(posedge aclk) begin
    if (!clear_n) begin
      sdf_valid_reg  <= 1'b0;
      sdf_tag_reg    <= 1'b0;
      idle_count_reg <= {IDLE_W{1'b0}};
      desc_valid_reg <= 1'b0;
    end else begin
      sdf_valid_reg  <= feed || (state_reg == ST_DRAIN);
      sdf_tag_reg    <= feed && last;
      desc_valid_reg <= entry;
      if (sdf_valid_reg) begin
        idle_count_reg <= IDLE_START;
      end else if (!pipe_idle) begin
        idle_count_reg <= idle_count_reg - 1'b1;
      end
    end
  end

  always @(posedge aclk) begin
    if (feed) begin
      sdf_data_reg <= select_reg ? queue_data[WORD_W-1:VEC_W] : queue_data[VEC_W-1:0];
    end else begin
      sdf_data_reg <= {VEC_W{1'b0}};
    end
    if (entry) begin
      desc_data_reg <= frame_head;
    end
  end

  assign sdf_restart = restart_reg;
  assign sdf_log2    = log2_reg;
  assign sdf_valid   = sdf_valid_reg;
  assign sdf_tag     = sdf_tag_reg;
  assign sdf_data    = sdf_data_reg;
  assign desc_valid  = desc_valid_reg;
  assign desc_data   = desc_data_reg;

endmodule
