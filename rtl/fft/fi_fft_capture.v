`include "fi_defs.vh"
`include "fi_fft_defs.vh"

module fi_fft_capture (
    input  wire                         aclk,
    input  wire                         aresetn,
    input  wire                         flush,
    input  wire                         sv_valid,
    input  wire [        `FI_VEC_W-1:0] sv_data,
    input  wire [        `FI_IDX_W-1:0] sv_index,
    input  wire                         tl_valid,
    input  wire [         `FI_TL_W-1:0] tl_event,
    input  wire [        `FI_NPAGE-1:0] page_free,
    input  wire                         written_valid,
    input  wire [       `FI_PAGE_W-1:0] written_page,
    output wire [        `FI_NPAGE-1:0] busy,
    output wire                         claim_valid,
    output wire [       `FI_PAGE_W-1:0] claim_page,
    output wire [       `FI_SLOT_W-1:0] claim_slot,
    output wire [        `FI_SYM_W-1:0] claim_sym,
    output wire                         claim_scs,
    output wire [   `FI_FFT_LOG2_W-1:0] claim_log2,
    output wire [   `FI_HDR_TREF_W-1:0] claim_tref,
    output wire [      `FI_EPOCH_W-1:0] claim_epoch,
    output wire [    `FI_FFT_END_W-1:0] claim_end,
    output wire                         drop_valid,
    output wire [       `FI_SLOT_W-1:0] drop_slot,
    output wire [        `FI_SYM_W-1:0] drop_sym,
    output wire [      `FI_EPOCH_W-1:0] drop_epoch,
    output wire                         events_room,
    output wire                         sample_valid,
    output wire [    `FI_FFT_END_W-1:0] sample_index,
    output wire                         wr_valid,
    output wire [        `FI_VEC_W-1:0] wr_data,
    output wire                         frame_valid,
    output wire [   `FI_FFT_DESC_W-1:0] frame_desc,
    output wire                         scale_valid,
    output wire [4*`FI_FFT_SCALE_W-1:0] scale_data
);

  localparam IDX_W = `FI_IDX_W;
  localparam CP_W = `FI_CP_W;
  localparam BACKOFF_W = `FI_BACKOFF_W;
  localparam OFFSET_W = CP_W + 1;
  localparam LOG2_W = `FI_FFT_LOG2_W;
  localparam SLOT_W = `FI_SLOT_W;
  localparam SYM_W = `FI_SYM_W;
  localparam RAMP_W = `FI_RAMP_W;
  localparam CPE_W = 16;
  localparam PRB_W = `FI_PRB_W;
  localparam EPOCH_W = `FI_EPOCH_W;
  localparam PAGE_W = `FI_PAGE_W;
  localparam NPAGE = `FI_NPAGE;
  localparam TREF_W = `FI_HDR_TREF_W;
  localparam COUNT_W = 12;
  localparam END_W = `FI_FFT_END_W;

  // queued event: window start, then the fields kept from the announcement
  localparam EV_START_LSB = 0;
  localparam EV_LOG2_LSB = EV_START_LSB + IDX_W;
  localparam EV_SCS_LSB = EV_LOG2_LSB + LOG2_W;
  localparam EV_SYM_LSB = EV_SCS_LSB + 1;
  localparam EV_SLOT_LSB = EV_SYM_LSB + SYM_W;
  localparam EV_RAMP_LSB = EV_SLOT_LSB + SLOT_W;
  localparam EV_CPE_LSB = EV_RAMP_LSB + RAMP_W;
  localparam EV_NPRB_LSB = EV_CPE_LSB + CPE_W;
  localparam EV_EPOCH_LSB = EV_NPRB_LSB + PRB_W;
  localparam EV_BACKOFF_LSB = EV_EPOCH_LSB + EPOCH_W;
  localparam EV_W = EV_BACKOFF_LSB + BACKOFF_W;

  wire clear_n;

  assign clear_n = aresetn && !flush;

  // window start of each announced symbol, start + cp - backoff
  reg                   ann_valid_reg;
  reg  [     IDX_W-1:0] ann_start_reg;
  reg  [EV_W-IDX_W-1:0] ann_fields_reg;
  reg  [  OFFSET_W-1:0] ann_offset_reg;

  wire [     IDX_W-1:0] ann_window;
  wire [      EV_W-1:0] ann_entry;

  always @(posedge aclk) begin
    if (!clear_n) begin
      ann_valid_reg <= 1'b0;
    end else begin
      ann_valid_reg <= tl_valid;
    end
  end

  always @(posedge aclk) begin
    if (tl_valid) begin
      ann_start_reg <= tl_event[`FI_TL_START_LSB+:IDX_W];
      ann_fields_reg <= {
        tl_event[`FI_TL_BACKOFF_LSB+:BACKOFF_W],
        tl_event[`FI_TL_EPOCH_LSB+:EPOCH_W],
        tl_event[`FI_TL_NPRB_LSB+:PRB_W],
        tl_event[`FI_TL_CPE_LSB+:CPE_W],
        tl_event[`FI_TL_RAMP_LSB+:RAMP_W],
        tl_event[`FI_TL_SLOT_LSB+:SLOT_W],
        tl_event[`FI_TL_SYM_LSB+:SYM_W],
        tl_event[`FI_TL_SCS_LSB],
        tl_event[`FI_TL_LOG2_LSB+:LOG2_W]
      };
      ann_offset_reg <= {1'b0, tl_event[`FI_TL_CP_LSB+:CP_W]} -
          {{(OFFSET_W - BACKOFF_W) {1'b0}}, tl_event[`FI_TL_BACKOFF_LSB+:BACKOFF_W]};
    end
  end

  assign ann_window = ann_start_reg + {{(IDX_W - OFFSET_W) {ann_offset_reg[OFFSET_W-1]}}, ann_offset_reg};
  assign ann_entry = {ann_fields_reg, ann_window};

  // four pending events, sized in the front-end numerics
  localparam EVENTS_LOG2 = 2;
  localparam EVENTS = 1 << EVENTS_LOG2;

  wire                 head_valid;
  wire [     EV_W-1:0] head;
  wire                 head_pop;
  /* verilator lint_off UNUSEDSIGNAL */
  wire                 events_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [EVENTS_LOG2:0] events_count;

  fi_fifo #(
      .WIDTH     (EV_W),
      .DEPTH_LOG2(EVENTS_LOG2)
  ) u_events (
      .aclk   (aclk),
      .aresetn(clear_n),
      .s_valid(ann_valid_reg),
      .s_ready(events_ready),
      .s_data (ann_entry),
      .m_valid(head_valid),
      .m_ready(head_pop),
      .m_data (head),
      .count  (events_count)
  );

  // room for one more event, counting those announced and not yet queued
  reg [EVENTS_LOG2+1:0] events_held;
  reg                   room_reg;

  always @(*) begin
    events_held = {1'b0, events_count} + {{(EVENTS_LOG2 + 1) {1'b0}}, ann_valid_reg} +
        {{(EVENTS_LOG2 + 1) {1'b0}}, tl_valid};
  end

  always @(posedge aclk) begin
    if (!clear_n) begin
      room_reg <= 1'b1;
    end else begin
      room_reg <= events_held < EVENTS;
    end
  end

  assign events_room = room_reg;

  // sample input
  reg                 in_valid_reg;
  reg [`FI_VEC_W-1:0] in_data_reg;
  reg [    IDX_W-1:0] in_index_reg;

  always @(posedge aclk) begin
    if (!clear_n) begin
      in_valid_reg <= 1'b0;
    end else begin
      in_valid_reg <= sv_valid;
    end
  end

  always @(posedge aclk) begin
    if (sv_valid) begin
      in_data_reg  <= sv_data;
      in_index_reg <= sv_index;
    end
  end

  // window detection
  reg                   capture_reg;
  reg     [COUNT_W-1:0] count_reg;
  reg     [COUNT_W-1:0] mask_reg;
  reg     [  NPAGE-1:0] busy_reg;

  wire    [  IDX_W-1:0] head_start;
  wire    [  IDX_W-1:0] distance;
  wire                  at_start;
  wire                  passed;
  wire                  begin_window;
  wire                  miss_window;
  wire    [  NPAGE-1:0] candidates;
  reg     [ PAGE_W-1:0] lowest;
  wire                  any_free;
  wire    [ LOG2_W-1:0] head_log2;
  wire    [  END_W-1:0] head_end;
  wire                  take;
  wire                  last;

  integer               page;

  assign head_start = head[EV_START_LSB+:IDX_W];
  assign head_log2 = head[EV_LOG2_LSB+:LOG2_W];
  assign head_end = head_start[END_W-1:0] + ({{(END_W - 1) {1'b0}}, 1'b1} << head_log2) +
      {{(END_W - BACKOFF_W) {1'b0}}, head[EV_BACKOFF_LSB+:BACKOFF_W]} - 1'b1;
  assign distance = in_index_reg - head_start;
  assign at_start = (distance == {IDX_W{1'b0}});
  assign passed = !distance[IDX_W-1] && !at_start;
  assign begin_window = in_valid_reg && head_valid && !capture_reg && at_start;
  assign miss_window = in_valid_reg && head_valid && !capture_reg && passed;
  assign head_pop = begin_window || miss_window;

  // lowest free page that is not still being written
  assign candidates = page_free & ~busy_reg;
  assign any_free = (candidates != {NPAGE{1'b0}});

  always @(*) begin
    lowest = {PAGE_W{1'b0}};
    for (page = NPAGE - 1; page >= 0; page = page - 1) begin
      if (candidates[page]) begin
        lowest = page[PAGE_W-1:0];
      end
    end
  end

  assign take = (begin_window && any_free) || (capture_reg && in_valid_reg);
  assign last = capture_reg && in_valid_reg && (count_reg == mask_reg);

  always @(posedge aclk) begin
    if (!clear_n) begin
      capture_reg <= 1'b0;
      count_reg   <= {COUNT_W{1'b0}};
      mask_reg    <= {COUNT_W{1'b0}};
      busy_reg    <= {NPAGE{1'b0}};
    end else begin
      if (begin_window && any_free) begin
        capture_reg <= 1'b1;
        count_reg   <= {{(COUNT_W - 1) {1'b0}}, 1'b1};
        mask_reg    <= ({{(COUNT_W - 1) {1'b0}}, 1'b1} << head_log2) - 1'b1;
      end else if (capture_reg && in_valid_reg) begin
        count_reg <= count_reg + 1'b1;
        if (last) begin
          capture_reg <= 1'b0;
        end
      end

      for (page = 0; page < NPAGE; page = page + 1) begin
        if (begin_window && any_free && (lowest == page[PAGE_W-1:0])) begin
          busy_reg[page] <= 1'b1;
        end else if (written_valid && (written_page == page[PAGE_W-1:0])) begin
          busy_reg[page] <= 1'b0;
        end
      end
    end
  end

  // page events and the descriptor of the transform
  reg                 claim_valid_reg;
  reg                 drop_valid_reg;
  reg [   PAGE_W-1:0] claim_page_reg;
  reg [     EV_W-1:0] event_reg;
  reg [    END_W-1:0] end_reg;
  reg                 wr_valid_reg;
  reg                 wr_first_reg;
  reg                 wr_last_reg;
  reg [`FI_VEC_W-1:0] wr_data_reg;

  always @(posedge aclk) begin
    if (!clear_n) begin
      claim_valid_reg <= 1'b0;
      drop_valid_reg  <= 1'b0;
      wr_valid_reg    <= 1'b0;
      wr_first_reg    <= 1'b0;
      wr_last_reg     <= 1'b0;
    end else begin
      claim_valid_reg <= begin_window && any_free;
      drop_valid_reg  <= (begin_window && !any_free) || miss_window;
      wr_valid_reg    <= take;
      wr_first_reg    <= begin_window && any_free;
      wr_last_reg     <= last;
    end
  end

  always @(posedge aclk) begin
    if (head_pop) begin
      event_reg      <= head;
      claim_page_reg <= lowest;
      end_reg        <= head_end;
    end
    if (take) begin
      wr_data_reg <= in_data_reg;
    end
  end

  assign busy = busy_reg;
  assign sample_valid = in_valid_reg;
  assign sample_index = in_index_reg[END_W-1:0];
  assign claim_valid = claim_valid_reg;
  assign claim_page = claim_page_reg;
  assign claim_slot = event_reg[EV_SLOT_LSB+:SLOT_W];
  assign claim_sym = event_reg[EV_SYM_LSB+:SYM_W];
  assign claim_scs = event_reg[EV_SCS_LSB];
  assign claim_log2 = event_reg[EV_LOG2_LSB+:LOG2_W];
  assign claim_tref = event_reg[EV_RAMP_LSB+RAMP_W-TREF_W+:TREF_W];
  assign claim_epoch = event_reg[EV_EPOCH_LSB+:EPOCH_W];
  assign claim_end = end_reg;
  assign drop_valid = drop_valid_reg;
  assign drop_slot = event_reg[EV_SLOT_LSB+:SLOT_W];
  assign drop_sym = event_reg[EV_SYM_LSB+:SYM_W];
  assign drop_epoch = event_reg[EV_EPOCH_LSB+:EPOCH_W];

  assign wr_valid = wr_valid_reg;
  assign wr_data = wr_data_reg;
  assign frame_valid = claim_valid_reg;
  assign frame_desc = {
    event_reg[EV_CPE_LSB+:CPE_W],
    event_reg[EV_RAMP_LSB+:RAMP_W],
    event_reg[EV_NPRB_LSB+:PRB_W],
    event_reg[EV_LOG2_LSB+:LOG2_W],
    claim_page_reg
  };

  // window energy of each antenna, carry-save over two cycles
  localparam NANT = 4;
  localparam IQ_W = 16;
  localparam SQ_W = 2 * IQ_W;
  localparam LOW_W = 32;
  localparam HIGH_W = 12;
  localparam ENERGY_W = LOW_W + HIGH_W;
  localparam LENGTH_W = 6;
  localparam SHIFT_W = `FI_FFT_SHIFT_W;
  localparam EXP_W = `FI_EXP_W;
  localparam SCALE_W = `FI_FFT_SCALE_W;

  reg              sq_valid_reg;
  reg              sq_first_reg;
  reg              sq_last_reg;
  reg              sum_valid_reg;
  reg              sum_first_reg;
  reg              sum_last_reg;
  reg              acc_first_reg;
  reg              acc_last_reg;
  reg              acc_valid_reg;
  reg              energy_done_reg;
  reg              length_done_reg;
  reg              scale_valid_reg;
  reg [LOG2_W-1:0] energy_log2_reg;
  reg [LOG2_W-1:0] scale_log2_reg;

  always @(posedge aclk) begin
    if (!clear_n) begin
      sq_valid_reg    <= 1'b0;
      sq_first_reg    <= 1'b0;
      sq_last_reg     <= 1'b0;
      sum_valid_reg   <= 1'b0;
      sum_first_reg   <= 1'b0;
      sum_last_reg    <= 1'b0;
      acc_valid_reg   <= 1'b0;
      acc_first_reg   <= 1'b0;
      acc_last_reg    <= 1'b0;
      energy_done_reg <= 1'b0;
      length_done_reg <= 1'b0;
      scale_valid_reg <= 1'b0;
    end else begin
      sq_valid_reg    <= wr_valid_reg;
      sq_first_reg    <= wr_valid_reg && wr_first_reg;
      sq_last_reg     <= wr_valid_reg && wr_last_reg;
      sum_valid_reg   <= sq_valid_reg;
      sum_first_reg   <= sq_first_reg;
      sum_last_reg    <= sq_last_reg;
      acc_valid_reg   <= sum_valid_reg;
      acc_first_reg   <= sum_first_reg;
      acc_last_reg    <= sum_last_reg;
      energy_done_reg <= acc_last_reg;
      length_done_reg <= energy_done_reg;
      scale_valid_reg <= length_done_reg;
    end
  end

  always @(posedge aclk) begin
    // the next window can begin before this one is scaled, so the size is
    // kept a second time at the last sample
    if (wr_valid_reg && wr_first_reg) begin
      energy_log2_reg <= claim_log2;
    end
    if (wr_valid_reg && wr_last_reg) begin
      scale_log2_reg <= energy_log2_reg;
    end
  end

  genvar a;
  generate
    for (a = 0; a < NANT; a = a + 1) begin : g_energy
      reg         [    SQ_W-1:0] sq_re_reg;
      reg         [    SQ_W-1:0] sq_im_reg;
      reg         [    SQ_W-1:0] sum_reg;
      reg         [   LOW_W-1:0] low_reg;
      reg                        carry_reg;
      reg         [  HIGH_W-1:0] high_reg;
      reg         [LENGTH_W-1:0] length_reg;
      reg         [ SCALE_W-1:0] scale_reg;

      wire signed [    IQ_W-1:0] re;
      wire signed [    IQ_W-1:0] im;
      wire        [     LOW_W:0] low_sum;
      wire        [ENERGY_W-1:0] energy;
      reg         [LENGTH_W-1:0] length;
      wire        [  LENGTH_W:0] magnitude;
      wire signed [  LENGTH_W:0] shift_raw;
      wire signed [ SHIFT_W-1:0] shift;
      wire signed [   EXP_W-1:0] exponent;

      integer                    bit_index;

      assign re = wr_data_reg[2*a*IQ_W+:IQ_W];
      assign im = wr_data_reg[(2*a+1)*IQ_W+:IQ_W];

      // squares, then their sum (at most 2^31)
      always @(posedge aclk) begin
        if (wr_valid_reg) begin
          sq_re_reg <= re * re;
          sq_im_reg <= im * im;
        end
        if (sq_valid_reg) begin
          sum_reg <= sq_re_reg + sq_im_reg;
        end
      end

      // low word, then the carry into the high word a cycle later
      assign low_sum = sum_first_reg ? {1'b0, sum_reg} : ({1'b0, low_reg} + {1'b0, sum_reg});

      always @(posedge aclk) begin
        if (!clear_n) begin
          carry_reg <= 1'b0;
          high_reg  <= {HIGH_W{1'b0}};
        end else begin
          if (sum_valid_reg) begin
            carry_reg <= low_sum[LOW_W];
          end else begin
            carry_reg <= 1'b0;
          end
          if (acc_valid_reg && acc_first_reg) begin
            high_reg <= {{(HIGH_W - 1) {1'b0}}, carry_reg};
          end else begin
            high_reg <= high_reg + {{(HIGH_W - 1) {1'b0}}, carry_reg};
          end
        end
      end

      always @(posedge aclk) begin
        if (sum_valid_reg) begin
          low_reg <= low_sum[LOW_W-1:0];
        end
      end

      // bit length of the energy
      assign energy = {high_reg, low_reg};

      always @(*) begin
        length = {LENGTH_W{1'b0}};
        for (bit_index = 0; bit_index < ENERGY_W; bit_index = bit_index + 1) begin
          if (energy[bit_index]) begin
            length = bit_index[LENGTH_W-1:0] + 1'b1;
          end
        end
      end

      always @(posedge aclk) begin
        if (energy_done_reg) begin
          length_reg <= length;
        end
      end

      // M = floor((L + K + 1) / 2), t = max(M - K - 8, -8), e = t + K - 7
      assign magnitude = ({1'b0, length_reg} + {{(LENGTH_W + 1 - LOG2_W) {1'b0}}, scale_log2_reg} + 1'b1) >> 1;
      assign shift_raw = $signed(
          magnitude
      ) - $signed(
          {{(LENGTH_W + 1 - LOG2_W) {1'b0}}, scale_log2_reg}
      ) - $signed(
          7'sd8
      );
      assign shift = (shift_raw < -7'sd8) ? -5'sd8 : shift_raw[SHIFT_W-1:0];
      assign exponent = {shift[SHIFT_W-1], shift} + $signed({2'b00, scale_log2_reg}) - 6'sd7;

      always @(posedge aclk) begin
        if (length_done_reg) begin
          scale_reg <= {exponent, shift};
        end
      end

      assign scale_data[a*SCALE_W+:SCALE_W] = scale_reg;
    end
  endgenerate

  assign scale_valid = scale_valid_reg;

endmodule
