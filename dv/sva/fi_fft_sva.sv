`include "fi_defs.vh"

module fi_fft_sva (
    input logic                              aclk,
    input logic                              aresetn,
    input logic                              flush,
    input logic                              sv_valid,
    input logic [             `FI_IDX_W-1:0] sv_index,
    input logic                              tl_valid,
    input logic [              `FI_TL_W-1:0] tl_event,
    input logic [             `FI_NPAGE-1:0] page_free,
    input logic [             `FI_NPAGE-1:0] busy,
    input logic                              page_start_valid,
    input logic [            `FI_PAGE_W-1:0] page_start_page,
    input logic                              page_written_valid,
    input logic [            `FI_PAGE_W-1:0] page_written_page,
    input logic                              page_drop_valid,
    input logic [   `FI_NPAGE*`FI_HDR_W-1:0] page_hdr,
    input logic [           `FI_NREADER-1:0] rd_valid,
    input logic [           `FI_NREADER-1:0] rd_ready,
    input logic [`FI_NREADER*`FI_PAGE_W-1:0] rd_page,
    input logic [           `FI_NREADER-1:0] rd_rvalid
);

  localparam int NPAGE = `FI_NPAGE;
  localparam int NREADER = `FI_NREADER;
  localparam int PAGE_W = `FI_PAGE_W;

  logic live;
  logic [NPAGE-1:0] header_valid;
  logic [NPAGE-1:0] free_prev;
  logic [NPAGE-1:0] busy_prev;

  always_ff @(posedge aclk) begin
    live      <= aresetn && !flush;
    free_prev <= page_free;
    busy_prev <= busy;
  end

  always_comb begin
    for (int p = 0; p < NPAGE; p++) header_valid[p] = page_hdr[p*`FI_HDR_W+`FI_HDR_VALID_LSB];
  end

  // quiet in reset and flush
  a_reset_quiet :
  assert property (@(posedge aclk) (!aresetn || flush) |=>
      !page_start_valid && !page_written_valid && !page_drop_valid && (rd_rvalid == '0))
  else $error("fi_fft: event during reset or flush");

  a_closed :
  assert property (@(posedge aclk) (!aresetn || flush) |-> rd_ready == '0)
  else $error("fi_fft: read accepted during reset or flush");

  a_flush_clears :
  assert property (@(posedge aclk) disable iff (!aresetn) flush |=> header_valid == '0)
  else $error("fi_fft: header valid after flush");

  a_known :
  assert property (@(posedge aclk) disable iff (!aresetn) !$isunknown(
      {page_start_valid, page_written_valid, page_drop_valid, rd_ready, rd_rvalid}
  ))
  else $error("fi_fft: unknown event or handshake");

  // page events
  a_start_or_drop :
  assert property (@(posedge aclk) disable iff (!aresetn || flush) !(page_start_valid && page_drop_valid))
  else $error("fi_fft: start and drop together");

  a_claim_free :
  assert property (@(posedge aclk) disable iff (!aresetn || flush || !live)
      page_start_valid |-> free_prev[page_start_page] && !busy_prev[page_start_page])
  else $error("fi_fft: page %0d claimed while not free", page_start_page);

  logic [NPAGE-1:0] header_valid_prev;

  always_ff @(posedge aclk) header_valid_prev <= header_valid;

  // the first cycle in which the header shows the page valid
  a_written_claimed :
  assert property (@(posedge aclk) disable iff (!aresetn || flush || !live)
      page_written_valid |-> !busy[page_written_page] && header_valid[page_written_page] &&
          !header_valid_prev[page_written_page])
  else $error("fi_fft: page %0d written without a claim", page_written_page);

  a_written_each :
  assert property (@(posedge aclk) disable iff (!aresetn || flush || !live)
      (header_valid & ~header_valid_prev) != '0 |-> page_written_valid &&
          header_valid[page_written_page] && !header_valid_prev[page_written_page])
  else $error("fi_fft: a page became valid without page_written_valid");

  // Last vector of every symbol with a page, s + cp + N - 1 in 32 bits from the announced events,
  // which leave the queue in order with a page start or a page drop.
  localparam int IDX_W = `FI_IDX_W;
  // the header keeps the low 14 bits of the last index and compares them by sign
  localparam longint REACH = 1 << 13;

  logic [IDX_W-1:0] ends[$];
  logic [IDX_W-1:0] page_end[NPAGE];
  logic [NPAGE-1:0] waiting;
  logic [NPAGE-1:0] reached_1;
  logic [NPAGE-1:0] reached_2;
  logic [NPAGE-1:0] final_flags;
  logic [NPAGE-1:0] reached_now;
  longint distance[NPAGE];

  function automatic logic [IDX_W-1:0] last_index(logic [`FI_TL_W-1:0] event_word);
    logic [IDX_W-1:0] start = event_word[`FI_TL_START_LSB+:IDX_W];
    logic [IDX_W-1:0] cp = IDX_W'(event_word[`FI_TL_CP_LSB+:`FI_CP_W]);
    logic [IDX_W-1:0] size = IDX_W'(1) << event_word[`FI_TL_LOG2_LSB+:`FI_FFT_LOG2_W];
    return start + cp + size - IDX_W'(1);
  endfunction

  always_comb begin
    for (int p = 0; p < NPAGE; p++) begin
      distance[p] = longint'($signed(sv_index - page_end[p]));
      reached_now[p] = sv_valid && waiting[p] && (distance[p] >= 0);
    end
  end

  always_ff @(posedge aclk) begin
    if (!aresetn || flush) begin
      ends.delete();
      waiting     <= '0;
      reached_1   <= '0;
      reached_2   <= '0;
      final_flags <= '0;
    end else begin
      if ((page_start_valid || page_drop_valid) && ends.size() > 0) begin
        if (page_start_valid) page_end[page_start_page] <= ends[0];
        void'(ends.pop_front());
      end
      if (tl_valid) ends.push_back(last_index(tl_event));
      reached_1   <= reached_now;
      reached_2   <= reached_1;
      final_flags <= final_flags | reached_2;
      for (int p = 0; p < NPAGE; p++) begin
        if (page_start_valid && (int'(page_start_page) == p)) begin
          waiting[p]     <= 1'b1;
          final_flags[p] <= 1'b0;
        end else if (reached_now[p]) begin
          waiting[p] <= 1'b0;
        end
      end
    end
  end

  for (genvar p = 0; p < NPAGE; p++) begin : g_page
    // the clip report of the last vector comes two cycles after it and is in the header a cycle later
    a_valid_final :
    assert property (@(posedge aclk) disable iff (!aresetn || flush || !live)
        header_valid[p] && !header_valid_prev[p] |-> final_flags[p])
    else $error("fi_fft: page %0d valid before the clip flags of its last vector", p);

    a_end_reach :
    assert property (@(posedge aclk) disable iff (!aresetn || flush)
        sv_valid && waiting[p] |-> (distance[p] >= -REACH) && (distance[p] < REACH))
    else $error("fi_fft: sv_index %0d is %0d from the end of page %0d", sv_index, distance[p], p);
  end

  // readers
  for (genvar r = 0; r < NREADER; r++) begin : g_reader
    logic [PAGE_W-1:0] page;

    assign page = rd_page[r*PAGE_W+:PAGE_W];

    // fi_ctrl never lets a reader at a page the unit is writing
    a_writer_alone :
    assert property (@(posedge aclk) disable iff (!aresetn || flush)
        rd_valid[r] |-> (int'(page) < NPAGE) && !busy[page])
    else $error("fi_fft: reader %0d asks for page %0d while it is written", r, page);

    a_return :
    assert property (@(posedge aclk) disable iff (!aresetn || flush)
        rd_valid[r] && rd_ready[r] |-> ##2 rd_rvalid[r])
    else $error("fi_fft: reader %0d word missing", r);

    a_no_spurious :
    assert property (@(posedge aclk) disable iff (!aresetn || flush || !live)
        rd_rvalid[r] |-> $past(
        rd_valid[r] && rd_ready[r], 2
    ))
    else $error("fi_fft: reader %0d word without a request", r);
  end

endmodule

bind fi_fft fi_fft_sva u_fi_fft_sva (
    .aclk              (aclk),
    .aresetn           (aresetn),
    .flush             (flush),
    .sv_valid          (sv_valid),
    .sv_index          (sv_index),
    .tl_valid          (tl_valid),
    .tl_event          (tl_event),
    .page_free         (page_free),
    .busy              (busy),
    .page_start_valid  (page_start_valid),
    .page_start_page   (page_start_page),
    .page_written_valid(page_written_valid),
    .page_written_page (page_written_page),
    .page_drop_valid   (page_drop_valid),
    .page_hdr          (page_hdr),
    .rd_valid          (rd_valid),
    .rd_ready          (rd_ready),
    .rd_page           (rd_page),
    .rd_rvalid         (rd_rvalid)
);
