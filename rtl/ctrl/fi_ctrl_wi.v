`include "fi_defs.vh"

module fi_ctrl_wi (
    input wire aclk,
    input wire aresetn,
    input wire flush,

    // descriptor load from the staging area
    input  wire [`FI_DESC_WORDS*32-1:0] desc,
    input  wire                         load_valid,
    input  wire [        `FI_TAG_W-1:0] load_tag,
    output wire                         load_done,

    // requests
    input  wire                   ls_req_valid,
    output wire                   ls_req_ready,
    input  wire [  `FI_TAG_W-1:0] ls_req_tag,
    input  wire [`FI_ENTRY_W-1:0] ls_req_entry,
    input  wire [ `FI_PAGE_W-1:0] ls_req_page0,
    input  wire [ `FI_PAGE_W-1:0] ls_req_page1,
    input  wire [  `FI_SYM_W-1:0] ls_req_sym,
    input  wire [            1:0] ls_req_rsidx,
    input  wire [ `FI_TYPE_W-1:0] ls_req_type,

    input  wire                              eq_req_valid,
    output wire                              eq_req_ready,
    input  wire [             `FI_TAG_W-1:0] eq_req_tag,
    input  wire [            `FI_PAGE_W-1:0] eq_req_page,
    input  wire                              eq_req_pvalid,
    input  wire [             `FI_SYM_W-1:0] eq_req_sym,
    input  wire                              eq_req_last,
    input  wire                              eq_req_isrs,
    input  wire [                       2:0] eq_req_nent,
    input  wire [`FI_MAX_RS*`FI_ENTRY_W-1:0] eq_req_ent,
    input  wire [  `FI_MAX_RS*`FI_SYM_W-1:0] eq_req_entsym,
    input  wire [            `FI_MAX_RS-1:0] eq_req_entfail,

    input  wire                    ssb_req_valid,
    output wire                    ssb_req_ready,
    input  wire [   `FI_TAG_W-1:0] ssb_req_tag,
    input  wire [4*`FI_PAGE_W-1:0] ssb_req_pages,
    input  wire [   `FI_SYM_W-1:0] ssb_req_first,
    input  wire [  `FI_SLOT_W-1:0] ssb_req_slot,

    // work items
    output wire                   ls_wi_valid,
    input  wire                   ls_wi_ready,
    output wire [ `FI_LSWI_W-1:0] ls_wi,
    output wire                   eq_wi_valid,
    input  wire                   eq_wi_ready,
    output wire [ `FI_EQWI_W-1:0] eq_wi,
    output wire                   ssb_wi_valid,
    input  wire                   ssb_wi_ready,
    output wire [`FI_SSBWI_W-1:0] ssb_wi
);

  localparam DESC_WORDS = `FI_DESC_WORDS;
  localparam RAM_DEPTH = `FI_NJOB * DESC_WORDS;
  localparam RAM_ADDR_W = 9;
  localparam WORD_W = 5;
  localparam STEP_W = 4;
  localparam TAG_W = `FI_TAG_W;
  localparam [WORD_W-1:0] CINIT_WORD = `FI_DW_CINIT;

  localparam [1:0] KIND_LS = 2'd0;
  localparam [1:0] KIND_EQ = 2'd1;
  localparam [1:0] KIND_SSB = 2'd2;

  localparam [2:0] STATE_IDLE = 3'd0;
  localparam [2:0] STATE_COPY = 3'd1;
  localparam [2:0] STATE_COPY_END = 3'd2;
  localparam [2:0] STATE_READ = 3'd3;
  localparam [2:0] STATE_LAST = 3'd4;

  localparam [STEP_W-1:0] LS_READS = 4'd11;
  localparam [STEP_W-1:0] EQ_READS = 4'd4;
  localparam [STEP_W-1:0] SSB_READS = 4'd1;

  reg [2:0] state_reg;
  reg [1:0] kind_reg;
  reg [1:0] last_kind_reg;
  reg [TAG_W-1:0] tag_reg;
  reg [1:0] rsidx_reg;
  reg [WORD_W-1:0] copy_index_reg;
  reg [STEP_W-1:0] step_reg;
  reg [STEP_W-1:0] steps_reg;
  reg [STEP_W-1:0] capture_reg;
  reg capture_valid_reg;
  reg load_done_reg;

  // gathered words, in read order
  reg [31:0] word_reg[0:LS_READS-1];

  // request fields captured at the start
  reg [`FI_ENTRY_W-1:0] ls_entry_reg;
  reg [`FI_PAGE_W-1:0] ls_page0_reg;
  reg [`FI_PAGE_W-1:0] ls_page1_reg;
  reg [`FI_SYM_W-1:0] ls_sym_reg;
  reg [`FI_TYPE_W-1:0] ls_type_reg;
  reg [`FI_PAGE_W-1:0] eq_page_reg;
  reg eq_pvalid_reg;
  reg [`FI_SYM_W-1:0] eq_sym_reg;
  reg eq_last_reg;
  reg eq_isrs_reg;
  reg [2:0] eq_nent_reg;
  reg [`FI_MAX_RS*`FI_ENTRY_W-1:0] eq_ent_reg;
  reg [`FI_MAX_RS*`FI_SYM_W-1:0] eq_entsym_reg;
  reg [`FI_MAX_RS-1:0] eq_entfail_reg;
  reg [4*`FI_PAGE_W-1:0] ssb_pages_reg;
  reg [`FI_SYM_W-1:0] ssb_first_reg;
  reg [`FI_SLOT_W-1:0] ssb_slot_reg;

  // output holding registers
  reg ls_out_valid_reg;
  reg [`FI_LSWI_W-1:0] ls_out_reg;
  reg eq_out_valid_reg;
  reg [`FI_EQWI_W-1:0] eq_out_reg;
  reg ssb_out_valid_reg;
  reg [`FI_SSBWI_W-1:0] ssb_out_reg;

  // descriptor ram, tag t at words 24t .. 24t+23
  wire ram_wr_en = (state_reg == STATE_COPY);
  wire [RAM_ADDR_W-1:0] load_base = {1'b0, load_tag, 4'b0000} + {2'b00, load_tag, 3'b000};
  wire [RAM_ADDR_W-1:0] ram_wr_addr = load_base + {4'b0000, copy_index_reg};
  wire [31:0] ram_wr_data = desc[32*copy_index_reg+:32];
  wire ram_rd_en = (state_reg == STATE_READ);
  wire [RAM_ADDR_W-1:0] tag_base = {1'b0, tag_reg, 4'b0000} + {2'b00, tag_reg, 3'b000};
  reg [WORD_W-1:0] read_word;
  wire [RAM_ADDR_W-1:0] ram_rd_addr = tag_base + {4'b0000, read_word};
  wire [31:0] ram_rd_data;

  fi_ram_1r1w #(
      .WIDTH (32),
      .DEPTH (RAM_DEPTH),
      .ADDR_W(RAM_ADDR_W)
  ) u_desc_ram (
      .aclk   (aclk),
      .wr_en  (ram_wr_en),
      .wr_addr(ram_wr_addr),
      .wr_data(ram_wr_data),
      .rd_en  (ram_rd_en),
      .rd_addr(ram_rd_addr),
      .rd_data(ram_rd_data)
  );

  // word read at each step; c_init words are per rs symbol, so a double-symbol
  // estimate starts at symbol 2i and also reads the next symbol's three words
  wire pair_double = word_reg[0][`FI_D_DOUBLE_LSB];
  wire [1:0] cinit_symbol = pair_double ? {rsidx_reg[0], 1'b0} : rsidx_reg;
  wire [WORD_W-1:0] cinit_word = CINIT_WORD + {2'b00, cinit_symbol, 1'b0} + {3'b000, cinit_symbol};

  always @(*) begin
    read_word = `FI_DW_PATTERN;
    case (kind_reg)
      KIND_LS: begin
        case (step_reg)
          4'd0: read_word = `FI_DW_PATTERN;
          4'd1: read_word = `FI_DW_PORTS;
          4'd2: read_word = `FI_DW_PRB;
          4'd3: read_word = `FI_DW_SCALE;
          4'd4: read_word = `FI_DW_MODE;
          4'd5: read_word = cinit_word;
          4'd6: read_word = cinit_word + 5'd1;
          4'd7: read_word = cinit_word + 5'd2;
          4'd8: read_word = cinit_word + 5'd3;
          4'd9: read_word = cinit_word + 5'd4;
          default: read_word = cinit_word + 5'd5;
        endcase
      end
      KIND_EQ: begin
        case (step_reg)
          4'd0: read_word = `FI_DW_PATTERN;
          4'd1: read_word = `FI_DW_PORTS;
          4'd2: read_word = `FI_DW_PRB;
          default: read_word = `FI_DW_MODE;
        endcase
      end
      default: read_word = `FI_DW_PATTERN;
    endcase
  end

  // next request, rotating priority among kinds with a free output
  wire ls_can = ls_req_valid && !ls_out_valid_reg;
  wire eq_can = eq_req_valid && !eq_out_valid_reg;
  wire ssb_can = ssb_req_valid && !ssb_out_valid_reg;
  reg  start_ls;
  reg  start_eq;
  reg  start_ssb;

  always @(*) begin
    start_ls  = 1'b0;
    start_eq  = 1'b0;
    start_ssb = 1'b0;
    if ((state_reg == STATE_IDLE) && !load_valid && !flush) begin
      case (last_kind_reg)
        KIND_LS: begin
          if (eq_can) start_eq = 1'b1;
          else if (ssb_can) start_ssb = 1'b1;
          else if (ls_can) start_ls = 1'b1;
        end
        KIND_EQ: begin
          if (ssb_can) start_ssb = 1'b1;
          else if (ls_can) start_ls = 1'b1;
          else if (eq_can) start_eq = 1'b1;
        end
        default: begin
          if (ls_can) start_ls = 1'b1;
          else if (eq_can) start_eq = 1'b1;
          else if (ssb_can) start_ssb = 1'b1;
        end
      endcase
    end
  end

  integer w;

  always @(posedge aclk) begin
    if (!aresetn || flush) begin
      state_reg         <= STATE_IDLE;
      kind_reg          <= KIND_LS;
      last_kind_reg     <= KIND_SSB;
      tag_reg           <= {TAG_W{1'b0}};
      rsidx_reg         <= 2'd0;
      copy_index_reg    <= {WORD_W{1'b0}};
      step_reg          <= {STEP_W{1'b0}};
      steps_reg         <= {STEP_W{1'b0}};
      capture_reg       <= {STEP_W{1'b0}};
      capture_valid_reg <= 1'b0;
      load_done_reg     <= 1'b0;
      ls_out_valid_reg  <= 1'b0;
      eq_out_valid_reg  <= 1'b0;
      ssb_out_valid_reg <= 1'b0;
    end else begin
      load_done_reg     <= 1'b0;
      capture_valid_reg <= ram_rd_en;
      capture_reg       <= step_reg;

      case (state_reg)
        STATE_IDLE: begin
          if (load_valid) begin
            state_reg      <= STATE_COPY;
            copy_index_reg <= {WORD_W{1'b0}};
          end else if (start_ls || start_eq || start_ssb) begin
            state_reg <= STATE_READ;
            step_reg  <= {STEP_W{1'b0}};
            if (start_ls) begin
              kind_reg      <= KIND_LS;
              last_kind_reg <= KIND_LS;
              tag_reg       <= ls_req_tag;
              rsidx_reg     <= ls_req_rsidx;
              steps_reg     <= LS_READS;
            end else if (start_eq) begin
              kind_reg      <= KIND_EQ;
              last_kind_reg <= KIND_EQ;
              tag_reg       <= eq_req_tag;
              steps_reg     <= EQ_READS;
            end else begin
              kind_reg      <= KIND_SSB;
              last_kind_reg <= KIND_SSB;
              tag_reg       <= ssb_req_tag;
              steps_reg     <= SSB_READS;
            end
          end
        end
        STATE_COPY: begin
          copy_index_reg <= copy_index_reg + 1'b1;
          if (copy_index_reg == (DESC_WORDS - 1)) begin
            state_reg     <= STATE_COPY_END;
            load_done_reg <= 1'b1;
          end
        end
        STATE_COPY_END: begin
          state_reg <= STATE_IDLE;
        end
        STATE_READ: begin
          step_reg <= step_reg + 1'b1;
          if (step_reg == (steps_reg - 1'b1)) begin
            state_reg <= STATE_LAST;
          end
        end
        default: begin
          // last word arrives in this cycle
          state_reg <= STATE_IDLE;
          case (kind_reg)
            KIND_LS: ls_out_valid_reg <= 1'b1;
            KIND_EQ: eq_out_valid_reg <= 1'b1;
            default: ssb_out_valid_reg <= 1'b1;
          endcase
        end
      endcase

      if (ls_out_valid_reg && ls_wi_ready) begin
        ls_out_valid_reg <= 1'b0;
      end
      if (eq_out_valid_reg && eq_wi_ready) begin
        eq_out_valid_reg <= 1'b0;
      end
      if (ssb_out_valid_reg && ssb_wi_ready) begin
        ssb_out_valid_reg <= 1'b0;
      end
    end
  end

  // captured words and request fields
  always @(posedge aclk) begin
    if (!aresetn) begin
      for (w = 0; w < LS_READS; w = w + 1) begin
        word_reg[w] <= 32'd0;
      end
      ls_entry_reg   <= {`FI_ENTRY_W{1'b0}};
      ls_page0_reg   <= {`FI_PAGE_W{1'b0}};
      ls_page1_reg   <= {`FI_PAGE_W{1'b0}};
      ls_sym_reg     <= {`FI_SYM_W{1'b0}};
      ls_type_reg    <= {`FI_TYPE_W{1'b0}};
      eq_page_reg    <= {`FI_PAGE_W{1'b0}};
      eq_pvalid_reg  <= 1'b0;
      eq_sym_reg     <= {`FI_SYM_W{1'b0}};
      eq_last_reg    <= 1'b0;
      eq_isrs_reg    <= 1'b0;
      eq_nent_reg    <= 3'd0;
      eq_ent_reg     <= {(`FI_MAX_RS * `FI_ENTRY_W) {1'b0}};
      eq_entsym_reg  <= {(`FI_MAX_RS * `FI_SYM_W) {1'b0}};
      eq_entfail_reg <= {`FI_MAX_RS{1'b0}};
      ssb_pages_reg  <= {(4 * `FI_PAGE_W) {1'b0}};
      ssb_first_reg  <= {`FI_SYM_W{1'b0}};
      ssb_slot_reg   <= {`FI_SLOT_W{1'b0}};
    end else begin
      if (capture_valid_reg) begin
        word_reg[capture_reg] <= ram_rd_data;
      end
      if (start_ls) begin
        ls_entry_reg <= ls_req_entry;
        ls_page0_reg <= ls_req_page0;
        ls_page1_reg <= ls_req_page1;
        ls_sym_reg   <= ls_req_sym;
        ls_type_reg  <= ls_req_type;
      end
      if (start_eq) begin
        eq_page_reg    <= eq_req_page;
        eq_pvalid_reg  <= eq_req_pvalid;
        eq_sym_reg     <= eq_req_sym;
        eq_last_reg    <= eq_req_last;
        eq_isrs_reg    <= eq_req_isrs;
        eq_nent_reg    <= eq_req_nent;
        eq_ent_reg     <= eq_req_ent;
        eq_entsym_reg  <= eq_req_entsym;
        eq_entfail_reg <= eq_req_entfail;
      end
      if (start_ssb) begin
        ssb_pages_reg <= ssb_req_pages;
        ssb_first_reg <= ssb_req_first;
        ssb_slot_reg  <= ssb_req_slot;
      end
    end
  end

  // assemble the work item as the last word lands
  reg [31:0] final_word[0:LS_READS-1];

  always @(*) begin
    for (w = 0; w < LS_READS; w = w + 1) begin
      final_word[w] = word_reg[w];
    end
    if (capture_valid_reg) begin
      final_word[capture_reg] = ram_rd_data;
    end
  end

  always @(posedge aclk) begin
    if (!aresetn) begin
      ls_out_reg  <= {`FI_LSWI_W{1'b0}};
      eq_out_reg  <= {`FI_EQWI_W{1'b0}};
      ssb_out_reg <= {`FI_SSBWI_W{1'b0}};
    end else if (state_reg == STATE_LAST) begin
      case (kind_reg)
        KIND_LS: begin
          ls_out_reg <= {
            final_word[10][30:0],
            final_word[9][30:0],
            final_word[8][30:0],
            final_word[7][30:0],
            final_word[6][30:0],
            final_word[5][30:0],
            final_word[4][`FI_D_KERNEL_LSB+:3],
            final_word[3][`FI_LSWI_SCALE_W-1:0],
            final_word[2][`FI_LSWI_PRB_W-1:0],
            final_word[1][`FI_LSWI_PORTS_W-1:0],
            final_word[0][`FI_LSWI_PATTERN_W-1:0],
            ls_type_reg,
            rsidx_reg,
            ls_sym_reg,
            ls_page1_reg,
            ls_page0_reg,
            ls_entry_reg,
            tag_reg
          };
        end
        KIND_EQ: begin
          eq_out_reg <= {
            eq_entfail_reg,
            eq_entsym_reg,
            eq_ent_reg,
            eq_nent_reg,
            final_word[3][`FI_EQWI_MODE_W-1:0],
            final_word[2][`FI_EQWI_PRB_W-1:0],
            final_word[1][`FI_EQWI_PORTS_W-1:0],
            final_word[0][`FI_EQWI_PATTERN_W-1:0],
            eq_isrs_reg,
            eq_last_reg,
            eq_sym_reg,
            eq_pvalid_reg,
            eq_page_reg,
            tag_reg
          };
        end
        default: begin
          ssb_out_reg <= {
            ssb_first_reg,
            ssb_slot_reg,
            final_word[0][`FI_D_SSB_NID1_LSB+:9],
            final_word[0][`FI_D_SSB_NID1V_LSB],
            final_word[0][`FI_D_SSB_LMAX_LSB],
            final_word[0][`FI_D_SSB_NID2_LSB+:2],
            final_word[0][`FI_D_SSB_KSSB_LSB+:12],
            ssb_pages_reg,
            tag_reg
          };
        end
      endcase
    end
  end

  assign load_done = load_done_reg;
  assign ls_req_ready = start_ls;
  assign eq_req_ready = start_eq;
  assign ssb_req_ready = start_ssb;

  assign ls_wi_valid = ls_out_valid_reg;
  assign ls_wi = ls_out_reg;
  assign eq_wi_valid = eq_out_valid_reg;
  assign eq_wi = eq_out_reg;
  assign ssb_wi_valid = ssb_out_valid_reg;
  assign ssb_wi = ssb_out_reg;

endmodule
