module fi_chest_phasor (
    input  wire        aclk,
    input  wire [ 9:0] index,
    output wire [15:0] cos_out,
    output wire [15:0] sin_out
);

  `include "fi_chest_phasor_tbl.vh"

  localparam QUARTER = 9'd256;

  reg  [15:0] cos_reg;
  reg  [15:0] sin_reg;

  wire [ 1:0] quadrant;
  wire [ 8:0] near;
  wire [ 8:0] far;
  wire [15:0] sine_near;
  wire [15:0] sine_far;

  assign quadrant  = index[9:8];
  assign near      = {1'b0, index[7:0]};
  assign far       = QUARTER - near;
  assign sine_near = phasor_sine(near);
  assign sine_far  = phasor_sine(far);

  // quarter-wave symmetry
  always @(posedge aclk) begin
    case (quadrant)
      2'd0: begin
        cos_reg <= sine_far;
        sin_reg <= sine_near;
      end
      2'd1: begin
        cos_reg <= -sine_near;
        sin_reg <= sine_far;
      end
      2'd2: begin
        cos_reg <= -sine_far;
        sin_reg <= -sine_near;
      end
      default: begin
        cos_reg <= sine_near;
        sin_reg <= -sine_far;
      end
    endcase
  end

  assign cos_out = cos_reg;
  assign sin_out = sin_reg;

endmodule
