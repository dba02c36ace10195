`include "fi_defs.vh"
`include "fi_fft_defs.vh"

module fi_fft (
    input wire aclk,
    input wire aresetn,
    input wire flush,
    input wire sv_valid,
    input wire [`FI_VEC_W-1:0] sv_data,
    input wire [`FI_IDX_W-1:0] sv_index,
    input wire tl_valid,
    input wire [`FI_TL_W-1:0] tl_event,
    input wire clip_valid,
    input wire [3:0] clip_flags,
    input wire [`FI_SYM_W-1:0] clip_sym,
    input wire [`FI_SLOT_W-1:0] clip_slot,
    input wire [`FI_NPAGE-1:0] page_free,
    output wire page_start_valid,
    output wire [`FI_PAGE_W-1:0] page_start_page,
    output wire [`FI_SLOT_W-1:0] page_start_slot,
    output wire [`FI_SYM_W-1:0] page_start_sym,
    output wire [`FI_EPOCH_W-1:0] page_start_epoch,
    output wire page_written_valid,
    output wire [`FI_PAGE_W-1:0] page_written_page,
    output wire page_drop_valid,
    output wire [`FI_SLOT_W-1:0] page_drop_slot,
    output wire [`FI_SYM_W-1:0] page_drop_sym,
    output wire [`FI_EPOCH_W-1:0] page_drop_epoch,
    output wire events_room,
    output wire [`FI_NPAGE*`FI_HDR_W-1:0] page_hdr,
    input wire ssb_rd_valid,
    output wire ssb_rd_ready,
    input wire [`FI_PAGE_W-1:0] ssb_rd_page,
    input wire [`FI_SC_W-1:0] ssb_rd_addr,
    output wire ssb_rd_rvalid,
    output wire [`FI_PAGE_WORD_W-1:0] ssb_rd_rdata,
    input wire ls_rd_valid,
    output wire ls_rd_ready,
    input wire [`FI_PAGE_W-1:0] ls_rd_page,
    input wire [`FI_SC_W-1:0] ls_rd_addr,
    output wire ls_rd_rvalid,
    output wire [`FI_PAGE_WORD_W-1:0] ls_rd_rdata,
    input wire eq_rd_valid,
    output wire eq_rd_ready,
    input wire [`FI_PAGE_W-1:0] eq_rd_page,
    input wire [`FI_SC_W-1:0] eq_rd_addr,
    output wire eq_rd_rvalid,
    output wire [`FI_PAGE_WORD_W-1:0] eq_rd_rdata
);

  localparam NREADER = `FI_NREADER;
  localparam PAGE_W = `FI_PAGE_W;
  localparam SC_W = `FI_SC_W;
  localparam WORD_W = `FI_PAGE_WORD_W;
  localparam Y_W = `FI_FFT_Y_W;
  localparam IDLE_CYCLES = 96;

  // window capture and page claims
  wire [        `FI_NPAGE-1:0] busy;
  wire                         claim_valid;
  wire [           PAGE_W-1:0] claim_page;
  wire [       `FI_SLOT_W-1:0] claim_slot;
  wire [        `FI_SYM_W-1:0] claim_sym;
  wire                         claim_scs;
  wire [   `FI_FFT_LOG2_W-1:0] claim_log2;
  wire [   `FI_HDR_TREF_W-1:0] claim_tref;
  wire [      `FI_EPOCH_W-1:0] claim_epoch;
  wire [    `FI_FFT_END_W-1:0] claim_end;
  wire                         sample_valid;
  wire [    `FI_FFT_END_W-1:0] sample_index;
  wire                         window_valid;
  wire [        `FI_VEC_W-1:0] window_data;
  wire                         frame_valid;
  wire [   `FI_FFT_DESC_W-1:0] frame_desc;
  wire                         scale_valid;
  wire [4*`FI_FFT_SCALE_W-1:0] scale_data;
  wire                         written_valid;
  wire [           PAGE_W-1:0] written_page;
  wire [      4*`FI_EXP_W-1:0] written_exps;

  fi_fft_capture u_capture (
      .aclk         (aclk),
      .aresetn      (aresetn),
      .flush        (flush),
      .sv_valid     (sv_valid),
      .sv_data      (sv_data),
      .sv_index     (sv_index),
      .tl_valid     (tl_valid),
      .tl_event     (tl_event),
      .page_free    (page_free),
      .written_valid(written_valid),
      .written_page (written_page),
      .busy         (busy),
      .claim_valid  (claim_valid),
      .claim_page   (claim_page),
      .claim_slot   (claim_slot),
      .claim_sym    (claim_sym),
      .claim_scs    (claim_scs),
      .claim_log2   (claim_log2),
      .claim_tref   (claim_tref),
      .claim_epoch  (claim_epoch),
      .claim_end    (claim_end),
      .drop_valid   (page_drop_valid),
      .drop_slot    (page_drop_slot),
      .drop_sym     (page_drop_sym),
      .drop_epoch   (page_drop_epoch),
      .events_room  (events_room),
      .sample_valid (sample_valid),
      .sample_index (sample_index),
      .wr_valid     (window_valid),
      .wr_data      (window_data),
      .frame_valid  (frame_valid),
      .frame_desc   (frame_desc),
      .scale_valid  (scale_valid),
      .scale_data   (scale_data)
  );

  assign page_start_valid = claim_valid;
  assign page_start_page  = claim_page;
  assign page_start_slot  = claim_slot;
  assign page_start_sym   = claim_sym;
  assign page_start_epoch = claim_epoch;

  // input buffer and transform bursts
  wire                      sdf_restart;
  wire [`FI_FFT_LOG2_W-1:0] sdf_log2;
  wire                      sdf_in_valid;
  wire                      sdf_in_tag;
  wire [     `FI_VEC_W-1:0] sdf_in_data;
  wire                      desc_valid;
  wire [`FI_FFT_DESC_W-1:0] desc_data;

  fi_fft_inbuf #(
      .IDLE_CYCLES(IDLE_CYCLES)
  ) u_inbuf (
      .aclk       (aclk),
      .aresetn    (aresetn),
      .flush      (flush),
      .wr_valid   (window_valid),
      .wr_data    (window_data),
      .frame_valid(frame_valid),
      .frame_desc (frame_desc),
      .sdf_restart(sdf_restart),
      .sdf_log2   (sdf_log2),
      .sdf_valid  (sdf_in_valid),
      .sdf_tag    (sdf_in_tag),
      .sdf_data   (sdf_in_data),
      .desc_valid (desc_valid),
      .desc_data  (desc_data)
  );

  // four antenna pipelines
  wire             sdf_out_valid;
  wire             sdf_out_tag;
  wire [8*Y_W-1:0] sdf_out_data;

  fi_fft_sdf u_sdf (
      .aclk     (aclk),
      .aresetn  (aresetn),
      .flush    (flush),
      .restart  (sdf_restart),
      .log2     (sdf_log2),
      .in_valid (sdf_in_valid),
      .in_tag   (sdf_in_tag),
      .in_data  (sdf_in_data),
      .out_valid(sdf_out_valid),
      .out_tag  (sdf_out_tag),
      .out_data (sdf_out_data)
  );

  // scaling, rotation and page write
  wire              wr_en;
  wire [PAGE_W-1:0] wr_page;
  wire [  SC_W-1:0] wr_addr;
  wire [WORD_W-1:0] wr_data;

  fi_fft_output u_output (
      .aclk         (aclk),
      .aresetn      (aresetn),
      .flush        (flush),
      .in_valid     (sdf_out_valid),
      .in_tag       (sdf_out_tag),
      .in_data      (sdf_out_data),
      .desc_valid   (desc_valid),
      .desc_data    (desc_data),
      .scale_valid  (scale_valid),
      .scale_data   (scale_data),
      .wr_en        (wr_en),
      .wr_page      (wr_page),
      .wr_addr      (wr_addr),
      .wr_data      (wr_data),
      .written_valid(written_valid),
      .written_page (written_page),
      .written_exps (written_exps)
  );

  // page ring and read ports, readers in the order ssb, ls, eq
  wire [       NREADER-1:0] rd_valid;
  wire [       NREADER-1:0] rd_ready;
  wire [NREADER*PAGE_W-1:0] rd_page;
  wire [  NREADER*SC_W-1:0] rd_addr;
  wire [       NREADER-1:0] rd_rvalid;
  wire [NREADER*WORD_W-1:0] rd_rdata;

  assign rd_valid = {eq_rd_valid, ls_rd_valid, ssb_rd_valid};
  assign rd_page  = {eq_rd_page, ls_rd_page, ssb_rd_page};
  assign rd_addr  = {eq_rd_addr, ls_rd_addr, ssb_rd_addr};

  fi_fft_ring u_ring (
      .aclk     (aclk),
      .aresetn  (aresetn),
      .flush    (flush),
      .busy     (busy),
      .wr_en    (wr_en),
      .wr_page  (wr_page),
      .wr_addr  (wr_addr),
      .wr_data  (wr_data),
      .rd_valid (rd_valid),
      .rd_ready (rd_ready),
      .rd_page  (rd_page),
      .rd_addr  (rd_addr),
      .rd_rvalid(rd_rvalid),
      .rd_rdata (rd_rdata)
  );

  assign ssb_rd_ready  = rd_ready[`FI_RD_SSB];
  assign ls_rd_ready   = rd_ready[`FI_RD_LS];
  assign eq_rd_ready   = rd_ready[`FI_RD_EQ];
  assign ssb_rd_rvalid = rd_rvalid[`FI_RD_SSB];
  assign ls_rd_rvalid  = rd_rvalid[`FI_RD_LS];
  assign eq_rd_rvalid  = rd_rvalid[`FI_RD_EQ];
  assign ssb_rd_rdata  = rd_rdata[`FI_RD_SSB*WORD_W+:WORD_W];
  assign ls_rd_rdata   = rd_rdata[`FI_RD_LS*WORD_W+:WORD_W];
  assign eq_rd_rdata   = rd_rdata[`FI_RD_EQ*WORD_W+:WORD_W];

  // headers
  wire              complete_valid;
  wire [PAGE_W-1:0] complete_page;

  fi_fft_hdr u_hdr (
      .aclk          (aclk),
      .aresetn       (aresetn),
      .flush         (flush),
      .busy          (busy),
      .claim_valid   (claim_valid),
      .claim_page    (claim_page),
      .claim_slot    (claim_slot),
      .claim_sym     (claim_sym),
      .claim_scs     (claim_scs),
      .claim_log2    (claim_log2),
      .claim_tref    (claim_tref),
      .claim_epoch   (claim_epoch),
      .claim_end     (claim_end),
      .sample_valid  (sample_valid),
      .sample_index  (sample_index),
      .clip_valid    (clip_valid),
      .clip_flags    (clip_flags),
      .clip_sym      (clip_sym),
      .clip_slot     (clip_slot),
      .written_valid (written_valid),
      .written_page  (written_page),
      .written_exps  (written_exps),
      .complete_valid(complete_valid),
      .complete_page (complete_page),
      .page_hdr      (page_hdr)
  );

  // the event follows the header update, so the header is final when it pulses
  reg              page_written_valid_reg;
  reg [PAGE_W-1:0] page_written_page_reg;

  always @(posedge aclk) begin
    if (!aresetn || flush) begin
      page_written_valid_reg <= 1'b0;
    end else begin
      page_written_valid_reg <= complete_valid;
    end
  end

  always @(posedge aclk) begin
    if (complete_valid) begin
      page_written_page_reg <= complete_page;
    end
  end

  assign page_written_valid = page_written_valid_reg;
  assign page_written_page  = page_written_page_reg;

endmodule
