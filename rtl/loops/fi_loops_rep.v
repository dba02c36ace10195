`include "fi_defs.vh"

module fi_loops_rep (
    input  wire                 aclk,
    input  wire                 aresetn,
    input  wire                 flush,
    input  wire                 loop_valid,
    input  wire [`FI_REP_W-1:0] loop_data,
    input  wire                 acq_valid,
    input  wire [`FI_ACQ_W-1:0] acq_data,
    output wire                 rep_valid,
    input  wire                 rep_ready,
    output wire [`FI_REP_W-1:0] rep_data
);

  localparam REP_W = `FI_REP_W;
  localparam CPML_WORDS = 4'd4;

  wire [REP_W-1:0] acq_record;

  assign acq_record = {
    128'd0,
    acq_data[`FI_ACQ_ENERGY_LSB+:32],
    acq_data[`FI_ACQ_IM_LSB+:32],
    acq_data[`FI_ACQ_RE_LSB+:32],
    {acq_data[`FI_ACQ_COUNT_LSB+:16], 4'd0, CPML_WORDS, `FI_REC_CPML}
  };

  // one waiting record of each kind, loop records first
  reg              loop_hold_reg;
  reg  [REP_W-1:0] loop_hold_data_reg;
  reg              acq_hold_reg;
  reg  [REP_W-1:0] acq_hold_data_reg;
  reg              out_valid_reg;
  reg  [REP_W-1:0] out_data_reg;

  wire             out_free;
  wire             take_loop;
  wire             take_acq;

  assign out_free  = !out_valid_reg || rep_ready;
  assign take_loop = out_free && loop_hold_reg;
  assign take_acq  = out_free && !loop_hold_reg && acq_hold_reg;

  always @(posedge aclk) begin
    if (!aresetn || flush) begin
      loop_hold_reg <= 1'b0;
      acq_hold_reg  <= 1'b0;
      out_valid_reg <= 1'b0;
    end else begin
      if (loop_valid && !loop_hold_reg) begin
        loop_hold_reg <= 1'b1;
      end else if (take_loop) begin
        loop_hold_reg <= 1'b0;
      end
      if (acq_valid && !acq_hold_reg) begin
        acq_hold_reg <= 1'b1;
      end else if (take_acq) begin
        acq_hold_reg <= 1'b0;
      end
      if (out_free) begin
        out_valid_reg <= take_loop || take_acq;
      end
    end
  end

  always @(posedge aclk) begin
    if (loop_valid && !loop_hold_reg) begin
      loop_hold_data_reg <= loop_data;
    end
    if (acq_valid && !acq_hold_reg) begin
      acq_hold_data_reg <= acq_record;
    end
    if (take_loop) begin
      out_data_reg <= loop_hold_data_reg;
    end else if (take_acq) begin
      out_data_reg <= acq_hold_data_reg;
    end
  end

  assign rep_valid = out_valid_reg;
  assign rep_data  = out_data_reg;

endmodule
