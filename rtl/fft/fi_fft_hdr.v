`include "fi_defs.vh"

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
    input  wire                           clip_valid,
    input  wire [                    3:0] clip_flags,
    input  wire [          `FI_SYM_W-1:0] clip_sym,
    input  wire [         `FI_SLOT_W-1:0] clip_slot,
    input  wire                           written_valid,
    input  wire [         `FI_PAGE_W-1:0] written_page,
    input  wire [        4*`FI_EXP_W-1:0] written_exps,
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

  // headers
  reg [NPAGE*HDR_W-1:0] hdr_reg;

  integer page;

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
          if (clip_valid && (busy[page] || hdr_reg[page*HDR_W+`FI_HDR_VALID_LSB]) &&
              (hdr_reg[page*HDR_W+`FI_HDR_SLOT_LSB+:SLOT_W] == clip_slot) &&
              (hdr_reg[page*HDR_W+`FI_HDR_SYM_LSB+:SYM_W] == clip_sym)) begin
            hdr_reg[page*HDR_W+`FI_HDR_CLIP_LSB+:CLIP_W] <=
                hdr_reg[page*HDR_W+`FI_HDR_CLIP_LSB+:CLIP_W] | clip_flags;
          end
          if (written_valid && (written_page == page[PAGE_W-1:0])) begin
            hdr_reg[page*HDR_W+`FI_HDR_EXP_LSB+:EXPS_W] <= written_exps;
            hdr_reg[page*HDR_W+`FI_HDR_VALID_LSB]       <= 1'b1;
          end
        end
      end
    end
  end

  assign page_hdr = hdr_reg;

endmodule
