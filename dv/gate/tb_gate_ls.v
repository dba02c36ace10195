`timescale 1ns / 10ps
`include "fi_defs.vh"
`include "fi_chest_defs.vh"
`include "fi_gate_idle.vh"

module tb_gate_ls;

  localparam UNIT = "fi_ls";

  reg aclk;
  reg aresetn;
  reg flush;
  reg wi_valid;
  reg [`FI_LSWI_W-1:0] wi;
  reg rd_ready;
  reg rd_rvalid;
  reg [`FI_PAGE_WORD_W-1:0] rd_rdata;
  reg [`FI_NPAGE*`FI_HDR_W-1:0] page_hdr;
  reg pil_setup_ready;
  reg pil_valid;
  reg [`FI_PIL_W-1:0] pil_data;
  reg comb_ready;
  reg row_valid;
  reg [`FI_SC_W-1:0] row_sc;
  reg [`FI_NLINK*`FI_CPLX_W-1:0] row_h;
  reg row_last;
  reg [`FI_RSCALE_W-1:0] row_rscale;
  reg place_valid;
  reg [`FI_EPOCH_W-1:0] place_epoch;
  reg rep_ready;

  wire wi_ready;
  wire done_valid;
  wire [`FI_TAG_W-1:0] done_tag;
  wire [`FI_ENTRY_W-1:0] done_entry;
  wire rd_valid;
  wire [`FI_PAGE_W-1:0] rd_page;
  wire [`FI_SC_W-1:0] rd_addr;
  wire pil_setup_valid;
  wire [3*`FI_CINIT_W-1:0] pil_setup_cinit;
  wire [15:0] pil_setup_start;
  wire [15:0] pil_setup_pattern;
  wire [23:0] pil_setup_ports;
  wire [`FI_SC_W-1:0] pil_setup_nsc;
  wire pil_ready;
  wire comb_valid;
  wire [`FI_NLINK*`FI_CPLX_W-1:0] comb_data;
  wire comb_first;
  wire [31:0] comb_ctrl;
  wire row_ready;
  wire cov_valid;
  wire [`FI_ENTRY_W-1:0] cov_entry;
  wire [7:0] cov_bundle;
  wire [`FI_COV_REC_W-1:0] cov_rec;
  wire pil_cfo_valid;
  wire [15:0] pil_cfo;
  wire fpt_valid;
  wire [15:0] fpt_timing;
  wire [`FI_SYM_W-1:0] pil_sym;
  wire [`FI_SLOT_W-1:0] pil_slot;
  wire [`FI_SYM_W-1:0] pil_first;
  wire [`FI_EPOCH_W-1:0] pil_epoch;
  wire rep_valid;
  wire [`FI_REP_W-1:0] rep_data;

  fi_ls dut (
      .aclk(aclk),
      .aresetn(aresetn),
      .flush(flush),
      .wi_valid(wi_valid),
      .wi_ready(wi_ready),
      .wi(wi),
      .done_valid(done_valid),
      .done_tag(done_tag),
      .done_entry(done_entry),
      .rd_valid(rd_valid),
      .rd_ready(rd_ready),
      .rd_page(rd_page),
      .rd_addr(rd_addr),
      .rd_rvalid(rd_rvalid),
      .rd_rdata(rd_rdata),
      .page_hdr(page_hdr),
      .pil_setup_valid(pil_setup_valid),
      .pil_setup_ready(pil_setup_ready),
      .pil_setup_cinit(pil_setup_cinit),
      .pil_setup_start(pil_setup_start),
      .pil_setup_pattern(pil_setup_pattern),
      .pil_setup_ports(pil_setup_ports),
      .pil_setup_nsc(pil_setup_nsc),
      .pil_valid(pil_valid),
      .pil_ready(pil_ready),
      .pil_data(pil_data),
      .comb_valid(comb_valid),
      .comb_ready(comb_ready),
      .comb_data(comb_data),
      .comb_first(comb_first),
      .comb_ctrl(comb_ctrl),
      .row_valid(row_valid),
      .row_ready(row_ready),
      .row_sc(row_sc),
      .row_h(row_h),
      .row_last(row_last),
      .row_rscale(row_rscale),
      .cov_valid(cov_valid),
      .cov_entry(cov_entry),
      .cov_bundle(cov_bundle),
      .cov_rec(cov_rec),
      .pil_cfo_valid(pil_cfo_valid),
      .pil_cfo(pil_cfo),
      .fpt_valid(fpt_valid),
      .fpt_timing(fpt_timing),
      .pil_sym(pil_sym),
      .pil_slot(pil_slot),
      .pil_first(pil_first),
      .pil_epoch(pil_epoch),
      .place_valid(place_valid),
      .place_epoch(place_epoch),
      .rep_valid(rep_valid),
      .rep_ready(rep_ready),
      .rep_data(rep_data)
  );

  // comb_first and comb_ctrl are fields of the comb beat and are read only with comb_valid
  wire [10:0] watched = {
    `include "tb_gate_ls.ports"
  };

  // no port of fi_ls leaves the block
  wire low_in_reset = 1'b0;

  task show_outputs;
    begin
      $display("  wi_ready=%b done_valid=%b rd_valid=%b pil_setup_valid=%b pil_ready=%b", wi_ready,
               done_valid, rd_valid, pil_setup_valid, pil_ready);
      $display(
          "  comb_valid=%b row_ready=%b cov_valid=%b pil_cfo_valid=%b fpt_valid=%b rep_valid=%b",
          comb_valid, row_ready, cov_valid, pil_cfo_valid, fpt_valid, rep_valid);
    end
  endtask

  `include "fi_gate_run.vh"

  initial begin
    flush = 1'b0;
    `FI_GATE_PAGE_READER_IDLE
    pil_setup_ready = 1'b1;
    pil_valid = 1'b0;
    pil_data = 'bx;
    comb_ready = 1'b1;
    row_valid = 1'b0;
    row_sc = 'bx;
    row_h = 'bx;
    row_last = 1'bx;
    row_rscale = 'bx;
    place_valid = 1'b0;
    place_epoch = 'bx;
    rep_ready = 1'b1;

    reset_and_check;
  end

endmodule
