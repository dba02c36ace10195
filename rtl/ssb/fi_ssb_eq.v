module fi_ssb_eq (
    input  wire        aclk,
    input  wire        aresetn,
    input  wire        flush,
    input  wire        in_valid,
    input  wire [ 1:0] in_calib,
    input  wire [34:0] in_n_re,
    input  wire [34:0] in_n_im,
    input  wire [39:0] in_gain,
    output wire        calib_done,
    output wire [15:0] rep_sinr,
    output wire        out_valid,
    output wire [15:0] out_re,
    output wire [15:0] out_im,
    output wire [15:0] out_sinr
);

  localparam N_W = 35;
  localparam G_W = 40;
  localparam NS_W = 20;
  localparam SHIFT_W = 7;
  localparam SIDE_W = 3 + SHIFT_W + 2 * NS_W + 16;
  localparam L_W = 20;
  localparam DB_W = L_W + 16;
  localparam [15:0] SINR_MAX = 16'h7fff;
  localparam [15:0] SINR_MIN = 16'h8000;
  localparam signed [L_W-1:0] LOG2_120 = 20'sd28291;
  localparam [15:0] DB_PER_LOG2 = 16'd49321;
  localparam [1:0] CAL_NOISE = 2'd1;
  localparam [1:0] CAL_GAIN = 2'd2;

  // e1: inputs
  reg                      e1_valid_reg;
  reg        [        1:0] e1_calib_reg;
  reg signed [    N_W-1:0] e1_n_re_reg;
  reg signed [    N_W-1:0] e1_n_im_reg;
  reg        [    G_W-1:0] e1_gain_reg;

  // e2: leading one
  reg                      e2_valid_reg;
  reg        [        1:0] e2_calib_reg;
  reg                      e2_zero_reg;
  reg signed [SHIFT_W-1:0] e2_shift_reg;
  reg signed [    N_W-1:0] e2_n_re_reg;
  reg signed [    N_W-1:0] e2_n_im_reg;
  reg        [    G_W-1:0] e2_gain_reg;

  // e3: mantissa and scaled numerator
  reg                      e3_valid_reg;
  reg        [ SIDE_W-1:0] e3_side_reg;
  reg        [       15:0] e3_mant_reg;

  reg        [SHIFT_W-1:0] length;
  integer                  i;

  always @(*) begin
    length = {SHIFT_W{1'b0}};
    for (i = 0; i < G_W; i = i + 1) begin
      if (e1_gain_reg[i]) begin
        length = i[SHIFT_W-1:0] + 1'b1;
      end
    end
  end

  always @(posedge aclk) begin
    if (!aresetn || flush) begin
      e1_valid_reg <= 1'b0;
      e2_valid_reg <= 1'b0;
      e3_valid_reg <= 1'b0;
    end else begin
      e1_valid_reg <= in_valid;
      e2_valid_reg <= e1_valid_reg;
      e3_valid_reg <= e2_valid_reg;
    end
  end

  wire signed [SHIFT_W-1:0] num_shift;
  /* verilator lint_off UNUSEDSIGNAL */  // the mantissa lands in the low 16 bits
  wire        [    G_W-1:0] mant_wide;
  /* verilator lint_on UNUSEDSIGNAL */
  wire        [   NS_W-1:0] ns_re;
  wire        [   NS_W-1:0] ns_im;

  assign num_shift = e2_shift_reg + 7'sd3;
  assign mant_wide = e2_shift_reg[SHIFT_W-1] ? e2_gain_reg << (-e2_shift_reg) :
      e2_gain_reg >> e2_shift_reg;

  fi_ssb_scale u_scale_re (
      .value (e2_n_re_reg),
      .shift (num_shift),
      .result(ns_re)
  );

  fi_ssb_scale u_scale_im (
      .value (e2_n_im_reg),
      .shift (num_shift),
      .result(ns_im)
  );

  always @(posedge aclk) begin
    e1_calib_reg <= in_calib;
    e1_n_re_reg  <= in_n_re;
    e1_n_im_reg  <= in_n_im;
    e1_gain_reg  <= in_gain;
    e2_calib_reg <= e1_calib_reg;
    e2_zero_reg  <= (e1_gain_reg == {G_W{1'b0}});
    e2_shift_reg <= length - 7'sd16;
    e2_n_re_reg  <= e1_n_re_reg;
    e2_n_im_reg  <= e1_n_im_reg;
    e2_gain_reg  <= e1_gain_reg;
    e3_side_reg  <= {e2_calib_reg, e2_zero_reg, e2_shift_reg, ns_re, ns_im, mant_wide[15:0]};
    e3_mant_reg  <= mant_wide[15:0];
  end

  // reciprocal of the mantissa
  wire              recip_valid;
  wire [      16:0] recip;
  wire [SIDE_W-1:0] side;

  fi_ssb_recip #(
      .SIDE_W(SIDE_W)
  ) u_recip (
      .aclk     (aclk),
      .aresetn  (aresetn),
      .flush    (flush),
      .in_valid (e3_valid_reg),
      .in_mant  (e3_mant_reg),
      .in_side  (e3_side_reg),
      .out_valid(recip_valid),
      .out_recip(recip),
      .out_side (side)
  );

  wire        [        1:0] side_calib;
  wire                      side_zero;
  wire signed [SHIFT_W-1:0] side_shift;
  wire signed [   NS_W-1:0] side_ns_re;
  wire signed [   NS_W-1:0] side_ns_im;
  wire        [       15:0] side_mant;

  assign {side_calib, side_zero, side_shift, side_ns_re, side_ns_im, side_mant} = side;

  // e4: products, e5: rounding, then the log path of the sinr
  reg                       e4_valid_reg;
  reg         [        1:0] e4_calib_reg;
  reg                       e4_zero_reg;
  reg signed  [       37:0] e4_x_re_reg;
  reg signed  [       37:0] e4_x_im_reg;
  reg signed  [SHIFT_W-1:0] e4_shift_reg;
  reg         [        2:0] x_valid_reg;
  reg         [        3:0] x_zero_reg;
  reg         [       15:0] x_re_reg      [0:3];
  reg         [       15:0] x_im_reg      [0:3];
  reg         [        1:0] cal_pipe_reg  [0:1];
  reg signed  [SHIFT_W-1:0] shift_pipe_reg[0:1];
  reg         [        1:0] zero_pipe_reg;
  reg                       e8_valid_reg;
  reg signed  [    L_W-1:0] e7_level_reg;
  reg signed  [   DB_W-1:0] e8_db_reg;
  reg                       e9_valid_reg;
  reg         [       15:0] e9_sinr_reg;
  reg         [       15:0] e9_re_reg;
  reg         [       15:0] e9_im_reg;
  integer                   d;

  wire signed [       37:0] round_re;
  wire signed [       37:0] round_im;
  wire        [       15:0] sat_re;
  wire        [       15:0] sat_im;
  wire        [       12:0] lg;

  always @(posedge aclk) begin
    if (!aresetn || flush) begin
      e4_valid_reg <= 1'b0;
      e4_calib_reg <= 2'd0;
      x_valid_reg <= 3'd0;
      cal_pipe_reg[0] <= 2'd0;
      cal_pipe_reg[1] <= 2'd0;
      e8_valid_reg <= 1'b0;
      e9_valid_reg <= 1'b0;
    end else begin
      e4_valid_reg    <= recip_valid && (side_calib == 2'd0);
      e4_calib_reg    <= recip_valid ? side_calib : 2'd0;
      x_valid_reg     <= {x_valid_reg[1:0], e4_valid_reg};
      cal_pipe_reg[0] <= e4_calib_reg;
      cal_pipe_reg[1] <= cal_pipe_reg[0];
      e8_valid_reg    <= x_valid_reg[2];
      e9_valid_reg    <= e8_valid_reg;
    end
  end

  assign round_re = (e4_x_re_reg + 38'sd32768) >>> 16;
  assign round_im = (e4_x_im_reg + 38'sd32768) >>> 16;

  fi_ssb_sat #(
      .IN_W (38),
      .OUT_W(16)
  ) u_sat_re (
      .in_data (round_re),
      .out_data(sat_re)
  );

  fi_ssb_sat #(
      .IN_W (38),
      .OUT_W(16)
  ) u_sat_im (
      .in_data (round_im),
      .out_data(sat_im)
  );

  // log2 of the gain mantissa, three cycles after the reciprocal
  fi_ssb_log2 u_log2 (
      .aclk   (aclk),
      .in_mant(side_mant),
      .out_log(lg)
  );

  always @(posedge aclk) begin
    e4_zero_reg   <= side_zero;
    e4_x_re_reg   <= side_ns_re * $signed({1'b0, recip});
    e4_x_im_reg   <= side_ns_im * $signed({1'b0, recip});
    e4_shift_reg  <= side_shift;
    x_re_reg[0]   <= e4_zero_reg ? 16'd0 : sat_re;
    x_im_reg[0]   <= e4_zero_reg ? 16'd0 : sat_im;
    x_zero_reg[0] <= e4_zero_reg;
    for (d = 1; d < 4; d = d + 1) begin
      x_re_reg[d]   <= x_re_reg[d-1];
      x_im_reg[d]   <= x_im_reg[d-1];
      x_zero_reg[d] <= x_zero_reg[d-1];
    end
    shift_pipe_reg[0] <= e4_shift_reg;
    shift_pipe_reg[1] <= shift_pipe_reg[0];
    zero_pipe_reg     <= {zero_pipe_reg[0], e4_zero_reg};
  end

  // noise and gain sums of the job, taken apart once
  reg                       noise_zero_reg;
  reg signed  [SHIFT_W-1:0] noise_shift_reg;
  reg         [       12:0] noise_log_reg;
  reg                       gain_zero_reg;
  reg signed  [SHIFT_W-1:0] gain_shift_reg;
  reg         [       12:0] gain_log_reg;
  reg         [        2:0] rep_step_reg;
  reg signed  [    L_W-1:0] rep_level_reg;
  reg signed  [   DB_W-1:0] rep_db_reg;
  reg         [       15:0] rep_sinr_reg;
  reg                       calib_done_reg;

  wire signed [    L_W-1:0] elem_octaves;
  wire signed [    L_W-1:0] rep_octaves;
  wire signed [    L_W-1:0] elem_level;
  wire signed [    L_W-1:0] rep_level;
  wire        [       15:0] elem_db;
  wire        [       15:0] rep_db;

  always @(posedge aclk) begin
    if (cal_pipe_reg[1] == CAL_NOISE) begin
      noise_zero_reg  <= zero_pipe_reg[1];
      noise_shift_reg <= shift_pipe_reg[1];
      noise_log_reg   <= lg;
    end
    if (cal_pipe_reg[1] == CAL_GAIN) begin
      gain_zero_reg  <= zero_pipe_reg[1];
      gain_shift_reg <= shift_pipe_reg[1];
      gain_log_reg   <= lg;
    end
  end

  // element: 120 G / S_noise, record: G_sum / (2 S_noise), both as
  // 10 log10 in signed Q8.8
  assign elem_octaves = fi_level(shift_pipe_reg[1]) - fi_level(noise_shift_reg);
  assign rep_octaves = fi_level(gain_shift_reg) - fi_level(noise_shift_reg) - 20'sd1;
  assign elem_level = LOG2_120 + (elem_octaves <<< 12) + $signed(
      {7'd0, lg}
  ) - $signed(
      {7'd0, noise_log_reg}
  );
  assign rep_level = (rep_octaves <<< 12) + $signed(
      {7'd0, gain_log_reg}
  ) - $signed(
      {7'd0, noise_log_reg}
  );

  function signed [L_W-1:0] fi_level;
    input [SHIFT_W-1:0] shift;
    begin
      fi_level = {{(L_W - SHIFT_W) {shift[SHIFT_W-1]}}, shift};
    end
  endfunction

  fi_ssb_db u_elem_db (
      .product(e8_db_reg),
      .db     (elem_db)
  );

  fi_ssb_db u_rep_db (
      .product(rep_db_reg),
      .db     (rep_db)
  );

  always @(posedge aclk) begin
    e7_level_reg <= elem_level;
    e8_db_reg    <= e7_level_reg * $signed({1'b0, DB_PER_LOG2});
    if (x_zero_reg[3]) begin
      e9_sinr_reg <= SINR_MIN;
    end else if (noise_zero_reg) begin
      e9_sinr_reg <= SINR_MAX;
    end else begin
      e9_sinr_reg <= elem_db;
    end
    e9_re_reg <= x_re_reg[3];
    e9_im_reg <= x_im_reg[3];
  end

  always @(posedge aclk) begin
    if (!aresetn || flush) begin
      rep_step_reg   <= 3'd0;
      calib_done_reg <= 1'b0;
    end else begin
      calib_done_reg <= 1'b0;
      if (cal_pipe_reg[1] == CAL_GAIN) begin
        rep_step_reg <= 3'd1;
      end else if (rep_step_reg != 3'd0) begin
        rep_step_reg <= rep_step_reg + 1'b1;
        if (rep_step_reg == 3'd3) begin
          rep_step_reg   <= 3'd0;
          calib_done_reg <= 1'b1;
        end
      end
    end
    rep_level_reg <= rep_level;
    rep_db_reg    <= rep_level_reg * $signed({1'b0, DB_PER_LOG2});
    if (rep_step_reg == 3'd3) begin
      if (gain_zero_reg) begin
        rep_sinr_reg <= SINR_MIN;
      end else if (noise_zero_reg) begin
        rep_sinr_reg <= SINR_MAX;
      end else begin
        rep_sinr_reg <= rep_db;
      end
    end
  end

  assign calib_done = calib_done_reg;
  assign rep_sinr   = rep_sinr_reg;
  assign out_valid  = e9_valid_reg;
  assign out_re     = e9_re_reg;
  assign out_im     = e9_im_reg;
  assign out_sinr   = e9_sinr_reg;

endmodule
