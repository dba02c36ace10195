`include "fi_defs.vh"
`include "fi_ssb_defs.vh"

module fi_ssb_rd (
    input  wire                       aclk,
    input  wire                       aresetn,
    input  wire                       flush,
    input  wire [                2:0] phase,
    input  wire                       phase_go,
    input  wire [                4:0] npass,
    input  wire [                1:0] v_in,
    input  wire [       `FI_SC_W-1:0] kssb,
    input  wire [   4*`FI_PAGE_W-1:0] pages,
    input  wire [               95:0] shifts,
    input  wire [                5:0] out_fill,
    input  wire                       elem_done,
    output wire                       busy,
    output wire                       pending,
    output wire                       rd_valid,
    input  wire                       rd_ready,
    output wire [     `FI_PAGE_W-1:0] rd_page,
    output wire [       `FI_SC_W-1:0] rd_addr,
    input  wire                       rd_rvalid,
    input  wire [`FI_PAGE_WORD_W-1:0] rd_rdata,
    output wire                       r_valid,
    output wire [                2:0] r_kind,
    output wire [                7:0] r_m,
    output wire [                2:0] r_w,
    output wire [      `FI_VEC_W-1:0] r_y
);

  localparam VEC_W = `FI_VEC_W;
  localparam META_W = 16;
  localparam PSS_FIRST = 56;
  localparam CREDITS = 32;
  localparam [7:0] DMRS_LAST = 8'd143;
  localparam [5:0] LAST_POS = 6'd59;
  localparam [5:0] TRAIL_POS = 6'd60;
  localparam [7:0] KSSB_LAST = 8'd239;

  // read requests, with the meta word of each kept in order
  reg                   rd_valid_reg;
  reg  [`FI_PAGE_W-1:0] rd_page_reg;
  reg  [  `FI_SC_W-1:0] rd_addr_reg;
  reg                   gen_on_reg;
  reg  [           4:0] gen_pass_reg;
  reg  [           6:0] gen_n_reg;
  reg                   gen_sub_reg;
  reg  [           7:0] gen_m_reg;
  reg  [           5:0] gen_pos_reg;
  reg  [           1:0] gen_sym_reg;
  reg  [           1:0] gen_part_reg;
  reg  [           7:0] gen_k_reg;
  reg  [           6:0] inflight_reg;

  wire                  meta_ready;
  wire                  meta_valid;
  wire [    META_W-1:0] meta_out;
  /* verilator lint_off UNUSEDSIGNAL */  // the fifo's ready covers its depth
  wire [           4:0] meta_count;
  /* verilator lint_on UNUSEDSIGNAL */

  reg                   gen_has;
  reg  [           1:0] gen_psel;
  reg  [           7:0] gen_offset;
  reg  [           2:0] gen_kind;
  reg  [           7:0] gen_dmrs_m;
  reg  [           2:0] gen_w;
  reg                   gen_last;
  wire                  gen_data;
  wire                  gen_load;
  wire [           1:0] v_off;
  wire [           7:0] pos_k;
  wire [           7:0] seg_first;
  wire [           7:0] seg_end;
  wire                  seg_empty;
  wire                  skip_data;
  wire                  trail_empty;

  assign v_off = v_in;
  assign pos_k = {gen_pos_reg, v_off};
  assign seg_first = (gen_pos_reg == 6'd0) ? 8'd0 : {gen_pos_reg - 1'b1, v_off} + 8'd1;
  assign seg_end = (gen_pos_reg == TRAIL_POS) ? KSSB_LAST : pos_k - 8'd1;
  assign seg_empty = ((gen_pos_reg == 6'd0) && (v_off == 2'd0)) ||
      ((gen_pos_reg == TRAIL_POS) && (v_off == 2'd3));
  assign skip_data = (gen_sym_reg == 2'd2) && (gen_k_reg >= 8'd48) && (gen_k_reg < 8'd192);
  assign trail_empty = (gen_pos_reg == TRAIL_POS) && (v_off == 2'd3);

  always @(*) begin
    gen_has    = 1'b0;
    gen_psel   = 2'd0;
    gen_offset = 8'd0;
    gen_kind   = `FI_SSB_K_SSS0;
    gen_dmrs_m = 8'd0;
    gen_w      = 3'd4;
    gen_last   = 1'b0;
    case (phase)
      `FI_SSB_PH_SSS: begin
        gen_has    = gen_on_reg;
        gen_psel   = gen_sub_reg ? 2'd2 : 2'd0;
        gen_offset = PSS_FIRST[7:0] + {1'b0, gen_n_reg};
        gen_kind   = gen_sub_reg ? `FI_SSB_K_SSS2 : `FI_SSB_K_SSS0;
        gen_last   = gen_sub_reg && (gen_n_reg == 7'd126) && (gen_pass_reg == npass - 1'b1);
      end
      `FI_SSB_PH_DMRS: begin
        gen_has    = gen_on_reg;
        gen_kind   = `FI_SSB_K_DMRS;
        gen_dmrs_m = gen_m_reg;
        if (gen_m_reg < 8'd60) begin
          gen_psel   = 2'd1;
          gen_offset = {gen_m_reg[5:0], v_off};
        end else if (gen_m_reg < 8'd72) begin
          gen_psel   = 2'd2;
          gen_offset = {gen_m_reg[5:0] - 6'd60, v_off};
        end else if (gen_m_reg < 8'd84) begin
          gen_psel   = 2'd2;
          gen_offset = {gen_m_reg[5:0] - 6'd24, v_off};
        end else begin
          gen_psel   = 2'd3;
          gen_offset = {gen_m_reg[5:0] - 6'd20, v_off};
        end
        gen_last = (gen_m_reg == DMRS_LAST);
      end
      `FI_SSB_PH_NOISE: begin
        gen_has    = gen_on_reg;
        gen_psel   = gen_sub_reg ? 2'd3 : 2'd1;
        gen_offset = pos_k;
        gen_kind   = gen_sub_reg ? `FI_SSB_K_NOISE3 : `FI_SSB_K_NOISE1;
        gen_dmrs_m = gen_sub_reg ? {2'd0, gen_pos_reg} + 8'd84 : {2'd0, gen_pos_reg};
        gen_last   = gen_sub_reg && (gen_pos_reg == LAST_POS);
      end
      `FI_SSB_PH_OUT: begin
        gen_has = gen_on_reg;
        case (gen_part_reg)
          2'd0: begin
            gen_psel   = 2'd1;
            gen_offset = pos_k;
            gen_kind   = `FI_SSB_K_OUT1;
            gen_dmrs_m = {2'd0, gen_pos_reg};
          end
          2'd1: begin
            gen_psel   = 2'd3;
            gen_offset = pos_k;
            gen_kind   = `FI_SSB_K_OUT3;
            gen_dmrs_m = {2'd0, gen_pos_reg} + 8'd84;
          end
          default: begin
            gen_has = gen_on_reg && !skip_data && !trail_empty;
            gen_psel = gen_sym_reg;
            gen_offset = gen_k_reg;
            gen_kind = `FI_SSB_K_DATA;
            gen_w      = ((gen_pos_reg == 6'd0) || (gen_pos_reg == TRAIL_POS)) ? 3'd4 :
                {1'b0, gen_k_reg[1:0] - v_off};
            gen_last   = (gen_pos_reg == TRAIL_POS) && (gen_k_reg == seg_end) && (gen_sym_reg == 2'd3);
          end
        endcase
      end
      default: begin
      end
    endcase
  end

  assign gen_data = (gen_kind == `FI_SSB_K_DATA);
  assign gen_load = gen_has && (!rd_valid_reg || rd_ready) && meta_ready && !flush &&
      (!gen_data || ({1'b0, inflight_reg} + {2'd0, out_fill} < CREDITS[7:0]));

  always @(posedge aclk) begin
    if (!aresetn) begin
      rd_valid_reg <= 1'b0;
    end else if (gen_load) begin
      rd_valid_reg <= 1'b1;
    end else if (rd_ready) begin
      rd_valid_reg <= 1'b0;
    end
  end

  always @(posedge aclk) begin
    if (gen_load) begin
      rd_page_reg <= (gen_psel == 2'd0) ? pages[0+:`FI_PAGE_W] :
          (gen_psel == 2'd1) ? pages[`FI_PAGE_W+:`FI_PAGE_W] :
          (gen_psel == 2'd2) ? pages[2*`FI_PAGE_W+:`FI_PAGE_W] : pages[3*`FI_PAGE_W+:`FI_PAGE_W];
      rd_addr_reg <= kssb + {4'd0, gen_offset};
    end
  end

  fi_fifo #(
      .WIDTH     (META_W),
      .DEPTH_LOG2(4)
  ) u_meta (
      .aclk   (aclk),
      .aresetn(aresetn),
      .s_valid(gen_load),
      .s_ready(meta_ready),
      .s_data ({gen_w, gen_dmrs_m, gen_psel, gen_kind}),
      .m_valid(meta_valid),
      .m_ready(rd_rvalid),
      .m_data (meta_out),
      .count  (meta_count)
  );

  assign rd_valid = rd_valid_reg;
  assign rd_page  = rd_page_reg;
  assign rd_addr  = rd_addr_reg;

  // request counters
  wire gen_step;

  assign gen_step = gen_load || ((phase == `FI_SSB_PH_OUT) && gen_on_reg && (gen_part_reg == 2'd2) && skip_data &&
                                 !trail_empty && !flush);

  always @(posedge aclk) begin
    if (!aresetn || flush) begin
      gen_on_reg   <= 1'b0;
      gen_pass_reg <= 5'd0;
      gen_n_reg    <= 7'd0;
      gen_sub_reg  <= 1'b0;
      gen_m_reg    <= 8'd0;
      gen_pos_reg  <= 6'd0;
      gen_sym_reg  <= 2'd1;
      gen_part_reg <= 2'd0;
      gen_k_reg    <= 8'd0;
    end else if (phase_go) begin
      gen_on_reg   <= 1'b1;
      gen_pass_reg <= 5'd0;
      gen_n_reg    <= 7'd0;
      gen_sub_reg  <= 1'b0;
      gen_m_reg    <= 8'd0;
      gen_pos_reg  <= 6'd0;
      gen_sym_reg  <= 2'd1;
      gen_part_reg <= 2'd0;
      gen_k_reg    <= 8'd0;
    end else if (gen_step) begin
      case (phase)
        `FI_SSB_PH_SSS: begin
          gen_sub_reg <= !gen_sub_reg;
          if (gen_sub_reg) begin
            if (gen_n_reg == 7'd126) begin
              gen_n_reg    <= 7'd0;
              gen_pass_reg <= gen_pass_reg + 1'b1;
            end else begin
              gen_n_reg <= gen_n_reg + 1'b1;
            end
          end
        end
        `FI_SSB_PH_DMRS: begin
          gen_m_reg <= gen_m_reg + 1'b1;
        end
        `FI_SSB_PH_NOISE: begin
          gen_sub_reg <= !gen_sub_reg;
          if (gen_sub_reg) begin
            gen_pos_reg <= gen_pos_reg + 1'b1;
          end
        end
        default: begin
          case (gen_part_reg)
            2'd0: begin
              gen_part_reg <= 2'd1;
            end
            2'd1: begin
              if (seg_empty) begin
                gen_pos_reg  <= gen_pos_reg + 1'b1;
                gen_part_reg <= 2'd0;
              end else begin
                gen_part_reg <= 2'd2;
                gen_k_reg    <= seg_first;
              end
            end
            default: begin
              gen_k_reg <= gen_k_reg + 1'b1;
              if (gen_k_reg == seg_end) begin
                if (gen_pos_reg == TRAIL_POS) begin
                  gen_pos_reg  <= 6'd0;
                  gen_part_reg <= 2'd0;
                  gen_sym_reg  <= gen_sym_reg + 1'b1;
                end else if (gen_pos_reg == LAST_POS) begin
                  gen_pos_reg  <= TRAIL_POS;
                  gen_part_reg <= 2'd2;
                  gen_k_reg    <= {LAST_POS, v_off} + 8'd1;
                end else begin
                  gen_pos_reg  <= gen_pos_reg + 1'b1;
                  gen_part_reg <= 2'd0;
                end
              end
            end
          endcase
        end
      endcase
      if (gen_last) begin
        gen_on_reg <= 1'b0;
      end
    end else if ((phase == `FI_SSB_PH_OUT) && gen_on_reg && (gen_part_reg == 2'd2) && trail_empty) begin
      // no trailing data after the last dmrs
      gen_pos_reg  <= 6'd0;
      gen_part_reg <= 2'd0;
      gen_sym_reg  <= gen_sym_reg + 1'b1;
      if (gen_sym_reg == 2'd3) begin
        gen_on_reg <= 1'b0;
      end
    end
  end

  // response, aligned onto the common exponent
  reg              r_valid_reg;
  reg  [      2:0] r_kind_reg;
  reg  [      7:0] r_m_reg;
  reg  [      2:0] r_w_reg;
  reg  [VEC_W-1:0] r_y_reg;
  wire [VEC_W-1:0] aligned;
  wire [      1:0] meta_psel;
  wire [     23:0] meta_shifts;

  assign meta_psel = meta_out[4:3];
  assign meta_shifts = (meta_psel == 2'd0) ? shifts[0+:24] : (meta_psel == 2'd1) ? shifts[24+:24] :
      (meta_psel == 2'd2) ? shifts[48+:24] : shifts[72+:24];

  fi_ssb_align u_align (
      .in_data (rd_rdata),
      .shifts  (meta_shifts),
      .out_data(aligned)
  );

  always @(posedge aclk) begin
    if (!aresetn || flush) begin
      r_valid_reg <= 1'b0;
    end else begin
      r_valid_reg <= rd_rvalid;
    end
  end

  always @(posedge aclk) begin
    if (rd_rvalid) begin
      r_kind_reg <= meta_out[2:0];
      r_m_reg    <= meta_out[12:5];
      r_w_reg    <= meta_out[15:13];
      r_y_reg    <= aligned;
    end
  end

  always @(posedge aclk) begin
    if (!aresetn || flush) begin
      inflight_reg <= 7'd0;
    end else begin
      inflight_reg <= inflight_reg + {6'd0, gen_load && gen_data} - {6'd0, elem_done};
    end
  end

  assign busy    = gen_on_reg;
  assign pending = rd_valid_reg || meta_valid;
  assign r_valid = r_valid_reg;
  assign r_kind  = r_kind_reg;
  assign r_m     = r_m_reg;
  assign r_w     = r_w_reg;
  assign r_y     = r_y_reg;

endmodule
