`include "fi_defs.vh"

module fi_ingress_meas (
    input  wire                  aclk,
    input  wire                  aresetn,
    input  wire                  flush,
    input  wire                  vec_valid,
    input  wire [ `FI_VEC_W-1:0] vec_data,
    input  wire [ `FI_IDX_W-1:0] vec_index,
    input  wire [  `FI_NANT-1:0] vec_clip,
    /* verilator lint_off UNUSEDSIGNAL */  // only the symbol position fields are needed
    input  wire                  tl_valid,
    input  wire [  `FI_TL_W-1:0] tl_event,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [          11:0] cfg_clip_thr,
    input  wire [           4:0] cfg_pwr_log2win,
    output wire                  clip_valid,
    output wire [           3:0] clip_flags,
    output wire [ `FI_SYM_W-1:0] clip_sym,
    output wire [`FI_SLOT_W-1:0] clip_slot,
    output wire                  pwr_valid,
    output wire [      4*32-1:0] pwr,
    output wire [      4*16-1:0] clip_count
);

  localparam NANT = `FI_NANT;
  localparam IQ_W = `FI_IQ_W;
  localparam CPLX_W = `FI_CPLX_W;
  localparam IDX_W = `FI_IDX_W;
  localparam SYM_W = `FI_SYM_W;
  localparam SLOT_W = `FI_SLOT_W;
  localparam CNT_W = 12;
  localparam EVENT_W = 2 * IDX_W + SYM_W + SLOT_W;

  // symbol of each vector from the last two events
  reg  [EVENT_W-1:0] event_reg       [0:1];
  reg  [        1:0] event_count_reg;
  reg                event_head_reg;

  wire [  IDX_W-1:0] event_len;
  wire [EVENT_W-1:0] head_event;
  wire [  IDX_W-1:0] head_start;
  wire               event_push;
  wire               event_pop;

  assign event_len = ({{(IDX_W - 1) {1'b0}}, 1'b1} << tl_event[`FI_TL_LOG2_LSB+:4]) +
      {{(IDX_W - `FI_CP_W) {1'b0}}, tl_event[`FI_TL_CP_LSB+:`FI_CP_W]};
  assign head_event = event_reg[event_head_reg];
  assign head_start = head_event[0+:IDX_W];
  assign event_push = tl_valid;

  always @(posedge aclk) begin
    if (!aresetn || flush) begin
      event_count_reg <= 2'd0;
      event_head_reg  <= 1'b0;
    end else begin
      if (event_pop) begin
        event_head_reg <= !event_head_reg;
      end
      if (event_push && event_count_reg == 2'd2 && !event_pop) begin
        event_head_reg <= !event_head_reg;
      end else begin
        event_count_reg <= event_count_reg + {1'b0, event_push} - {1'b0, event_pop};
      end
    end
  end

  // a third event overwrites the oldest
  always @(posedge aclk) begin
    if (event_push) begin
      event_reg[event_head_reg^event_count_reg[0]] <= {
        tl_event[`FI_TL_SLOT_LSB+:SLOT_W],
        tl_event[`FI_TL_SYM_LSB+:SYM_W],
        tl_event[`FI_TL_START_LSB+:IDX_W] + event_len,
        tl_event[`FI_TL_START_LSB+:IDX_W]
      };
    end
  end

  // vector position against the symbols
  reg               m_valid_reg;
  reg  [  NANT-1:0] m_clip_reg;
  reg               m_head_due_reg;
  reg               m_end_due_reg;
  reg               sym_active_reg;
  reg  [ IDX_W-1:0] sym_end_reg;
  reg  [ SYM_W-1:0] sym_reg;
  reg  [SLOT_W-1:0] slot_reg;
  reg  [ CNT_W-1:0] sym_count_reg  [0:NANT-1];
  reg  [  NANT-1:0] sym_flags_reg;
  reg               clip_valid_reg;
  reg  [  NANT-1:0] clip_flags_reg;
  reg  [ SYM_W-1:0] clip_sym_reg;
  reg  [SLOT_W-1:0] clip_slot_reg;
  reg  [      15:0] clip_total_reg [0:NANT-1];

  wire [ IDX_W-1:0] from_head;
  wire [ IDX_W-1:0] from_end;
  wire              switch_now;
  reg  [  NANT-1:0] flags_next;
  reg  [  NANT-1:0] flags_new;

  assign from_head  = vec_index - head_start;
  assign from_end   = vec_index - sym_end_reg;
  assign switch_now = m_valid_reg && m_head_due_reg;
  assign event_pop  = switch_now;

  always @(posedge aclk) begin
    if (!aresetn || flush) begin
      m_valid_reg <= 1'b0;
    end else begin
      m_valid_reg <= vec_valid;
    end
  end

  always @(posedge aclk) begin
    m_clip_reg     <= vec_clip;
    m_head_due_reg <= (event_count_reg != 2'd0) && !from_head[IDX_W-1];
    m_end_due_reg  <= !from_end[IDX_W-1];
  end

  integer a;

  integer f;

  always @(*) begin
    flags_next = switch_now ? {NANT{1'b0}} : sym_flags_reg;
    flags_new  = {NANT{1'b0}};
    for (f = 0; f < NANT; f = f + 1) begin
      if (m_clip_reg[f] && (cfg_clip_thr != {CNT_W{1'b0}}) &&
          ((switch_now ? {{(CNT_W - 1) {1'b0}}, 1'b1} : sym_count_reg[f] + 1'b1) == cfg_clip_thr) &&
          (switch_now || (sym_count_reg[f] != {CNT_W{1'b1}}))) begin
        flags_new[f] = 1'b1;
      end
    end
    flags_next = flags_next | flags_new;
  end

  always @(posedge aclk) begin
    if (!aresetn || flush) begin
      sym_active_reg <= 1'b0;
      sym_flags_reg  <= {NANT{1'b0}};
      clip_valid_reg <= 1'b0;
      for (a = 0; a < NANT; a = a + 1) begin
        sym_count_reg[a]  <= {CNT_W{1'b0}};
        clip_total_reg[a] <= 16'd0;
      end
    end else begin
      clip_valid_reg <= 1'b0;
      if (m_valid_reg) begin
        for (a = 0; a < NANT; a = a + 1) begin
          if (m_clip_reg[a]) begin
            clip_total_reg[a] <= clip_total_reg[a] + 1'b1;
          end
        end
        if (switch_now) begin
          sym_active_reg <= 1'b1;
          sym_flags_reg  <= flags_next;
          for (a = 0; a < NANT; a = a + 1) begin
            sym_count_reg[a] <= {{(CNT_W - 1) {1'b0}}, m_clip_reg[a]};
          end
        end else if (sym_active_reg && m_end_due_reg) begin
          sym_active_reg <= 1'b0;
        end else if (sym_active_reg) begin
          sym_flags_reg <= flags_next;
          for (a = 0; a < NANT; a = a + 1) begin
            if (m_clip_reg[a] && (sym_count_reg[a] != {CNT_W{1'b1}})) begin
              sym_count_reg[a] <= sym_count_reg[a] + 1'b1;
            end
          end
        end
        if ((switch_now || sym_active_reg && !m_end_due_reg) && (flags_new != {NANT{1'b0}})) begin
          clip_valid_reg <= 1'b1;
        end
      end
    end
  end

  always @(posedge aclk) begin
    if (switch_now) begin
      sym_end_reg <= head_event[IDX_W+:IDX_W];
      sym_reg     <= head_event[2*IDX_W+:SYM_W];
      slot_reg    <= head_event[2*IDX_W+SYM_W+:SLOT_W];
    end
    clip_flags_reg <= flags_next;
    clip_sym_reg   <= switch_now ? head_event[2*IDX_W+:SYM_W] : sym_reg;
    clip_slot_reg  <= switch_now ? head_event[2*IDX_W+SYM_W+:SLOT_W] : slot_reg;
  end

  // power over 2^w vectors, the 64-bit sum added in two halves
  reg  [    31:0] window_count_reg;
  reg  [     3:0] p_valid_reg;
  reg  [     3:0] p_last_reg;
  reg  [    31:0] square_re_reg    [0:NANT-1];
  reg  [    31:0] square_im_reg    [0:NANT-1];
  reg  [    31:0] energy_reg       [0:NANT-1];
  reg  [    31:0] low_reg          [0:NANT-1];
  reg  [    31:0] last_low_reg     [0:NANT-1];
  reg  [NANT-1:0] carry_reg;
  reg  [    31:0] high_reg         [0:NANT-1];
  reg  [    63:0] total_reg        [0:NANT-1];
  reg             pwr_valid_reg;
  reg  [4*32-1:0] pwr_reg;

  wire [    31:0] window_mask;
  wire            window_last;

  assign window_mask = (32'd1 << cfg_pwr_log2win) - 32'd1;
  assign window_last = (window_count_reg >= window_mask);

  integer p;

  always @(posedge aclk) begin
    if (!aresetn || flush) begin
      window_count_reg <= 32'd0;
      p_valid_reg      <= 4'd0;
      pwr_valid_reg    <= 1'b0;
      for (p = 0; p < NANT; p = p + 1) begin
        low_reg[p]  <= 32'd0;
        high_reg[p] <= 32'd0;
      end
    end else begin
      p_valid_reg   <= {p_valid_reg[2:0], vec_valid};
      pwr_valid_reg <= p_valid_reg[3] && p_last_reg[3];
      if (vec_valid) begin
        window_count_reg <= window_last ? 32'd0 : window_count_reg + 32'd1;
      end
      for (p = 0; p < NANT; p = p + 1) begin
        if (p_valid_reg[1]) begin
          low_reg[p] <= p_last_reg[1] ? 32'd0 : low_reg[p] + energy_reg[p];
        end
        if (p_valid_reg[2]) begin
          high_reg[p] <= p_last_reg[2] ? 32'd0 : high_reg[p] + {31'd0, carry_reg[p]};
        end
      end
    end
  end

  always @(posedge aclk) begin
    p_last_reg <= {p_last_reg[2:0], window_last};
  end

  genvar g;
  generate
    for (g = 0; g < NANT; g = g + 1) begin : g_power
      wire signed [IQ_W-1:0] out_re;
      wire signed [IQ_W-1:0] out_im;
      wire        [    32:0] low_sum;

      assign out_re  = vec_data[g*CPLX_W+:IQ_W];
      assign out_im  = vec_data[g*CPLX_W+IQ_W+:IQ_W];
      assign low_sum = {1'b0, low_reg[g]} + {1'b0, energy_reg[g]};

      always @(posedge aclk) begin
        square_re_reg[g] <= out_re * out_re;
        square_im_reg[g] <= out_im * out_im;
        energy_reg[g]    <= square_re_reg[g] + square_im_reg[g];
        if (p_valid_reg[1]) begin
          carry_reg[g]    <= low_sum[32];
          last_low_reg[g] <= low_sum[31:0];
        end
        if (p_valid_reg[2] && p_last_reg[2]) begin
          total_reg[g] <= {high_reg[g] + {31'd0, carry_reg[g]}, last_low_reg[g]};
        end
        if (p_valid_reg[3] && p_last_reg[3]) begin
          pwr_reg[g*32+:32] <= total_reg[g][{1'b0, cfg_pwr_log2win}+:32];
        end
      end
    end
  endgenerate

  assign clip_valid = clip_valid_reg;
  assign clip_flags = clip_flags_reg;
  assign clip_sym   = clip_sym_reg;
  assign clip_slot  = clip_slot_reg;
  assign pwr_valid  = pwr_valid_reg;
  assign pwr        = pwr_reg;

  generate
    for (g = 0; g < NANT; g = g + 1) begin : g_count
      assign clip_count[g*16+:16] = clip_total_reg[g];
    end
  endgenerate

endmodule
