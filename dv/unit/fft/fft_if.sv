`timescale 1ns / 1ps
`include "fi_defs.vh"

interface fft_if (
    input logic aclk
);
  logic                                   aresetn;
  logic                                   flush;
  logic                                   sv_valid;
  logic [                  `FI_VEC_W-1:0] sv_data;
  logic [                  `FI_IDX_W-1:0] sv_index;
  logic                                   tl_valid;
  logic [                   `FI_TL_W-1:0] tl_event;
  logic                                   clip_valid;
  logic [                            3:0] clip_flags;
  logic [                  `FI_SYM_W-1:0] clip_sym;
  logic [                 `FI_SLOT_W-1:0] clip_slot;
  logic [                  `FI_NPAGE-1:0] page_free;
  logic                                   page_start_valid;
  logic [                 `FI_PAGE_W-1:0] page_start_page;
  logic [                 `FI_SLOT_W-1:0] page_start_slot;
  logic [                  `FI_SYM_W-1:0] page_start_sym;
  logic [                `FI_EPOCH_W-1:0] page_start_epoch;
  logic                                   page_written_valid;
  logic [                 `FI_PAGE_W-1:0] page_written_page;
  logic                                   page_drop_valid;
  logic [                 `FI_SLOT_W-1:0] page_drop_slot;
  logic [                  `FI_SYM_W-1:0] page_drop_sym;
  logic [                `FI_EPOCH_W-1:0] page_drop_epoch;
  logic                                   events_room;
  logic [        `FI_NPAGE*`FI_HDR_W-1:0] page_hdr;
  logic [                `FI_NREADER-1:0] rd_valid;
  logic [                `FI_NREADER-1:0] rd_ready;
  logic [     `FI_NREADER*`FI_PAGE_W-1:0] rd_page;
  logic [       `FI_NREADER*`FI_SC_W-1:0] rd_addr;
  logic [                `FI_NREADER-1:0] rd_rvalid;
  logic [`FI_NREADER*`FI_PAGE_WORD_W-1:0] rd_rdata;
endinterface
