`include "fi_defs.vh"

module fi_cpml (
    input  wire                 aclk,
    input  wire                 aresetn,
    input  wire                 flush,
    input  wire                 sv_valid,
    input  wire [`FI_VEC_W-1:0] sv_data,
    input  wire [`FI_IDX_W-1:0] sv_index,
    input  wire                 tl_valid,
    /* verilator lint_off UNUSEDSIGNAL */  // only the timing fields are needed here
    input  wire [ `FI_TL_W-1:0] tl_event,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                 slip_valid,
    input  wire                 slip_insert,
    input  wire [          5:0] cfg_cpml_win,
    input  wire [         15:0] cfg_gate,
    input  wire                 acq_start,
    input  wire [          3:0] acq_log2n,
    output wire                 est_valid,
    output wire [`FI_EST_W-1:0] est,
    output wire [         15:0] sco,
    output wire                 events_room,
    output wire                 acq_valid,
    output wire [`FI_ACQ_W-1:0] acq_data
);

  localparam IDX_W = `FI_IDX_W;
  localparam CP_W = `FI_CP_W;
  localparam WIN_W = 6;
  localparam POS_W = 10;
  localparam LOG2_W = `FI_FFT_LOG2_W;
  localparam SYM_W = `FI_SYM_W;
  localparam SLOT_W = `FI_SLOT_W;
  localparam ID_W = `FI_EPOCH_W + SLOT_W;
  localparam ADJ_W = 2;
  localparam EVENT_W = ADJ_W + IDX_W + CP_W + LOG2_W + SYM_W + ID_W;

  // event fields
  wire [ IDX_W-1:0] event_start;
  wire [  CP_W-1:0] event_cp;
  wire [LOG2_W-1:0] event_log2;
  wire [ SYM_W-1:0] event_sym;
  wire [  ID_W-1:0] event_id;

  assign event_start = tl_event[`FI_TL_START_LSB+:IDX_W];
  assign event_cp    = tl_event[`FI_TL_CP_LSB+:CP_W];
  assign event_log2  = tl_event[`FI_TL_LOG2_LSB+:LOG2_W];
  assign event_sym   = tl_event[`FI_TL_SYM_LSB+:SYM_W];
  assign event_id   = {tl_event[`FI_TL_EPOCH_LSB+:`FI_EPOCH_W], tl_event[`FI_TL_SLOT_LSB+:SLOT_W]};

  // the slip or insert of a symbol comes with its event, or before it; +1 slip, -1 insert
  reg  [ADJ_W-1:0] adj_pend_reg;
  wire [ADJ_W-1:0] event_adj;

  assign event_adj = slip_valid ? {slip_insert, 1'b1} : adj_pend_reg;

  always @(posedge aclk) begin
    if (!aresetn || flush) begin
      adj_pend_reg <= {ADJ_W{1'b0}};
    end else if (tl_valid) begin
      adj_pend_reg <= {ADJ_W{1'b0}};
    end else if (slip_valid) begin
      adj_pend_reg <= {slip_insert, 1'b1};
    end
  end

  // four pending events, sized like the fi_fft queue
  localparam EVENTS_LOG2 = 2;
  localparam EVENTS = 1 << EVENTS_LOG2;

  wire                 head_valid;
  wire [  EVENT_W-1:0] head;
  wire                 head_pop;
  /* verilator lint_off UNUSEDSIGNAL */  // fi_loops announces an event only with room for it
  wire                 events_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [EVENTS_LOG2:0] events_count;

  fi_fifo #(
      .WIDTH     (EVENT_W),
      .DEPTH_LOG2(EVENTS_LOG2)
  ) u_events (
      .aclk   (aclk),
      .aresetn(aresetn && !flush),
      .s_valid(tl_valid),
      .s_ready(events_ready),
      .s_data ({event_adj, event_id, event_sym, event_log2, event_cp, event_start}),
      .m_valid(head_valid),
      .m_ready(head_pop),
      .m_data (head),
      .count  (events_count)
  );

  // room for one more event, counting the one announced in this cycle
  wire [EVENTS_LOG2+1:0] events_held;
  reg                    room_reg;

  assign events_held = {1'b0, events_count} + {{(EVENTS_LOG2 + 1) {1'b0}}, tl_valid};

  always @(posedge aclk) begin
    if (!aresetn || flush) begin
      room_reg <= 1'b1;
    end else begin
      room_reg <= events_held < EVENTS;
    end
  end

  assign events_room = room_reg;

  // writer context: the cp region plus the window
  localparam W_IDLE = 2'd0;
  localparam W_LOAD = 2'd1;
  localparam W_ACTIVE = 2'd2;
  localparam W_HAND = 2'd3;

  reg  [       1:0] w_state_reg;
  reg  [ IDX_W-1:0] w_start_reg;
  reg  [  CP_W-1:0] w_cp_reg;
  reg  [LOG2_W-1:0] w_log2_reg;
  reg  [ SYM_W-1:0] w_sym_reg;
  reg  [  ID_W-1:0] w_id_reg;
  reg  [ ADJ_W-1:0] w_adj_reg;
  reg  [ WIN_W-1:0] w_win_reg;
  reg  [ IDX_W-1:0] w_lo_reg;
  reg  [ IDX_W-1:0] w_hi_reg;
  reg               w_seen_reg;
  reg               w_late_reg;

  wire [ IDX_W-1:0] w_from_lo;
  wire [ IDX_W-1:0] w_from_hi;
  wire              w_in_region;
  wire              w_done;
  wire              hand_ok;
  wire              ticket_room;

  assign head_pop    = (w_state_reg == W_IDLE) && head_valid;
  assign w_from_lo   = sv_index - w_lo_reg;
  assign w_from_hi   = sv_index - w_hi_reg;
  assign w_in_region = !w_from_lo[IDX_W-1] && w_from_hi[IDX_W-1];
  assign w_done      = sv_valid && (!w_from_hi[IDX_W-1] || (w_from_hi == {IDX_W{1'b1}}));

  // sample ram write, one cycle after the vector
  reg                 wr_en_reg;
  reg [          8:0] wr_addr_reg;
  reg [`FI_VEC_W-1:0] wr_data_reg;

  always @(posedge aclk) begin
    if (!aresetn || flush) begin
      w_state_reg <= W_IDLE;
      w_seen_reg  <= 1'b0;
      w_late_reg  <= 1'b0;
      wr_en_reg   <= 1'b0;
    end else begin
      wr_en_reg <= 1'b0;
      case (w_state_reg)
        W_IDLE: begin
          if (head_pop) begin
            w_state_reg <= W_LOAD;
          end
        end
        W_LOAD: begin
          w_state_reg <= W_ACTIVE;
          w_seen_reg  <= 1'b0;
          w_late_reg  <= 1'b0;
        end
        W_ACTIVE: begin
          if (sv_valid) begin
            w_seen_reg <= 1'b1;

            // the first vector seen must not be past the window start
            if (!w_seen_reg && !w_from_lo[IDX_W-1] && (w_from_lo != {IDX_W{1'b0}})) begin
              w_late_reg <= 1'b1;
            end
            wr_en_reg <= w_in_region;
          end
          if (w_done) begin
            w_state_reg <= W_HAND;
          end
        end
        default: begin
          if (hand_ok) begin
            w_state_reg <= W_IDLE;
          end
        end
      endcase
    end
  end

  always @(posedge aclk) begin
    if (head_pop) begin
      {w_adj_reg, w_id_reg, w_sym_reg, w_log2_reg, w_cp_reg, w_start_reg} <= head;
      w_win_reg <= cfg_cpml_win;
    end
    if (w_state_reg == W_LOAD) begin
      w_lo_reg <= w_start_reg - {{(IDX_W - WIN_W) {1'b0}}, w_win_reg};
      w_hi_reg <= w_start_reg + {{(IDX_W - CP_W - 1) {1'b0}}, {1'b0, w_cp_reg} + {{(CP_W - WIN_W + 1) {1'b0}}, w_win_reg}};
    end
    wr_addr_reg <= sv_index[8:0];
    wr_data_reg <= sv_data;
  end

  // reader context: the same region one fft length later
  localparam R_IDLE = 2'd0;
  localparam R_LOAD = 2'd1;
  localparam R_ACTIVE = 2'd2;
  localparam R_LATE = 2'd3;
  localparam TAG_W = 4 + 8 + 2 * (POS_W - 1);

  reg  [       1:0] r_state_reg;
  reg  [ IDX_W-1:0] r_lo_reg;
  reg  [  CP_W-1:0] r_cp_reg;
  reg  [LOG2_W-1:0] r_log2_reg;
  reg  [ SYM_W-1:0] r_sym_reg;
  reg  [  ID_W-1:0] r_id_reg;
  reg  [ ADJ_W-1:0] r_adj_reg;
  reg  [ WIN_W-1:0] r_win_reg;
  reg  [ POS_W-1:0] r_last_reg;
  reg  [ POS_W-1:0] r_pos_reg;
  reg  [ POS_W-1:0] r_old_reg;
  reg  [       7:0] r_time_reg;

  wire [ IDX_W-1:0] r_from_lo;
  wire              r_request;
  wire [ IDX_W-1:0] fft_len;

  // the reader starts only while its ticket will find room, so no ticket is ever lost
  assign hand_ok   = (w_state_reg == W_HAND) && (r_state_reg == R_IDLE) && ticket_room;
  assign fft_len   = {{(IDX_W - 1) {1'b0}}, 1'b1} << r_log2_reg;
  assign r_from_lo = sv_index - r_lo_reg;
  assign r_request = (r_state_reg == R_ACTIVE) && sv_valid && !r_from_lo[IDX_W-1];

  // product requests, tagged with the window bookkeeping
  reg                  rq_valid_reg;
  reg  [          8:0] rq_addr_reg;
  reg  [    TAG_W-1:0] rq_tag_reg;
  reg  [`FI_VEC_W-1:0] rq_data_reg;
  reg                  ticket_valid_reg;
  reg                  ticket_late_reg;
  reg  [    SYM_W-1:0] ticket_sym_reg;
  reg  [     ID_W-1:0] ticket_id_reg;
  reg  [    ADJ_W-1:0] ticket_adj_reg;

  wire                 rq_first;
  wire                 rq_sub;
  wire                 rq_cand;
  wire                 rq_last;

  assign rq_first = (r_pos_reg == {POS_W{1'b0}});
  assign rq_sub   = !r_old_reg[POS_W-1];
  assign rq_cand  = !r_old_reg[POS_W-1] || (r_old_reg == {POS_W{1'b1}});
  assign rq_last  = (r_pos_reg == r_last_reg);

  always @(posedge aclk) begin
    if (!aresetn || flush) begin
      r_state_reg      <= R_IDLE;
      rq_valid_reg     <= 1'b0;
      ticket_valid_reg <= 1'b0;
    end else begin
      rq_valid_reg     <= r_request;
      ticket_valid_reg <= (r_request && rq_last) || (r_state_reg == R_LATE);
      case (r_state_reg)
        R_IDLE: begin
          if (hand_ok) begin
            r_state_reg <= w_late_reg ? R_LATE : R_LOAD;
          end
        end
        R_LOAD: begin
          r_state_reg <= R_ACTIVE;
        end
        R_ACTIVE: begin
          if (r_request && rq_last) begin
            r_state_reg <= R_IDLE;
          end
        end
        default: begin
          r_state_reg <= R_IDLE;
        end
      endcase
    end
  end

  always @(posedge aclk) begin
    if (hand_ok) begin
      r_lo_reg   <= w_lo_reg;
      r_cp_reg   <= w_cp_reg;
      r_log2_reg <= w_log2_reg;
      r_sym_reg  <= w_sym_reg;
      r_id_reg   <= w_id_reg;
      r_adj_reg  <= w_adj_reg;
      r_win_reg  <= w_win_reg;
      r_last_reg <= w_cp_reg + {{(POS_W - WIN_W - 1) {1'b0}}, w_win_reg, 1'b0} - 1'b1;
    end
    if (r_state_reg == R_LOAD) begin
      r_lo_reg   <= r_lo_reg + fft_len;
      r_pos_reg  <= {POS_W{1'b0}};
      r_old_reg  <= {POS_W{1'b0}} - r_cp_reg;
      r_time_reg <= 8'd1 - r_cp_reg[7:0] - {2'b00, r_win_reg};
    end
    if (r_request) begin
      r_pos_reg  <= r_pos_reg + 1'b1;
      r_old_reg  <= r_old_reg + 1'b1;
      r_time_reg <= r_time_reg + 1'b1;
    end
    ticket_late_reg <= (r_state_reg == R_LATE);
    ticket_sym_reg <= r_sym_reg;
    ticket_id_reg <= r_id_reg;
    ticket_adj_reg <= r_adj_reg;
    rq_addr_reg <= sv_index[8:0] - fft_len[8:0];
    rq_tag_reg <= {
      rq_first, rq_sub, rq_cand, rq_last, r_time_reg, r_pos_reg[POS_W-2:0], r_old_reg[POS_W-2:0]
    };
    rq_data_reg <= sv_data;
  end

  // products, window sums, candidate search and the estimate
  wire                    prod_valid;
  wire        [TAG_W-1:0] prod_tag;
  wire signed [     22:0] prod_re;
  wire signed [     22:0] prod_im;
  wire        [     21:0] prod_energy;

  wire                    best_valid;
  wire signed [      7:0] best_time;
  wire        [     15:0] best_angle;
  wire        [     32:0] best_mag;
  wire        [     29:0] best_phi;
  wire signed [     30:0] best_re;
  wire signed [     30:0] best_im;
  wire        [     15:0] rho;

  fi_cpml_corr #(
      .TAG_W(TAG_W)
  ) u_corr (
      .aclk       (aclk),
      .aresetn    (aresetn),
      .flush      (flush),
      .wr_en      (wr_en_reg),
      .wr_addr    (wr_addr_reg),
      .wr_data    (wr_data_reg),
      .rq_valid   (rq_valid_reg),
      .rq_addr    (rq_addr_reg),
      .rq_tag     (rq_tag_reg),
      .rq_data    (rq_data_reg),
      .prod_valid (prod_valid),
      .prod_tag   (prod_tag),
      .prod_re    (prod_re),
      .prod_im    (prod_im),
      .prod_energy(prod_energy)
  );

  fi_cpml_search #(
      .TAG_W(TAG_W)
  ) u_search (
      .aclk       (aclk),
      .aresetn    (aresetn),
      .flush      (flush),
      .rho        (rho),
      .prod_valid (prod_valid),
      .prod_tag   (prod_tag),
      .prod_re    (prod_re),
      .prod_im    (prod_im),
      .prod_energy(prod_energy),
      .best_valid (best_valid),
      .best_time  (best_time),
      .best_angle (best_angle),
      .best_mag   (best_mag),
      .best_phi   (best_phi),
      .best_re    (best_re),
      .best_im    (best_im)
  );

  fi_cpml_final u_final (
      .aclk        (aclk),
      .aresetn     (aresetn),
      .flush       (flush),
      .cfg_gate    (cfg_gate),
      .acq_start   (acq_start),
      .acq_log2n   (acq_log2n),
      .ticket_valid(ticket_valid_reg),
      .ticket_late (ticket_late_reg),
      .ticket_sym  (ticket_sym_reg),
      .ticket_id   (ticket_id_reg),
      .ticket_adj  (ticket_adj_reg),
      .ticket_room (ticket_room),
      .best_valid  (best_valid),
      .best_time   (best_time),
      .best_angle  (best_angle),
      .best_mag    (best_mag),
      .best_phi    (best_phi),
      .best_re     (best_re),
      .best_im     (best_im),
      .rho         (rho),
      .est_valid   (est_valid),
      .est         (est),
      .sco         (sco),
      .acq_valid   (acq_valid),
      .acq_data    (acq_data)
  );

endmodule
