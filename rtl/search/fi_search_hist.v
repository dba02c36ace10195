`include "fi_defs.vh"

module fi_search_hist (
    input  wire                 aclk,
    input  wire                 aresetn,
    input  wire                 flush,
    input  wire                 scs,
    input  wire                 in_valid,
    input  wire [         63:0] in_data,
    input  wire [`FI_IDX_W-1:0] in_tag,
    input  wire [          1:0] buf_busy,
    output wire                 job_start,
    output wire                 job_buf,
    output wire                 overrun,
    output wire                 busy,
    output wire                 meta_valid,
    output wire [         25:0] meta_energy,
    output wire [`FI_IDX_W-1:0] meta_tag,
    output wire                 meta_buf,
    output wire                 go,
    output wire                 go_buf,
    output wire                 step_valid,
    output wire [        511:0] step_data,
    output wire [          7:0] step_live,
    output wire [          4:0] step_row,
    output wire                 step_first,
    output wire                 step_last,
    output wire                 step_high,
    output wire [          1:0] step_seg,
    output wire [          1:0] step_pair,
    output wire                 step_end,
    output wire                 step_buf
);

  localparam SAMPLE_W = 64;
  localparam ROW_W = 8 * SAMPLE_W;
  localparam ENERGY_W = 26;
  localparam FILL_W = 9;
  localparam [5:0] PC_LAST = 6'd33;
  localparam [5:0] PC_GO = 6'd20;
  localparam [FILL_W-1:0] FILL_FULL = 9'd256;

  // waiting samples: a short queue absorbs bursts of the input pace. A
  // sample that finds it full is dropped, never held.
  localparam QUEUE_W = 1 + `FI_IDX_W + 64;

  reg                  restart_reg;
  reg                  overrun_reg;
  wire                 queue_ready;
  wire                 queue_valid;
  wire [  QUEUE_W-1:0] queue_data;
  wire                 pend_restart;
  wire [         63:0] pend_data;
  wire [`FI_IDX_W-1:0] pend_tag;
  wire                 start;
  wire                 blocked;

  // window in work
  reg                  active_reg;
  reg  [          5:0] pc_reg;
  reg  [         63:0] cur_data_reg;
  reg                  cur_restart_reg;
  reg  [          7:0] wpos_reg;
  reg  [   FILL_W-1:0] fill_reg;
  reg                  evict_valid_reg;
  reg  [ ENERGY_W-1:0] energy_reg;
  reg  [     8*16-1:0] square_reg;
  reg  [ ENERGY_W-1:0] evict_energy_reg;
  reg                  meta_valid_reg;
  reg  [ ENERGY_W-1:0] square_sum;
  reg  [`FI_IDX_W-1:0] meta_tag_reg;
  reg                  go_reg;

  // windows alternate between the two halves of the pair-sum memory
  reg                  next_buf_reg;
  reg                  win_buf_reg;

  assign start   = queue_valid && !active_reg && !buf_busy[next_buf_reg];
  assign blocked = in_valid && !queue_ready;

  /* verilator lint_off UNUSEDSIGNAL */  // the fill level is not needed here
  wire [2:0] queue_count;
  /* verilator lint_on UNUSEDSIGNAL */

  fi_fifo #(
      .WIDTH     (QUEUE_W),
      .DEPTH_LOG2(2)
  ) u_queue (
      .aclk   (aclk),
      .aresetn(aresetn && !flush),
      .s_valid(in_valid && queue_ready),
      .s_ready(queue_ready),
      .s_data ({restart_reg, in_tag, in_data}),
      .m_valid(queue_valid),
      .m_ready(start),
      .m_data (queue_data),
      .count  (queue_count)
  );

  assign {pend_restart, pend_tag, pend_data} = queue_data;

  // the first sample queued after a dropped one starts a new history
  always @(posedge aclk) begin
    if (!aresetn || flush) begin
      restart_reg <= 1'b0;
      overrun_reg <= 1'b0;
    end else begin
      overrun_reg <= blocked;
      if (blocked) begin
        restart_reg <= 1'b1;
      end else if (in_valid) begin
        restart_reg <= 1'b0;
      end
    end
  end

  // pc 0 reads the row of the new sample, pc 1 writes it back merged and
  // pc 2..33 read the window eight samples at a time
  wire [FILL_W-1:0] fill_next;

  assign fill_next = (fill_reg == FILL_FULL) ? FILL_FULL : fill_reg + 1'b1;

  always @(posedge aclk) begin
    if (!aresetn || flush) begin
      active_reg       <= 1'b0;
      pc_reg           <= 6'd0;
      wpos_reg         <= 8'd0;
      fill_reg         <= {FILL_W{1'b0}};
      evict_valid_reg  <= 1'b0;
      energy_reg       <= {ENERGY_W{1'b0}};
      evict_energy_reg <= {ENERGY_W{1'b0}};
      meta_valid_reg   <= 1'b0;
      go_reg           <= 1'b0;
      next_buf_reg     <= 1'b0;
      win_buf_reg      <= 1'b0;
    end else begin
      meta_valid_reg <= active_reg && (pc_reg == 6'd3);
      go_reg         <= active_reg && (pc_reg == PC_GO);
      if (start) begin
        active_reg   <= 1'b1;
        pc_reg       <= 6'd1;
        win_buf_reg  <= next_buf_reg;
        next_buf_reg <= !next_buf_reg;
      end else if (active_reg) begin
        pc_reg <= pc_reg + 1'b1;
        if (pc_reg == PC_LAST) begin
          active_reg <= 1'b0;
        end
      end
      if (active_reg && (pc_reg == 6'd1)) begin
        wpos_reg        <= wpos_reg + 1'b1;
        fill_reg        <= cur_restart_reg ? 9'd1 : fill_next;
        evict_valid_reg <= !cur_restart_reg && (fill_reg == FILL_FULL);
      end
      if (active_reg && (pc_reg == 6'd2)) begin
        evict_energy_reg <= evict_valid_reg ? square_sum : {ENERGY_W{1'b0}};
      end
      if (active_reg && (pc_reg == 6'd3)) begin
        energy_reg <= (cur_restart_reg ? {ENERGY_W{1'b0}} : energy_reg) + square_sum - evict_energy_reg;
      end
    end
  end

  always @(posedge aclk) begin
    if (start) begin
      cur_data_reg    <= pend_data;
      cur_restart_reg <= pend_restart;
      meta_tag_reg    <= pend_tag;
    end
  end

  // history: 32 rows of eight samples, even rows in bank 0 and odd rows in
  // bank 1, so that any eight consecutive samples are one read of each bank
  reg  [         7:0] base;
  reg  [         4:0] offset8;
  wire [         4:0] row;
  wire [         3:0] addr_even;
  wire [         3:0] addr_odd;
  wire                step_read;
  wire                rmw_read;
  wire                rmw_write;
  wire [   ROW_W-1:0] rdata_even;
  wire [   ROW_W-1:0] rdata_odd;
  wire [   ROW_W-1:0] rmw_row;
  reg  [   ROW_W-1:0] merged;
  wire [SAMPLE_W-1:0] evicted;
  wire [         4:0] step;

  assign step      = pc_reg[4:0] - 5'd2;
  assign step_read = active_reg && (pc_reg >= 6'd2);
  assign rmw_read  = start;
  assign rmw_write = active_reg && (pc_reg == 6'd1);

  // Blocks go in pairs from the segment centre outwards, low block first.
  // wpos has already moved on and is the first sample of the window.
  always @(*) begin
    if (scs) begin
      offset8 = {step[4:3], fi_block16(step[2], step[1]), step[0]};
    end else begin
      offset8 = {step[4:3], fi_block8(step[2:1], step[0])};
    end
    base = wpos_reg + {offset8, 3'b000};
  end

  function [1:0] fi_block16;
    input pair;
    input high;
    begin
      fi_block16 = high ? {1'b1, pair} : {1'b0, !pair};
    end
  endfunction

  function [2:0] fi_block8;
    input [1:0] pair;
    input high;
    begin
      fi_block8 = high ? {1'b1, pair} : {1'b0, ~pair};
    end
  endfunction

  assign row       = base[7:3];
  assign addr_even = row[4:1] + {3'd0, row[0]};
  assign addr_odd  = row[4:1];

  assign rmw_row   = wpos_reg[3] ? rdata_odd : rdata_even;
  assign evicted   = rmw_row[wpos_reg[2:0]*SAMPLE_W+:SAMPLE_W];

  integer lane;
  always @(*) begin
    merged = rmw_row;
    for (lane = 0; lane < 8; lane = lane + 1) begin
      if (wpos_reg[2:0] == lane[2:0]) begin
        merged[lane*SAMPLE_W+:SAMPLE_W] = cur_data_reg;
      end
    end
  end

  fi_ram_sp #(
      .WIDTH (ROW_W),
      .DEPTH (16),
      .ADDR_W(4)
  ) u_even (
      .aclk (aclk),
      .en   (step_read || ((rmw_read || rmw_write) && !wpos_reg[3])),
      .we   (rmw_write),
      .addr (step_read ? addr_even : wpos_reg[7:4]),
      .wdata(merged),
      .rdata(rdata_even)
  );

  fi_ram_sp #(
      .WIDTH (ROW_W),
      .DEPTH (16),
      .ADDR_W(4)
  ) u_odd (
      .aclk (aclk),
      .en   (step_read || ((rmw_read || rmw_write) && wpos_reg[3])),
      .we   (rmw_write),
      .addr (step_read ? addr_odd : wpos_reg[7:4]),
      .wdata(merged),
      .rdata(rdata_odd)
  );

  // energies of the sample that leaves the window (squared at pc 1) and of
  // the new one (squared at pc 2)
  integer c;

  always @(*) begin
    square_sum = {ENERGY_W{1'b0}};
    for (c = 0; c < 8; c = c + 1) begin
      square_sum = square_sum + {{(ENERGY_W - 16) {1'b0}}, square_reg[c*16+:16]};
    end
  end

  always @(posedge aclk) begin
    for (c = 0; c < 8; c = c + 1) begin
      square_reg[c*16+:16] <= fi_square8(pc_reg[1] ? cur_data_reg[c*8+:8] : evicted[c*8+:8]);
    end
  end

  function [15:0] fi_square8;
    input [7:0] value;
    reg signed [7:0] part;
    begin
      part       = value;
      fi_square8 = part * part;
    end
  endfunction

  // read stage: order the sixteen samples of the two rows and keep eight
  reg                rd_valid_reg;
  reg                rd_buf_reg;
  reg                out_buf_reg;
  reg  [        4:0] rd_offset_reg;
  reg  [        2:0] rd_lane_reg;
  reg                rd_odd_first_reg;
  reg  [        4:0] rd_step_reg;
  reg                out_valid_reg;
  reg  [  ROW_W-1:0] out_data_reg;
  reg  [        4:0] out_row_reg;
  reg  [        4:0] out_step_reg;
  reg  [ FILL_W-1:0] blank_below;

  wire [2*ROW_W-1:0] both;

  assign both = rd_odd_first_reg ? {rdata_even, rdata_odd} : {rdata_odd, rdata_even};

  reg  [        7:0] live;
  reg  [        7:0] out_live_reg;
  /* verilator lint_off UNUSEDSIGNAL */  // the upper eight samples are shifted out
  wire [2*ROW_W-1:0] shifted;
  /* verilator lint_on UNUSEDSIGNAL */

  assign shifted = both >> {rd_lane_reg, 6'd0};

  // samples from before the history started are blanked through the replica
  always @(*) begin
    blank_below = FILL_FULL - fill_reg;
    for (lane = 0; lane < 8; lane = lane + 1) begin
      live[lane] = {1'b0, rd_offset_reg, lane[2:0]} >= blank_below;
    end
  end

  always @(posedge aclk) begin
    if (!aresetn || flush) begin
      rd_valid_reg  <= 1'b0;
      out_valid_reg <= 1'b0;
    end else begin
      rd_valid_reg  <= step_read;
      out_valid_reg <= rd_valid_reg;
    end
  end

  always @(posedge aclk) begin
    rd_offset_reg    <= offset8;
    rd_lane_reg      <= base[2:0];
    rd_odd_first_reg <= row[0];
    rd_step_reg      <= step;
    rd_buf_reg       <= win_buf_reg;
    out_buf_reg      <= rd_buf_reg;
    out_row_reg      <= rd_offset_reg;
    out_step_reg     <= rd_step_reg;
    out_data_reg     <= shifted[ROW_W-1:0];
    out_live_reg     <= live;
  end

  assign job_start   = start;
  assign job_buf     = next_buf_reg;
  assign meta_buf    = win_buf_reg;
  assign go_buf      = win_buf_reg;
  assign step_buf    = out_buf_reg;
  assign overrun     = overrun_reg;
  assign busy        = active_reg;
  assign meta_valid  = meta_valid_reg;
  assign meta_energy = energy_reg;
  assign meta_tag    = meta_tag_reg;
  assign go          = go_reg;

  assign step_valid  = out_valid_reg;
  assign step_data   = out_data_reg;
  assign step_live   = out_live_reg;
  assign step_row    = out_row_reg;
  assign step_first  = !scs || !out_step_reg[0];
  assign step_last   = !scs || out_step_reg[0];
  assign step_high   = scs ? out_step_reg[1] : out_step_reg[0];
  assign step_seg    = out_step_reg[4:3];
  assign step_pair   = scs ? {1'b0, out_step_reg[2]} : out_step_reg[2:1];
  assign step_end    = out_step_reg == 5'd31;

endmodule
