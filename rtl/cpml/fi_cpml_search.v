`include "fi_defs.vh"

module fi_cpml_search #(
    parameter TAG_W = 30
) (
    input  wire                    aclk,
    input  wire                    aresetn,
    input  wire                    flush,
    input  wire        [     15:0] rho,
    input  wire                    prod_valid,
    input  wire        [TAG_W-1:0] prod_tag,
    input  wire signed [     22:0] prod_re,
    input  wire signed [     22:0] prod_im,
    input  wire        [     21:0] prod_energy,
    output wire                    best_valid,
    output wire signed [      7:0] best_time,
    output wire        [     15:0] best_angle,
    output wire        [     32:0] best_mag,
    output wire        [     29:0] best_phi,
    output wire signed [     30:0] best_re,
    output wire signed [     30:0] best_im
);

  localparam P_W = 23;
  localparam E_W = 22;
  localparam RAM_W = 2 * P_W + E_W;
  localparam RAM_DEPTH = 512;
  localparam RAM_ADDR_W = 9;
  localparam GAMMA_W = 31;
  localparam PHI_W = 30;
  localparam CORDIC_W = 18;
  localparam MANT_LSB = 15;
  localparam SHIFT_W = 4;
  localparam MAG_W = 33;
  localparam METRIC_W = 34;
  localparam SIDE_W = 2 + 8 + SHIFT_W + 2 * PHI_W + 2 * GAMMA_W;

  // tag fields
  localparam TAG_OLD_LSB = 0;
  localparam TAG_POS_LSB = 9;
  localparam TAG_TIME_LSB = 18;
  localparam TAG_LAST = 26;
  localparam TAG_CAND = 27;
  localparam TAG_SUB = 28;
  localparam TAG_FIRST = 29;

  // products delayed by the cp length
  wire [RAM_W-1:0] old_word;

  fi_ram_1r1w #(
      .WIDTH (RAM_W),
      .DEPTH (RAM_DEPTH),
      .ADDR_W(RAM_ADDR_W)
  ) u_products (
      .aclk   (aclk),
      .wr_en  (prod_valid),
      .wr_addr(prod_tag[TAG_POS_LSB+:RAM_ADDR_W]),
      .wr_data({prod_energy, prod_im, prod_re}),
      .rd_en  (prod_valid && prod_tag[TAG_SUB]),
      .rd_addr(prod_tag[TAG_OLD_LSB+:RAM_ADDR_W]),
      .rd_data(old_word)
  );

  // differences
  reg                     q1_valid_reg;
  reg         [TAG_W-1:0] q1_tag_reg;
  reg signed  [  P_W-1:0] q1_re_reg;
  reg signed  [  P_W-1:0] q1_im_reg;
  reg         [  E_W-1:0] q1_energy_reg;

  reg                     q2_valid_reg;
  reg         [TAG_W-1:0] q2_tag_reg;
  reg signed  [    P_W:0] q2_re_reg;
  reg signed  [    P_W:0] q2_im_reg;
  reg signed  [    E_W:0] q2_energy_reg;

  wire signed [  P_W-1:0] old_re;
  wire signed [  P_W-1:0] old_im;
  wire        [  E_W-1:0] old_energy;

  assign old_re     = q1_tag_reg[TAG_SUB] ? old_word[0+:P_W] : {P_W{1'b0}};
  assign old_im     = q1_tag_reg[TAG_SUB] ? old_word[P_W+:P_W] : {P_W{1'b0}};
  assign old_energy = q1_tag_reg[TAG_SUB] ? old_word[2*P_W+:E_W] : {E_W{1'b0}};

  always @(posedge aclk) begin
    if (!aresetn || flush) begin
      q1_valid_reg <= 1'b0;
      q2_valid_reg <= 1'b0;
    end else begin
      q1_valid_reg <= prod_valid;
      q2_valid_reg <= q1_valid_reg;
    end
  end

  always @(posedge aclk) begin
    q1_tag_reg    <= prod_tag;
    q1_re_reg     <= prod_re;
    q1_im_reg     <= prod_im;
    q1_energy_reg <= prod_energy;
    q2_tag_reg    <= q1_tag_reg;
    q2_re_reg     <= {q1_re_reg[P_W-1], q1_re_reg} - {old_re[P_W-1], old_re};
    q2_im_reg     <= {q1_im_reg[P_W-1], q1_im_reg} - {old_im[P_W-1], old_im};
    q2_energy_reg <= {1'b0, q1_energy_reg} - {1'b0, old_energy};
  end

  // running window sums
  reg                       k0_valid_reg;
  reg                       k0_first_reg;
  reg                       k0_last_reg;
  reg         [        7:0] k0_time_reg;
  reg signed  [GAMMA_W-1:0] gamma_re_reg;
  reg signed  [GAMMA_W-1:0] gamma_im_reg;
  reg         [  PHI_W-1:0] phi_reg;

  wire signed [GAMMA_W-1:0] gamma_re_base;
  wire signed [GAMMA_W-1:0] gamma_im_base;
  wire        [  PHI_W-1:0] phi_base;

  assign gamma_re_base = q2_tag_reg[TAG_FIRST] ? {GAMMA_W{1'b0}} : gamma_re_reg;
  assign gamma_im_base = q2_tag_reg[TAG_FIRST] ? {GAMMA_W{1'b0}} : gamma_im_reg;
  assign phi_base      = q2_tag_reg[TAG_FIRST] ? {PHI_W{1'b0}} : phi_reg;

  always @(posedge aclk) begin
    if (!aresetn || flush) begin
      k0_valid_reg <= 1'b0;
    end else begin
      k0_valid_reg <= q2_valid_reg && q2_tag_reg[TAG_CAND];
    end
  end

  always @(posedge aclk) begin
    if (q2_valid_reg) begin
      gamma_re_reg <= gamma_re_base + {{(GAMMA_W - P_W - 1) {q2_re_reg[P_W]}}, q2_re_reg};
      gamma_im_reg <= gamma_im_base + {{(GAMMA_W - P_W - 1) {q2_im_reg[P_W]}}, q2_im_reg};
      phi_reg      <= phi_base + {{(PHI_W - E_W - 1) {q2_energy_reg[E_W]}}, q2_energy_reg};
    end
    k0_first_reg <= (q2_tag_reg[TAG_OLD_LSB+:9] == 9'h1ff);
    k0_last_reg  <= q2_tag_reg[TAG_LAST];
    k0_time_reg  <= q2_tag_reg[TAG_TIME_LSB+:8];
  end

  // block scaling into the cordic range
  reg                      k1_valid_reg;
  reg                      k1_first_reg;
  reg                      k1_last_reg;
  reg        [        7:0] k1_time_reg;
  reg signed [GAMMA_W-1:0] k1_re_reg;
  reg signed [GAMMA_W-1:0] k1_im_reg;
  reg        [  PHI_W-1:0] k1_phi_reg;
  reg        [SHIFT_W-1:0] k1_shift_reg;
  reg        [SHIFT_W-1:0] shift_next;

  wire       [GAMMA_W-1:0] span;

  assign span = (gamma_re_reg ^ {GAMMA_W{gamma_re_reg[GAMMA_W-1]}}) |
      (gamma_im_reg ^ {GAMMA_W{gamma_im_reg[GAMMA_W-1]}});

  integer b;

  always @(*) begin
    shift_next = {SHIFT_W{1'b0}};
    for (b = MANT_LSB + 1; b < GAMMA_W - 1; b = b + 1) begin
      if (span[b]) begin
        shift_next = b[SHIFT_W-1:0] - MANT_LSB[SHIFT_W-1:0];
      end
    end
  end

  always @(posedge aclk) begin
    if (!aresetn || flush) begin
      k1_valid_reg <= 1'b0;
    end else begin
      k1_valid_reg <= k0_valid_reg;
    end
  end

  always @(posedge aclk) begin
    k1_first_reg <= k0_first_reg;
    k1_last_reg  <= k0_last_reg;
    k1_time_reg  <= k0_time_reg;
    k1_re_reg    <= gamma_re_reg;
    k1_im_reg    <= gamma_im_reg;
    k1_phi_reg   <= phi_reg;
    k1_shift_reg <= shift_next;
  end

  // cordic inputs and the rho products
  reg                        k2_valid_reg;
  reg                        k2_first_reg;
  reg                        k2_last_reg;
  reg         [         7:0] k2_time_reg;
  reg signed  [ GAMMA_W-1:0] k2_re_reg;
  reg signed  [ GAMMA_W-1:0] k2_im_reg;
  reg         [   PHI_W-1:0] k2_phi_reg;
  reg         [ SHIFT_W-1:0] k2_shift_reg;
  reg signed  [CORDIC_W-1:0] k2_x_reg;
  reg signed  [CORDIC_W-1:0] k2_y_reg;
  reg         [        30:0] k2_rho_hi_reg;
  reg         [        15:0] k2_rho_lo_reg;

  /* verilator lint_off UNUSEDSIGNAL */  // the shifted-out sign bits are redundant
  wire signed [ GAMMA_W-1:0] scaled_re;
  wire signed [ GAMMA_W-1:0] scaled_im;
  /* verilator lint_on UNUSEDSIGNAL */

  /* verilator lint_off UNUSEDSIGNAL */  // only the part above 2^15 carries into the penalty
  wire        [        30:0] rho_lo_product;
  /* verilator lint_on UNUSEDSIGNAL */

  assign rho_lo_product = rho * k1_phi_reg[MANT_LSB-1:0];
  assign scaled_re = k1_re_reg >>> k1_shift_reg;
  assign scaled_im = k1_im_reg >>> k1_shift_reg;

  always @(posedge aclk) begin
    if (!aresetn || flush) begin
      k2_valid_reg <= 1'b0;
    end else begin
      k2_valid_reg <= k1_valid_reg;
    end
  end

  always @(posedge aclk) begin
    k2_first_reg  <= k1_first_reg;
    k2_last_reg   <= k1_last_reg;
    k2_time_reg   <= k1_time_reg;
    k2_re_reg     <= k1_re_reg;
    k2_im_reg     <= k1_im_reg;
    k2_phi_reg    <= k1_phi_reg;
    k2_shift_reg  <= k1_shift_reg;
    k2_x_reg      <= scaled_re[CORDIC_W-1:0];
    k2_y_reg      <= scaled_im[CORDIC_W-1:0];
    k2_rho_hi_reg <= rho * k1_phi_reg[PHI_W-1:MANT_LSB];
    k2_rho_lo_reg <= rho_lo_product[30:MANT_LSB];
  end

  // magnitude and angle
  wire                       cordic_valid;
  wire        [CORDIC_W-1:0] cordic_mag;
  /* verilator lint_off UNUSEDSIGNAL */  // the residual y is not needed
  wire signed [CORDIC_W-1:0] cordic_y;
  /* verilator lint_on UNUSEDSIGNAL */
  wire        [        15:0] cordic_angle;

  fi_cordic #(
      .W        (CORDIC_W),
      .ITER     (16),
      .ANGLE_W  (16),
      .VECTORING(1)
  ) u_cordic (
      .aclk     (aclk),
      .aresetn  (aresetn && !flush),
      .in_valid (k2_valid_reg),
      .x        (k2_x_reg),
      .y        (k2_y_reg),
      .angle    (16'd0),
      .out_valid(cordic_valid),
      .out_x    (cordic_mag),
      .out_y    (cordic_y),
      .out_angle(cordic_angle)
  );

  // side data waits in a queue while the cordic runs
  reg               k3_valid_reg;
  reg  [SIDE_W-1:0] k3_side_reg;
  /* verilator lint_off UNUSEDSIGNAL */  // rho * phi / 2^16 never reaches bit 30
  wire [      31:0] penalty_sum;
  /* verilator lint_on UNUSEDSIGNAL */

  assign penalty_sum = {1'b0, k2_rho_hi_reg} + {16'd0, k2_rho_lo_reg};

  always @(posedge aclk) begin
    if (!aresetn || flush) begin
      k3_valid_reg <= 1'b0;
    end else begin
      k3_valid_reg <= k2_valid_reg;
    end
  end

  always @(posedge aclk) begin
    k3_side_reg <= {
      k2_first_reg,
      k2_last_reg,
      k2_time_reg,
      k2_shift_reg,
      penalty_sum[PHI_W:1],
      k2_phi_reg,
      k2_im_reg,
      k2_re_reg
    };
  end

  wire              side_valid;
  wire [SIDE_W-1:0] side_data;
  /* verilator lint_off UNUSEDSIGNAL */  // the queue never fills
  wire              side_ready;
  wire [       4:0] side_count;
  /* verilator lint_on UNUSEDSIGNAL */

  fi_fifo #(
      .WIDTH     (SIDE_W),
      .DEPTH_LOG2(4)
  ) u_side (
      .aclk   (aclk),
      .aresetn(aresetn && !flush),
      .s_valid(k3_valid_reg),
      .s_ready(side_ready),
      .s_data (k3_side_reg),
      .m_valid(side_valid),
      .m_ready(cordic_valid),
      .m_data (side_data),
      .count  (side_count)
  );

  wire                      side_first;
  wire                      side_last;
  wire        [        7:0] side_time;
  wire        [SHIFT_W-1:0] side_shift;
  wire        [  PHI_W-1:0] side_penalty;
  wire        [  PHI_W-1:0] side_phi;
  wire signed [GAMMA_W-1:0] side_im;
  wire signed [GAMMA_W-1:0] side_re;

  assign {side_first, side_last, side_time, side_shift, side_penalty, side_phi, side_im, side_re} = side_data;

  // candidate value
  reg                       k4_valid_reg;
  reg                       k4_first_reg;
  reg                       k4_last_reg;
  reg        [         7:0] k4_time_reg;
  reg        [        15:0] k4_angle_reg;
  reg        [   MAG_W-1:0] k4_mag_reg;
  reg signed [METRIC_W-1:0] k4_value_reg;
  reg        [   PHI_W-1:0] k4_phi_reg;
  reg signed [ GAMMA_W-1:0] k4_re_reg;
  reg signed [ GAMMA_W-1:0] k4_im_reg;

  wire       [   MAG_W-1:0] scaled_mag;

  assign scaled_mag = {{(MAG_W - CORDIC_W) {1'b0}}, cordic_mag} << side_shift;

  always @(posedge aclk) begin
    if (!aresetn || flush) begin
      k4_valid_reg <= 1'b0;
    end else begin
      k4_valid_reg <= cordic_valid && side_valid;
    end
  end

  always @(posedge aclk) begin
    k4_first_reg <= side_first;
    k4_last_reg  <= side_last;
    k4_time_reg  <= side_time;
    k4_angle_reg <= cordic_angle;
    k4_mag_reg   <= scaled_mag;
    k4_value_reg <= {1'b0, scaled_mag} - {{(METRIC_W - PHI_W) {1'b0}}, side_penalty};
    k4_phi_reg   <= side_phi;
    k4_re_reg    <= side_re;
    k4_im_reg    <= side_im;
  end

  // first largest candidate
  reg                       done_reg;
  reg signed [METRIC_W-1:0] best_value_reg;
  reg        [         7:0] best_time_reg;
  reg        [        15:0] best_angle_reg;
  reg        [   MAG_W-1:0] best_mag_reg;
  reg        [   PHI_W-1:0] best_phi_reg;
  reg signed [ GAMMA_W-1:0] best_re_reg;
  reg signed [ GAMMA_W-1:0] best_im_reg;

  always @(posedge aclk) begin
    if (!aresetn || flush) begin
      done_reg <= 1'b0;
    end else begin
      done_reg <= k4_valid_reg && k4_last_reg;
    end
  end

  always @(posedge aclk) begin
    if (k4_valid_reg && (k4_first_reg || (k4_value_reg > best_value_reg))) begin
      best_value_reg <= k4_value_reg;
      best_time_reg  <= k4_time_reg;
      best_angle_reg <= k4_angle_reg;
      best_mag_reg   <= k4_mag_reg;
      best_phi_reg   <= k4_phi_reg;
      best_re_reg    <= k4_re_reg;
      best_im_reg    <= k4_im_reg;
    end
  end

  assign best_valid = done_reg;
  assign best_time  = best_time_reg;
  assign best_angle = best_angle_reg;
  assign best_mag   = best_mag_reg;
  assign best_phi   = best_phi_reg;
  assign best_re    = best_re_reg;
  assign best_im    = best_im_reg;

endmodule
