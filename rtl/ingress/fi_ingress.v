`include "fi_defs.vh"

module fi_ingress (
    input  wire                   aclk,
    input  wire                   aresetn,
    input  wire                   flush,
    input  wire                   s_rx0_tvalid,
    output wire                   s_rx0_tready,
    input  wire [           31:0] s_rx0_tdata,
    input  wire                   s_rx1_tvalid,
    output wire                   s_rx1_tready,
    input  wire [           31:0] s_rx1_tdata,
    input  wire                   s_rx2_tvalid,
    output wire                   s_rx2_tready,
    input  wire [           31:0] s_rx2_tdata,
    input  wire                   s_rx3_tvalid,
    output wire                   s_rx3_tready,
    input  wire [           31:0] s_rx3_tdata,
    input  wire                   nco_valid,
    input  wire [`FI_PHASE_W-1:0] nco_word,
    input  wire                   nco_immediate,
    input  wire [  `FI_IDX_W-1:0] nco_index,
    input  wire                   slip_valid,
    input  wire                   slip_insert,
    input  wire [  `FI_IDX_W-1:0] slip_index,
    input  wire                   tl_valid,
    input  wire [   `FI_TL_W-1:0] tl_event,
    input  wire [           11:0] cfg_clip_thr,
    input  wire [            4:0] cfg_pwr_log2win,
    output wire                   sv_valid,
    output wire [  `FI_VEC_W-1:0] sv_data,
    output wire [  `FI_IDX_W-1:0] sv_index,
    output wire                   clip_valid,
    output wire [            3:0] clip_flags,
    output wire [  `FI_SYM_W-1:0] clip_sym,
    output wire [ `FI_SLOT_W-1:0] clip_slot,
    output wire                   lane_err,
    output wire [           15:0] slip_count,
    output wire [           15:0] insert_count,
    output wire [`FI_PHASE_W-1:0] nco_phase,
    output wire                   pwr_valid,
    output wire [       4*32-1:0] pwr,
    output wire [       4*16-1:0] clip_count
);

  localparam NANT = `FI_NANT;
  localparam IQ_W = `FI_IQ_W;
  localparam CPLX_W = `FI_CPLX_W;
  localparam IDX_W = `FI_IDX_W;
  localparam PHASE_W = `FI_PHASE_W;
  localparam SIDE_W = 1 + NANT + IDX_W;
  localparam [IQ_W-1:0] FULL_POS = 16'h7fff;
  localparam [IQ_W-1:0] FULL_NEG = 16'h8000;

  // held commands, compared with the target index one cycle ahead
  reg                  nco_pend_reg;
  reg  [  PHASE_W-1:0] nco_pend_word_reg;
  reg  [    IDX_W-1:0] nco_pend_index_reg;
  reg                  nco_due_reg;
  reg                  slip_pend_reg;
  reg                  slip_insert_reg;
  reg  [    IDX_W-1:0] slip_pend_index_reg;
  reg                  slip_due_reg;
  reg  [          1:0] hold_reg;
  reg                  take_reg;
  reg  [  PHASE_W-1:0] word_reg;
  reg  [  PHASE_W-1:0] phase_reg;
  reg  [    IDX_W-1:0] target_reg;
  reg  [         15:0] slip_count_reg;
  reg  [         15:0] insert_count_reg;

  // lane alignment
  wire                 lanes_ready;
  wire                 lanes_valid;
  wire [`FI_VEC_W-1:0] lanes_data;
  wire                 take;
  wire                 slip_copy;

  fi_ingress_align u_align (
      .aclk     (aclk),
      .aresetn  (aresetn),
      .flush    (flush),
      .s_valid  ({s_rx3_tvalid, s_rx2_tvalid, s_rx1_tvalid, s_rx0_tvalid}),
      .s_ready  (lanes_ready),
      .s_data   ({s_rx3_tdata, s_rx2_tdata, s_rx1_tdata, s_rx0_tdata}),
      .vec_valid(lanes_valid),
      .vec_pop  (take && !slip_copy),
      .vec_data (lanes_data),
      .lane_err (lane_err)
  );

  assign s_rx0_tready = lanes_ready;
  assign s_rx1_tready = lanes_ready;
  assign s_rx2_tready = lanes_ready;
  assign s_rx3_tready = lanes_ready;

  wire [  IDX_W-1:0] to_nco;
  wire [  IDX_W-1:0] to_slip;
  wire               nco_apply;
  wire               slip_drop;
  wire [PHASE_W-1:0] word_used;

  assign to_nco    = target_reg - nco_pend_index_reg;
  assign to_slip   = target_reg - slip_pend_index_reg;
  assign take      = lanes_valid && !take_reg && (hold_reg == 2'd0);
  assign nco_apply = take && !flush && nco_due_reg && !(slip_due_reg && slip_insert_reg);
  assign slip_drop = take && !flush && slip_due_reg && !slip_insert_reg;
  assign slip_copy = take && !flush && slip_due_reg && slip_insert_reg;
  assign word_used = nco_apply ? nco_pend_word_reg : word_reg;

  always @(posedge aclk) begin
    if (!aresetn) begin
      word_reg         <= {PHASE_W{1'b0}};
      phase_reg        <= {PHASE_W{1'b0}};
      target_reg       <= {IDX_W{1'b0}};
      slip_count_reg   <= 16'd0;
      insert_count_reg <= 16'd0;
    end else begin
      if (take && !slip_copy) begin
        phase_reg <= phase_reg + word_used;
      end
      if (take && !slip_drop) begin
        target_reg <= target_reg + 1'b1;
      end
      if (nco_valid && nco_immediate && !flush) begin
        word_reg <= nco_word;
      end else if (nco_apply) begin
        word_reg <= nco_pend_word_reg;
      end
      if (slip_drop) begin
        slip_count_reg <= slip_count_reg + 1'b1;
      end
      if (slip_copy) begin
        insert_count_reg <= insert_count_reg + 1'b1;
      end
    end
  end

  // accepted samples drain through a flush, so the index keeps counting the input samples
  always @(posedge aclk) begin
    if (!aresetn) begin
      take_reg <= 1'b0;
    end else begin
      take_reg <= take;
    end
  end

  always @(posedge aclk) begin
    if (!aresetn || flush) begin
      nco_pend_reg  <= 1'b0;
      nco_due_reg   <= 1'b0;
      slip_pend_reg <= 1'b0;
      slip_due_reg  <= 1'b0;
      hold_reg      <= 2'd0;
    end else begin
      nco_due_reg  <= nco_pend_reg && !to_nco[IDX_W-1];
      slip_due_reg <= slip_pend_reg && !to_slip[IDX_W-1];
      if (nco_valid || slip_valid) begin
        hold_reg <= 2'd2;
      end else if (hold_reg != 2'd0) begin
        hold_reg <= hold_reg - 1'b1;
      end
      if (nco_valid && !nco_immediate) begin
        nco_pend_reg <= 1'b1;
      end else if (nco_valid || nco_apply) begin
        nco_pend_reg <= 1'b0;
      end
      if (slip_valid) begin
        slip_pend_reg <= 1'b1;
      end else if (slip_drop || slip_copy) begin
        slip_pend_reg <= 1'b0;
      end
    end
  end

  always @(posedge aclk) begin
    if (nco_valid && !nco_immediate) begin
      nco_pend_word_reg  <= nco_word;
      nco_pend_index_reg <= nco_index;
    end
    if (slip_valid) begin
      slip_insert_reg     <= slip_insert;
      slip_pend_index_reg <= slip_index;
    end
  end

  // raw clip bits
  reg [NANT-1:0] clip_bits;

  integer a;

  always @(*) begin
    for (a = 0; a < NANT; a = a + 1) begin
      clip_bits[a] = (lanes_data[a*CPLX_W+:IQ_W] == FULL_POS) ||
          (lanes_data[a*CPLX_W+:IQ_W] == FULL_NEG) ||
          (lanes_data[a*CPLX_W+IQ_W+:IQ_W] == FULL_POS) ||
          (lanes_data[a*CPLX_W+IQ_W+:IQ_W] == FULL_NEG);
    end
  end

  // derotation
  reg                  rot_valid_reg;
  reg  [  PHASE_W-1:0] rot_phase_reg;
  reg  [`FI_VEC_W-1:0] rot_data_reg;
  reg  [   SIDE_W-1:0] rot_side_reg;

  wire                 nco_out_valid;
  wire [`FI_VEC_W-1:0] nco_out_data;
  wire [   SIDE_W-1:0] nco_out_side;

  always @(posedge aclk) begin
    if (!aresetn) begin
      rot_valid_reg <= 1'b0;
    end else begin
      rot_valid_reg <= take && !slip_drop;
    end
  end

  always @(posedge aclk) begin
    rot_phase_reg <= phase_reg;
    rot_data_reg  <= lanes_data;
    rot_side_reg  <= {slip_copy, clip_bits, target_reg};
  end

  fi_ingress_nco #(
      .SIDE_W(SIDE_W)
  ) u_nco (
      .aclk     (aclk),
      .aresetn  (aresetn),
      .in_valid (rot_valid_reg),
      .in_phase (rot_phase_reg),
      .in_data  (rot_data_reg),
      .in_side  (rot_side_reg),
      .out_valid(nco_out_valid),
      .out_data (nco_out_data),
      .out_side (nco_out_side)
  );

  // output vectors, an insert repeats the previous one
  reg                  out_valid_reg;
  reg                  out_seen_reg;
  reg  [`FI_VEC_W-1:0] out_data_reg;
  reg  [     NANT-1:0] out_clip_reg;
  reg  [    IDX_W-1:0] out_index_reg;

  wire                 side_copy;
  wire [     NANT-1:0] side_clip;
  wire [    IDX_W-1:0] side_index;

  assign {side_copy, side_clip, side_index} = nco_out_side;

  always @(posedge aclk) begin
    if (!aresetn) begin
      out_valid_reg <= 1'b0;
    end else begin
      out_valid_reg <= nco_out_valid;
    end
  end

  // an insert before the first output after reset or flush repeats a zero vector
  always @(posedge aclk) begin
    if (!aresetn || flush) begin
      out_seen_reg <= 1'b0;
    end else if (nco_out_valid && !side_copy) begin
      out_seen_reg <= 1'b1;
    end
  end

  always @(posedge aclk) begin
    if (!aresetn) begin
      out_data_reg <= {`FI_VEC_W{1'b0}};
      out_clip_reg <= {NANT{1'b0}};
    end else if (nco_out_valid && !side_copy) begin
      out_data_reg <= nco_out_data;
      out_clip_reg <= side_clip;
    end else if (nco_out_valid && !out_seen_reg) begin
      out_data_reg <= {`FI_VEC_W{1'b0}};
      out_clip_reg <= {NANT{1'b0}};
    end
  end

  always @(posedge aclk) begin
    if (!aresetn) begin
      out_index_reg <= {IDX_W{1'b0}};
    end else if (nco_out_valid) begin
      out_index_reg <= side_index;
    end
  end

  assign sv_valid     = out_valid_reg;
  assign sv_data      = out_data_reg;
  assign sv_index     = out_index_reg;
  assign slip_count   = slip_count_reg;
  assign insert_count = insert_count_reg;
  assign nco_phase    = phase_reg;

  // clipping and power
  fi_ingress_meas u_meas (
      .aclk           (aclk),
      .aresetn        (aresetn),
      .flush          (flush),
      .vec_valid      (out_valid_reg),
      .vec_data       (out_data_reg),
      .vec_index      (out_index_reg),
      .vec_clip       (out_clip_reg),
      .tl_valid       (tl_valid),
      .tl_event       (tl_event),
      .cfg_clip_thr   (cfg_clip_thr),
      .cfg_pwr_log2win(cfg_pwr_log2win),
      .clip_valid     (clip_valid),
      .clip_flags     (clip_flags),
      .clip_sym       (clip_sym),
      .clip_slot      (clip_slot),
      .pwr_valid      (pwr_valid),
      .pwr            (pwr),
      .clip_count     (clip_count)
  );

endmodule
