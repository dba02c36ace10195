`include "fi_defs.vh"
`include "fi_fft_defs.vh"

module fi_fft_hdr (
    input  wire                           aclk,
    input  wire                           aresetn,
    input  wire                           flush,
    input  wire [          `FI_NPAGE-1:0] busy,
    input  wire                           claim_valid,
    input  wire [         `FI_PAGE_W-1:0] claim_page,
    input  wire [         `FI_SLOT_W-1:0] claim_slot,
    input  wire [          `FI_SYM_W-1:0] claim_sym,
    input  wire                           claim_scs,
    input  wire [     `FI_FFT_LOG2_W-1:0] claim_log2,
    input  wire [     `FI_HDR_TREF_W-1:0] claim_tref,
    input  wire [        `FI_EPOCH_W-1:0] claim_epoch,
    input  wire [      `FI_FFT_END_W-1:0] claim_end,
    input  wire                           sample_valid,
    input  wire [      `FI_FFT_END_W-1:0] sample_index,
    input  wire                           clip_valid,
    input  wire [                    3:0] clip_flags,
    input  wire [          `FI_SYM_W-1:0] clip_sym,
    input  wire [         `FI_SLOT_W-1:0] clip_slot,
    input  wire                           written_valid,
    input  wire [         `FI_PAGE_W-1:0] written_page,
    input  wire [        4*`FI_EXP_W-1:0] written_exps,
    output wire                           complete_valid,
    output wire [         `FI_PAGE_W-1:0] complete_page,
    output wire [`FI_NPAGE*`FI_HDR_W-1:0] page_hdr
);

  localparam NPAGE = `FI_NPAGE;
  localparam HDR_W = `FI_HDR_W;
  localparam PAGE_W = `FI_PAGE_W;
  localparam SLOT_W = `FI_SLOT_W;
  localparam SYM_W = `FI_SYM_W;
  localparam LOG2_W = `FI_FFT_LOG2_W;
  localparam TREF_W = `FI_HDR_TREF_W;
  localparam EXPS_W = 4 * `FI_EXP_W;
  localparam CLIP_W = 4;
  localparam NSTASH = 2;
  localparam END_W = `FI_FFT_END_W;
  localparam NOPEN = 2;

  wire clear_n;

  assign clear_n = aresetn && !flush;

  // clip reports seen before their page is claimed
  reg     [       NSTASH-1:0] stash_valid_reg;
  reg     [NSTASH*SLOT_W-1:0] stash_slot_reg;
  reg     [ NSTASH*SYM_W-1:0] stash_sym_reg;
  reg     [NSTASH*CLIP_W-1:0] stash_flags_reg;
  reg                         stash_next_reg;

  reg     [       NSTASH-1:0] stash_hit;
  reg     [       CLIP_W-1:0] claim_clip;

  integer                     entry;

  always @(*) begin
    claim_clip = {CLIP_W{1'b0}};
    for (entry = 0; entry < NSTASH; entry = entry + 1) begin
      stash_hit[entry] = stash_valid_reg[entry] && (stash_slot_reg[entry*SLOT_W+:SLOT_W] == clip_slot) &&
          (stash_sym_reg[entry*SYM_W+:SYM_W] == clip_sym);
      if (stash_valid_reg[entry] && (stash_slot_reg[entry*SLOT_W+:SLOT_W] == claim_slot) &&
          (stash_sym_reg[entry*SYM_W+:SYM_W] == claim_sym)) begin
        claim_clip = claim_clip | stash_flags_reg[entry*CLIP_W+:CLIP_W];
      end
    end
    if (clip_valid && (clip_slot == claim_slot) && (clip_sym == claim_sym)) begin
      claim_clip = claim_clip | clip_flags;
    end
  end

  always @(posedge aclk) begin
    if (!clear_n) begin
      stash_valid_reg <= {NSTASH{1'b0}};
      stash_next_reg  <= 1'b0;
    end else if (clip_valid) begin
      if (stash_hit == {NSTASH{1'b0}}) begin
        stash_valid_reg[stash_next_reg] <= 1'b1;
        stash_next_reg <= !stash_next_reg;
      end
    end
  end

  always @(posedge aclk) begin
    if (clip_valid) begin
      for (entry = 0; entry < NSTASH; entry = entry + 1) begin
        if (stash_hit[entry]) begin
          stash_flags_reg[entry*CLIP_W+:CLIP_W] <= stash_flags_reg[entry*CLIP_W+:CLIP_W] | clip_flags;
        end
      end
      if (stash_hit == {NSTASH{1'b0}}) begin
        stash_slot_reg[stash_next_reg*SLOT_W+:SLOT_W]  <= clip_slot;
        stash_sym_reg[stash_next_reg*SYM_W+:SYM_W]     <= clip_sym;
        stash_flags_reg[stash_next_reg*CLIP_W+:CLIP_W] <= clip_flags;
      end
    end
  end

  // pages whose clip flags can still change, until their symbol's last vector
  // two entries: windows start N >= 256 apart, backoff <= 255, ends lie < 2^13 vectors ahead
  reg  [       NOPEN-1:0] open_valid_reg;
  reg  [       NOPEN-1:0] open_done_reg;
  reg  [NOPEN*PAGE_W-1:0] open_page_reg;
  reg  [ NOPEN*END_W-1:0] open_end_reg;
  reg  [NOPEN*SLOT_W-1:0] open_slot_reg;
  reg  [ NOPEN*SYM_W-1:0] open_sym_reg;

  wire [       NOPEN-1:0] open_reached;
  wire [       NOPEN-1:0] open_hit;
  /* verilator lint_off UNUSEDSIGNAL */  // a claim always finds an entry free, checked by the checker
  wire [       NOPEN-1:0] open_free;
  /* verilator lint_on UNUSEDSIGNAL */
  wire                    push_entry;

  genvar g;

  generate
    for (g = 0; g < NOPEN; g = g + 1) begin : g_open
      wire [END_W-1:0] distance;

      assign distance = sample_index - open_end_reg[g*END_W+:END_W];
      assign open_reached[g] = sample_valid && open_valid_reg[g] && !open_done_reg[g] &&
          !distance[END_W-1];
      assign open_hit[g] = clip_valid && open_valid_reg[g] &&
          (open_slot_reg[g*SLOT_W+:SLOT_W] == clip_slot) &&
          (open_sym_reg[g*SYM_W+:SYM_W] == clip_sym);
      assign open_free[g] = !open_valid_reg[g] || open_done_reg[g];
    end
  endgenerate

  assign push_entry = !open_free[0];

  // an entry takes the last report of its symbol in the cycle it is done, then closes
  always @(posedge aclk) begin
    if (!clear_n) begin
      open_valid_reg <= {NOPEN{1'b0}};
      open_done_reg  <= {NOPEN{1'b0}};
    end else begin
      open_done_reg <= open_reached;
      for (entry = 0; entry < NOPEN; entry = entry + 1) begin
        if (claim_valid && (push_entry == entry[0])) begin
          open_valid_reg[entry] <= 1'b1;
        end else if (open_done_reg[entry]) begin
          open_valid_reg[entry] <= 1'b0;
        end
      end
    end
  end

  always @(posedge aclk) begin
    if (claim_valid) begin
      open_page_reg[push_entry*PAGE_W+:PAGE_W] <= claim_page;
      open_end_reg[push_entry*END_W+:END_W]    <= claim_end;
      open_slot_reg[push_entry*SLOT_W+:SLOT_W] <= claim_slot;
      open_sym_reg[push_entry*SYM_W+:SYM_W]    <= claim_sym;
    end
  end

  // complete pages, one valid bit a cycle, lowest page first
  reg     [ NPAGE-1:0] pending_reg;

  reg     [ NPAGE-1:0] open_pages;
  reg     [ NPAGE-1:0] clip_pages;
  reg     [ NPAGE-1:0] written_now;
  reg     [ NPAGE-1:0] ready;
  reg     [PAGE_W-1:0] lowest;

  integer              page;

  always @(*) begin
    for (page = 0; page < NPAGE; page = page + 1) begin
      open_pages[page] = 1'b0;
      clip_pages[page] = 1'b0;
      for (entry = 0; entry < NOPEN; entry = entry + 1) begin
        if (open_page_reg[entry*PAGE_W+:PAGE_W] == page[PAGE_W-1:0]) begin
          open_pages[page] = open_pages[page] || (open_valid_reg[entry] && !open_done_reg[entry]);
          clip_pages[page] = clip_pages[page] || open_hit[entry];
        end
      end
      written_now[page] = written_valid && (written_page == page[PAGE_W-1:0]);
      ready[page] = pending_reg[page] && !open_pages[page] && (!busy[page] || written_now[page]);
    end
  end

  always @(*) begin
    lowest = {PAGE_W{1'b0}};
    for (page = NPAGE - 1; page >= 0; page = page - 1) begin
      if (ready[page]) begin
        lowest = page[PAGE_W-1:0];
      end
    end
  end

  assign complete_valid = (ready != {NPAGE{1'b0}});
  assign complete_page  = lowest;

  always @(posedge aclk) begin
    if (!clear_n) begin
      pending_reg <= {NPAGE{1'b0}};
    end else begin
      for (page = 0; page < NPAGE; page = page + 1) begin
        if (claim_valid && (claim_page == page[PAGE_W-1:0])) begin
          pending_reg[page] <= 1'b1;
        end else if (complete_valid && (lowest == page[PAGE_W-1:0])) begin
          pending_reg[page] <= 1'b0;
        end
      end
    end
  end

  // headers
  reg [NPAGE*HDR_W-1:0] hdr_reg;

  always @(posedge aclk) begin
    if (!aresetn) begin
      hdr_reg <= {(NPAGE * HDR_W) {1'b0}};
    end else begin
      for (page = 0; page < NPAGE; page = page + 1) begin
        if (flush) begin
          hdr_reg[page*HDR_W+`FI_HDR_VALID_LSB] <= 1'b0;
        end else if (claim_valid && (claim_page == page[PAGE_W-1:0])) begin
          hdr_reg[page*HDR_W+`FI_HDR_SLOT_LSB+:SLOT_W]       <= claim_slot;
          hdr_reg[page*HDR_W+`FI_HDR_SYM_LSB+:SYM_W]         <= claim_sym;
          hdr_reg[page*HDR_W+`FI_HDR_SCS_LSB]                <= claim_scs;
          hdr_reg[page*HDR_W+`FI_HDR_LOG2_LSB+:LOG2_W]       <= claim_log2;
          hdr_reg[page*HDR_W+`FI_HDR_CLIP_LSB+:CLIP_W]       <= claim_clip;
          hdr_reg[page*HDR_W+`FI_HDR_EXP_LSB+:EXPS_W]        <= {EXPS_W{1'b0}};
          hdr_reg[page*HDR_W+`FI_HDR_VALID_LSB]              <= 1'b0;
          hdr_reg[page*HDR_W+`FI_HDR_TREF_LSB+:TREF_W]       <= claim_tref;
          hdr_reg[page*HDR_W+`FI_HDR_EPOCH_LSB+:`FI_EPOCH_W] <= claim_epoch;
        end else begin
          if (clip_pages[page]) begin
            hdr_reg[page*HDR_W+`FI_HDR_CLIP_LSB+:CLIP_W] <=
                hdr_reg[page*HDR_W+`FI_HDR_CLIP_LSB+:CLIP_W] | clip_flags;
          end
          if (written_now[page]) begin
            hdr_reg[page*HDR_W+`FI_HDR_EXP_LSB+:EXPS_W] <= written_exps;
          end
          if (complete_valid && (lowest == page[PAGE_W-1:0])) begin
            hdr_reg[page*HDR_W+`FI_HDR_VALID_LSB] <= 1'b1;
          end
        end
      end
    end
  end

  assign page_hdr = hdr_reg;

endmodule
