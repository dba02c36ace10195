`timescale 1ns / 10ps
`include "fi_defs.vh"
`include "fi_gate_idle.vh"

module tb_gate_fft;

  localparam UNIT = "fi_fft";

  reg aclk;
  reg aresetn;
  reg flush;
  reg sv_valid;
  reg [`FI_VEC_W-1:0] sv_data;
  reg [`FI_IDX_W-1:0] sv_index;
  reg tl_valid;
  reg [`FI_TL_W-1:0] tl_event;
  reg clip_valid;
  reg [3:0] clip_flags;
  reg [`FI_SYM_W-1:0] clip_sym;
  reg [`FI_SLOT_W-1:0] clip_slot;
  reg [`FI_NPAGE-1:0] page_free;
  reg ssb_rd_valid;
  reg [`FI_PAGE_W-1:0] ssb_rd_page;
  reg [`FI_SC_W-1:0] ssb_rd_addr;
  reg ls_rd_valid;
  reg [`FI_PAGE_W-1:0] ls_rd_page;
  reg [`FI_SC_W-1:0] ls_rd_addr;
  reg eq_rd_valid;
  reg [`FI_PAGE_W-1:0] eq_rd_page;
  reg [`FI_SC_W-1:0] eq_rd_addr;

  wire page_start_valid;
  wire [`FI_PAGE_W-1:0] page_start_page;
  wire [`FI_SLOT_W-1:0] page_start_slot;
  wire [`FI_SYM_W-1:0] page_start_sym;
  wire [`FI_EPOCH_W-1:0] page_start_epoch;
  wire page_written_valid;
  wire [`FI_PAGE_W-1:0] page_written_page;
  wire page_drop_valid;
  wire [`FI_SLOT_W-1:0] page_drop_slot;
  wire [`FI_SYM_W-1:0] page_drop_sym;
  wire [`FI_EPOCH_W-1:0] page_drop_epoch;
  wire events_room;
  wire [`FI_NPAGE*`FI_HDR_W-1:0] page_hdr;
  wire ssb_rd_ready;
  wire ssb_rd_rvalid;
  wire [`FI_PAGE_WORD_W-1:0] ssb_rd_rdata;
  wire ls_rd_ready;
  wire ls_rd_rvalid;
  wire [`FI_PAGE_WORD_W-1:0] ls_rd_rdata;
  wire eq_rd_ready;
  wire eq_rd_rvalid;
  wire [`FI_PAGE_WORD_W-1:0] eq_rd_rdata;

  fi_fft dut (
      .aclk(aclk),
      .aresetn(aresetn),
      .flush(flush),
      .sv_valid(sv_valid),
      .sv_data(sv_data),
      .sv_index(sv_index),
      .tl_valid(tl_valid),
      .tl_event(tl_event),
      .clip_valid(clip_valid),
      .clip_flags(clip_flags),
      .clip_sym(clip_sym),
      .clip_slot(clip_slot),
      .page_free(page_free),
      .page_start_valid(page_start_valid),
      .page_start_page(page_start_page),
      .page_start_slot(page_start_slot),
      .page_start_sym(page_start_sym),
      .page_start_epoch(page_start_epoch),
      .page_written_valid(page_written_valid),
      .page_written_page(page_written_page),
      .page_drop_valid(page_drop_valid),
      .page_drop_slot(page_drop_slot),
      .page_drop_sym(page_drop_sym),
      .page_drop_epoch(page_drop_epoch),
      .events_room(events_room),
      .page_hdr(page_hdr),
      .ssb_rd_valid(ssb_rd_valid),
      .ssb_rd_ready(ssb_rd_ready),
      .ssb_rd_page(ssb_rd_page),
      .ssb_rd_addr(ssb_rd_addr),
      .ssb_rd_rvalid(ssb_rd_rvalid),
      .ssb_rd_rdata(ssb_rd_rdata),
      .ls_rd_valid(ls_rd_valid),
      .ls_rd_ready(ls_rd_ready),
      .ls_rd_page(ls_rd_page),
      .ls_rd_addr(ls_rd_addr),
      .ls_rd_rvalid(ls_rd_rvalid),
      .ls_rd_rdata(ls_rd_rdata),
      .eq_rd_valid(eq_rd_valid),
      .eq_rd_ready(eq_rd_ready),
      .eq_rd_page(eq_rd_page),
      .eq_rd_addr(eq_rd_addr),
      .eq_rd_rvalid(eq_rd_rvalid),
      .eq_rd_rdata(eq_rd_rdata)
  );

  wire [9:0] watched = {
    `include "tb_gate_fft.ports"
  };

  // no port of fi_fft leaves the block
  wire low_in_reset = 1'b0;

  task show_outputs;
    begin
      $display("  page_start_valid=%b page_written_valid=%b page_drop_valid=%b events_room=%b",
               page_start_valid, page_written_valid, page_drop_valid, events_room);
      $display("  rd_ready ssb=%b ls=%b eq=%b rd_rvalid ssb=%b ls=%b eq=%b", ssb_rd_ready,
               ls_rd_ready, eq_rd_ready, ssb_rd_rvalid, ls_rd_rvalid, eq_rd_rvalid);
    end
  endtask

  `include "fi_gate_run.vh"

  initial begin
    // every page free, as fi_ctrl leaves them after reset
    flush = 1'b0;
    `FI_GATE_SV_IDLE
    `FI_GATE_TL_IDLE
    clip_valid = 1'b0;
    clip_flags = 'bx;
    clip_sym = 'bx;
    clip_slot = 'bx;
    page_free = {`FI_NPAGE{1'b1}};
    ssb_rd_valid = 1'b0;
    ssb_rd_page = 'bx;
    ssb_rd_addr = 'bx;
    ls_rd_valid = 1'b0;
    ls_rd_page = 'bx;
    ls_rd_addr = 'bx;
    eq_rd_valid = 1'b0;
    eq_rd_page = 'bx;
    eq_rd_addr = 'bx;

    reset_and_check;
  end

endmodule
