`include "fi_defs.vh"
`include "fi_fft_defs.vh"

module fi_fft_output (
    input  wire                         aclk,
    input  wire                         aresetn,
    input  wire                         flush,
    input  wire                         in_valid,
    input  wire                         in_tag,
    input  wire [    8*`FI_FFT_Y_W-1:0] in_data,
    input  wire                         desc_valid,
    input  wire [   `FI_FFT_DESC_W-1:0] desc_data,
    input  wire                         scale_valid,
    input  wire [4*`FI_FFT_SCALE_W-1:0] scale_data,
    output wire                         wr_en,
    output wire [       `FI_PAGE_W-1:0] wr_page,
    output wire [         `FI_SC_W-1:0] wr_addr,
    output wire [  `FI_PAGE_WORD_W-1:0] wr_data,
    output wire                         written_valid,
    output wire [       `FI_PAGE_W-1:0] written_page,
    output wire [      4*`FI_EXP_W-1:0] written_exps
);

  localparam NANT = 4;
  localparam Y_W = `FI_FFT_Y_W;
  localparam IQ_W = 16;
  localparam LOG2_W = `FI_FFT_LOG2_W;
  localparam PAGE_W = `FI_PAGE_W;
  localparam PRB_W = `FI_PRB_W;
  localparam RAMP_W = `FI_RAMP_W;
  localparam CPE_W = 16;
  localparam SC_W = `FI_SC_W;
  localparam EXP_W = `FI_EXP_W;
  localparam SHIFT_W = `FI_FFT_SHIFT_W;
  localparam SCALE_W = `FI_FFT_SCALE_W;
  localparam SCALE_DEPTH_LOG2 = 4;
  localparam POS_W = 12;
  localparam BIN_W = POS_W + 1;
  localparam ADDR_W = BIN_W + 1;
  localparam WIDE_W = Y_W + 9;
  localparam [SHIFT_W-1:0] SHIFT_BIAS = 5'd8;
  localparam [RAMP_W-1:0] PHASE_HALF = 20'd128;
  localparam signed [WIDE_W-1:0] WORD_MAX = 32767;
  localparam signed [WIDE_W-1:0] WORD_MIN = -32768;

  wire clear_n;

  assign clear_n = aresetn && !flush;

  // descriptors and scales, one of each per transform
  wire [`FI_FFT_DESC_W-1:0] desc_head;
  wire [     4*SCALE_W-1:0] scale_head;
  wire                      start;
  /* verilator lint_off UNUSEDSIGNAL */  // both queues are checked by the checker
  wire                      desc_head_valid;
  wire                      scale_head_valid;
  wire                      desc_ready;
  wire [               1:0] desc_count;
  wire                      scale_ready;
  wire [SCALE_DEPTH_LOG2:0] scale_count;
  /* verilator lint_on UNUSEDSIGNAL */

  assign start = in_valid && in_tag;

  fi_fifo #(
      .WIDTH     (`FI_FFT_DESC_W),
      .DEPTH_LOG2(1)
  ) u_desc (
      .aclk   (aclk),
      .aresetn(clear_n),
      .s_valid(desc_valid),
      .s_ready(desc_ready),
      .s_data (desc_data),
      .m_valid(desc_head_valid),
      .m_ready(start),
      .m_data (desc_head),
      .count  (desc_count)
  );

  fi_fifo #(
      .WIDTH     (4 * SCALE_W),
      .DEPTH_LOG2(SCALE_DEPTH_LOG2)
  ) u_scale (
      .aclk   (aclk),
      .aresetn(clear_n),
      .s_valid(scale_valid),
      .s_ready(scale_ready),
      .s_data (scale_data),
      .m_valid(scale_head_valid),
      .m_ready(start),
      .m_data (scale_head),
      .count  (scale_count)
  );

  // transform in progress. Two sets of parameters alternate, because the
  // first bins of a transform enter while the last bins of the one before
  // are still in the pipeline. Every stage carries the set it uses.
  wire [   LOG2_W-1:0] head_log2;
  wire [    POS_W-1:0] head_mask;
  wire [    PRB_W-1:0] head_nprb;
  wire [    CPE_W-1:0] head_cpe;

  reg                  active_reg;
  reg  [    POS_W-1:0] pos_reg;
  reg  [    POS_W-1:0] mask_reg;
  reg                  set_reg;
  reg  [   PAGE_W-1:0] page_reg      [0:1];
  reg  [   LOG2_W-1:0] log2_reg      [0:1];
  reg  [    BIN_W-1:0] size_reg      [0:1];
  reg  [     SC_W-1:0] low_edge_reg  [0:1];
  reg  [     SC_W-1:0] width_reg     [0:1];
  reg  [   RAMP_W-1:0] ramp_reg      [0:1];
  reg  [   RAMP_W-1:0] phase_base_reg[0:1];
  reg  [4*SCALE_W-1:0] scale_reg     [0:1];

  wire                 next_set;

  assign head_log2 = desc_head[`FI_FFT_D_LOG2_LSB+:LOG2_W];
  assign head_mask = ({{(POS_W - 1) {1'b0}}, 1'b1} << head_log2) - 1'b1;
  assign head_nprb = desc_head[`FI_FFT_D_NPRB_LSB+:PRB_W];
  assign head_cpe  = desc_head[`FI_FFT_D_CPE_LSB+:CPE_W];

  assign next_set  = !set_reg;

  always @(posedge aclk) begin
    if (start) begin
      mask_reg                 <= head_mask;
      page_reg[next_set]       <= desc_head[`FI_FFT_D_PAGE_LSB+:PAGE_W];
      log2_reg[next_set]       <= head_log2;
      size_reg[next_set]       <= {1'b0, head_mask} + 1'b1;
      low_edge_reg[next_set]   <= {1'b0, head_nprb, 2'b00} + {2'b00, head_nprb, 1'b0};
      width_reg[next_set]      <= {head_nprb, 3'b000} + {1'b0, head_nprb, 2'b00};
      ramp_reg[next_set]       <= desc_head[`FI_FFT_D_RAMP_LSB+:RAMP_W];
      phase_base_reg[next_set] <= {head_cpe, 4'b0000} + PHASE_HALF;
      scale_reg[next_set]      <= scale_head;
    end
  end

  // stage 0: bins of this transform
  wire             accept;
  wire [POS_W-1:0] cur_pos;
  wire             cur_last;

  reg              valid1_reg;
  reg              last1_reg;
  reg              set1_reg;
  reg  [POS_W-1:0] pos1_reg;
  reg  [8*Y_W-1:0] data1_reg;

  assign accept   = in_valid && (start || active_reg);
  assign cur_pos  = start ? {POS_W{1'b0}} : pos_reg;
  assign cur_last = (cur_pos == (start ? head_mask : mask_reg));

  always @(posedge aclk) begin
    if (!clear_n) begin
      active_reg <= 1'b0;
      pos_reg    <= {POS_W{1'b0}};
      set_reg    <= 1'b0;
      valid1_reg <= 1'b0;
      last1_reg  <= 1'b0;
    end else begin
      valid1_reg <= accept;
      last1_reg  <= accept && cur_last;
      if (start) begin
        set_reg <= next_set;
      end
      if (accept) begin
        pos_reg    <= cur_pos + 1'b1;
        active_reg <= !cur_last;
      end
    end
  end

  always @(posedge aclk) begin
    if (accept) begin
      pos1_reg  <= cur_pos;
      set1_reg  <= start ? next_set : set_reg;
      data1_reg <= in_data;
    end
  end

  // stage 1: signed bin from the bit-reversed position, first scaling step
  wire [        POS_W-1:0] reversed;
  reg  [        POS_W-1:0] unsigned_bin;
  wire [        BIN_W-1:0] signed_bin;

  reg                      valid2_reg;
  reg                      last2_reg;
  reg                      set2_reg;
  reg  [        BIN_W-1:0] bin2_reg;
  reg  [NANT*2*WIDE_W-1:0] wide2_reg;

  genvar b;
  generate
    for (b = 0; b < POS_W; b = b + 1) begin : g_reverse
      assign reversed[b] = pos1_reg[POS_W-1-b];
    end
  endgenerate

  always @(*) begin
    case (log2_reg[set1_reg])
      4'd8: unsigned_bin = {4'd0, reversed[POS_W-1:4]};
      4'd9: unsigned_bin = {3'd0, reversed[POS_W-1:3]};
      4'd10: unsigned_bin = {2'd0, reversed[POS_W-1:2]};
      4'd11: unsigned_bin = {1'd0, reversed[POS_W-1:1]};
      default: unsigned_bin = reversed;
    endcase
  end

  assign signed_bin = ((({1'b0, unsigned_bin} << 1) & size_reg[set1_reg]) != {BIN_W{1'b0}}) ?
      ({1'b0, unsigned_bin} - size_reg[set1_reg]) : {1'b0, unsigned_bin};

  always @(posedge aclk) begin
    if (!clear_n) begin
      valid2_reg <= 1'b0;
      last2_reg  <= 1'b0;
    end else begin
      valid2_reg <= valid1_reg;
      last2_reg  <= last1_reg;
    end
  end

  always @(posedge aclk) begin
    bin2_reg <= signed_bin;
    set2_reg <= set1_reg;
  end

  genvar c;
  generate
    for (c = 0; c < 2 * NANT; c = c + 1) begin : g_scale
      wire signed [ WIDE_W-1:0] wide;
      wire        [SHIFT_W-1:0] shift;
      wire        [SHIFT_W-1:0] amount;

      assign wide   = {data1_reg[c*Y_W+:Y_W], 9'd0};
      assign shift  = scale_reg[set1_reg][(c/2)*SCALE_W+`FI_FFT_S_SHIFT_LSB+:SHIFT_W];
      assign amount = shift + SHIFT_BIAS;

      always @(posedge aclk) begin
        wide2_reg[c*WIDE_W+:WIDE_W] <= wide >>> amount;
      end
    end
  endgenerate

  // stage 2: page address, ramp product, word rounding
  reg                           valid3_reg;
  reg                           last3_reg;
  reg                           set3_reg;
  reg                           keep3_reg;
  reg         [       SC_W-1:0] addr3_reg;
  reg         [     RAMP_W-1:0] product3_reg;
  reg         [NANT*2*IQ_W-1:0] word3_reg;

  wire signed [     ADDR_W-1:0] address;
  wire        [     RAMP_W-1:0] bin_wide;
  wire        [     RAMP_W-1:0] product;

  // only the phase modulo one turn is needed, so the product keeps 20 bits
  assign address  = {bin2_reg[BIN_W-1], bin2_reg} + {2'b00, low_edge_reg[set2_reg]};
  assign bin_wide = {{(RAMP_W - BIN_W) {bin2_reg[BIN_W-1]}}, bin2_reg};
  assign product  = bin_wide * ramp_reg[set2_reg];

  always @(posedge aclk) begin
    if (!clear_n) begin
      valid3_reg <= 1'b0;
      last3_reg  <= 1'b0;
    end else begin
      valid3_reg <= valid2_reg;
      last3_reg  <= last2_reg;
    end
  end

  always @(posedge aclk) begin
    keep3_reg    <= !address[ADDR_W-1] && (address[SC_W-1:0] < width_reg[set2_reg]);
    set3_reg     <= set2_reg;
    addr3_reg    <= address[SC_W-1:0];
    product3_reg <= product;
  end

  generate
    for (c = 0; c < 2 * NANT; c = c + 1) begin : g_round
      wire signed [WIDE_W-1:0] half;
      wire signed [WIDE_W-1:0] rounded;

      assign half = $signed(wide2_reg[c*WIDE_W+:WIDE_W]) + $signed({{(WIDE_W - 1) {1'b0}}, 1'b1});
      assign rounded = half >>> 1;

      always @(posedge aclk) begin
        if (rounded > WORD_MAX) begin
          word3_reg[c*IQ_W+:IQ_W] <= WORD_MAX[IQ_W-1:0];
        end else if (rounded < WORD_MIN) begin
          word3_reg[c*IQ_W+:IQ_W] <= WORD_MIN[IQ_W-1:0];
        end else begin
          word3_reg[c*IQ_W+:IQ_W] <= rounded[IQ_W-1:0];
        end
      end
    end
  endgenerate

  // stages 3 and 4: rotation angle and table, the words wait
  /* verilator lint_off UNUSEDSIGNAL */  // the low bits only round the angle
  wire        [     RAMP_W-1:0] phase;
  /* verilator lint_on UNUSEDSIGNAL */
  wire signed [           15:0] cos;
  wire signed [           15:0] sin;

  reg         [            3:0] valid_reg;
  reg         [            3:0] last_reg;
  reg         [            3:0] keep_reg;
  reg         [            3:0] set_delay_reg;
  reg         [     4*SC_W-1:0] addr_reg;
  reg         [NANT*2*IQ_W-1:0] word4_reg;
  reg         [NANT*2*IQ_W-1:0] word5_reg;

  assign phase = product3_reg + phase_base_reg[set3_reg];

  fi_fft_sincos u_sincos (
      .aclk (aclk),
      .angle(phase[RAMP_W-1:RAMP_W-12]),
      .cos  (cos),
      .sin  (sin)
  );

  always @(posedge aclk) begin
    if (!clear_n) begin
      valid_reg <= 4'd0;
      last_reg  <= 4'd0;
    end else begin
      valid_reg <= {valid_reg[2:0], valid3_reg};
      last_reg  <= {last_reg[2:0], last3_reg};
    end
  end

  always @(posedge aclk) begin
    keep_reg <= {keep_reg[2:0], keep3_reg};
    set_delay_reg <= {set_delay_reg[2:0], set3_reg};
    addr_reg <= {addr_reg[3*SC_W-1:0], addr3_reg};
    word4_reg <= word3_reg;
    word5_reg <= word4_reg;
  end

  // stages 5 and 6: rotation
  wire [NANT*2*IQ_W-1:0] rotated;

  genvar a;
  generate
    for (a = 0; a < NANT; a = a + 1) begin : g_rotate
      /* verilator lint_off UNUSEDSIGNAL */  // the valid of the page word is kept alongside
      wire rotated_valid;
      /* verilator lint_on UNUSEDSIGNAL */

      fi_cmul #(
          .A_W  (IQ_W),
          .B_W  (16),
          .OUT_W(IQ_W),
          .SHIFT(14)
      ) u_cmul (
          .aclk     (aclk),
          .aresetn  (clear_n),
          .in_valid (valid_reg[1]),
          .a_re     (word5_reg[(2*a)*IQ_W+:IQ_W]),
          .a_im     (word5_reg[(2*a+1)*IQ_W+:IQ_W]),
          .b_re     (cos),
          .b_im     (sin),
          .conj_b   (1'b0),
          .out_valid(rotated_valid),
          .p_re     (rotated[(2*a)*IQ_W+:IQ_W]),
          .p_im     (rotated[(2*a+1)*IQ_W+:IQ_W])
      );
    end
  endgenerate

  // stage 7: page write, then the written event
  reg                   written_valid_reg;
  reg     [ PAGE_W-1:0] written_page_reg;
  reg     [4*EXP_W-1:0] written_exps_reg;

  integer               ant;

  always @(posedge aclk) begin
    if (!clear_n) begin
      written_valid_reg <= 1'b0;
    end else begin
      written_valid_reg <= valid_reg[3] && last_reg[3];
    end
  end

  always @(posedge aclk) begin
    if (valid_reg[3] && last_reg[3]) begin
      written_page_reg <= page_reg[set_delay_reg[3]];
      for (ant = 0; ant < NANT; ant = ant + 1) begin
        written_exps_reg[ant*EXP_W+:EXP_W] <= scale_reg[set_delay_reg[3]][ant*SCALE_W+`FI_FFT_S_EXP_LSB+:EXP_W];
      end
    end
  end

  assign wr_en         = valid_reg[3] && keep_reg[3];
  assign wr_page       = page_reg[set_delay_reg[3]];
  assign wr_addr       = addr_reg[4*SC_W-1:3*SC_W];
  assign wr_data       = rotated;
  assign written_valid = written_valid_reg;
  assign written_page  = written_page_reg;
  assign written_exps  = written_exps_reg;

endmodule
