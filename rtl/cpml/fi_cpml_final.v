`include "fi_defs.vh"

module fi_cpml_final (
    input  wire                                     aclk,
    input  wire                                     aresetn,
    input  wire                                     flush,
    input  wire        [                      15:0] cfg_gate,
    input  wire                                     acq_start,
    input  wire        [                       3:0] acq_log2n,
    input  wire                                     ticket_valid,
    input  wire                                     ticket_late,
    input  wire        [             `FI_SYM_W-1:0] ticket_sym,
    input  wire        [`FI_EPOCH_W+`FI_SLOT_W-1:0] ticket_id,
    input  wire        [                       1:0] ticket_adj,
    output wire                                     ticket_room,
    input  wire                                     best_valid,
    input  wire signed [                       7:0] best_time,
    input  wire        [                      15:0] best_angle,
    input  wire        [                      32:0] best_mag,
    input  wire        [                      29:0] best_phi,
    input  wire signed [                      30:0] best_re,
    input  wire signed [                      30:0] best_im,
    output wire        [                      15:0] rho,
    output wire                                     est_valid,
    output wire        [             `FI_EST_W-1:0] est,
    output wire        [                      15:0] sco,
    output wire                                     acq_valid,
    output wire        [             `FI_ACQ_W-1:0] acq_data
);

  localparam SYM_W = `FI_SYM_W;
  localparam SLOT_W = `FI_SLOT_W;
  localparam ID_W = `FI_EPOCH_W + SLOT_W;
  localparam ADJ_W = 2;
  localparam TICKET_W = 1 + ADJ_W + SYM_W + ID_W;
  localparam MAG_W = 33;
  localparam PHI_W = 30;
  localparam REM_W = PHI_W + 1;
  localparam METRIC_W = 16;
  localparam ACQ_W = 46;
  localparam ACQ_E_W = 45;
  localparam COUNT_W = 16;
  localparam GAMMA_W = 31;
  localparam POS_W = 8;
  localparam [15:0] RHO_INIT = 16'h8000;

  localparam S_IDLE = 2'd0;
  localparam S_CHECK = 2'd1;
  localparam S_DIVIDE = 2'd2;
  localparam S_OUT = 2'd3;

  // estimate tickets in symbol order
  localparam TICKETS_LOG2 = 2;
  localparam TICKETS = 1 << TICKETS_LOG2;

  wire                  ticket_head_valid;
  wire [  TICKET_W-1:0] ticket_head;
  reg                   ticket_pop;
  /* verilator lint_off UNUSEDSIGNAL */  // the reader starts only with room for its ticket
  wire                  ticket_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [TICKETS_LOG2:0] ticket_count;

  fi_fifo #(
      .WIDTH     (TICKET_W),
      .DEPTH_LOG2(TICKETS_LOG2)
  ) u_tickets (
      .aclk   (aclk),
      .aresetn(aresetn && !flush),
      .s_valid(ticket_valid),
      .s_ready(ticket_ready),
      .s_data ({ticket_late, ticket_adj, ticket_id, ticket_sym}),
      .m_valid(ticket_head_valid),
      .m_ready(ticket_pop),
      .m_data (ticket_head),
      .count  (ticket_count)
  );

  // room for the ticket of the next region, counting the ticket on its way in
  wire [TICKETS_LOG2+1:0] ticket_held;

  assign ticket_held = {1'b0, ticket_count} + {{(TICKETS_LOG2 + 1) {1'b0}}, ticket_valid};
  assign ticket_room = (ticket_held < TICKETS);

  wire             head_late;
  wire [ADJ_W-1:0] head_adj;
  wire [ ID_W-1:0] head_id;
  wire [SYM_W-1:0] head_sym;

  assign {head_late, head_adj, head_id, head_sym} = ticket_head;

  // metric = mag * 2^16 / phi by restoring division
  reg        [         1:0] state_reg;
  reg                       best_pending_reg;
  reg                       late_reg;
  reg        [         3:0] step_reg;
  reg        [   REM_W-1:0] rem_reg;
  reg        [METRIC_W-1:0] quot_reg;
  reg        [   MAG_W-1:0] mag_reg;
  reg        [   PHI_W-1:0] phi_reg;
  reg        [         7:0] time_reg;
  reg        [        15:0] angle_reg;
  reg        [    ID_W-1:0] id_reg;
  reg        [   SYM_W-1:0] sym_reg;
  reg signed [   ADJ_W-1:0] adj_reg;
  reg signed [ GAMMA_W-1:0] re_reg;
  reg signed [ GAMMA_W-1:0] im_reg;

  wire       [     REM_W:0] rem_shifted;
  wire       [     REM_W:0] rem_less;

  assign rem_shifted = {rem_reg, 1'b0};
  assign rem_less    = rem_shifted - {2'b00, phi_reg};

  // tracker and outputs
  reg         [ METRIC_W-1:0] rho_reg;
  reg signed  [    POS_W-1:0] pos_reg;
  reg signed  [         15:0] sco_reg;
  reg                         est_valid_reg;
  reg         [`FI_EST_W-1:0] est_reg;
  reg                         acq_active_reg;
  reg         [          3:0] acq_log2n_reg;
  reg signed  [    ACQ_W-1:0] acq_re_reg;
  reg signed  [    ACQ_W-1:0] acq_im_reg;
  reg         [  ACQ_E_W-1:0] acq_energy_reg;
  reg         [  COUNT_W-1:0] acq_count_reg;
  reg                         acq_valid_reg;
  reg         [`FI_ACQ_W-1:0] acq_data_reg;

  wire        [ METRIC_W-1:0] metric;
  wire                        gate;
  wire signed [    POS_W-1:0] pos_moved;
  wire signed [    POS_W-1:0] offset;
  wire signed [          1:0] drift;
  wire signed [    POS_W-1:0] pos_next;
  /* verilator lint_off UNUSEDSIGNAL */  // the low bits are the floor of the average step
  wire signed [         16:0] sco_error;
  /* verilator lint_on UNUSEDSIGNAL */
  wire signed [         15:0] sco_next;
  wire signed [    ACQ_W-1:0] acq_re_next;
  wire signed [    ACQ_W-1:0] acq_im_next;
  wire        [  ACQ_E_W-1:0] acq_energy_next;
  wire        [  COUNT_W-1:0] acq_count_next;
  wire                        acq_last;
  /* verilator lint_off UNUSEDSIGNAL */  // the means fit 32 bits
  wire signed [    ACQ_W-1:0] acq_re_mean;
  wire signed [    ACQ_W-1:0] acq_im_mean;
  wire        [  ACQ_E_W-1:0] acq_energy_mean;
  /* verilator lint_on UNUSEDSIGNAL */

  assign metric = late_reg ? {METRIC_W{1'b0}} : quot_reg;
  assign gate = !late_reg && (metric >= cfg_gate);
  // a commanded slip moves the content one sample earlier, so the position follows it
  assign pos_moved = pos_reg - {{(POS_W - ADJ_W) {adj_reg[ADJ_W-1]}}, adj_reg};
  assign offset = $signed(time_reg) - pos_moved;
  assign drift = !gate ? 2'sd0 : (offset > 0) ? 2'sd1 : (offset < 0) ? -2'sd1 : 2'sd0;
  assign pos_next = pos_moved + {{(POS_W - 2) {drift[1]}}, drift};
  assign sco_error = {drift[1], drift, 14'd0} - {sco_reg[15], sco_reg};
  assign sco_next = sco_reg + {{5{sco_error[16]}}, sco_error[16:6]};
  assign acq_re_next = acq_re_reg + {{(ACQ_W - GAMMA_W) {re_reg[GAMMA_W-1]}}, re_reg};
  assign acq_im_next = acq_im_reg + {{(ACQ_W - GAMMA_W) {im_reg[GAMMA_W-1]}}, im_reg};
  assign acq_energy_next = acq_energy_reg + {{(ACQ_E_W - PHI_W) {1'b0}}, late_reg ? {PHI_W{1'b0}} : phi_reg};
  assign acq_count_next = acq_count_reg + 1'b1;
  assign acq_last = (acq_count_next == ({{(COUNT_W - 1) {1'b0}}, 1'b1} << acq_log2n_reg));
  assign acq_re_mean = acq_re_next >>> acq_log2n_reg;
  assign acq_im_mean = acq_im_next >>> acq_log2n_reg;
  assign acq_energy_mean = acq_energy_next >> acq_log2n_reg;

  always @(*) begin
    ticket_pop = 1'b0;
    if (state_reg == S_IDLE && ticket_head_valid) begin
      ticket_pop = head_late || best_pending_reg;
    end
  end

  always @(posedge aclk) begin
    if (!aresetn || flush) begin
      state_reg        <= S_IDLE;
      best_pending_reg <= 1'b0;
      late_reg         <= 1'b0;
      rho_reg          <= RHO_INIT;
      pos_reg          <= {POS_W{1'b0}};
      sco_reg          <= 16'sd0;
      est_valid_reg    <= 1'b0;
      acq_active_reg   <= 1'b0;
      acq_valid_reg    <= 1'b0;
    end else begin
      est_valid_reg <= 1'b0;
      acq_valid_reg <= 1'b0;
      if (best_valid) begin
        best_pending_reg <= 1'b1;
      end
      case (state_reg)
        S_IDLE: begin
          if (ticket_pop) begin
            late_reg <= head_late;
            if (head_late) begin
              state_reg <= S_OUT;
            end else begin
              best_pending_reg <= best_valid;
              state_reg        <= S_CHECK;
            end
          end
        end
        S_CHECK: begin
          step_reg <= 4'd0;
          rem_reg  <= mag_reg[REM_W-1:0];
          if (phi_reg == {PHI_W{1'b0}}) begin
            quot_reg  <= {METRIC_W{1'b0}};
            state_reg <= S_OUT;
          end else if (mag_reg >= {{(MAG_W - PHI_W) {1'b0}}, phi_reg}) begin
            quot_reg  <= {METRIC_W{1'b1}};
            state_reg <= S_OUT;
          end else begin
            quot_reg  <= {METRIC_W{1'b0}};
            state_reg <= S_DIVIDE;
          end
        end
        S_DIVIDE: begin
          if (rem_less[REM_W]) begin
            rem_reg  <= rem_shifted[REM_W-1:0];
            quot_reg <= {quot_reg[METRIC_W-2:0], 1'b0};
          end else begin
            rem_reg  <= rem_less[REM_W-1:0];
            quot_reg <= {quot_reg[METRIC_W-2:0], 1'b1};
          end
          step_reg <= step_reg + 1'b1;
          if (step_reg == 4'd15) begin
            state_reg <= S_OUT;
          end
        end
        default: begin
          state_reg     <= S_IDLE;
          est_valid_reg <= 1'b1;
          pos_reg       <= pos_next;
          if (!late_reg) begin
            rho_reg <= metric;
            if (gate) begin
              sco_reg <= sco_next;
            end
          end
          if (acq_active_reg) begin
            acq_count_reg  <= acq_count_next;
            acq_re_reg     <= acq_re_next;
            acq_im_reg     <= acq_im_next;
            acq_energy_reg <= acq_energy_next;
            if (acq_last) begin
              acq_valid_reg  <= 1'b1;
              acq_active_reg <= 1'b0;
            end
          end
        end
      endcase
      if (acq_start) begin
        acq_active_reg <= 1'b1;
        acq_log2n_reg  <= acq_log2n;
        acq_count_reg  <= {COUNT_W{1'b0}};
        acq_re_reg     <= {ACQ_W{1'b0}};
        acq_im_reg     <= {ACQ_W{1'b0}};
        acq_energy_reg <= {ACQ_E_W{1'b0}};
      end
    end
  end

  always @(posedge aclk) begin
    if (state_reg == S_IDLE && ticket_pop) begin
      id_reg   <= head_id;
      sym_reg   <= head_sym;
      adj_reg   <= head_adj;
      mag_reg   <= best_mag;
      phi_reg   <= best_phi;
      time_reg  <= best_time;
      angle_reg <= best_angle;
      re_reg    <= head_late ? {GAMMA_W{1'b0}} : best_re;
      im_reg    <= head_late ? {GAMMA_W{1'b0}} : best_im;
    end
    if (state_reg == S_OUT) begin
      est_reg <= {
        id_reg[SLOT_W+:`FI_EPOCH_W],
        drift,
        gate,
        metric,
        late_reg ? 16'd0 : (16'd0 - angle_reg),
        late_reg ? 8'd0 : time_reg,
        id_reg[SLOT_W-1:0],
        sym_reg
      };
      acq_data_reg <= {acq_count_next, acq_energy_mean[31:0], acq_im_mean[31:0], acq_re_mean[31:0]};
    end
  end

  assign rho       = rho_reg;
  assign est_valid = est_valid_reg;
  assign est       = est_reg;
  assign sco       = sco_reg;
  assign acq_valid = acq_valid_reg;
  assign acq_data  = acq_data_reg;

endmodule
