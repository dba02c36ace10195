`include "fi_defs.vh"

module fi_ctrl_shadow (
    input wire aclk,
    input wire aresetn,

    // register writes
    input wire        write_valid,
    input wire [ 2:0] write_index,
    input wire [31:0] write_data,
    input wire        arm,
    input wire        disarm,

    input wire tl_boundary,
    input wire tl_running,

    output wire                      arm_ok,
    output wire                      armed,
    output wire [`FI_FFT_LOG2_W-1:0] armed_fft_log2,
    output wire                      applied,

    // readback
    input  wire [ 2:0] read_index,
    output wire [31:0] shadow_word,
    output wire [31:0] active_word,

    // active configuration
    output wire                      cfg_scs,
    output wire [`FI_FFT_LOG2_W-1:0] cfg_fft_log2,
    output wire [     `FI_PRB_W-1:0] cfg_n_prb,
    output wire [ `FI_BACKOFF_W-1:0] cfg_backoff,
    output wire [              15:0] cfg_afc_gain,
    output wire [              15:0] cfg_tim_gain,
    output wire [               1:0] cfg_loop_en,
    output wire [   `FI_PHASE_W-1:0] cfg_carrier_step,
    output wire [               5:0] cfg_cpml_win,
    output wire [              15:0] cfg_gate,
    output wire [              11:0] cfg_clip_thr,
    output wire [               4:0] cfg_pwr_log2win,
    output wire [   `FI_PHASE_W-1:0] cfg_ssb_mix
);

  // shadow set indices
  localparam SH_NUMER = 0;
  localparam SH_BACKOFF = 1;
  localparam SH_LOOP_GAIN = 2;
  localparam SH_LOOP_EN = 3;
  localparam SH_CARRIER_STEP = 4;
  localparam SH_CPML = 5;
  localparam SH_INGRESS = 6;
  localparam SH_SSB_MIX = 7;
  localparam NSHADOW = 8;

  // writable fields of the shadow set, reset values
  localparam [32*NSHADOW-1:0] SHADOW_MASK = {
    32'hffffffff,
    32'h001f0fff,
    32'hffff003f,
    32'hffffffff,
    32'h00000003,
    32'hffffffff,
    32'h000000ff,
    32'h01ff00f1
  };
  localparam [32*NSHADOW-1:0] SHADOW_RESET = {
    32'h00000000,
    32'h000a0000,
    32'he6660008,
    32'h00000000,
    32'h00000000,
    32'h00000000,
    32'h00000000,
    32'h011100c1
  };

  reg [31:0] shadow_reg[0:NSHADOW-1];
  reg [31:0] armed_set_reg[0:NSHADOW-1];
  reg [31:0] active_reg[0:NSHADOW-1];
  reg armed_reg;
  reg arm_ok_reg;

  integer n;

  // shadow consistency, registered every cycle
  wire shadow_scs = shadow_reg[SH_NUMER][0];
  wire [3:0] shadow_log2 = shadow_reg[SH_NUMER][7:4];
  wire [8:0] shadow_n_prb = shadow_reg[SH_NUMER][24:16];
  wire [7:0] shadow_backoff = shadow_reg[SH_BACKOFF][7:0];
  wire [5:0] shadow_window = shadow_reg[SH_CPML][5:0];
  reg [8:0] prb_limit;
  reg [8:0] normal_cp;

  always @(*) begin
    case (shadow_log2)
      4'd8: begin
        prb_limit = 9'd17;
        normal_cp = 9'd18;
      end
      4'd9: begin
        prb_limit = 9'd34;
        normal_cp = 9'd36;
      end
      4'd10: begin
        prb_limit = 9'd68;
        normal_cp = 9'd72;
      end
      4'd11: begin
        prb_limit = 9'd136;
        normal_cp = 9'd144;
      end
      default: begin
        prb_limit = 9'd273;
        normal_cp = 9'd288;
      end
    endcase
  end

  wire shadow_ok = (shadow_log2 >= `FI_FFT_LOG2_MIN) && (shadow_log2 <= `FI_FFT_LOG2_MAX) &&
      (shadow_n_prb != 9'd0) && (shadow_n_prb <= prb_limit) &&
      (shadow_n_prb <= (shadow_scs ? 9'd273 : 9'd270)) && ({1'b0, shadow_backoff} < normal_cp) &&
      (shadow_window != 6'd0) && ({3'b000, shadow_window} <= {1'b0, normal_cp[8:1]});

  wire boundary_apply = tl_boundary && armed_reg;

  always @(posedge aclk) begin
    if (!aresetn) begin
      for (n = 0; n < NSHADOW; n = n + 1) begin
        shadow_reg[n]    <= SHADOW_RESET[32*n+:32];
        armed_set_reg[n] <= SHADOW_RESET[32*n+:32];
        active_reg[n]    <= SHADOW_RESET[32*n+:32];
      end
      armed_reg  <= 1'b0;
      arm_ok_reg <= 1'b0;
    end else begin
      arm_ok_reg <= shadow_ok;

      if (write_valid) begin
        shadow_reg[write_index] <= write_data & SHADOW_MASK[32*write_index+:32];
      end

      // the armed set applies at a boundary, at once when the timeline is stopped
      if (boundary_apply) begin
        for (n = 0; n < NSHADOW; n = n + 1) begin
          active_reg[n] <= armed_set_reg[n];
        end
        armed_reg <= 1'b0;
      end
      if (arm && arm_ok_reg) begin
        if (!tl_running) begin
          for (n = 0; n < NSHADOW; n = n + 1) begin
            active_reg[n] <= shadow_reg[n];
          end
          armed_reg <= 1'b0;
        end else begin
          for (n = 0; n < NSHADOW; n = n + 1) begin
            armed_set_reg[n] <= shadow_reg[n];
          end
          armed_reg <= 1'b1;
        end
      end
      if (disarm) begin
        armed_reg <= 1'b0;
      end
    end
  end

  assign arm_ok = arm_ok_reg;
  assign armed = armed_reg;
  assign armed_fft_log2 = armed_set_reg[SH_NUMER][7:4];
  assign applied = (arm && arm_ok_reg && !tl_running) || boundary_apply;
  assign shadow_word = shadow_reg[read_index];
  assign active_word = active_reg[read_index];

  assign cfg_scs = active_reg[SH_NUMER][0];
  assign cfg_fft_log2 = active_reg[SH_NUMER][7:4];
  assign cfg_n_prb = active_reg[SH_NUMER][24:16];
  assign cfg_backoff = active_reg[SH_BACKOFF][7:0];
  assign cfg_afc_gain = active_reg[SH_LOOP_GAIN][15:0];
  assign cfg_tim_gain = active_reg[SH_LOOP_GAIN][31:16];
  assign cfg_loop_en = active_reg[SH_LOOP_EN][1:0];
  assign cfg_carrier_step = active_reg[SH_CARRIER_STEP];
  assign cfg_cpml_win = active_reg[SH_CPML][5:0];
  assign cfg_gate = active_reg[SH_CPML][31:16];
  assign cfg_clip_thr = active_reg[SH_INGRESS][11:0];
  assign cfg_pwr_log2win = active_reg[SH_INGRESS][20:16];
  assign cfg_ssb_mix = active_reg[SH_SSB_MIX];

endmodule
