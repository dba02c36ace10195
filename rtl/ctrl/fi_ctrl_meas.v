`include "fi_defs.vh"

module fi_ctrl_meas #(
    parameter NSRC = 6,
    parameter [NSRC-1:0] KEEP = {1'b1, {(NSRC - 1) {1'b0}}}
) (
    input wire aclk,
    input wire aresetn,
    input wire flush,

    // report ports, in round-robin order
    input  wire [          NSRC-1:0] src_valid,
    output wire [          NSRC-1:0] src_ready,
    input  wire [NSRC*`FI_REP_W-1:0] src_data,

    // errors with records
    input wire        err_drop_valid,
    input wire [31:0] err_drop_info,
    input wire        err_commit_valid,
    input wire [31:0] err_commit_info,
    input wire        err_lane_valid,
    input wire        err_arm_valid,
    input wire        err_bus_valid,
    input wire [31:0] err_bus_info,

    // cycles a record of a KEEP port may wait before it is dropped like any other
    input wire [15:0] keep_limit,

    output wire        m_meas_tvalid,
    input  wire        m_meas_tready,
    output wire [31:0] m_meas_tdata,
    output wire        m_meas_tlast,

    output wire [ 1:0] drop_count,
    output wire        cpml_capture,
    output wire [31:0] cpml_count,
    output wire [31:0] cpml_re,
    output wire [31:0] cpml_im,
    output wire [31:0] cpml_energy
);

  localparam NALL = NSRC + 1;
  localparam REP_W = `FI_REP_W;
  localparam REC_W = REP_W + 4;
  localparam FIFO_LOG2 = 3;
  localparam NERR = 5;
  localparam SRC_W = 3;

  localparam [7:0] ERR_PAGE_DROP = 8'd1;
  localparam [7:0] ERR_COMMIT = 8'd2;
  localparam [7:0] ERR_LANE = 8'd3;
  localparam [7:0] ERR_ARM = 8'd4;
  localparam [7:0] ERR_BUS = 8'd5;
  localparam [3:0] ERR_WORDS = 4'd2;

  // one waiting error record per code
  reg [NERR-1:0] err_pending_reg;
  reg [31:0] err_info_reg[0:NERR-1];
  wire [NERR-1:0] err_new = {
    err_bus_valid, err_arm_valid, err_lane_valid, err_commit_valid, err_drop_valid
  };
  wire [31:0] err_new_info[0:NERR-1];

  assign err_new_info[0] = err_drop_info;
  assign err_new_info[1] = err_commit_info;
  assign err_new_info[2] = 32'd0;
  assign err_new_info[3] = 32'd0;
  assign err_new_info[4] = err_bus_info;

  reg err_found;
  reg [2:0] err_index;
  reg [REP_W-1:0] err_record;
  reg [7:0] err_code;
  integer n;

  always @(*) begin
    err_found = 1'b0;
    err_index = 3'd0;
    for (n = NERR - 1; n >= 0; n = n - 1) begin
      if (err_pending_reg[n]) begin
        err_found = 1'b1;
        err_index = n[2:0];
      end
    end
    case (err_index)
      3'd0: err_code = ERR_PAGE_DROP;
      3'd1: err_code = ERR_COMMIT;
      3'd2: err_code = ERR_LANE;
      3'd3: err_code = ERR_ARM;
      default: err_code = ERR_BUS;
    endcase
    err_record = {REP_W{1'b0}};
    err_record[7:0] = `FI_REC_ERROR;
    err_record[11:8] = ERR_WORDS;
    err_record[23:16] = err_code;
    err_record[63:32] = err_info_reg[err_index];
  end

  // cycles in which a KEEP port has offered a record without a break
  reg [15:0] keep_wait_reg;
  wire keep_offered = |(src_valid & KEEP);
  wire keep_expired = (keep_wait_reg >= keep_limit);

  always @(posedge aclk) begin
    if (!aresetn || !keep_offered) begin
      keep_wait_reg <= 16'd0;
    end else if (keep_wait_reg != 16'hffff) begin
      keep_wait_reg <= keep_wait_reg + 16'd1;
    end
  end

  // round robin over the report ports and the error source; records of KEEP ports wait for
  // room until the wait has lasted keep_limit cycles
  wire fifo_s_ready;
  wire keep_waiting = !fifo_s_ready && !keep_expired;
  wire [NALL-1:0] all_valid = {err_found, src_valid & ~(KEEP &{NSRC{keep_waiting}})};
  reg [SRC_W-1:0] pointer_reg;
  reg pick_found;
  reg [SRC_W-1:0] pick;
  reg [SRC_W:0] candidate;

  always @(*) begin
    pick_found = 1'b0;
    pick = {SRC_W{1'b0}};
    for (n = NALL - 1; n >= 0; n = n - 1) begin
      candidate = {1'b0, pointer_reg} + n[SRC_W:0];
      if (candidate >= NALL) begin
        candidate = candidate - NALL[SRC_W:0];
      end
      if (all_valid[candidate[SRC_W-1:0]]) begin
        pick_found = 1'b1;
        pick = candidate[SRC_W-1:0];
      end
    end
  end

  wire [REP_W-1:0] pick_data = (pick == NSRC[SRC_W-1:0]) ? err_record : src_data[REP_W*pick+:REP_W];
  wire [3:0] pick_words_raw = pick_data[11:8];
  wire [3:0] pick_words = ((pick_words_raw == 4'd0) || (pick_words_raw > 4'd8)) ? 4'd8 :
      pick_words_raw;
  wire take = pick_found && !flush;
  wire err_take = take && (pick == NSRC[SRC_W-1:0]);

  // record fifo, whole records only
  wire fifo_m_valid;
  wire [REC_W-1:0] fifo_m_data;
  wire [FIFO_LOG2:0] unused_fifo_count;
  wire push = take && fifo_s_ready;
  wire dropped = take && !fifo_s_ready;
  reg pop;

  fi_fifo #(
      .WIDTH     (REC_W),
      .DEPTH_LOG2(FIFO_LOG2)
  ) u_records (
      .aclk   (aclk),
      .aresetn(aresetn),
      .s_valid(push),
      .s_ready(fifo_s_ready),
      .s_data ({pick_words, pick_data}),
      .m_valid(fifo_m_valid),
      .m_ready(pop),
      .m_data (fifo_m_data),
      .count  (unused_fifo_count)
  );

  // word serializer
  reg [2:0] word_index_reg;
  reg out_valid_reg;
  reg [31:0] out_data_reg;
  reg out_last_reg;
  wire out_free = !out_valid_reg || m_meas_tready;
  wire [3:0] head_words = fifo_m_data[REP_W+:4];
  wire head_last = ({1'b0, word_index_reg} == (head_words - 4'd1));

  always @(*) begin
    pop = fifo_m_valid && out_free && head_last;
  end

  always @(posedge aclk) begin
    if (!aresetn) begin
      word_index_reg <= 3'd0;
      out_valid_reg  <= 1'b0;
      out_data_reg   <= 32'd0;
      out_last_reg   <= 1'b0;
    end else if (out_free) begin
      out_valid_reg <= fifo_m_valid;
      if (fifo_m_valid) begin
        out_data_reg   <= fifo_m_data[32*word_index_reg+:32];
        out_last_reg   <= head_last;
        word_index_reg <= head_last ? 3'd0 : (word_index_reg + 3'd1);
      end
    end
  end

  // error sources, drop counting and pointer
  reg [1:0] drop_count_reg;
  reg [1:0] err_lost;
  integer m;

  always @(*) begin
    err_lost = 2'd0;
    for (m = 0; m < NERR; m = m + 1) begin
      if (err_new[m] && err_pending_reg[m] && !(err_take && (err_index == m[2:0]))) begin
        err_lost = err_lost + 2'd1;
      end
    end
  end

  always @(posedge aclk) begin
    if (!aresetn) begin
      err_pending_reg <= {NERR{1'b0}};
      for (m = 0; m < NERR; m = m + 1) begin
        err_info_reg[m] <= 32'd0;
      end
      pointer_reg    <= {SRC_W{1'b0}};
      drop_count_reg <= 2'd0;
    end else begin
      if (err_take) begin
        err_pending_reg[err_index] <= 1'b0;
      end
      for (m = 0; m < NERR; m = m + 1) begin
        if (err_new[m] && (!err_pending_reg[m] || (err_take && (err_index == m[2:0])))) begin
          err_pending_reg[m] <= 1'b1;
          err_info_reg[m]    <= err_new_info[m];
        end
      end
      if (take) begin
        pointer_reg <= (pick == NSRC[SRC_W-1:0]) ? {SRC_W{1'b0}} : (pick + 1'b1);
      end
      drop_count_reg <= {1'b0, dropped} + ((err_lost != 2'd0) ? 2'd1 : 2'd0);
    end
  end

  // acquisition record capture
  reg cpml_capture_reg;
  reg [31:0] cpml_count_reg;
  reg [31:0] cpml_re_reg;
  reg [31:0] cpml_im_reg;
  reg [31:0] cpml_energy_reg;

  always @(posedge aclk) begin
    if (!aresetn) begin
      cpml_capture_reg <= 1'b0;
      cpml_count_reg   <= 32'd0;
      cpml_re_reg      <= 32'd0;
      cpml_im_reg      <= 32'd0;
      cpml_energy_reg  <= 32'd0;
    end else begin
      cpml_capture_reg <= 1'b0;
      if (take && (pick_data[7:0] == `FI_REC_CPML)) begin
        cpml_capture_reg <= 1'b1;
        cpml_count_reg   <= {16'd0, pick_data[31:16]};
        cpml_re_reg      <= pick_data[63:32];
        cpml_im_reg      <= pick_data[95:64];
        cpml_energy_reg  <= pick_data[127:96];
      end
    end
  end

  // a port's ready is its turn at the arbiter
  genvar g;
  generate
    for (g = 0; g < NSRC; g = g + 1) begin : g_ready
      assign src_ready[g] = take && (pick == g[SRC_W-1:0]);
    end
  endgenerate

  assign m_meas_tvalid = out_valid_reg && aresetn;
  assign m_meas_tdata = out_data_reg;
  assign m_meas_tlast = out_last_reg;
  assign drop_count = drop_count_reg;
  assign cpml_capture = cpml_capture_reg;
  assign cpml_count = cpml_count_reg;
  assign cpml_re = cpml_re_reg;
  assign cpml_im = cpml_im_reg;
  assign cpml_energy = cpml_energy_reg;

endmodule
