module fi_eq_walk (
    input  wire        aclk,
    input  wire        aresetn,
    input  wire        load,
    input  wire [ 8:0] load_start,
    input  wire [ 8:0] load_count,
    input  wire [ 2:0] load_spacing,
    input  wire [ 5:0] load_mask,
    input  wire [ 2:0] load_bundle,
    input  wire        step,
    output wire        valid,
    output wire [11:0] sc,
    output wire        bstart,
    output wire        last
);

  localparam SC_W = 12;
  localparam END_W = 13;
  localparam [3:0] PRB_SC = 4'd12;

  reg             valid_reg;
  reg [ SC_W-1:0] sc_reg;
  reg [      2:0] phase_reg;
  reg [      3:0] inprb_reg;
  reg [      8:0] prb_reg;
  reg [END_W-1:0] end_reg;
  reg [      2:0] spacing_reg;
  reg [      5:0] mask_reg;
  reg [      2:0] bundle_reg;
  reg             bstart_reg;

  // distance to the next data subcarrier within the pattern period
  reg [      2:0] distance;
  reg [      2:0] next_phase;
  reg [      3:0] candidate;
  reg             found;


  always @(*) begin : distance_loop
    integer d;
    distance   = spacing_reg;
    next_phase = phase_reg;
    found      = 1'b0;
    for (d = 1; d <= 6; d = d + 1) begin
      candidate = {1'b0, phase_reg} + d[3:0];
      if (candidate >= {1'b0, spacing_reg}) begin
        candidate = candidate - {1'b0, spacing_reg};
      end
      if (!found && (d[3:0] <= {1'b0, spacing_reg}) && mask_reg[candidate[2:0]]) begin
        distance   = d[2:0];
        next_phase = candidate[2:0];
        found      = 1'b1;
      end
    end
  end

  // first data subcarrier of a range
  reg [2:0] first;
  reg       first_found;

  always @(*) begin : first_loop
    integer d;
    first       = 3'd0;
    first_found = 1'b0;
    for (d = 0; d < 6; d = d + 1) begin
      if (!first_found && (d[2:0] < load_spacing) && load_mask[d]) begin
        first       = d[2:0];
        first_found = 1'b1;
      end
    end
  end

  wire [ SC_W-1:0] range_base;
  wire [END_W-1:0] range_end;
  wire [      9:0] range_top;
  wire [ SC_W-1:0] sc_next;
  wire [      4:0] inprb_sum;
  wire             prb_cross;
  wire [      8:0] prb_next;
  wire [      8:0] bundle_mask;

  assign range_base  = {load_start, 3'b000} + {1'b0, load_start, 2'b00};
  assign range_top   = {1'b0, load_start} + {1'b0, load_count};
  assign range_end   = {range_top, 3'b000} + {1'b0, range_top, 2'b00};
  assign sc_next     = sc_reg + {9'd0, distance};
  assign inprb_sum   = {1'b0, inprb_reg} + {2'b00, distance};
  assign prb_cross   = (inprb_sum >= {1'b0, PRB_SC});
  assign prb_next    = prb_reg + 9'd1;
  assign bundle_mask = (9'd1 << bundle_reg) - 9'd1;

  always @(posedge aclk) begin
    if (!aresetn) begin
      valid_reg <= 1'b0;
    end else if (load) begin
      valid_reg <= 1'b1;
    end else if (step && last) begin
      valid_reg <= 1'b0;
    end
  end

  always @(posedge aclk) begin
    if (load) begin
      sc_reg      <= range_base + {9'd0, first};
      phase_reg   <= first;
      inprb_reg   <= {1'b0, first};
      prb_reg     <= load_start;
      end_reg     <= range_end;
      spacing_reg <= load_spacing;
      mask_reg    <= load_mask;
      bundle_reg  <= load_bundle;
      bstart_reg  <= 1'b1;
    end else if (step) begin
      sc_reg    <= sc_next;
      phase_reg <= next_phase;
      if (prb_cross) begin
        inprb_reg  <= inprb_sum[3:0] - PRB_SC;
        prb_reg    <= prb_next;
        bstart_reg <= (bundle_reg != 3'd0) && ((prb_next & bundle_mask) == 9'd0);
      end else begin
        inprb_reg  <= inprb_sum[3:0];
        bstart_reg <= 1'b0;
      end
    end
  end

  assign valid  = valid_reg;
  assign sc     = sc_reg;
  assign bstart = bstart_reg;
  assign last   = ({1'b0, sc_next} >= end_reg);

endmodule
