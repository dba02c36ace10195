`include "fi_defs.vh"

module fi_ssb_out (
    input  wire                        aclk,
    input  wire                        aresetn,
    input  wire                        flush,
    input  wire                        job_start,
    input  wire [       `FI_TAG_W-1:0] tag,
    input  wire [                 2:0] ssb_index,
    input  wire                        half_frame,
    input  wire                        hf_known,
    input  wire [                 9:0] nid,
    input  wire                        in_valid,
    input  wire [                15:0] in_re,
    input  wire [                15:0] in_im,
    input  wire [                15:0] in_sinr,
    output wire [                 5:0] fill,
    output wire                        last_done,
    output wire                        busy,
    output wire                        m_pbch_tvalid,
    input  wire                        m_pbch_tready,
    output wire [`FI_PBCH_TDATA_W-1:0] m_pbch_tdata,
    output wire [`FI_PBCH_TUSER_W-1:0] m_pbch_tuser,
    output wire                        m_pbch_tlast
);

  localparam IDX_W = 9;
  localparam BEAT_W = `FI_PBCH_TDATA_W + IDX_W;
  localparam DEPTH_LOG2 = 5;
  localparam [IDX_W-1:0] LAST_IDX = `FI_PBCH_NRE - 1;
  localparam [15:0] EXP_OUT = 16'hfff4;

  reg  [           IDX_W-1:0] idx_reg;
  reg                         out_valid_reg;
  reg  [`FI_PBCH_TDATA_W-1:0] out_tdata_reg;
  reg  [           IDX_W-1:0] out_idx_reg;
  reg                         out_abort_reg;
  reg                         open_reg;
  reg                         last_done_reg;

  /* verilator lint_off UNUSEDSIGNAL */  // credits keep room, the bound checker watches it
  wire                        fifo_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  wire                        fifo_valid;
  wire                        fifo_ready;
  wire [          BEAT_W-1:0] fifo_data;
  wire [        DEPTH_LOG2:0] fifo_count;
  wire                        accept;
  wire                        out_last;
  wire                        open_next;
  wire                        load;

  always @(posedge aclk) begin
    if (!aresetn || flush || job_start) begin
      idx_reg <= {IDX_W{1'b0}};
    end else if (in_valid) begin
      idx_reg <= idx_reg + 1'b1;
    end
  end

  fi_fifo #(
      .WIDTH     (BEAT_W),
      .DEPTH_LOG2(DEPTH_LOG2)
  ) u_fifo (
      .aclk   (aclk),
      .aresetn(aresetn && !flush),
      .s_valid(in_valid),
      .s_ready(fifo_in_ready),
      .s_data ({idx_reg, EXP_OUT, in_sinr, in_im, in_re}),
      .m_valid(fifo_valid),
      .m_ready(fifo_ready),
      .m_data (fifo_data),
      .count  (fifo_count)
  );

  assign accept     = m_pbch_tvalid && m_pbch_tready;
  assign out_last   = !out_abort_reg && (out_idx_reg == LAST_IDX);
  assign open_next  = accept ? !(out_last || out_abort_reg) : open_reg;
  assign load       = !out_valid_reg || accept;
  assign fifo_ready = load && !flush;

  // a flush lets the offered beat finish, then closes an open packet
  always @(posedge aclk) begin
    if (!aresetn) begin
      out_valid_reg <= 1'b0;
      out_abort_reg <= 1'b0;
      open_reg      <= 1'b0;
      last_done_reg <= 1'b0;
    end else begin
      open_reg      <= open_next;
      last_done_reg <= accept && out_last;
      if (load) begin
        if (flush) begin
          out_valid_reg <= open_next && !(accept && out_abort_reg);
          out_abort_reg <= 1'b1;
        end else begin
          out_valid_reg <= fifo_valid;
          out_abort_reg <= 1'b0;
        end
      end
    end
  end

  always @(posedge aclk) begin
    if (load) begin
      if (flush) begin
        out_tdata_reg <= {`FI_PBCH_TDATA_W{1'b0}};
        out_idx_reg   <= {IDX_W{1'b0}};
      end else begin
        out_tdata_reg <= fifo_data[`FI_PBCH_TDATA_W-1:0];
        out_idx_reg   <= fifo_data[BEAT_W-1-:IDX_W];
      end
    end
  end

  reg [`FI_PBCH_TUSER_W-1:0] tuser;

  always @(*) begin
    tuser = {`FI_PBCH_TUSER_W{1'b0}};
    tuser[`FI_PBU_TAG_LSB+:`FI_TAG_W] = tag;
    if (out_abort_reg) begin
      tuser[`FI_PBU_ABORT_LSB] = 1'b1;
    end else begin
      tuser[`FI_PBU_IDX_LSB+:IDX_W] = out_idx_reg;
      tuser[`FI_PBU_SSBIDX_LSB+:3] = ssb_index;
      tuser[`FI_PBU_HF_LSB] = half_frame;
      tuser[`FI_PBU_HFKNOWN_LSB] = hf_known;
      tuser[`FI_PBU_NID_LSB+:10] = nid;
    end
  end

  assign fill          = fifo_count;
  assign last_done     = last_done_reg;
  assign busy          = out_valid_reg || fifo_valid || open_reg;
  assign m_pbch_tvalid = out_valid_reg && aresetn;
  assign m_pbch_tdata  = out_tdata_reg;
  assign m_pbch_tuser  = tuser;
  assign m_pbch_tlast  = out_valid_reg && (out_last || out_abort_reg);

endmodule
