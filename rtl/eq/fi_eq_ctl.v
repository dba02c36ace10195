`include "fi_defs.vh"

module fi_eq_ctl (
    input  wire                            aclk,
    input  wire                            aresetn,
    input  wire                            flush,
    input  wire                            wi_valid,
    output wire                            wi_ready,
    input  wire [          `FI_EQWI_W-1:0] wi,
    input  wire [ `FI_NPAGE*`FI_HDR_W-1:0] page_hdr,
    output wire                            rd_valid,
    input  wire                            rd_ready,
    output wire [          `FI_PAGE_W-1:0] rd_page,
    output wire [            `FI_SC_W-1:0] rd_addr,
    input  wire                            rd_rvalid,
    input  wire [     `FI_PAGE_WORD_W-1:0] rd_rdata,
    output wire                            ti_set_valid,
    input  wire                            ti_set_ready,
    output wire [         `FI_TISET_W-1:0] ti_set,
    output wire                            ti_rd_valid,
    input  wire                            ti_rd_ready,
    output wire [            `FI_SC_W-1:0] ti_rd_sc,
    input  wire                            ti_rsp_valid,
    input  wire [`FI_NLINK*`FI_CPLX_W-1:0] ti_rsp_h,
    input  wire [`FI_NLAYER*`FI_EXP_W-1:0] ti_rsp_exp,
    input  wire [       `FI_COV_REC_W-1:0] ti_rsp_cov,
    input  wire                            ti_rsp_bstart,
    output wire                            fac_in_valid,
    output wire [       `FI_COV_REC_W-1:0] fac_in_cov,
    output wire                            fac_in_irc,
    output wire [                     5:0] fac_in_yexp,
    input  wire                            fac_made,
    input  wire                            fac_used,
    output wire                            el_valid,
    input  wire                            el_ready,
    output wire [                   127:0] el_y,
    output wire [                   511:0] el_h,
    output wire [                    23:0] el_hexp,
    output wire [                    19:0] el_yshift,
    output wire [                     5:0] el_yexp,
    output wire [                     2:0] el_rank,
    output wire                            el_zf,
    output wire                            el_pair,
    output wire                            el_fail,
    output wire                            el_bstart,
    output wire [                    23:0] el_tags,
    input  wire                            elem_release,
    output wire                            busy
);

  // context fields of a work item
  localparam C_TAG = 0;
  localparam C_PAGE = 4;
  localparam C_FAIL = 9;
  localparam C_SYM = 10;
  localparam C_LAST = 14;
  localparam C_RANK = 15;
  localparam C_ZF = 18;
  localparam C_IRC = 19;
  localparam C_PAIR = 20;
  localparam C_START = 21;
  localparam C_COUNT = 30;
  localparam C_BUNDLE = 39;
  localparam C_SPACING = 42;
  localparam C_MASK = 45;
  localparam C_TISET = 51;
  localparam C_YEXP = 111;
  localparam C_YSHIFT = 117;
  localparam C_CLIP = 137;
  localparam CTX_W = 138;
  localparam CTX_DEPTH_LOG2 = 2;

  // buffer space
  localparam TI_DEPTH_LOG2 = 7;
  localparam PG_DEPTH_LOG2 = 5;
  localparam COV_DEPTH_LOG2 = 4;
  localparam ELEM_DEPTH = 256;
  localparam [8:0] TI_CREDITS = 9'd128;
  localparam [6:0] PG_CREDITS = 7'd32;
  localparam [5:0] FAC_CREDITS = 6'd16;
  localparam [9:0] ELEM_CREDITS = ELEM_DEPTH;
  localparam [5:0] FLUSH_WAIT = 6'd32;
  localparam TI_ROW_W = `FI_NLINK * `FI_CPLX_W + `FI_NLAYER * `FI_EXP_W + 1;

  // requester states
  localparam [1:0] T_IDLE = 2'd0;
  localparam [1:0] T_SET = 2'd1;
  localparam [1:0] T_REQ = 2'd2;
  localparam P_IDLE = 1'b0;
  localparam P_REQ = 1'b1;
  localparam J_IDLE = 1'b0;
  localparam J_RUN = 1'b1;

  wire work_resetn;

  assign work_resetn = aresetn && !flush;

  // work items are registered at the port, then with the header of their page
  wire                  wi_slice_ready;
  wire                  taken_valid;
  wire                  taken_ready;
  wire [`FI_EQWI_W-1:0] taken;
  reg  [ `FI_HDR_W-1:0] taken_header;
  wire                  item_valid;
  wire                  item_ready;
  wire [`FI_EQWI_W-1:0] item;
  wire [ `FI_HDR_W-1:0] item_header;

  fi_reg_slice #(
      .WIDTH(`FI_EQWI_W)
  ) u_wi_slice (
      .aclk   (aclk),
      .aresetn(work_resetn),
      .s_valid(wi_valid),
      .s_ready(wi_slice_ready),
      .s_data (wi),
      .m_valid(taken_valid),
      .m_ready(taken_ready),
      .m_data (taken)
  );

  // An item without PVALID names a page that it does not own, and fi_fft can
  // rewrite that page while the item waits, so such an item takes a zero header.
  always @(*) begin : header_loop
    integer p;
    taken_header = {`FI_HDR_W{1'b0}};
    for (p = 0; p < `FI_NPAGE; p = p + 1) begin
      if (taken[`FI_EQWI_PVALID_LSB] && (taken[`FI_EQWI_PAGE_LSB+:`FI_PAGE_W] == p[`FI_PAGE_W-1:0])) begin
        taken_header = page_hdr[p*`FI_HDR_W+:`FI_HDR_W];
      end
    end
  end

  fi_reg_slice #(
      .WIDTH(`FI_HDR_W + `FI_EQWI_W)
  ) u_hdr_slice (
      .aclk   (aclk),
      .aresetn(work_resetn),
      .s_valid(taken_valid),
      .s_ready(taken_ready),
      .s_data ({taken_header, taken}),
      .m_valid(item_valid),
      .m_ready(item_ready),
      .m_data ({item_header, item})
  );

  // context of a work item
  wire [CTX_W-1:0] ctx_in;

  fi_eq_ctx u_ctx (
      .wi    (item),
      .header(item_header),
      .ctx   (ctx_in)
  );

  // one context queue for each consumer
  wire                    ti_ctx_in_ready;
  wire                    pg_ctx_in_ready;
  wire                    el_ctx_in_ready;
  wire                    ti_ctx_valid;
  wire                    pg_ctx_valid;
  wire                    el_ctx_valid;
  wire [       CTX_W-1:0] ti_ctx;
  wire [       CTX_W-1:0] pg_ctx;
  wire [       CTX_W-1:0] el_ctx;
  wire                    ti_ctx_pop;
  wire                    pg_ctx_pop;
  wire                    el_ctx_pop;
  wire                    wi_take;
  /* verilator lint_off UNUSEDSIGNAL */  // occupancy is not needed
  wire [CTX_DEPTH_LOG2:0] ti_ctx_count;
  wire [CTX_DEPTH_LOG2:0] pg_ctx_count;
  wire [CTX_DEPTH_LOG2:0] el_ctx_count;
  /* verilator lint_on UNUSEDSIGNAL */

  assign wi_ready   = work_resetn && wi_slice_ready;
  assign item_ready = ti_ctx_in_ready && pg_ctx_in_ready && el_ctx_in_ready;
  assign wi_take    = item_valid && item_ready;

  fi_fifo #(
      .WIDTH     (CTX_W),
      .DEPTH_LOG2(CTX_DEPTH_LOG2)
  ) u_ti_ctx (
      .aclk   (aclk),
      .aresetn(work_resetn),
      .s_valid(wi_take),
      .s_ready(ti_ctx_in_ready),
      .s_data (ctx_in),
      .m_valid(ti_ctx_valid),
      .m_ready(ti_ctx_pop),
      .m_data (ti_ctx),
      .count  (ti_ctx_count)
  );

  fi_fifo #(
      .WIDTH     (CTX_W),
      .DEPTH_LOG2(CTX_DEPTH_LOG2)
  ) u_pg_ctx (
      .aclk   (aclk),
      .aresetn(work_resetn),
      .s_valid(wi_take),
      .s_ready(pg_ctx_in_ready),
      .s_data (ctx_in),
      .m_valid(pg_ctx_valid),
      .m_ready(pg_ctx_pop),
      .m_data (pg_ctx),
      .count  (pg_ctx_count)
  );

  fi_fifo #(
      .WIDTH     (CTX_W),
      .DEPTH_LOG2(CTX_DEPTH_LOG2)
  ) u_el_ctx (
      .aclk   (aclk),
      .aresetn(work_resetn),
      .s_valid(wi_take),
      .s_ready(el_ctx_in_ready),
      .s_data (ctx_in),
      .m_valid(el_ctx_valid),
      .m_ready(el_ctx_pop),
      .m_data (el_ctx),
      .count  (el_ctx_count)
  );

  // credit counters
  wire                ti_rsp_taken;
  wire                rd_rsp_taken;
  reg  [         8:0] ti_credit_reg;
  reg  [         6:0] pg_credit_reg;
  reg  [         5:0] fac_credit_reg;
  reg  [         9:0] elem_count_reg;
  reg  [         5:0] fac_ready_reg;
  reg  [         8:0] ti_out_reg;
  reg  [         6:0] pg_out_reg;

  wire                ti_load;
  wire                ti_load_bstart;
  wire                pg_load;
  wire                join_go;
  wire                join_data;
  wire                join_bstart;

  // tinterp requests
  reg  [         1:0] ti_state_reg;
  reg                 ti_rd_valid_reg;
  reg  [`FI_SC_W-1:0] ti_rd_sc_reg;

  wire                ti_walk_valid;
  wire [`FI_SC_W-1:0] ti_walk_sc;
  wire                ti_walk_bstart;
  wire                ti_walk_last;
  wire                ti_walk_load;
  wire                ti_slot_free;
  wire                ti_can_load;

  assign ti_walk_load = (ti_state_reg == T_IDLE) && ti_ctx_valid && !ti_ctx[C_FAIL];
  assign ti_slot_free = !ti_rd_valid_reg || ti_rd_ready;
  assign ti_can_load  = (ti_state_reg == T_REQ) && ti_walk_valid && (ti_credit_reg < TI_CREDITS) &&
      (!ti_walk_bstart || (fac_credit_reg < FAC_CREDITS));
  assign ti_load = ti_slot_free && ti_can_load;
  assign ti_load_bstart = ti_load && ti_walk_bstart;
  assign ti_ctx_pop     = ((ti_state_reg == T_IDLE) && ti_ctx_valid && ti_ctx[C_FAIL]) ||
      (ti_load && ti_walk_last);
  assign ti_set_valid = (ti_state_reg == T_SET) && !ti_rd_valid_reg;
  assign ti_set = ti_ctx[C_TISET+:`FI_TISET_W];
  assign ti_rd_valid = ti_rd_valid_reg;
  assign ti_rd_sc = ti_rd_sc_reg;

  fi_eq_walk u_ti_walk (
      .aclk        (aclk),
      .aresetn     (work_resetn),
      .load        (ti_walk_load),
      .load_start  (ti_ctx[C_START+:9]),
      .load_count  (ti_ctx[C_COUNT+:9]),
      .load_spacing(ti_ctx[C_SPACING+:3]),
      .load_mask   (ti_ctx[C_MASK+:6]),
      .load_bundle (ti_ctx[C_BUNDLE+:3]),
      .step        (ti_load),
      .valid       (ti_walk_valid),
      .sc          (ti_walk_sc),
      .bstart      (ti_walk_bstart),
      .last        (ti_walk_last)
  );

  always @(posedge aclk) begin
    if (!work_resetn) begin
      ti_state_reg    <= T_IDLE;
      ti_rd_valid_reg <= 1'b0;
    end else begin
      case (ti_state_reg)
        T_IDLE: begin
          if (ti_walk_load) begin
            ti_state_reg <= T_SET;
          end
        end
        T_SET: begin
          if (ti_set_valid && ti_set_ready) begin
            ti_state_reg <= T_REQ;
          end
        end
        default: begin
          if (ti_load && ti_walk_last) begin
            ti_state_reg <= T_IDLE;
          end
        end
      endcase
      if (ti_slot_free) begin
        ti_rd_valid_reg <= ti_can_load;
      end
    end
  end

  always @(posedge aclk) begin
    if (ti_load) begin
      ti_rd_sc_reg <= ti_walk_sc;
    end
  end

  // page requests
  reg                   pg_state_reg;
  reg                   rd_valid_reg;
  reg  [  `FI_SC_W-1:0] rd_addr_reg;
  reg  [`FI_PAGE_W-1:0] rd_page_reg;

  wire                  pg_walk_valid;
  wire [  `FI_SC_W-1:0] pg_walk_sc;
  wire                  pg_walk_last;
  wire                  pg_walk_load;
  wire                  pg_slot_free;
  wire                  pg_can_load;
  /* verilator lint_off UNUSEDSIGNAL */  // page reads need no bundle starts
  wire                  pg_walk_bstart;
  /* verilator lint_on UNUSEDSIGNAL */

  assign pg_walk_load = (pg_state_reg == P_IDLE) && pg_ctx_valid && !pg_ctx[C_FAIL];
  assign pg_slot_free = !rd_valid_reg || rd_ready;
  assign pg_can_load = (pg_state_reg == P_REQ) && pg_walk_valid && (pg_credit_reg < PG_CREDITS);
  assign pg_load = pg_slot_free && pg_can_load;
  assign pg_ctx_pop   = ((pg_state_reg == P_IDLE) && pg_ctx_valid && pg_ctx[C_FAIL]) ||
      (pg_load && pg_walk_last);
  assign rd_valid = rd_valid_reg;
  assign rd_addr = rd_addr_reg;
  assign rd_page = rd_page_reg;

  fi_eq_walk u_pg_walk (
      .aclk        (aclk),
      .aresetn     (work_resetn),
      .load        (pg_walk_load),
      .load_start  (pg_ctx[C_START+:9]),
      .load_count  (pg_ctx[C_COUNT+:9]),
      .load_spacing(pg_ctx[C_SPACING+:3]),
      .load_mask   (pg_ctx[C_MASK+:6]),
      .load_bundle (pg_ctx[C_BUNDLE+:3]),
      .step        (pg_load),
      .valid       (pg_walk_valid),
      .sc          (pg_walk_sc),
      .bstart      (pg_walk_bstart),
      .last        (pg_walk_last)
  );

  always @(posedge aclk) begin
    if (!work_resetn) begin
      pg_state_reg <= P_IDLE;
      rd_valid_reg <= 1'b0;
    end else begin
      if (pg_walk_load) begin
        pg_state_reg <= P_REQ;
      end else if (pg_load && pg_walk_last) begin
        pg_state_reg <= P_IDLE;
      end
      if (pg_slot_free) begin
        rd_valid_reg <= pg_can_load;
      end
    end
  end

  always @(posedge aclk) begin
    if (pg_load) begin
      rd_addr_reg <= pg_walk_sc;
      rd_page_reg <= pg_ctx[C_PAGE+:`FI_PAGE_W];
    end
  end

  // responses
  wire                       pg_fifo_in_ready;
  wire                       pg_fifo_valid;
  wire [`FI_PAGE_WORD_W-1:0] pg_fifo_data;
  wire                       ti_fifo_in_ready;
  wire                       ti_fifo_valid;
  wire [       TI_ROW_W-1:0] ti_fifo_data;
  wire                       cov_fifo_in_ready;
  wire                       cov_fifo_valid;
  wire                       irc_fifo_in_ready;
  wire                       irc_fifo_valid;
  wire [                6:0] irc_fifo_data;
  wire                       join_pop;
  /* verilator lint_off UNUSEDSIGNAL */  // occupancy is not needed, space is guaranteed by credits
  wire [    PG_DEPTH_LOG2:0] pg_fifo_count;
  wire [    TI_DEPTH_LOG2:0] ti_fifo_count;
  wire [   COV_DEPTH_LOG2:0] cov_fifo_count;
  wire [   COV_DEPTH_LOG2:0] irc_fifo_count;
  /* verilator lint_on UNUSEDSIGNAL */

  fi_fifo #(
      .WIDTH     (`FI_PAGE_WORD_W),
      .DEPTH_LOG2(PG_DEPTH_LOG2)
  ) u_pg_fifo (
      .aclk   (aclk),
      .aresetn(work_resetn),
      .s_valid(rd_rsp_taken && !flush),
      .s_ready(pg_fifo_in_ready),
      .s_data (rd_rdata),
      .m_valid(pg_fifo_valid),
      .m_ready(join_pop),
      .m_data (pg_fifo_data),
      .count  (pg_fifo_count)
  );

  fi_fifo #(
      .WIDTH     (TI_ROW_W),
      .DEPTH_LOG2(TI_DEPTH_LOG2)
  ) u_ti_fifo (
      .aclk   (aclk),
      .aresetn(work_resetn),
      .s_valid(ti_rsp_taken && !flush),
      .s_ready(ti_fifo_in_ready),
      .s_data ({ti_rsp_bstart, ti_rsp_exp, ti_rsp_h}),
      .m_valid(ti_fifo_valid),
      .m_ready(join_pop),
      .m_data (ti_fifo_data),
      .count  (ti_fifo_count)
  );

  fi_fifo #(
      .WIDTH     (`FI_COV_REC_W),
      .DEPTH_LOG2(COV_DEPTH_LOG2)
  ) u_cov_fifo (
      .aclk   (aclk),
      .aresetn(work_resetn),
      .s_valid(ti_rsp_taken && ti_rsp_bstart && !flush),
      .s_ready(cov_fifo_in_ready),
      .s_data (ti_rsp_cov),
      .m_valid(cov_fifo_valid),
      .m_ready(fac_in_valid),
      .m_data (fac_in_cov),
      .count  (cov_fifo_count)
  );

  // mode and page exponent of every bundle, for its factor
  fi_fifo #(
      .WIDTH     (7),
      .DEPTH_LOG2(COV_DEPTH_LOG2)
  ) u_irc_fifo (
      .aclk   (aclk),
      .aresetn(work_resetn),
      .s_valid(ti_load_bstart),
      .s_ready(irc_fifo_in_ready),
      .s_data ({ti_ctx[C_YEXP+:6], ti_ctx[C_IRC]}),
      .m_valid(irc_fifo_valid),
      .m_ready(fac_in_valid),
      .m_data (irc_fifo_data),
      .count  (irc_fifo_count)
  );

  // a covariance takes the factorization for two cycles
  reg fac_in_last_reg;

  always @(posedge aclk) begin
    if (!work_resetn) begin
      fac_in_last_reg <= 1'b0;
    end else begin
      fac_in_last_reg <= fac_in_valid;
    end
  end

  assign fac_in_valid = cov_fifo_valid && irc_fifo_valid && !fac_in_last_reg;
  assign fac_in_irc   = irc_fifo_data[0];
  assign fac_in_yexp  = irc_fifo_data[6:1];

  // join page words, channel rows and factors into elements
  reg                 el_state_reg;

  wire                el_walk_valid;
  wire [`FI_SC_W-1:0] el_walk_sc;
  wire                el_walk_bstart;
  wire                el_walk_last;
  wire                el_walk_load;
  wire                el_fail_now;
  wire                elem_room;

  assign el_walk_load = (el_state_reg == J_IDLE) && el_ctx_valid;
  assign el_fail_now = el_ctx[C_FAIL];
  assign elem_room = (elem_count_reg < ELEM_CREDITS);
  assign join_data    = el_fail_now || (pg_fifo_valid && ti_fifo_valid &&
      (!el_walk_bstart || (fac_ready_reg != 6'd0)));
  assign el_valid = (el_state_reg == J_RUN) && el_walk_valid && join_data && elem_room;
  assign join_go = el_valid && el_ready;
  assign join_pop = join_go && !el_fail_now;
  assign join_bstart = join_pop && el_walk_bstart;
  assign el_ctx_pop = join_go && el_walk_last;

  fi_eq_walk u_el_walk (
      .aclk        (aclk),
      .aresetn     (work_resetn),
      .load        (el_walk_load),
      .load_start  (el_ctx[C_START+:9]),
      .load_count  (el_ctx[C_COUNT+:9]),
      .load_spacing(el_ctx[C_SPACING+:3]),
      .load_mask   (el_ctx[C_MASK+:6]),
      .load_bundle (el_ctx[C_BUNDLE+:3]),
      .step        (join_go),
      .valid       (el_walk_valid),
      .sc          (el_walk_sc),
      .bstart      (el_walk_bstart),
      .last        (el_walk_last)
  );

  always @(posedge aclk) begin
    if (!work_resetn) begin
      el_state_reg <= J_IDLE;
    end else if (el_walk_load) begin
      el_state_reg <= J_RUN;
    end else if (el_ctx_pop) begin
      el_state_reg <= J_IDLE;
    end
  end

  assign el_y = el_fail_now ? {`FI_PAGE_WORD_W{1'b0}} : pg_fifo_data;
  assign el_h      = el_fail_now ? {(`FI_NLINK * `FI_CPLX_W) {1'b0}} : ti_fifo_data[0+:`FI_NLINK*`FI_CPLX_W];
  assign el_hexp = ti_fifo_data[`FI_NLINK*`FI_CPLX_W+:`FI_NLAYER*`FI_EXP_W];
  assign el_yshift = el_ctx[C_YSHIFT+:20];
  assign el_yexp = el_ctx[C_YEXP+:6];
  assign el_rank = el_ctx[C_RANK+:3];
  assign el_zf = el_ctx[C_ZF];
  assign el_pair = el_ctx[C_PAIR];
  assign el_fail = el_fail_now;
  assign el_bstart = el_walk_bstart;
  assign el_tags = {
    el_ctx[C_LAST],
    el_walk_last,
    el_fail_now,
    el_ctx[C_CLIP],
    el_ctx[C_TAG+:4],
    el_ctx[C_SYM+:4],
    el_walk_sc
  };

  // credits and outstanding reads
  always @(posedge aclk) begin
    if (!work_resetn) begin
      ti_credit_reg  <= 9'd0;
      pg_credit_reg  <= 7'd0;
      fac_credit_reg <= 6'd0;
      elem_count_reg <= 10'd0;
      fac_ready_reg  <= 6'd0;
    end else begin
      ti_credit_reg  <= ti_credit_reg + {8'd0, ti_load} - {8'd0, join_pop};
      pg_credit_reg  <= pg_credit_reg + {6'd0, pg_load} - {6'd0, join_pop};
      fac_credit_reg <= fac_credit_reg + {5'd0, ti_load_bstart} - {5'd0, fac_used};
      elem_count_reg <= elem_count_reg + {9'd0, join_go} - {9'd0, elem_release};
      fac_ready_reg  <= fac_ready_reg + {5'd0, fac_made} - {5'd0, join_bstart};
    end
  end

  // Reads accepted before a flush are answered or dropped by their source. The
  // count waits for them for FLUSH_WAIT cycles of flush and then forgets them,
  // and a response that finds no read outstanding is discarded.
  reg  [5:0] flush_age_reg;
  wire       stale;

  assign stale = flush && (flush_age_reg == FLUSH_WAIT);

  always @(posedge aclk) begin
    if (!aresetn || !flush) begin
      flush_age_reg <= 6'd0;
    end else if (!stale) begin
      flush_age_reg <= flush_age_reg + 6'd1;
    end
  end

  always @(posedge aclk) begin
    if (!aresetn || stale) begin
      ti_out_reg <= 9'd0;
      pg_out_reg <= 7'd0;
    end else begin
      ti_out_reg <= ti_out_reg + {8'd0, ti_rd_valid && ti_rd_ready} - {8'd0, ti_rsp_taken};
      pg_out_reg <= pg_out_reg + {6'd0, rd_valid && rd_ready} - {6'd0, rd_rsp_taken};
    end
  end

  assign ti_rsp_taken = ti_rsp_valid && (ti_out_reg != 9'd0);
  assign rd_rsp_taken = rd_rvalid && (pg_out_reg != 7'd0);

  wire queue_busy;
  wire read_busy;

  assign queue_busy = taken_valid || item_valid || ti_ctx_valid || pg_ctx_valid || el_ctx_valid ||
      (ti_state_reg != T_IDLE) || (pg_state_reg != P_IDLE) || (el_state_reg != J_IDLE);
  assign read_busy = ti_rd_valid_reg || rd_valid_reg || (ti_out_reg != 9'd0) || (pg_out_reg != 7'd0) ||
      pg_fifo_valid || ti_fifo_valid || cov_fifo_valid || irc_fifo_valid;
  assign busy = queue_busy || read_busy || (elem_count_reg != 10'd0) || (fac_ready_reg != 6'd0);

  /* verilator lint_off UNUSEDSIGNAL */  // input space is guaranteed by credits, the checker asserts it
  wire unused_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  assign unused_ready = pg_fifo_in_ready ^ ti_fifo_in_ready ^ cov_fifo_in_ready ^ irc_fifo_in_ready ^
      ti_fifo_data[TI_ROW_W-1];

endmodule
